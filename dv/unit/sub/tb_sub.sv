// ============================================================================
// tb_sub.sv : tile row and subswitch unit testbench
// ============================================================================

module tb_sub;

  import elh_pkg::*;

  // --------------------------------------------------------------------------
  // Configuration
  // --------------------------------------------------------------------------
  localparam cfg_t Cfg = CfgDefault;
  localparam int unsigned T = Cfg.tiles_per_side;
  localparam int unsigned P = Cfg.num_ports;
  localparam int unsigned RowDepth = Cfg.row_buf_depth;
  localparam int unsigned ColDepth = Cfg.col_buf_depth;
  localparam int unsigned AgeSize = 1 << AgeWidth;
  localparam int unsigned AgeHalf = AgeSize / 2;
  localparam int unsigned AgeSpan = AgeSize / 4;
  localparam int unsigned Latency = 5;
  localparam int unsigned HangLimit = 4000;

  typedef iflit_default_t iflit_t;
  typedef int unsigned cycle_map_t[int unsigned];

  localparam int unsigned DataW = $bits(iflit_t) - AgeWidth - PortWidth - 2 * VcWidth - 4;

  // --------------------------------------------------------------------------
  // Clock, reset, DUT
  // --------------------------------------------------------------------------
  logic   clk;
  logic   rst_n;
  logic   gate_en;

  logic   in_valid     [T];
  iflit_t in_flit      [T];
  crd_t   in_crd       [T] [T];
  logic   tile_valid   [T] [T];
  iflit_t tile_flit    [T] [T];
  logic   tile_early   [T] [T];
  crd_t   tile_crd     [T] [T];
  logic   ch_valid     [T] [T];
  iflit_t ch_flit      [T] [T];
  crd_t   ch_crd       [T] [T];
  logic   rowbuf_clk_on[T] [T];

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  elh_row #(
      .Cfg    (Cfg),
      .iflit_t(iflit_t)
  ) u_row (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid_i  (in_valid),
      .in_flit_i   (in_flit),
      .in_crd_o    (in_crd),
      .tile_valid_o(tile_valid),
      .tile_flit_o (tile_flit),
      .tile_early_o(tile_early),
      .tile_crd_i  (tile_crd)
  );

  // Proposal state of each allocator, observed for the arbitration check
  logic [        T-1:0] peek_live[T];
  logic [  VcWidth-1:0] peek_vc  [T] [T];
  logic [$clog2(T)-1:0] peek_chan[T] [T];

  for (genvar c = 0; c < T; c++) begin : g_tile
    elh_sub #(
        .Cfg    (Cfg),
        .iflit_t(iflit_t),
        .Col    (c)
    ) u_sub (
        .clk            (clk),
        .rst_n          (rst_n),
        .gate_en_i      (gate_en),
        .in_valid_i     (tile_valid[c]),
        .in_flit_i      (tile_flit[c]),
        .in_early_i     (tile_early[c]),
        .in_crd_o       (tile_crd[c]),
        .ch_valid_o     (ch_valid[c]),
        .ch_flit_o      (ch_flit[c]),
        .ch_crd_i       (ch_crd[c]),
        .rowbuf_clk_on_o(rowbuf_clk_on[c])
    );

    assign peek_live[c] = u_sub.u_alloc.prop_live;
    assign peek_vc[c]   = u_sub.u_alloc.prop_vc_q;
    assign peek_chan[c] = u_sub.u_alloc.prop_chan_q;
  end

  // Tagged flit checker of the path proof
  sub_track #(
      .Cfg    (Cfg),
      .iflit_t(iflit_t)
  ) u_track (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(in_valid),
      .in_flit (in_flit),
      .ch_valid(ch_valid),
      .ch_flit (ch_flit)
  );

  // --------------------------------------------------------------------------
  // Test knobs
  // --------------------------------------------------------------------------
  string              test_name;
  int unsigned        seed;
  int unsigned        traffic_cycles;
  int unsigned        gen_percent;
  int unsigned        send_percent;
  int unsigned        drain_percent;
  bit          [63:0] port_mask;
  int unsigned        vc_mask;
  bit                 drain_phases;
  int unsigned        reserve_percent;

  // --------------------------------------------------------------------------
  // Model state
  // --------------------------------------------------------------------------
  // Flits waiting at each input, per input VC
  iflit_t             pending           [T][NumVcs] [     $];
  // Flits sent to each row buffer and not yet delivered: [tile][input][input VC].
  // Order is kept per channel, because each channel has a list of its own.
  iflit_t             in_flight         [T][     T] [NumVcs] [$];
  // Row buffer credit mirror of each input: [input][tile][input VC]
  int unsigned        row_occ           [T][     T] [NumVcs];
  // Flits left of a packet sent under packet credits, and sends held back
  // by a directed test: [input][input VC]
  int unsigned        reserved_left     [T][NumVcs];
  bit                 hold_tail         [T][NumVcs];
  bit                 stall_vc          [T][NumVcs];
  // Cycles in which each flit was sent and delivered, by sequence number
  cycle_map_t         sent_cycle;
  cycle_map_t         out_cycle;
  // Column buffers: [tile][channel][output VC]
  int unsigned        col_occ           [T][     T] [NumVcs];
  // Open packet on each column channel VC
  bit                 open_valid        [T][     T] [NumVcs];
  int unsigned        open_input        [T][     T] [NumVcs];
  int unsigned        open_vc           [T][     T] [NumVcs];

  // Arbitration snapshot of the previous cycle: [tile][row buffer]
  bit                 snap_elig         [T][     T];
  int unsigned        snap_chan         [T][     T];
  int unsigned        snap_vc           [T][     T];
  int unsigned        snap_age          [T][     T];

  // Loop bounds kept in variables so that the simulator does not unroll the model
  int unsigned        tiles;
  int unsigned        vcs;
  int unsigned        ports;

  int unsigned        now;
  int unsigned        sent_flits;
  int unsigned        delivered_flits;
  int unsigned        delivered_packets;
  int unsigned        last_progress;
  int unsigned        age_checks;
  int unsigned        seq;
  bit                 failed;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  function automatic void fail(string reason);
    if (!failed) begin
      failed = 1'b1;
      $display("FAIL %s: %s (cycle %0d)", test_name, reason, now);
      $fatal(1, "tb_sub: %s", reason);
    end
  endfunction

  function automatic bit percent(int unsigned value);
    return ($urandom % 100) < value;
  endfunction

  // The credit rule of a shared buffer with one reserved entry per VC
  function automatic bit rule_ok(int unsigned occ[NumVcs], int unsigned vc, int unsigned depth);
    int unsigned shared_used;
    shared_used = 0;
    for (int v = 0; v < vcs; v++) begin
      if (occ[v] > 1) shared_used += occ[v] - 1;
    end
    return occ[vc] == 0 || shared_used < depth - NumVcs;
  endfunction

  // The same rule for all flits of a packet taken at its head
  function automatic bit packet_ok(int unsigned occ[NumVcs], int unsigned vc, int unsigned length,
                                   int unsigned depth);
    int unsigned shared_used;
    shared_used = 0;
    for (int v = 0; v < vcs; v++) begin
      if (occ[v] > 1) shared_used += occ[v] - 1;
    end
    if (occ[vc] == 0) return shared_used + length - 1 <= depth - NumVcs;
    return shared_used + length <= depth - NumVcs;
  endfunction

  // a is older than b under the arrival stamp rule
  function automatic bit older(int unsigned a, int unsigned b);
    int unsigned diff;
    diff = (b - a) % AgeSize;
    return diff != 0 && diff < AgeHalf;
  endfunction

  function automatic int unsigned age_distance(int unsigned a, int unsigned b);
    int unsigned diff;
    diff = (a - b) % AgeSize;
    return diff < AgeSize - diff ? diff : AgeSize - diff;
  endfunction

  function automatic int unsigned tile_of(int unsigned port);
    return port % T;
  endfunction

  function automatic int unsigned chan_of(int unsigned port);
    return port / T;
  endfunction

  function automatic logic [DataW-1:0] random_data();
    logic [DataW-1:0] data;
    data = '0;
    for (int b = 0; b < DataW; b += 32) begin
      data = (data << 32) | DataW'($urandom);
    end
    return data;
  endfunction

  // Source input is kept in the low data bits, the sequence number above it
  function automatic int unsigned source_of(iflit_t flit);
    return 32'(flit.flit.data[7:0]);
  endfunction

  function automatic int unsigned seq_of(iflit_t flit);
    return 32'(flit.flit.data[31:8]);
  endfunction

  // Oldest flit in flight from one input and input VC toward one channel
  function automatic int first_for_chan(int unsigned c, int unsigned i, int unsigned vc,
                                        int unsigned j);
    for (int n = 0; n < in_flight[c][i][vc].size(); n++) begin
      if (chan_of(32'(in_flight[c][i][vc][n].out_port)) == j) return n;
    end
    return -1;
  endfunction

  function automatic void add_packet(int unsigned input_idx, int unsigned in_vc, int unsigned port,
                                     int unsigned out_vc, int unsigned length);
    iflit_t flit;
    for (int n = 0; n < length; n++) begin
      flit                 = '0;
      flit.age             = AgeWidth'(now);
      flit.out_port        = PortWidth'(port);
      flit.in_vc           = VcWidth'(in_vc);
      flit.flit.vc         = VcWidth'(out_vc);
      flit.flit.head       = n == 0;
      flit.flit.tail       = n == length - 1;
      flit.flit.poison     = 1'($urandom);
      flit.flit.data       = random_data();
      flit.flit.data[7:0]  = 8'(input_idx);
      flit.flit.data[31:8] = 24'(seq);
      seq++;
      pending[input_idx][in_vc].push_back(flit);
    end
  endfunction

  function automatic int unsigned random_port();
    int unsigned port;
    do begin
      port = $urandom % P;
    end while (!port_mask[port]);
    return port;
  endfunction

  function automatic int unsigned random_vc();
    int unsigned vc;
    do begin
      vc = $urandom % NumVcs;
    end while (!vc_mask[vc]);
    return vc;
  endfunction

  function automatic bit idle_model();
    for (int i = 0; i < tiles; i++) begin
      for (int v = 0; v < vcs; v++) begin
        if (pending[i][v].size() != 0) return 1'b0;
        for (int c = 0; c < tiles; c++) begin
          if (in_flight[c][i][v].size() != 0) return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // Drops the queued packets that have not started, so a rate test can end
  // without leaving a column channel VC held
  function automatic void trim_pending();
    for (int i = 0; i < tiles; i++) begin
      for (int v = 0; v < vcs; v++) begin
        int unsigned keep;
        keep = 0;
        while (keep < pending[i][v].size() && !pending[i][v][keep].flit.head) keep++;
        while (pending[i][v].size() > keep) void'(pending[i][v].pop_back());
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Checks on the outputs of one cycle
  // --------------------------------------------------------------------------
  function automatic void check_outputs();
    for (int c = 0; c < tiles; c++) begin
      for (int j = 0; j < tiles; j++) begin
        bit          any_elig;
        bit          checkable;
        int unsigned src;
        int unsigned vc;
        int unsigned out_vc;
        iflit_t      flit;
        iflit_t      expected;

        any_elig = 1'b0;
        for (int i = 0; i < tiles; i++) begin
          if (snap_elig[c][i] && snap_chan[c][i] == j) any_elig = 1'b1;
        end

        if (!ch_valid[c][j]) begin
          if (any_elig) fail($sformatf("tile %0d channel %0d idle with an eligible request", c, j));
          continue;
        end

        flit   = ch_flit[c][j];
        src    = source_of(flit);
        vc     = 32'(flit.in_vc);
        out_vc = 32'(flit.flit.vc);
        if (src >= T) begin
          fail($sformatf("tile %0d channel %0d flit with unknown source %0d", c, j, src));
          continue;
        end

        // Exactly once and in order per input, input VC and channel
        begin
          int index;
          index = first_for_chan(c, src, vc, j);
          if (index < 0) begin
            fail($sformatf(
                 "tile %0d channel %0d unexpected flit from input %0d VC %0d", c, j, src, vc));
            continue;
          end
          expected = in_flight[c][src][vc][index];
          in_flight[c][src][vc].delete(index);
        end
        // The column side has no use for the packet-credit mark
        expected.pkt_credit = 1'b0;
        out_cycle[seq_of(flit)] = now;
        if (flit !== expected) begin
          fail($sformatf(
               "tile %0d channel %0d flit from input %0d VC %0d out of order or corrupt",
               c,
               j,
               src,
               vc
               ));
        end
        if (chan_of(32'(flit.out_port)) != j || tile_of(32'(flit.out_port)) != c) begin
          fail($sformatf("tile %0d channel %0d flit for port %0d", c, j, flit.out_port));
        end

        // Granted request was eligible and no eligible one was older
        if (!snap_elig[c][src] || snap_chan[c][src] != j || snap_vc[c][src] != vc) begin
          fail($sformatf(
               "tile %0d channel %0d granted input %0d VC %0d without an eligible request",
               c,
               j,
               src,
               vc
               ));
        end
        checkable = 1'b1;
        for (int a = 0; a < tiles; a++) begin
          for (int b = 0; b < tiles; b++) begin
            if (snap_elig[c][a] && snap_chan[c][a] == j && snap_elig[c][b] && snap_chan[c][b] == j &&
                age_distance(
                    snap_age[c][a], snap_age[c][b]
                ) >= AgeSpan) begin
              checkable = 1'b0;
            end
          end
        end
        if (checkable) begin
          for (int i = 0; i < tiles; i++) begin
            if (snap_elig[c][i] && snap_chan[c][i] == j) begin
              age_checks++;
              if (older(snap_age[c][i], 32'(flit.age))) begin
                fail($sformatf(
                     "tile %0d channel %0d granted age %0d over older %0d of input %0d",
                     c,
                     j,
                     flit.age,
                     snap_age[c][i],
                     i
                     ));
              end
            end
          end
        end

        // Column buffer room
        if (!rule_ok(col_occ[c][j], out_vc, ColDepth)) begin
          fail($sformatf("tile %0d channel %0d flit on VC %0d without room", c, j, out_vc));
        end
        col_occ[c][j][out_vc]++;

        // One packet at a time on each column channel VC
        if (flit.flit.head) begin
          if (open_valid[c][j][out_vc]) begin
            fail($sformatf("tile %0d channel %0d VC %0d head inside an open packet", c, j, out_vc));
          end
          open_valid[c][j][out_vc] = !flit.flit.tail;
          open_input[c][j][out_vc] = src;
          open_vc[c][j][out_vc]    = vc;
          delivered_packets += flit.flit.tail ? 1 : 0;
        end else begin
          if (!open_valid[c][j][out_vc] || open_input[c][j][out_vc] != src ||
              open_vc[c][j][out_vc] != vc) begin
            fail($sformatf(
                 "tile %0d channel %0d VC %0d interleaved flit from input %0d VC %0d",
                 c,
                 j,
                 out_vc,
                 src,
                 vc
                 ));
          end
          if (flit.flit.tail) begin
            open_valid[c][j][out_vc] = 1'b0;
            delivered_packets++;
          end
        end
        delivered_flits++;
        last_progress = now;
      end
    end

    // Row buffer credit returns
    for (int i = 0; i < tiles; i++) begin
      for (int c = 0; c < tiles; c++) begin
        if (in_crd[i][c].valid) begin
          int unsigned vc;
          vc = 32'(in_crd[i][c].vc);
          if (row_occ[i][c][vc] == 0) begin
            fail($sformatf("input %0d tile %0d credit return on empty VC %0d", i, c, vc));
          end else begin
            row_occ[i][c][vc]--;
          end
        end
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Eligibility of the live proposals from the model
  // --------------------------------------------------------------------------
  function automatic void take_snapshot();
    for (int c = 0; c < tiles; c++) begin
      for (int i = 0; i < tiles; i++) begin
        snap_elig[c][i] = 1'b0;
        if (peek_live[c][i]) begin
          int unsigned vc;
          int unsigned j;
          int unsigned out_vc;
          iflit_t      front;
          bit          own_ok;
          int          index;

          vc    = 32'(peek_vc[c][i]);
          j     = 32'(peek_chan[c][i]);
          index = first_for_chan(c, i, vc, j);
          if (index < 0) begin
            fail($sformatf(
                 "tile %0d row buffer %0d proposes empty list VC %0d channel %0d", c, i, vc, j));
            continue;
          end
          front  = in_flight[c][i][vc][index];
          out_vc = 32'(front.flit.vc);
          if (front.flit.head) begin
            own_ok = !open_valid[c][j][out_vc];
          end else begin
            own_ok = open_valid[c][j][out_vc] && open_input[c][j][out_vc] == i &&
                open_vc[c][j][out_vc] == vc;
          end
          snap_elig[c][i] = own_ok && rule_ok(col_occ[c][j], out_vc, ColDepth);
          snap_chan[c][i] = j;
          snap_vc[c][i]   = vc;
          snap_age[c][i]  = 32'(front.age);
        end
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Column buffer drain
  // --------------------------------------------------------------------------
  function automatic void drive_returns();
    for (int c = 0; c < tiles; c++) begin
      for (int j = 0; j < tiles; j++) begin
        int unsigned count;
        int unsigned pick;
        ch_crd[c][j] = '0;
        count = 0;
        for (int v = 0; v < vcs; v++) count += col_occ[c][j][v] != 0 ? 1 : 0;
        if (count != 0 && percent(drain_percent)) begin
          pick = $urandom % count;
          for (int v = 0; v < vcs; v++) begin
            if (col_occ[c][j][v] != 0) begin
              if (pick == 0) begin
                ch_crd[c][j].valid = 1'b1;
                ch_crd[c][j].vc    = VcWidth'(v);
                col_occ[c][j][v]--;
              end
              pick--;
            end
          end
        end
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Inputs: one flit per cycle under the row buffer credit rule
  // --------------------------------------------------------------------------
  // Flits of the packet at the front of a VC, 0 while its tail is not queued
  function automatic int unsigned packet_length(int unsigned input_idx, int unsigned vc);
    for (int n = 0; n < pending[input_idx][vc].size(); n++) begin
      if (pending[input_idx][vc][n].flit.tail) return n + 1;
    end
    return 0;
  endfunction

  // The rest of a packet under packet credits needs no credit. A marked head
  // needs the credits of all its flits, any other flit one credit.
  function automatic bit can_send(int unsigned input_idx, int unsigned vc);
    iflit_t      front;
    int unsigned c;
    front = pending[input_idx][vc][0];
    c     = tile_of(32'(front.out_port));
    if (stall_vc[input_idx][vc] || (front.flit.tail && hold_tail[input_idx][vc])) return 1'b0;
    if (reserved_left[input_idx][vc] != 0) return 1'b1;
    if (front.flit.head && front.pkt_credit) begin
      return packet_length(input_idx, vc) != 0 &&
          packet_ok(row_occ[input_idx][c], vc, packet_length(input_idx, vc), RowDepth);
    end
    return rule_ok(row_occ[input_idx][c], vc, RowDepth);
  endfunction

  function automatic void drive_inputs(bit generate_packets);
    for (int i = 0; i < tiles; i++) begin
      int unsigned ready[$];
      in_valid[i] = 1'b0;
      in_flit[i]  = '0;

      if (generate_packets && percent(gen_percent)) begin
        int unsigned vc;
        vc = $urandom % NumVcs;
        if (pending[i][vc].size() < 2 * MaxPacketFlits) begin
          add_packet(i, vc, random_port(), random_vc(), 1 + $urandom % MaxPacketFlits);
        end
      end

      for (int v = 0; v < vcs; v++) begin
        if (pending[i][v].size() != 0 && can_send(i, v)) ready.push_back(v);
      end

      if (ready.size() != 0 && percent(send_percent)) begin
        int unsigned vc;
        int unsigned c;
        int unsigned length;
        bit          reserve;
        iflit_t      flit;
        vc = ready[$urandom%ready.size()];
        length = packet_length(i, vc);
        flit = pending[i][vc].pop_front();
        c = tile_of(32'(flit.out_port));

        // A whole packet whose credits are free may take them all at its head
        reserve = flit.flit.head && !flit.pkt_credit && length != 0 &&
            packet_ok(row_occ[i][c], vc, length, RowDepth);
        if (reserve && percent(reserve_percent)) flit.pkt_credit = 1'b1;

        if (reserved_left[i][vc] != 0) begin
          reserved_left[i][vc]--;
        end else if (flit.pkt_credit) begin
          row_occ[i][c][vc] += length;
          reserved_left[i][vc] = length - 1;
        end else begin
          row_occ[i][c][vc]++;
        end
        sent_cycle[seq_of(flit)] = now;
        in_flight[c][i][vc].push_back(flit);
        in_valid[i] = 1'b1;
        in_flit[i]  = flit;
        sent_flits++;
        last_progress = now;
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Traffic
  // --------------------------------------------------------------------------
  task automatic run_cycle(bit generate_packets);
    @(negedge clk);
    now++;
    check_outputs();
    take_snapshot();
    drive_returns();
    drive_inputs(generate_packets);
    if (now - last_progress > HangLimit) begin
      fail($sformatf(
           "no progress for %0d cycles, %0d of %0d flits delivered",
           HangLimit,
           delivered_flits,
           sent_flits
           ));
    end
  endtask

  task automatic drain_all();
    drain_percent = 100;
    while (!idle_model() && !failed) begin
      run_cycle(1'b0);
    end
    repeat (20) run_cycle(1'b0);
  endtask

  function automatic void final_checks();
    for (int i = 0; i < tiles; i++) begin
      for (int v = 0; v < vcs; v++) begin
        if (reserved_left[i][v] != 0) begin
          fail($sformatf("input %0d VC %0d: packet under packet credits not finished", i, v));
        end
      end
      for (int c = 0; c < tiles; c++) begin
        for (int v = 0; v < vcs; v++) begin
          if (row_occ[i][c][v] != 0) begin
            fail($sformatf(
                 "input %0d tile %0d VC %0d holds %0d row credits at the end",
                 i,
                 c,
                 v,
                 row_occ[i][c][v]
                 ));
          end
          if (col_occ[c][i][v] != 0) begin
            fail($sformatf("column buffer %0d/%0d VC %0d not drained", c, i, v));
          end
          if (open_valid[c][i][v]) begin
            fail($sformatf("tile %0d channel %0d VC %0d packet left open", c, i, v));
          end
        end
        if (gate_en && rowbuf_clk_on[c][i]) begin
          fail($sformatf("tile %0d row buffer %0d clock still on when idle", c, i));
        end
      end
    end
    if (delivered_flits != sent_flits) begin
      fail($sformatf("%0d flits sent, %0d delivered", sent_flits, delivered_flits));
    end
  endfunction

  // Zero-load latency from the row bus input to the column channel
  task automatic test_latency();
    for (int i = 0; i < tiles; i++) begin
      for (int port = 0; port < ports; port++) begin
        int unsigned start;
        int unsigned c;
        int unsigned j;
        c = tile_of(port);
        j = chan_of(port);
        add_packet(i, $urandom % NumVcs, port, $urandom % NumVcs, 1);
        run_cycle(1'b0);
        if (!in_valid[i]) fail("latency flit not sent");
        start = now;
        do begin
          run_cycle(1'b0);
        end while (!ch_valid[c][j] && now - start < 20);
        if (now - start != Latency) begin
          fail($sformatf(
               "input %0d to port %0d took %0d cycles, expected %0d", i, port, now - start, Latency
               ));
        end
        drain_all();
      end
    end
  endtask

  // Two inputs, each with a level-0 packet to a global port and a level-1 packet to an endpoint
  // port of one column, all on output VC level 1, with flits interleaved on the row bus
  task automatic test_dr1();
    int unsigned column;
    int unsigned global_port;
    int unsigned endpoint_port;
    int unsigned out_vc;
    column        = $urandom % T;
    global_port   = column + T * ($urandom % T);
    endpoint_port = column + T * ((chan_of(global_port) + 1 + $urandom % (T - 1)) % T);
    out_vc        = 1;
    send_percent  = 100;
    for (int round = 0; round < 40; round++) begin
      drain_percent = round % 2 == 0 ? 5 : 30;
      for (int i = 0; i < 2; i++) begin
        add_packet(i, 0, global_port, out_vc, round < 4 ? MaxPacketFlits : 2 + $urandom % 8);
        add_packet(i, 1, endpoint_port, out_vc, round < 4 ? MaxPacketFlits : 2 + $urandom % 8);
      end
      while (!idle_model() && !failed) begin
        run_cycle(1'b0);
        if (percent(10)) drain_percent = $urandom % 40;
      end
    end
    drain_all();
  endtask

  // Rate of back-to-back packets on one input VC, each input on its own
  // channel, or one input alternating between two channels and output VCs
  task automatic test_boundary();
    localparam int unsigned Warmup = 60;
    localparam int unsigned Window = 600;
    localparam int unsigned MinRatePercent = 95;
    int unsigned column;
    column        = $urandom % T;
    send_percent  = 100;
    drain_percent = 100;
    for (int length = 1; length <= 3; length++) begin
      for (int mode = 0; mode < 2; mode++) begin
        int unsigned active;
        int unsigned in_vc  [T];
        int unsigned start;
        int unsigned count;
        int unsigned rate;
        active = mode == 0 ? tiles : 1;
        for (int i = 0; i < active; i++) in_vc[i] = $urandom % NumVcs;
        start = 0;
        for (int n = 0; n < Warmup + Window && !failed; n++) begin
          for (int i = 0; i < active; i++) begin
            while (pending[i][in_vc[i]].size() < 4 * MaxPacketFlits) begin
              int unsigned j;
              int unsigned out_vc;
              j      = mode == 0 ? i : (seq / length) % 2;
              out_vc = mode == 0 ? i % NumVcs : (seq / length) % 2;
              add_packet(i, in_vc[i], column + T * j, out_vc, length);
            end
          end
          if (n == Warmup) start = delivered_flits;
          run_cycle(1'b0);
        end
        count = delivered_flits - start;
        rate  = 100 * count / (Window * active);
        $display(
            "tb_sub: boundary length %0d, %0d inputs, %0d flits in %0d cycles, %0d%% per input",
            length, active, count, Window, rate);
        if (rate < MinRatePercent) begin
          fail($sformatf(
               "boundary rate %0d%% with %0d-flit packets on %0d inputs, below %0d%%",
               rate,
               length,
               active,
               MinRatePercent
               ));
        end
        trim_pending();
        drain_all();
      end
    end
  endtask

  // Every input offers a fair share of one channel's rate on VC 0 to that
  // channel, and every input but input 0 streams on VC 1 to a channel of its
  // own. A maximal matching moves the shared channel's full rate plus the
  // remaining reads of every other row buffer. One iteration of a separable
  // allocator is expected to reach about 1 - 1/e of that, 63 percent.
  task automatic test_matching();
    localparam int unsigned Warmup = 100;
    localparam int unsigned Window = 8000;
    int unsigned column;
    int unsigned start;
    int unsigned count;
    int unsigned rate;
    int unsigned target;
    target        = 63 * (100 + 100 * (T - 1) * (T - 1) / T) / 100;
    column        = $urandom % T;
    send_percent  = 100;
    drain_percent = 100;
    start         = 0;
    for (int n = 0; n < Warmup + Window && !failed; n++) begin
      for (int i = 0; i < tiles; i++) begin
        if (pending[i][0].size() < 4 * MaxPacketFlits && $urandom % tiles == 0) begin
          add_packet(i, 0, column, 0, 1);
        end
        while (i != 0 && pending[i][1].size() < 4 * MaxPacketFlits) begin
          add_packet(i, 1, column + T * i, 1, 1 + $urandom % 4);
        end
      end
      if (n == Warmup) start = delivered_flits;
      run_cycle(1'b0);
    end
    count = delivered_flits - start;
    rate  = 100 * count / Window;
    $display("tb_sub: matching %0d flits in %0d cycles, %0d%% of one flit per cycle, target %0d%%",
             count, Window, rate, target);
    if (rate < target) begin
      fail($sformatf("matching rate %0d%% of one flit per cycle, below %0d%%", rate, target));
    end
    trim_pending();
    drain_all();
  endtask

  task automatic test_random();
    int unsigned phase;
    for (int unsigned n = 0; n < traffic_cycles && !failed; n++) begin
      if (drain_phases && n % 300 == 0) begin
        phase = $urandom % 4;
        drain_percent = phase == 0 ? 3 : phase == 1 ? 25 : phase == 2 ? 70 : 100;
      end
      run_cycle(1'b1);
    end
    drain_all();
  endtask

  `include "dv/unit/sub/tb_sub_blocked.svh"
  `include "dv/unit/sub/tb_sub_reserved.svh"

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    // Fewer cycles on larger arrays keep every run within a few minutes
    if (!$value$plusargs("cycles=%d", traffic_cycles)) traffic_cycles = 192000 / (T * T);
    // Percentage of the whole packets that take their row credits at the head
    if (!$value$plusargs("reserve=%d", reserve_percent)) reserve_percent = 0;
    void'($urandom(seed));
    tiles         = T;
    vcs           = NumVcs;
    ports         = P;

    gen_percent   = 60;
    send_percent  = 90;
    drain_percent = 100;
    port_mask     = '1;
    vc_mask       = '1;
    drain_phases  = 1'b1;
    case (test_name)
      "latency": send_percent = 100;
      "dr1": ;
      "random": ;
      "hotvc": begin
        // Two output VCs and two ports per column keep every VC contended
        vc_mask   = 32'h0000_0006;
        port_mask = 0;
        for (int p = 0; p < ports; p++) begin
          if (chan_of(p) < 2) port_mask[p] = 1'b1;
        end
      end
      "boundary": ;
      "matching": ;
      "blocked_head": ;
      "reserved_pass": ;
      "unmarked_wait": ;
      "reserved_stream": ;
      "stream": begin
        gen_percent   = 100;
        send_percent  = 100;
        drain_phases  = 1'b0;
        drain_percent = 100;
      end
      default: begin
        $display("FAIL %s: unknown test", test_name);
        $fatal(1, "tb_sub: unknown test");
      end
    endcase

    failed            = 1'b0;
    now               = 0;
    seq               = 0;
    sent_flits        = 0;
    delivered_flits   = 0;
    delivered_packets = 0;
    last_progress     = 0;
    age_checks        = 0;
    gate_en           = 1'b1;
    foreach (row_occ[i, c, v]) row_occ[i][c][v] = 0;
    foreach (reserved_left[i, v]) begin
      reserved_left[i][v] = 0;
      hold_tail[i][v]     = 1'b0;
      stall_vc[i][v]      = 1'b0;
    end
    foreach (col_occ[c, j, v]) begin
      col_occ[c][j][v]    = 0;
      open_valid[c][j][v] = 1'b0;
    end
    foreach (snap_elig[c, i]) snap_elig[c][i] = 1'b0;
    foreach (in_valid[i]) begin
      in_valid[i] = 1'b0;
      in_flit[i]  = '0;
    end
    foreach (ch_crd[c, j]) ch_crd[c][j] = '0;

    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    case (test_name)
      "latency":         test_latency();
      "dr1":             test_dr1();
      "boundary":        test_boundary();
      "matching":        test_matching();
      "blocked_head":    test_blocked_head();
      "reserved_pass":   test_reserved_pass(1'b1);
      "unmarked_wait":   test_reserved_pass(1'b0);
      "reserved_stream": test_reserved_stream();
      default:           test_random();
    endcase
    final_checks();

    if (!failed) begin
      if (delivered_flits == 0) fail("no traffic");
      if (u_track.tracked_total == 0) fail("no tagged flit");
      if (u_track.tracked_q) fail("tagged flit not delivered after the drain");
      $display("tb_sub: %0d flits, %0d packets, %0d age checks, %0d tagged flits, T=%0d",
               delivered_flits, delivered_packets, age_checks, u_track.tracked_total, T);
      $display("PASS %s", test_name);
    end
    $finish;
  end

  // --------------------------------------------------------------------------
  // Watchdog
  // --------------------------------------------------------------------------
  initial begin
    int unsigned limit;
    if (!$value$plusargs("watchdog=%d", limit)) limit = 2_000_000;
    repeat (limit) @(posedge clk);
    $display("FAIL %s: watchdog after %0d cycles", test_name, limit);
    $fatal(1, "tb_sub: watchdog");
  end

endmodule
