// ============================================================================
// elh_top.sv : router top level
// ============================================================================

module elh_top #(
    parameter  elh_pkg::cfg_t Cfg     = elh_pkg::CfgDefault,
    parameter  type           flit_t  = elh_pkg::flit_default_t,
    parameter  type           iflit_t = elh_pkg::iflit_default_t,
    localparam int unsigned   P       = Cfg.num_ports,
    localparam int unsigned   VcW     = elh_pkg::VcWidth,
    localparam int unsigned   HintW   = elh_pkg::HintWidth
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              pclk,
    input  logic              presetn,
    input  logic              PSEL,
    input  logic              PENABLE,
    input  logic              PWRITE,
    input  logic  [     15:0] PADDR,
    input  logic  [     31:0] PWDATA,
    input  logic  [      3:0] PSTRB,
    input  logic  [      2:0] PPROT,
    output logic              PREADY,
    output logic  [     31:0] PRDATA,
    output logic              PSLVERR,
    output logic              irq,
    input  logic              in_valid     [P],
    output logic              in_ready     [P],
    input  flit_t             in_flit      [P],
    output logic              in_crd_valid [P],
    output logic  [  VcW-1:0] in_crd_vc    [P],
    output logic  [HintW-1:0] in_hint      [P],
    output logic              out_valid    [P],
    input  logic              out_ready    [P],
    output flit_t             out_flit     [P],
    input  logic              out_crd_valid[P],
    input  logic  [  VcW-1:0] out_crd_vc   [P],
    input  logic  [HintW-1:0] out_hint     [P],
    output logic              out_sleep_req[P],
    input  logic              out_sleep_ack[P]
);

  import elh_pkg::*;

  localparam int unsigned T = Cfg.tiles_per_side;
  localparam int unsigned SrcW = T > 1 ? $clog2(T) : 1;

  // --------------------------------------------------------------------------
  // Resets
  // --------------------------------------------------------------------------
  logic core_rst_n;
  logic apb_rst_n;

  elh_rst_sync u_rst_sync_core (
      .clk   (clk),
      .rst_n (rst_n),
      .rst_no(core_rst_n)
  );

  elh_rst_sync u_rst_sync_apb (
      .clk   (pclk),
      .rst_n (presetn),
      .rst_no(apb_rst_n)
  );

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  apb_req_t                      apb_req;
  apb_rsp_t                      apb_rsp;
  own_cfg_t                      own_cfg;
  port_cfg_t                     port_cfg     [P];
  adapt_cfg_t                    adapt_cfg;
  pwr_cfg_t                      pwr_cfg;
  logic                          clk_force;
  tbl_wr_t                       tbl_wr;
  logic                          tbl_swap;
  tbl_rd_req_t                   tbl_rd_req   [P];
  tbl_rd_rsp_t                   tbl_rd_rsp   [P];
  logic                          copy_busy    [P];
  logic                          sweep_busy   [P];

  // Committed count and its register
  logic        [CommitWidth-1:0] commit_limit;
  logic        [          P-1:0] commit_read;
  logic        [CommitWidth-1:0] commit_count [P];
  logic        [CommitWidth-1:0] commit_peak  [P];

  assign apb_req.psel    = PSEL;
  assign apb_req.penable = PENABLE;
  assign apb_req.pwrite  = PWRITE;
  assign apb_req.paddr   = PADDR;
  assign apb_req.pwdata  = PWDATA;
  assign apb_req.pstrb   = PSTRB;
  assign apb_req.pprot   = PPROT;

  assign PREADY  = apb_rsp.pready;
  assign PRDATA  = apb_rsp.prdata;
  assign PSLVERR = apb_rsp.pslverr;

  // Error registers and counter increments
  err_cfg_t                    err_cfg;
  logic        [NumCauses-1:0] err_clear;
  err_status_t                 err_status;
  cnt_inc_t                    cnt_inc    [           P];
  mark_cfg_t                   mark_cfg   [NumMarkRoles];

  elh_csr #(
      .Cfg      (Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_csr (
      .pclk          (pclk),
      .presetn       (apb_rst_n),
      .clk           (clk),
      .rst_n         (core_rst_n),
      .apb_req_i     (apb_req),
      .apb_rsp_o     (apb_rsp),
      .own_o         (own_cfg),
      .port_cfg_o    (port_cfg),
      .adapt_cfg_o   (adapt_cfg),
      .commit_limit_o(commit_limit),
      .commit_read_o (commit_read),
      .commit_count_i(commit_count),
      .commit_peak_i (commit_peak),
      .pwr_cfg_o     (pwr_cfg),
      .clk_force_o   (clk_force),
      .tbl_wr_o      (tbl_wr),
      .tbl_swap_o    (tbl_swap),
      .tbl_rd_req_o  (tbl_rd_req),
      .tbl_rd_rsp_i  (tbl_rd_rsp),
      .copy_busy_i   (copy_busy),
      .sweep_busy_i  (sweep_busy),
      .cnt_inc_i     (cnt_inc),
      .err_cfg_o     (err_cfg),
      .err_clear_o   (err_clear),
      .err_status_i  (err_status),
      .mark_cfg_o    (mark_cfg)
  );

  // --------------------------------------------------------------------------
  // Power controller
  // --------------------------------------------------------------------------
  // The sleep state, shed bits, bank bits and buffer clock enables below are
  // also read by the testbenches, so their names stay fixed.
  sel_t                     sel          [P];
  logic                     restore_req  [P];
  logic                     sent         [P];
  logic                     sent_tail    [P];
  logic                     drained      [P];
  logic                     col_busy     [P];
  logic                     sleep_block  [P];
  sleep_e                   port_sleep   [P];
  logic                     port_shed    [P];
  logic   [GlobalSlots-1:0] class_awake;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read by the testbenches only
  logic   [   NumBanks-1:0] bank_awake   [P];
  logic                     rowbuf_clk_en[T] [T] [T];
  logic                     colbuf_clk_en[P] [T];
  /* verilator lint_on UNUSEDSIGNAL */

  // Idle time counts from the end of the table sweep, when the ports open
  logic                     sweep_any;

  always_comb begin
    sweep_any = 1'b0;
    for (int unsigned p = 0; p < P; p++) begin
      sweep_any |= sweep_busy[p];
    end
  end

  elh_pwr #(
      .Cfg(Cfg)
  ) u_pwr (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .pwr_cfg_i      (pwr_cfg),
      .own_i          (own_cfg),
      .port_cfg_i     (port_cfg),
      .sweep_busy_i   (sweep_any),
      .sel_i          (sel),
      .restore_i      (restore_req),
      .sent_i         (sent),
      .sent_tail_i    (sent_tail),
      .drained_i      (drained),
      .col_busy_i     (col_busy),
      .out_sleep_ack_i(out_sleep_ack),
      .out_sleep_req_o(out_sleep_req),
      .block_o        (sleep_block),
      .sleep_o        (port_sleep),
      .shed_o         (port_shed),
      .class_awake_o  (class_awake)
  );

  // --------------------------------------------------------------------------
  // Status network
  // --------------------------------------------------------------------------
  status_t                status        [P];
  port_cost_t             port_cost     [P];
  logic       [HintW-1:0] global_hint_q;
  sel_t                   commit        [P];
  sel_t                   commit_release[P];
  logic       [    P-1:0] flit_granted;
  logic       [      7:0] queue_flits   [P];

  elh_status #(
      .Cfg(Cfg)
  ) u_status (
      .clk           (clk),
      .rst_n         (core_rst_n),
      .port_cfg_i    (port_cfg),
      .adapt_cfg_i   (adapt_cfg),
      .status_i      (status),
      .commit_i      (commit),
      .release_i     (commit_release),
      .flit_granted_i(flit_granted),
      .commit_limit_i(commit_limit),
      .commit_read_i (commit_read),
      .cost_o        (port_cost),
      .global_hint_o (global_hint_q),
      .count_o       (commit_count),
      .peak_o        (commit_peak),
      .queue_flits_o (queue_flits)
  );

  // --------------------------------------------------------------------------
  // Congestion marking
  // --------------------------------------------------------------------------
  // The testbenches read the four hook arrays, so their names stay fixed.
  /* verilator lint_off UNUSEDSIGNAL */
  // Read by the testbenches only
  logic      [MarkQueueWidth-1:0] mark_queue   [P];
  logic                           mark_decision[P];
  logic                           mark_grant   [P];
  logic      [ MarkDrawWidth-1:0] mark_draw    [P];
  /* verilator lint_on UNUSEDSIGNAL */

  // --------------------------------------------------------------------------
  // Error block
  // --------------------------------------------------------------------------
  in_event_t                      port_event   [P];
  logic      [        NumVcs-1:0] port_queued  [P];
  logic      [        NumVcs-1:0] port_moved   [P];
  in_scan_t                       in_scan      [P];

  elh_err #(
      .Cfg(Cfg)
  ) u_err (
      .clk        (clk),
      .rst_n      (core_rst_n),
      .cfg_i      (err_cfg),
      .clear_i    (err_clear),
      .event_i    (port_event),
      .vc_queued_i(port_queued),
      .vc_moved_i (port_moved),
      .in_scan_i  (in_scan),
      .sleep_i    (port_sleep),
      .status_o   (err_status),
      .irq_o      (irq)
  );

  // --------------------------------------------------------------------------
  // Fabric wiring
  // --------------------------------------------------------------------------
  // Arrays are indexed by tile row first. Row buses carry [row][input],
  // row-to-tile links [row][column][input], tile channels [row][column][channel]
  // and column channels [port][row].
  logic   row_valid   [T][T];
  iflit_t row_flit    [T][T];
  crd_t   row_crd     [T][T] [T];
  logic   tile_valid  [T][T] [T];
  iflit_t tile_flit   [T][T] [T];
  logic   tile_early  [T][T] [T];
  crd_t   tile_crd    [T][T] [T];
  logic   sub_ch_valid[T][T] [T];
  iflit_t sub_ch_flit [T][T] [T];
  crd_t   sub_ch_crd  [T][T] [T];
  logic   col_ch_valid[P][T];
  iflit_t col_ch_flit [P][T];
  crd_t   col_ch_crd  [P][T];

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------
  for (genvar p = 0; p < P; p++) begin : g_port
    localparam int unsigned Row = tile_row(T, p);
    localparam int unsigned Col = tile_col(T, p);

    crd_t                   in_crd;
    logic                   grant_valid;
    flit_t                  grant_flit;
    logic      [  SrcW-1:0] grant_src;
    logic      [NumVcs-1:0] vc_held;
    logic      [  SrcW-1:0] vc_owner      [NumVcs];
    logic      [NumVcs-1:0] vc_credit_ok;
    logic                   egress_ready;
    logic      [       7:0] col_occupancy;
    mark_cfg_t              port_mark_cfg;
    logic                   marked;

    in_event_t              in_event;
    logic      [NumVcs-1:0] vc_queued;
    logic      [NumVcs-1:0] vc_moved;

    assign flit_granted[p] = grant_valid;
    assign mark_grant[p] = grant_valid && grant_flit.head;

    // Set r serves role r + 1, and an unused port never marks
    assign port_mark_cfg = port_cfg[p].role == RoleUnused ? MarkCfgReset
                         : mark_cfg[32'(port_cfg[p].role) - 1];

    elh_in_port #(
        .Cfg    (Cfg),
        .flit_t (flit_t),
        .iflit_t(iflit_t),
        .Port   (p)
    ) u_in_port (
        .clk          (clk),
        .rst_n        (core_rst_n),
        .in_valid_i   (in_valid[p]),
        .in_ready_o   (in_ready[p]),
        .in_flit_i    (in_flit[p]),
        .crd_o        (in_crd),
        .own_i        (own_cfg),
        .port_cfg_i   (port_cfg),
        .tbl_wr_i     (tbl_wr),
        .tbl_swap_i   (tbl_swap),
        .tbl_rd_req_i (tbl_rd_req[p]),
        .tbl_rd_rsp_o (tbl_rd_rsp[p]),
        .copy_busy_o  (copy_busy[p]),
        .sweep_busy_o (sweep_busy[p]),
        .cost_i       (port_cost),
        .pwr_cfg_i    (pwr_cfg),
        .class_awake_i(class_awake),
        .bank_awake_o (bank_awake[p]),
        .sel_o        (sel[p]),
        .commit_o     (commit[p]),
        .release_o    (commit_release[p]),
        .restore_o    (restore_req[p]),
        .row_valid_o  (row_valid[Row][Col]),
        .row_flit_o   (row_flit[Row][Col]),
        .row_crd_i    (row_crd[Row][Col]),
        .event_o      (in_event),
        .scan_o       (in_scan[p])
    );

    // column channels gathered from the tiles of this column
    for (genvar r = 0; r < T; r++) begin : g_ch
      assign col_ch_valid[p][r]      = sub_ch_valid[r][Col][Row];
      assign col_ch_flit[p][r]       = sub_ch_flit[r][Col][Row];
      assign sub_ch_crd[r][Col][Row] = col_ch_crd[p][r];
    end

    // Each column buffer gates its own clock from its activity report unless
    // PWR_CLOCK forces it on
    elh_col #(
        .Cfg    (Cfg),
        .flit_t (flit_t),
        .iflit_t(iflit_t)
    ) u_col (
        .clk            (clk),
        .rst_n          (core_rst_n),
        .gate_en_i      (!clk_force),
        .ch_valid_i     (col_ch_valid[p]),
        .ch_flit_i      (col_ch_flit[p]),
        .ch_crd_o       (col_ch_crd[p]),
        .grant_valid_o  (grant_valid),
        .grant_flit_o   (grant_flit),
        .grant_src_o    (grant_src),
        .vc_held_i      (vc_held),
        .vc_owner_i     (vc_owner),
        .vc_credit_ok_i (vc_credit_ok),
        .egress_ready_i (egress_ready),
        .occupancy_o    (col_occupancy),
        .busy_o         (col_busy[p]),
        .vc_queued_o    (vc_queued),
        .colbuf_clk_on_o(colbuf_clk_en[p])
    );

    elh_out_port #(
        .Cfg   (Cfg),
        .flit_t(flit_t),
        .Port  (p)
    ) u_out_port (
        .clk            (clk),
        .rst_n          (core_rst_n),
        .grant_valid_i  (grant_valid),
        .grant_flit_i   (grant_flit),
        .grant_src_i    (grant_src),
        .vc_held_o      (vc_held),
        .vc_owner_o     (vc_owner),
        .vc_credit_ok_o (vc_credit_ok),
        .egress_ready_o (egress_ready),
        .col_occupancy_i(queue_flits[p]),
        .allowance_i    (port_cfg[p].allowance),
        .out_valid_o    (out_valid[p]),
        .out_ready_i    (out_ready[p]),
        .out_flit_o     (out_flit[p]),
        .out_crd_valid_i(out_crd_valid[p]),
        .out_crd_vc_i   (out_crd_vc[p]),
        .out_hint_i     (out_hint[p]),
        .sent_o         (sent[p]),
        .sent_tail_o    (sent_tail[p]),
        .block_i        (sleep_block[p]),
        .sleep_i        (port_sleep[p]),
        .shed_i         (port_shed[p]),
        .in_crd_i       (in_crd),
        .hint_i         (global_hint_q),
        .in_crd_valid_o (in_crd_valid[p]),
        .in_crd_vc_o    (in_crd_vc[p]),
        .in_hint_o      (in_hint[p]),
        .status_o       (status[p]),
        .drained_o      (drained[p]),
        .col_flits_i    (col_occupancy),
        .mark_cfg_i     (port_mark_cfg),
        .queue_o        (mark_queue[p]),
        .mark_o         (mark_decision[p]),
        .draw_o         (mark_draw[p]),
        .marked_o       (marked)
    );

    // Error block inputs
    always_comb begin
      vc_moved = '0;
      if (grant_valid) begin
        vc_moved[grant_flit.vc] = 1'b1;
      end
    end

    assign port_event[p]  = in_event;
    assign port_queued[p] = vc_queued;
    assign port_moved[p]  = vc_moved;

    // Counter increments
    // Egress and sleep terms are registered and land one cycle late.
    logic     egress_flit_q;
    logic     egress_head_q;
    logic     asleep_q;
    logic     asleep_entry_q;
    logic     asleep;
    cnt_inc_t increment;

    assign asleep = Cfg.en_sleep && port_sleep[p] == SleepAsleep;

    always_ff @(posedge clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        egress_flit_q  <= 1'b0;
        egress_head_q  <= 1'b0;
        asleep_q       <= 1'b0;
        asleep_entry_q <= 1'b0;
      end else begin
        egress_flit_q  <= out_valid[p] && out_ready[p];
        egress_head_q  <= out_valid[p] && out_ready[p] && out_flit[p].head;
        asleep_q       <= asleep;
        asleep_entry_q <= asleep && !asleep_q;
      end
    end

    always_comb begin
      increment                    = '0;
      increment[CntPacketsIn]      = in_event.packet_in;
      increment[CntFlitsIn]        = in_event.flit_in;
      increment[CntPacketsOut]     = egress_head_q;
      increment[CntFlitsOut]       = egress_flit_q;
      increment[CntDropMalformed]  = in_event.drop_malformed;
      increment[CntDropHeadless]   = in_event.drop_headless;
      increment[CntDropOverlong]   = in_event.drop_overlong;
      increment[CntDropNoCredit]   = in_event.drop_no_credit;
      increment[CntRouteMiss]      = in_event.drop_route_miss;
      increment[CntLevelError]     = in_event.drop_level;
      increment[CntEccCorrected]   = in_event.ecc_corrected;
      increment[CntEccUncorrected] = in_event.ecc_uncorrected;
      increment[CntNonmin]         = Cfg.en_nonminimal && in_event.nonmin;
      increment[CntSleepEntries]   = asleep_entry_q;
      increment[CntCyclesAsleep]   = asleep_q;
      increment[CntMarked]         = Cfg.en_counters && marked;
    end

    assign cnt_inc[p] = increment;
  end

  // --------------------------------------------------------------------------
  // Tile rows
  // --------------------------------------------------------------------------
  for (genvar r = 0; r < T; r++) begin : g_row
    elh_row #(
        .Cfg    (Cfg),
        .iflit_t(iflit_t)
    ) u_row (
        .clk         (clk),
        .rst_n       (core_rst_n),
        .in_valid_i  (row_valid[r]),
        .in_flit_i   (row_flit[r]),
        .in_crd_o    (row_crd[r]),
        .tile_valid_o(tile_valid[r]),
        .tile_flit_o (tile_flit[r]),
        .tile_early_o(tile_early[r]),
        .tile_crd_i  (tile_crd[r])
    );

    for (genvar c = 0; c < T; c++) begin : g_col
      // Each row buffer gates its own clock from its activity report unless
      // PWR_CLOCK forces it on
      elh_sub #(
          .Cfg    (Cfg),
          .iflit_t(iflit_t),
          .Col    (c)
      ) u_sub (
          .clk            (clk),
          .rst_n          (core_rst_n),
          .gate_en_i      (!clk_force),
          .in_valid_i     (tile_valid[r][c]),
          .in_flit_i      (tile_flit[r][c]),
          .in_early_i     (tile_early[r][c]),
          .in_crd_o       (tile_crd[r][c]),
          .ch_valid_o     (sub_ch_valid[r][c]),
          .ch_flit_o      (sub_ch_flit[r][c]),
          .ch_crd_i       (sub_ch_crd[r][c]),
          .rowbuf_clk_on_o(rowbuf_clk_en[r][c])
      );
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The reset also disables the checks, which is not a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  for (genvar p = 0; p < P; p++) begin : g_port_check
    a_no_flit_in_sleep :
    assert property (@(posedge clk) disable iff (!core_rst_n)
      out_valid[p] |-> !out_sleep_req[p] && !out_sleep_ack[p]);

    // The egress side stays empty from the request until the acknowledge falls.
    // The acknowledge is registered here because Verilator rejects $past on
    // an element of an unpacked port array.
    logic ack_seen_q;

    always_ff @(posedge clk or negedge core_rst_n) begin
      if (!core_rst_n) begin
        ack_seen_q <= 1'b0;
      end else begin
        ack_seen_q <= out_sleep_ack[p];
      end
    end

    a_sleep_drained :
    assert property (@(posedge clk) disable iff (!core_rst_n)
      out_sleep_req[p] || ack_seen_q |-> drained[p]);
  end

  a_pready_access :
  assert property (@(posedge pclk) disable iff (!apb_rst_n) PREADY |-> PSEL && PENABLE);
  // A core reset that clears the ready term leaves PSLVERR a cycle without PREADY (3.4).
  a_pslverr_access :
  assert property (@(posedge pclk) disable iff (!apb_rst_n) PSLVERR |-> PSEL && PENABLE);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
