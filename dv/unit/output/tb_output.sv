// ============================================================================
// tb_output.sv : column and output port unit testbench
// ============================================================================

module tb_output;

  import elh_pkg::*;

  // --------------------------------------------------------------------------
  // Configuration
  // --------------------------------------------------------------------------
  localparam cfg_t Cfg = CfgDefault;
  localparam int unsigned T = Cfg.tiles_per_side;
  localparam int unsigned SrcW = T > 1 ? $clog2(T) : 1;
  localparam int unsigned Port = T + 1;
  localparam int unsigned ColDepth = Cfg.col_buf_depth;
  localparam int unsigned FarDepth = Cfg.far_buf_depth;
  localparam int unsigned FifoDepth = Cfg.egress_fifo_depth;
  localparam int unsigned AgeHalf = 1 << (AgeWidth - 1);
  localparam int unsigned MaxLatency = 2 + 1 + 1;  // channel, buffer write, egress register

  typedef flit_default_t flit_t;
  typedef iflit_default_t iflit_t;

  localparam int unsigned DataW = $bits(flit_t) - VcWidth - 3;

  // Congestion marking
  localparam int unsigned QueueMax = T * ColDepth + FifoDepth;
  localparam int unsigned DrawPorts = 64;
  localparam longint unsigned LfsrPoly = 64'h1_0040_0007;
  localparam int unsigned DrawLow = 1 << 21;

  // --------------------------------------------------------------------------
  // Clock, reset, DUT
  // --------------------------------------------------------------------------
  logic                       clk;
  logic                       rst_n;

  logic                       ch_valid      [        T];
  iflit_t                     ch_flit       [        T];
  crd_t                       ch_crd        [        T];
  logic                       grant_valid;
  flit_t                      grant_flit;
  logic      [      SrcW-1:0] grant_src;
  logic      [    NumVcs-1:0] vc_held;
  logic      [      SrcW-1:0] vc_owner      [   NumVcs];
  logic      [    NumVcs-1:0] vc_credit_ok;
  logic                       egress_ready;
  logic      [           7:0] occupancy;
  logic                       busy;
  logic      [    NumVcs-1:0] vc_queued;
  logic                       colbuf_clk_on [        T];
  logic      [AllowWidth-1:0] allowance;
  logic                       out_valid;
  logic                       out_ready;
  flit_t                      out_flit;
  logic                       out_crd_valid;
  logic      [   VcWidth-1:0] out_crd_vc;
  logic      [ HintWidth-1:0] out_hint;
  logic                       egress_sent;
  logic                       sent_tail;
  logic                       block;
  sleep_e                     sleep_state;
  logic                       shed;
  crd_t                       in_crd;
  logic      [ HintWidth-1:0] hint;
  logic                       in_crd_valid;
  logic      [   VcWidth-1:0] in_crd_vc;
  logic      [ HintWidth-1:0] in_hint;
  status_t                    status;
  logic                       drained;
  mark_cfg_t                  mark_cfg;
  logic      [           7:0] mark_queue;
  logic                       mark_decision;
  logic      [          23:0] mark_draw;
  logic                       marked;
  logic      [          23:0] port_draw     [DrawPorts];

  initial clk = 1'b0;
  always #1 clk = ~clk;

  elh_col #(
      .Cfg    (Cfg),
      .flit_t (flit_t),
      .iflit_t(iflit_t)
  ) u_col (
      .clk            (clk),
      .rst_n          (rst_n),
      .gate_en_i      (1'b1),
      .ch_valid_i     (ch_valid),
      .ch_flit_i      (ch_flit),
      .ch_crd_o       (ch_crd),
      .grant_valid_o  (grant_valid),
      .grant_flit_o   (grant_flit),
      .grant_src_o    (grant_src),
      .vc_held_i      (vc_held),
      .vc_owner_i     (vc_owner),
      .vc_credit_ok_i (vc_credit_ok),
      .egress_ready_i (egress_ready),
      .occupancy_o    (occupancy),
      .busy_o         (busy),
      .vc_queued_o    (vc_queued),
      .colbuf_clk_on_o(colbuf_clk_on)
  );

  elh_out_port #(
      .Cfg   (Cfg),
      .flit_t(flit_t),
      .Port  (Port)
  ) u_out_port (
      .clk            (clk),
      .rst_n          (rst_n),
      .grant_valid_i  (grant_valid),
      .grant_flit_i   (grant_flit),
      .grant_src_i    (grant_src),
      .vc_held_o      (vc_held),
      .vc_owner_o     (vc_owner),
      .vc_credit_ok_o (vc_credit_ok),
      .egress_ready_o (egress_ready),
      .col_occupancy_i(occupancy),
      .allowance_i    (allowance),
      .out_valid_o    (out_valid),
      .out_ready_i    (out_ready),
      .out_flit_o     (out_flit),
      .out_crd_valid_i(out_crd_valid),
      .out_crd_vc_i   (out_crd_vc),
      .out_hint_i     (out_hint),
      .sent_o         (egress_sent),
      .sent_tail_o    (sent_tail),
      .block_i        (block),
      .sleep_i        (sleep_state),
      .shed_i         (shed),
      .in_crd_i       (in_crd),
      .hint_i         (hint),
      .in_crd_valid_o (in_crd_valid),
      .in_crd_vc_o    (in_crd_vc),
      .in_hint_o      (in_hint),
      .status_o       (status),
      .drained_o      (drained),
      .col_flits_i    (occupancy),
      .mark_cfg_i     (mark_cfg),
      .queue_o        (mark_queue),
      .mark_o         (mark_decision),
      .draw_o         (mark_draw),
      .marked_o       (marked)
  );

  // Draws of every port of the full preset, for the seed spacing
  for (genvar p = 0; p < DrawPorts; p++) begin : g_draw
    /* verilator lint_off PINCONNECTEMPTY */
    elh_mark #(
        .Port(p)
    ) u_mark (
        .clk    (clk),
        .rst_n  (rst_n),
        .cfg_i  (MarkCfgReset),
        .queue_i(8'd0),
        .mark_o (),
        .draw_o (port_draw[p])
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  // --------------------------------------------------------------------------
  // Test knobs
  // --------------------------------------------------------------------------
  string                    test_name;
  int unsigned              seed;
  int unsigned              packets_per_row;
  int unsigned              inject_pct;
  int unsigned              ready_pct;
  int unsigned              credit_pct;
  int unsigned              sleep_permille;
  logic        [NumVcs-1:0] vc_mask;
  int unsigned              cycle_limit;
  int unsigned              min_rate_pct;
  int unsigned              stall_permille;
  string                    mark_mode;
  mark_cfg_t                mark_fixed;
  int unsigned              draw_cycles;

  `include "dv/common/tb_random.svh"

  task automatic fail(string reason);
    $display("FAIL %s: %s", test_name, reason);
    $fatal(1, "FAIL %s: %s", test_name, reason);
  endtask

  // --------------------------------------------------------------------------
  // Reference state
  // --------------------------------------------------------------------------
  // Subswitch side
  int unsigned                     col_occ_tb         [        T] [   NumVcs];
  int unsigned                     open_left          [        T] [   NumVcs];
  int unsigned                     open_seq           [        T] [   NumVcs];
  int unsigned                     open_index         [        T] [   NumVcs];
  int unsigned                     open_length        [        T] [   NumVcs];
  int unsigned                     open_birth         [        T] [   NumVcs];
  int unsigned                     packets_left       [        T];
  int unsigned                     next_seq           [        T];
  int unsigned                     sent               [        T] [   NumVcs];
  int unsigned                     returned           [        T] [   NumVcs];
  int unsigned                     granted            [        T] [   NumVcs];

  // Flits written or in flight, per column buffer and VC
  flit_t                           expected_q         [        T] [   NumVcs] [$];
  int unsigned                     birth_q            [        T] [   NumVcs] [$];
  int unsigned                     visible            [        T] [   NumVcs];
  int                              sent_vc_d1         [        T];
  int                              sent_vc_d2         [        T];

  // Output port side
  flit_t                           grant_order_q      [        $];
  logic                            model_held         [   NumVcs];
  int unsigned                     model_owner        [   NumVcs];
  int unsigned                     far_taken          [   NumVcs];
  int unsigned                     far_occ            [   NumVcs];
  logic                            credit_seen_d1     [   NumVcs];
  logic                            credit_seen_d2     [   NumVcs];
  int unsigned                     col_occ_model;
  logic                            open_out           [   NumVcs];
  int unsigned                     open_out_row       [   NumVcs];
  int unsigned                     open_out_seq       [   NumVcs];
  logic                            pending_valid;
  flit_t                           pending_flit;
  int                              grant_d1_src;
  int                              grant_d1_vc;
  int                              grant_d2_src;
  int                              grant_d2_vc;
  status_t                         status_expected;
  logic                            status_check;
  crd_t                            in_crd_d1;
  logic            [HintWidth-1:0] hint_d1;

  // Statistics
  int unsigned                     cycle;
  int unsigned                     flits_out;
  int unsigned                     grants_total;
  int unsigned                     first_out_cycle;
  int unsigned                     last_out_cycle;
  int unsigned                     last_progress;
  int unsigned                     sleep_block_cycles;
  int unsigned                     max_backlog;
  int unsigned                     max_far_in_use;
  int unsigned                     latency_start;
  int                              latency_seen;

  // Marking model
  longint unsigned                 lfsr_model;
  longint unsigned                 lfsr_advance;
  longint unsigned                 port_lfsr          [DrawPorts];
  int unsigned                     queue_d1;
  int unsigned                     queue_d2;
  mark_cfg_t                       mark_cfg_d1;
  mark_cfg_t                       mark_cfg_d2;
  int unsigned                     draw_d1;
  logic                            marked_expected;
  int unsigned                     stall_left;
  int unsigned                     decision_count     [      256];
  int unsigned                     decision_marks     [      256];
  int unsigned                     ect_clear_heads;
  int unsigned                     heads_marked;
  int unsigned                     heads_below_step;
  real                             mark_mean;
  real                             mark_variance;
  int unsigned                     equal_hits;
  int unsigned                     queue_top_cycles;
  int unsigned                     pulses_seen;
  logic            [DrawPorts-1:0] draw_low_history   [        5];
  int unsigned                     draw_pairs         [DrawPorts] [DrawPorts] [5];
  int unsigned                     draw_samples;

  // Carry-less product modulo the LFSR polynomial
  function automatic longint unsigned poly_mulmod(longint unsigned a, longint unsigned b);
    longint unsigned result = 0;
    for (int i = 0; i < 32; i++) begin
      if (b[i]) result ^= a;
      a <<= 1;
      if (a[32]) a ^= LfsrPoly;
    end
    return result;
  endfunction

  // x^n modulo the polynomial, by square and multiply
  function automatic longint unsigned poly_power_x(longint unsigned n);
    longint unsigned result = 1;
    longint unsigned base = 2;
    while (n != 0) begin
      if (n[0]) result = poly_mulmod(result, base);
      base = poly_mulmod(base, base);
      n >>= 1;
    end
    return result;
  endfunction

  function automatic longint unsigned mark_product(int unsigned queue, mark_cfg_t c);
    int unsigned excess = queue - 32'(c.kmin);
    return longint'(excess) * longint'(c.slope);
  endfunction

  function automatic bit mark_rule(int unsigned queue, mark_cfg_t c, int unsigned draw);
    if (!c.enable) return 1'b0;
    if (queue >= 32'(c.kmax)) return 1'b1;
    return queue > 32'(c.kmin) && longint'(draw) < mark_product(queue, c);
  endfunction

  function automatic real mark_probability(int unsigned queue, mark_cfg_t c);
    real p;
    if (!c.enable) return 0.0;
    if (queue >= 32'(c.kmax)) return 1.0;
    if (queue <= 32'(c.kmin)) return 0.0;
    p = real'(queue - 32'(c.kmin)) * real'(c.slope) / real'(1 << 24);
    return p > 1.0 ? 1.0 : p;
  endfunction

  function automatic mark_cfg_t random_mark_cfg();
    mark_cfg_t c;
    c.enable = chance(85);
    case (rand_below(
        4
    ))
      0: c.kmin = '0;
      1: c.kmin = 8'(rand_below(QueueMax + 1));
      2: c.kmin = 8'(rand32());
      default: c.kmin = 8'(rand_below(8));
    endcase
    case (rand_below(
        5
    ))
      0: c.kmax = '0;
      1: c.kmax = c.kmin;
      2: c.kmax = 8'(QueueMax);
      3: c.kmax = '1;
      default: c.kmax = 8'(rand_below(QueueMax + 8));
    endcase
    case (rand_below(
        3
    ))
      0: c.slope = '0;
      1: c.slope = '1;
      default: c.slope = 16'(rand32());
    endcase
    return c;
  endfunction

  function automatic int unsigned col_shared(int unsigned r);
    int unsigned used = 0;
    for (int v = 0; v < NumVcs; v++) begin
      if (col_occ_tb[r][v] > 1) used += col_occ_tb[r][v] - 1;
    end
    return used;
  endfunction

  function automatic bit col_allowed(int unsigned r, int unsigned v);
    return col_occ_tb[r][v] == 0 || col_shared(r) < ColDepth - NumVcs;
  endfunction

  function automatic bit far_allowed(int unsigned occ[NumVcs], int unsigned v);
    int unsigned used = 0;
    for (int i = 0; i < NumVcs; i++) begin
      if (occ[i] > 1) used += occ[i] - 1;
    end
    return occ[v] == 0 || used < FarDepth - NumVcs;
  endfunction

  function automatic int unsigned sum_vc(int unsigned occ[NumVcs]);
    int unsigned total = 0;
    for (int i = 0; i < NumVcs; i++) total += occ[i];
    return total;
  endfunction

  // a older than b under the wrapping stamp order
  function automatic bit age_older(logic [AgeWidth-1:0] a, logic [AgeWidth-1:0] b);
    logic [AgeWidth-1:0] diff;
    diff = b - a;
    return diff != '0 && !diff[AgeWidth-1];
  endfunction

  function automatic bit vc_open(int unsigned r, int unsigned v);
    if (expected_q[r][v][0].head) return !model_held[v];
    return model_held[v] && model_owner[v] == r;
  endfunction

  function automatic bit eligible(int unsigned r, int unsigned v, int unsigned fifo_fill);
    if (visible[r][v] == 0) return 1'b0;
    if (!far_allowed(far_taken, v)) return 1'b0;
    if (fifo_fill >= FifoDepth || block) return 1'b0;
    return vc_open(r, v);
  endfunction

  // The arbiter decides a cycle ahead and sees the downstream credits as
  // they were two cycles before the grant. A head counts as a candidate
  // when it had a credit then, whatever the egress FIFO holds.
  function automatic bit candidate(int unsigned r, int unsigned v);
    return visible[r][v] > 0 && credit_seen_d2[v] && vc_open(r, v);
  endfunction

  function automatic int unsigned row_of(flit_t f);
    return int'(f.data[7:0]);
  endfunction

  function automatic int unsigned seq_of(flit_t f);
    return int'(f.data[31:16]);
  endfunction

  // --------------------------------------------------------------------------
  // Knob setup
  // --------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state       = 32'h9E37_79B9 ^ (seed * 32'h0101_0101 + 1);
    packets_per_row = T == 8 ? 160 : 300;
    inject_pct      = 50;
    ready_pct       = 60;
    credit_pct      = 55;
    sleep_permille  = 4;
    vc_mask         = '1;
    cycle_limit     = 400_000;
    min_rate_pct    = 0;
    stall_permille  = 0;
    mark_mode       = "random";
    mark_fixed      = MarkCfgReset;
    draw_cycles     = 0;
    case (test_name)
      "random":   ;
      "stream": begin
        inject_pct     = 100;
        ready_pct      = 100;
        credit_pct     = 100;
        sleep_permille = 0;
        // The 10-entry column buffers of the formal preset do not cover the
        // credit loop of one VC, so a lower rate is expected there
        min_rate_pct   = ColDepth >= 16 ? 90 : 75;
      end
      "onevc": begin
        vc_mask    = NumVcs'(1) << (seed % NumVcs);
        inject_pct = 80;
      end
      "backpressure": begin
        inject_pct = 90;
        ready_pct  = 90;
        credit_pct = 12;
      end
      "sleep": begin
        sleep_permille = 60;
        ready_pct      = 80;
      end
      "latency": begin
        packets_per_row = 0;
        ready_pct       = 100;
        credit_pct      = 100;
        sleep_permille  = 0;
      end
      "mark_zero": begin
        mark_mode  = "fixed";
        mark_fixed = '{enable: 1'b1, kmin: 8'd0, kmax: 8'd0, slope: 16'(rand32())};
      end
      "mark_step": begin
        mark_mode      = "fixed";
        mark_fixed     = '{enable: 1'b1, kmin: 8'(QueueMax / 2), kmax: 8'(QueueMax / 2), slope: '1};
        stall_permille = 3;
      end
      "mark_ramp": begin
        mark_mode       = "fixed";
        mark_fixed      = '{enable: 1'b1, kmin: 8'd4, kmax: 8'd255, slope: '1};
        packets_per_row = 1500;
        inject_pct      = 90;
        ready_pct       = 70;
        credit_pct      = 40;
        stall_permille  = 4;
      end
      "mark_off": mark_mode = "off";
      "mark_top": begin
        mark_mode      = "fixed";
        mark_fixed     = '{enable: 1'b1, kmin: 8'(QueueMax - 1), kmax: 8'(QueueMax), slope: '0};
        inject_pct     = 90;
        stall_permille = 5;
      end
      "mark_edge": begin
        mark_mode      = "edge";
        inject_pct     = 90;
        stall_permille = 3;
      end
      "draws": begin
        packets_per_row = 0;
        draw_cycles     = 16_384;
      end
      default:    fail("unknown test");
    endcase
  end

  // --------------------------------------------------------------------------
  // Reset and stimulus start
  // --------------------------------------------------------------------------
  initial begin
    rst_n         = 1'b0;
    allowance     = '0;
    out_ready     = 1'b0;
    out_crd_valid = 1'b0;
    out_crd_vc    = '0;
    out_hint      = '0;
    block         = 1'b0;
    sleep_state   = SleepAwake;
    shed          = 1'b0;
    in_crd        = '0;
    hint          = '0;
    mark_cfg      = MarkCfgReset;
    for (int r = 0; r < T; r++) begin
      ch_valid[r] = 1'b0;
      ch_flit[r]  = '0;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
  end

  // --------------------------------------------------------------------------
  // Per-cycle model, checks and stimulus
  // --------------------------------------------------------------------------
  initial begin
    cycle              = 0;
    flits_out          = 0;
    grants_total       = 0;
    first_out_cycle    = 0;
    last_out_cycle     = 0;
    last_progress      = 0;
    col_occ_model      = 0;
    pending_valid      = 1'b0;
    grant_d1_src       = -1;
    grant_d1_vc        = 0;
    grant_d2_src       = -1;
    grant_d2_vc        = 0;
    status_check       = 1'b0;
    latency_seen       = -1;
    latency_start      = 0;
    sleep_block_cycles = 0;
    max_backlog        = 0;
    max_far_in_use     = 0;
    for (int v = 0; v < NumVcs; v++) begin
      model_held[v]     = 1'b0;
      model_owner[v]    = 0;
      far_taken[v]      = 0;
      far_occ[v]        = 0;
      open_out[v]       = 1'b0;
      credit_seen_d1[v] = 1'b0;
      credit_seen_d2[v] = 1'b0;
    end
    for (int r = 0; r < T; r++) begin
      packets_left[r] = 0;
      next_seq[r]     = 0;
      sent_vc_d1[r]   = -1;
      sent_vc_d2[r]   = -1;
      for (int v = 0; v < NumVcs; v++) begin
        col_occ_tb[r][v] = 0;
        open_left[r][v]  = 0;
        sent[r][v]       = 0;
        returned[r][v]   = 0;
        granted[r][v]    = 0;
        visible[r][v]    = 0;
      end
    end
    in_crd_d1    = '0;
    hint_d1      = '0;

    // The seed of port p is x^(p 2^26), the start state 1 moved p 2^26 steps
    lfsr_advance = poly_power_x(32);
    lfsr_model   = poly_power_x(longint'(Port) << 26);
    for (int p = 0; p < DrawPorts; p++) port_lfsr[p] = poly_power_x(longint'(p) << 26);
    queue_d1         = 0;
    queue_d2         = 0;
    mark_cfg_d1      = MarkCfgReset;
    mark_cfg_d2      = MarkCfgReset;
    draw_d1          = 0;
    marked_expected  = 1'b0;
    stall_left       = 0;
    ect_clear_heads  = 0;
    heads_marked     = 0;
    heads_below_step = 0;
    mark_mean        = 0.0;
    mark_variance    = 0.0;
    equal_hits       = 0;
    queue_top_cycles = 0;
    pulses_seen      = 0;
    draw_samples     = 0;
    for (int q = 0; q < 256; q++) begin
      decision_count[q] = 0;
      decision_marks[q] = 0;
    end
    for (int l = 0; l < 5; l++) draw_low_history[l] = '0;
    for (int p = 0; p < DrawPorts; p++) begin
      for (int q = 0; q < DrawPorts; q++) begin
        for (int l = 0; l < 5; l++) draw_pairs[p][q][l] = 0;
      end
    end

    @(posedge rst_n);
    for (int r = 0; r < T; r++) packets_left[r] = packets_per_row;

    forever begin
      @(posedge clk);
      cycle++;
      step();
    end
  end

  task automatic step();
    int unsigned fifo_fill;
    int unsigned far_in_use;
    int unsigned occ_expected;
    int unsigned backlog;
    int unsigned excess;
    bit          room;
    bit          any_candidate;
    bit          must_grant;
    bit          spread_ok;
    int unsigned oldest_birth;
    int unsigned newest_birth;
    flit_t       f;
    int unsigned r_g;
    int unsigned v_g;
    bit          credit_now    [NumVcs];
    int unsigned queue_now;
    bit          decision;

    fifo_fill  = grant_order_q.size();
    far_in_use = sum_vc(far_taken);

    // Queue measure, draw and decision
    queue_now  = col_occ_model + fifo_fill;
    if (mark_queue !== 8'(queue_now)) begin
      fail($sformatf("queue measure %0d, expected %0d", mark_queue, queue_now));
    end
    if (mark_draw !== 24'(lfsr_model))
      fail($sformatf("draw %h, expected %h", mark_draw, 24'(lfsr_model)));
    decision = mark_rule(queue_d2, mark_cfg_d2, draw_d1);
    if (mark_decision !== decision) begin
      fail($sformatf(
           "decision %0b, expected %0b from queue %0d, draw %h and %p",
           mark_decision,
           decision,
           queue_d2,
           draw_d1,
           mark_cfg_d2
           ));
    end
    if (marked !== marked_expected)
      fail($sformatf("marked pulse %0b, expected %0b", marked, marked_expected));
    if (marked) pulses_seen++;
    if (mark_mode == "fixed" && mark_cfg_d2 == mark_fixed) begin
      decision_count[queue_d2]++;
      if (decision) decision_marks[queue_d2]++;
    end
    if (mark_cfg_d2.enable && queue_d2 > 32'(mark_cfg_d2.kmin) && queue_d2 < 32'(mark_cfg_d2.kmax)
        && longint'(draw_d1) == mark_product(
            queue_d2, mark_cfg_d2
        )) begin
      equal_hits++;
    end
    if (queue_now == QueueMax) queue_top_cycles++;
    if (test_name == "draws") check_draws();
    marked_expected = 1'b0;

    // Status, one cycle after its inputs
    if (status_check && status !== status_expected) begin
      fail($sformatf("status %h, expected %h", status, status_expected));
    end
    if (in_crd_valid !== in_crd_d1.valid || (in_crd_d1.valid && in_crd_vc !== in_crd_d1.vc)) begin
      fail("upstream credit not passed through one register");
    end
    if (in_hint !== hint_d1) fail("upstream hint not passed through one register");

    if (32'(status.backlog) > max_backlog) max_backlog = 32'(status.backlog);
    if (far_in_use > max_far_in_use) max_far_in_use = far_in_use;

    // Column and port side outputs
    occ_expected = col_occ_model > 255 ? 255 : col_occ_model;
    if (occupancy !== 8'(occ_expected)) begin
      fail($sformatf("occupancy %0d, expected %0d", occupancy, occ_expected));
    end
    if (busy !== (col_occ_model != 0 || any_sent(sent_vc_d1) || any_sent(sent_vc_d2))) begin
      fail("busy does not match flits in the column");
    end
    if (egress_ready !== (fifo_fill < FifoDepth && !block)) begin
      fail($sformatf(
           "egress_ready %0b with %0d flits in the egress FIFO, block %0b",
           egress_ready,
           fifo_fill,
           block
           ));
    end
    if (drained !== (fifo_fill == 0 && !any_held())) fail("drained does not match the model");
    for (int v = 0; v < NumVcs; v++) begin
      credit_now[v] = far_allowed(far_taken, v);
      if (vc_credit_ok[v] !== far_allowed(far_taken, v)) begin
        fail($sformatf("credit ok on VC %0d is %0b", v, vc_credit_ok[v]));
      end
      if (vc_held[v] !== model_held[v] || (model_held[v] && vc_owner[v] != SrcW'(model_owner[v]))) begin
        fail($sformatf("VC %0d ownership differs from the model", v));
      end
    end

    // A flit of the VC waits at the head of some list
    for (int v = 0; v < NumVcs; v++) begin
      bit expect_queued;
      expect_queued = 1'b0;
      for (int r = 0; r < T; r++) if (visible[r][v] > 0) expect_queued = 1'b1;
      if (vc_queued[v] !== expect_queued) begin
        fail($sformatf("vc_queued on VC %0d is %0b, expected %0b", v, vc_queued[v], expect_queued));
      end
    end

    // Clock gates follow held flits, flits one stage away and pending returns
    for (int r = 0; r < T; r++) begin
      bit expect_on;
      expect_on = sent_vc_d1[r] >= 0 || sent_vc_d2[r] >= 0 || grant_d1_src == r || grant_d2_src == r;
      for (int v = 0; v < NumVcs; v++) if (visible[r][v] > 0) expect_on = 1'b1;
      if (colbuf_clk_on[r] !== expect_on) begin
        fail($sformatf(
             "column buffer %0d clock enable %0b, expected %0b", r, colbuf_clk_on[r], expect_on));
      end
    end

    // Grant
    room          = fifo_fill < FifoDepth && !block;
    any_candidate = 1'b0;
    oldest_birth  = '1;
    newest_birth  = 0;
    for (int r = 0; r < T; r++) begin
      for (int v = 0; v < NumVcs; v++) begin
        if (candidate(r, v)) begin
          any_candidate = 1'b1;
          if (birth_q[r][v][0] < oldest_birth) oldest_birth = birth_q[r][v][0];
          if (birth_q[r][v][0] > newest_birth) newest_birth = birth_q[r][v][0];
        end
      end
    end
    spread_ok  = any_candidate && (newest_birth - oldest_birth) < AgeHalf;

    // A grant is due when the FIFO has room and every candidate that the
    // arbiter may pick first still has its credit
    must_grant = room && any_candidate;
    for (int r = 0; r < T; r++) begin
      for (int v = 0; v < NumVcs; v++) begin
        if (candidate(
                r, v
            ) && (!spread_ok || birth_q[r][v][0] == oldest_birth) && !far_allowed(
                far_taken, v
            )) begin
          must_grant = 1'b0;
        end
      end
    end

    if (!grant_valid && must_grant) fail("no grant while the oldest candidate could leave");

    if (grant_valid) begin
      r_g = 32'(grant_src);
      v_g = 32'(grant_flit.vc);
      if (r_g >= T) fail("grant from a column buffer that does not exist");
      if (!eligible(r_g, v_g, fifo_fill)) fail("grant to an ineligible VC head");
      f = expected_q[r_g][v_g][0];
      if (grant_flit !== f) begin
        fail($sformatf(
             "granted flit %h from buffer %0d VC %0d, expected %h", grant_flit, r_g, v_g, f));
      end
      if (spread_ok) begin
        for (int r = 0; r < T; r++) begin
          for (int v = 0; v < NumVcs; v++) begin
            if (candidate(
                    r, v
                ) && birth_q[r][v][0] < birth_q[r_g][v_g][0] && age_older(
                    AgeWidth'(birth_q[r][v][0]), AgeWidth'(birth_q[r_g][v_g][0])
                )) begin
              fail($sformatf(
                   "grant to buffer %0d VC %0d passed an older head at buffer %0d VC %0d",
                   r_g,
                   v_g,
                   r,
                   v
                   ));
            end
          end
        end
      end
      void'(expected_q[r_g][v_g].pop_front());
      void'(birth_q[r_g][v_g].pop_front());
      visible[r_g][v_g]--;
      granted[r_g][v_g]++;
      grant_order_q.push_back(marked_flit(f, decision));
      if (f.head && f.data[HdrEctBit] && !f.data[HdrCeBit]) begin
        real p;
        p = mark_probability(queue_d2, mark_cfg_d2);
        ect_clear_heads++;
        mark_mean += p;
        mark_variance += p * (1.0 - p);
        marked_expected = decision;
        if (decision) heads_marked++;
        if (queue_d2 < 32'(mark_cfg_d2.kmax)) heads_below_step++;
      end
      far_taken[v_g]++;
      if (f.head && !f.tail) begin
        model_held[v_g]  = 1'b1;
        model_owner[v_g] = r_g;
      end else if (!f.head && f.tail) begin
        model_held[v_g] = 1'b0;
      end
      grants_total++;
      last_progress = cycle;
      if (sum_vc(far_taken) > FarDepth) fail("far credits taken above the far buffer size");
    end

    // Credit returns toward the channels, two cycles after the grant
    for (int r = 0; r < T; r++) begin
      bit expect_return;
      expect_return = grant_d2_src == r;
      if (ch_crd[r].valid !== expect_return) begin
        fail($sformatf(
             "credit return to row %0d is %0b, expected %0b", r, ch_crd[r].valid, expect_return));
      end
      if (expect_return) begin
        if (ch_crd[r].vc != VcWidth'(grant_d2_vc)) fail("credit returned on the wrong VC");
        if (col_occ_tb[r][grant_d2_vc] == 0) fail("credit return with nothing taken");
        col_occ_tb[r][grant_d2_vc]--;
        returned[r][grant_d2_vc]++;
      end
    end
    grant_d2_src = grant_d1_src;
    grant_d2_vc  = grant_d1_vc;
    grant_d1_src = grant_valid ? int'(grant_src) : -1;
    grant_d1_vc  = grant_valid ? int'(grant_flit.vc) : 0;

    // Egress
    if (out_valid !== (fifo_fill != 0)) fail("out_valid differs from the FIFO model");
    if (egress_sent !== (out_valid && out_ready) || sent_tail !== (out_valid && out_ready && out_flit.tail))
    begin
      fail("sent or sent_tail differs from the egress handshake");
    end
    if (pending_valid && !out_valid) fail("out_valid dropped before out_ready");
    if (pending_valid && out_valid && out_flit !== pending_flit)
      fail("out_flit changed before out_ready");
    if (out_valid && out_ready) begin
      flit_t g;
      int unsigned r_o;
      int unsigned v_o;
      if (grant_order_q.size() == 0) fail("flit sent that was never granted");
      g = grant_order_q.pop_front();
      if (out_flit !== g) fail($sformatf("egress order: sent %h, granted %h", out_flit, g));
      r_o = row_of(out_flit);
      v_o = 32'(out_flit.vc);
      if (out_flit.head) begin
        if (open_out[v_o]) fail($sformatf("packet interleaved on output VC %0d", v_o));
        open_out[v_o]     = !out_flit.tail;
        open_out_row[v_o] = r_o;
        open_out_seq[v_o] = seq_of(out_flit);
      end else begin
        if (!open_out[v_o] || open_out_row[v_o] != r_o || open_out_seq[v_o] != seq_of(
                out_flit
            )) begin
          fail($sformatf("body flit of another packet on output VC %0d", v_o));
        end
        if (out_flit.tail) open_out[v_o] = 1'b0;
      end
      if (!far_allowed(far_occ, v_o)) fail($sformatf("far buffer overrun on VC %0d", v_o));
      far_occ[v_o]++;
      if (far_occ[v_o] > far_taken[v_o]) fail("far buffer holds more than the credits taken");
      flits_out++;
      if (first_out_cycle == 0) first_out_cycle = cycle;
      last_out_cycle = cycle;
      last_progress  = cycle;
      pending_valid  = 1'b0;
      if (latency_seen < 0 && test_name == "latency") latency_seen = cycle - latency_start;
    end else if (out_valid) begin
      pending_valid = 1'b1;
      pending_flit  = out_flit;
    end
    if (block) sleep_block_cycles++;

    // Downstream credit returns take effect in the DUT from the next edge
    if (out_crd_valid) begin
      if (far_taken[out_crd_vc] == 0) fail("far credit model below zero");
      far_taken[out_crd_vc]--;
    end

    // Column buffer writes: flits sent two cycles ago enter the buffers now
    for (int r = 0; r < T; r++) begin
      if (sent_vc_d2[r] >= 0) begin
        visible[r][sent_vc_d2[r]]++;
        col_occ_model++;
      end
      sent_vc_d2[r] = sent_vc_d1[r];
      sent_vc_d1[r] = ch_valid[r] ? int'(ch_flit[r].flit.vc) : -1;
    end
    if (grant_valid) col_occ_model--;

    // Expected status for the next cycle
    excess                  = far_in_use > 32'(allowance) ? far_in_use - 32'(allowance) : 0;
    backlog                 = (excess + occ_expected) >> 5;
    status_expected         = '0;
    status_expected.backlog = BacklogWidth'(backlog > 15 ? 15 : backlog);
    status_expected.hint    = out_hint;
    status_expected.sleep   = sleep_state;
    status_expected.shed    = shed;
    status_check            = 1'b1;
    in_crd_d1               = in_crd;
    hint_d1                 = hint;
    for (int v = 0; v < NumVcs; v++) begin
      credit_seen_d2[v] = credit_seen_d1[v];
      credit_seen_d1[v] = credit_now[v];
    end

    // Marking history for the next cycle
    queue_d2    = queue_d1;
    queue_d1    = queue_now;
    mark_cfg_d2 = mark_cfg_d1;
    mark_cfg_d1 = mark_cfg;
    draw_d1     = 32'(lfsr_model[23:0]);
    lfsr_model  = poly_mulmod(lfsr_model, lfsr_advance);

    drive_next();
    finish_check();
  endtask

  // The header as it must enter the egress FIFO
  function automatic flit_t marked_flit(flit_t f, bit decision);
    if (f.head && f.data[HdrEctBit] && decision) f.data[HdrCeBit] = 1'b1;
    return f;
  endfunction

  // Draws of all ports against the model, with pair counts of low draws
  task automatic check_draws();
    for (int p = 0; p < DrawPorts; p++) begin
      if (port_draw[p] !== 24'(port_lfsr[p])) begin
        fail($sformatf("port %0d draw %h, expected %h", p, port_draw[p], 24'(port_lfsr[p])));
      end
      if (port_lfsr[p] == 0) fail("LFSR model reached zero");
    end
    for (int l = 4; l > 0; l--) draw_low_history[l] = draw_low_history[l-1];
    for (int p = 0; p < DrawPorts; p++) draw_low_history[0][p] = 32'(port_lfsr[p][23:0]) < DrawLow;
    if (cycle > 5 && draw_samples < draw_cycles) begin
      draw_samples++;
      for (int p = 0; p < DrawPorts; p++) begin
        if (!draw_low_history[0][p]) continue;
        for (int q = 0; q < DrawPorts; q++) begin
          if (q == p) continue;
          for (int l = 0; l < 5; l++) if (draw_low_history[l][q]) draw_pairs[p][q][l]++;
        end
      end
    end
    for (int p = 0; p < DrawPorts; p++) port_lfsr[p] = poly_mulmod(port_lfsr[p], lfsr_advance);
  endtask

  // Settings under which the product equals the draw of the decision
  function automatic mark_cfg_t edge_mark_cfg();
    int unsigned queue_next;
    int unsigned draw_next;
    mark_cfg_t   c;
    queue_next = col_occ_model + grant_order_q.size();
    draw_next  = 32'(poly_mulmod(lfsr_model, lfsr_advance) & 64'hFF_FFFF);
    c          = random_mark_cfg();
    if (queue_next >= 1 && draw_next != 0 && draw_next < (1 << 16)) begin
      c = '{enable: 1'b1, kmin: 8'(queue_next - 1), kmax: '1, slope: 16'(draw_next)};
      if (chance(25) && draw_next < 16'hFFFF) c.slope = 16'(draw_next + 1);
    end else if (queue_next >= 2 && draw_next != 0 && draw_next < (1 << 17) && draw_next % 2 == 0) begin
      c = '{enable: 1'b1, kmin: 8'(queue_next - 2), kmax: '1, slope: 16'(draw_next / 2)};
    end
    return c;
  endfunction

  function automatic bit any_sent(int sent_vc[T]);
    for (int r = 0; r < T; r++) if (sent_vc[r] >= 0) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit any_held();
    for (int v = 0; v < NumVcs; v++) if (model_held[v]) return 1'b1;
    return 1'b0;
  endfunction

  // --------------------------------------------------------------------------
  // Stimulus for the next cycle
  // --------------------------------------------------------------------------
  task automatic drive_next();
    int unsigned start;
    int          pick;

    // Subswitch channels
    for (int r = 0; r < T; r++) begin
      int unsigned v;
      iflit_t      item;
      bit          send;
      send = 1'b0;
      item = '0;
      if (test_name == "latency") begin
        if (cycle == 20 && r == 0) begin
          send              = 1'b1;
          v                 = 3;
          open_seq[r][v]    = next_seq[r]++;
          open_length[r][v] = 1;
          open_index[r][v]  = 0;
          open_left[r][v]   = 1;
          open_birth[r][v]  = cycle;
          latency_start     = cycle + 1;
        end
      end else if (chance(inject_pct)) begin
        v = rand32() % NumVcs;
        while (!vc_mask[v]) v = (v + 1) % NumVcs;
        if ((open_left[r][v] > 0 || packets_left[r] > 0) && col_allowed(r, v)) begin
          send = 1'b1;
          if (open_left[r][v] == 0) begin
            packets_left[r]--;
            open_seq[r][v]    = next_seq[r]++;
            open_length[r][v] = 1 + rand32() % MaxPacketFlits;
            open_index[r][v]  = 0;
            open_left[r][v]   = open_length[r][v];
            open_birth[r][v]  = cycle;
          end
        end
      end

      if (send) begin
        flit_t f;
        for (int w = 0; w < DataW; w += 32) begin
          f.data[w+:32] = rand32();
        end
        f.data[7:0]   = 8'(r);
        f.data[15:8]  = 8'(v);
        f.data[31:16] = 16'(open_seq[r][v]);
        f.data[39:36] = 4'(open_index[r][v]);
        f.vc          = VcWidth'(v);
        f.head        = open_index[r][v] == 0;
        f.tail        = open_left[r][v] == 1;
        f.poison      = rand32() % 16 == 0;
        item.flit     = f;
        item.age      = AgeWidth'(open_birth[r][v]);
        item.out_port = PortWidth'(Port);
        item.in_vc    = VcWidth'(rand32());
        open_index[r][v]++;
        open_left[r][v]--;
        col_occ_tb[r][v]++;
        sent[r][v]++;
        expected_q[r][v].push_back(f);
        birth_q[r][v].push_back(open_birth[r][v]);
      end
      ch_valid[r] <= send;
      ch_flit[r]  <= item;
    end

    // Marking settings
    case (mark_mode)
      "fixed": mark_cfg <= mark_fixed;
      "edge":  mark_cfg <= edge_mark_cfg();
      "off": begin
        if (chance(50)) mark_cfg <= '{enable: 1'b0, kmin: '0, kmax: '0, slope: '1};
        else mark_cfg <= '{enable: 1'b1, kmin: '0, kmax: '1, slope: '0};
      end
      default: if (chance(2)) mark_cfg <= random_mark_cfg();
    endcase

    // Link side, with long stalls of the egress where asked
    if (stall_left > 0) begin
      stall_left--;
      out_ready <= 1'b0;
    end else if (stall_permille > 0 && rand32() % 1000 < stall_permille) begin
      stall_left = 100 + rand_below(300);
      out_ready <= 1'b0;
    end else begin
      out_ready <= chance(ready_pct);
    end
    if (chance(credit_pct)) begin
      start = rand32() % NumVcs;
      pick  = -1;
      for (int i = 0; i < NumVcs; i++) begin
        if (pick < 0 && far_occ[(start+i)%NumVcs] > 0) pick = (start + i) % NumVcs;
      end
      if (pick >= 0) begin
        far_occ[pick]--;
        out_crd_valid <= 1'b1;
        out_crd_vc    <= VcWidth'(pick);
      end else begin
        out_crd_valid <= 1'b0;
      end
    end else begin
      out_crd_valid <= 1'b0;
    end

    // Sleep block in bursts, as the power controller raises it
    if (!block) begin
      if ((rand32() % 1000) < sleep_permille) block <= 1'b1;
    end else if (chance(6)) begin
      block <= 1'b0;
    end
    if (chance(5)) sleep_state <= sleep_e'(rand32() % 4);
    if (chance(2)) shed <= !shed;

    // Status inputs
    if (chance(3)) out_hint <= HintWidth'(rand32());
    if (rand32() % 512 == 0) allowance <= AllowWidth'(rand32());
    in_crd.valid <= chance(40);
    in_crd.vc    <= VcWidth'(rand32());
    if (chance(10)) hint <= HintWidth'(rand32());
  endtask

  // --------------------------------------------------------------------------
  // End of test
  // --------------------------------------------------------------------------
  task automatic finish_check();
    bit all_sent;
    bit all_out;
    all_sent = 1'b1;
    for (int r = 0; r < T; r++) begin
      if (packets_left[r] != 0) all_sent = 1'b0;
      for (int v = 0; v < NumVcs; v++) if (open_left[r][v] != 0) all_sent = 1'b0;
    end
    if (test_name == "latency") all_sent = cycle > 21;
    if (test_name == "draws") all_sent = draw_samples >= draw_cycles;

    all_out = all_sent && grant_order_q.size() == 0 && flits_out == total_sent();

    if (cycle > cycle_limit) fail($sformatf("watchdog at cycle %0d", cycle));
    if (cycle - last_progress > 20_000 && !all_out) fail("no progress for 20000 cycles");

    if (all_out && sum_vc(
            far_occ
        ) == 0 && sum_vc(
            far_taken
        ) == 0 && !out_crd_valid && cycle - last_out_cycle > 8) begin
      for (int r = 0; r < T; r++) begin
        for (int v = 0; v < NumVcs; v++) begin
          if (expected_q[r][v].size() != 0) fail("flit left in the expected queue");
          if (returned[r][v] != sent[r][v] || granted[r][v] != sent[r][v]) begin
            fail($sformatf(
                 "row %0d VC %0d: sent %0d, granted %0d, credits returned %0d",
                 r,
                 v,
                 sent[r][v],
                 granted[r][v],
                 returned[r][v]
                 ));
          end
          if (col_occ_tb[r][v] != 0) fail("column credits not all returned");
        end
      end
      if (busy || occupancy != 0 || !drained || vc_credit_ok != '1)
        fail("port not idle at the end");
      for (int v = 0; v < NumVcs; v++) if (open_out[v]) fail("packet left open at the end");
      if (test_name == "latency") begin
        if (latency_seen != MaxLatency) begin
          fail($sformatf("head latency %0d cycles, expected %0d", latency_seen, MaxLatency));
        end
      end
      if (min_rate_pct > 0) begin
        int unsigned span;
        span = last_out_cycle - first_out_cycle + 1;
        if (flits_out * 100 < min_rate_pct * span) begin
          fail($sformatf("egress rate %0d flits in %0d cycles", flits_out, span));
        end
      end
      check_mark_totals();
      $display(
          "stats: %0d flits, %0d cycles, %0d sleep cycles, far credits up to %0d, backlog up to %0d",
          flits_out, cycle, sleep_block_cycles, max_far_in_use, max_backlog);
      $display("marks: %0d of %0d ect heads, %0d cycles at the top, %0d draws equal to the product",
               heads_marked, ect_clear_heads, queue_top_cycles, equal_hits);
      $display("PASS %s", test_name);
      $finish;
    end
  endtask

  // --------------------------------------------------------------------------
  // Marking totals
  // --------------------------------------------------------------------------
  function automatic real deviation(real observed, real mean);
    return observed > mean ? observed - mean : mean - observed;
  endfunction

  task automatic check_mark_totals();
    int unsigned queue_bins;
    if (pulses_seen != heads_marked) begin
      fail($sformatf("%0d counter pulses for %0d marked heads", pulses_seen, heads_marked));
    end
    case (test_name)
      "mark_zero": begin
        if (ect_clear_heads == 0 || heads_marked != ect_clear_heads) begin
          fail($sformatf("%0d of %0d ect heads marked at kmax 0", heads_marked, ect_clear_heads));
        end
      end
      "mark_off": if (heads_marked != 0) fail("a head was marked with marking off");
      "mark_step": begin
        if (heads_marked == 0 || heads_below_step == 0) begin
          fail($sformatf(
               "step not crossed: %0d heads marked, %0d below the step",
               heads_marked,
               heads_below_step
               ));
        end
      end
      "mark_top": begin
        if (queue_top_cycles == 0 || heads_marked == 0) fail("queue never at its top with a mark");
      end
      "mark_edge": begin
        if (equal_hits < 10) fail($sformatf("only %0d draws equal to the product", equal_hits));
      end
      "mark_ramp": begin
        queue_bins = 0;
        for (int q = 0; q < 256; q++) begin
          real p;
          real n;
          p = mark_probability(q, mark_fixed);
          n = real'(decision_count[q]);
          if (decision_count[q] < 400 || p == 0.0 || p == 1.0) continue;
          queue_bins++;
          if (deviation(
                  real'(decision_marks[q]), n * p
              ) > 5.0 * $sqrt(
                  n * p * (1.0 - p)
              ) + 1.0) begin
            fail($sformatf(
                 "queue %0d: %0d marks in %0d decisions, expected %0.1f",
                 q,
                 decision_marks[q],
                 decision_count[q],
                 n * p
                 ));
          end
        end
        if (queue_bins < 8)
          fail($sformatf("only %0d queue bins with enough decisions", queue_bins));
        if (deviation(real'(heads_marked), mark_mean) > 5.0 * $sqrt(mark_variance) + 1.0) begin
          fail($sformatf("%0d heads marked, expected %0.1f", heads_marked, mark_mean));
        end
      end
      "draws": begin
        real n;
        real mean;
        real limit;
        n     = real'(draw_samples);
        mean  = n / 64.0;
        // Six standard deviations, because about 20,000 counts are judged at once
        limit = 6.0 * $sqrt(n * (1.0 / 64.0) * (63.0 / 64.0));
        for (int p = 0; p < DrawPorts; p++) begin
          for (int q = 0; q < DrawPorts; q++) begin
            if (q == p) continue;
            for (int l = 0; l < 5; l++) begin
              if (deviation(real'(draw_pairs[p][q][l]), mean) > limit) begin
                fail($sformatf(
                     "ports %0d and %0d at lag %0d: %0d joint low draws, expected %0.1f",
                     p,
                     q,
                     l,
                     draw_pairs[p][q][l],
                     mean
                     ));
              end
            end
          end
        end
      end
      default:    ;
    endcase
  endtask

  function automatic int unsigned total_sent();
    int unsigned total = 0;
    for (int r = 0; r < T; r++) for (int v = 0; v < NumVcs; v++) total += sent[r][v];
    return total;
  endfunction

endmodule
