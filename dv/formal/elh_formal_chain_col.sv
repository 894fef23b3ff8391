// ============================================================================
// elh_formal_chain_col.sv : column link of the delivery chain
// ============================================================================

module elh_formal_chain_col #(
    parameter int unsigned DataBits = 2,
    localparam elh_pkg::cfg_t Cfg = elh_pkg::CfgFormal,
    localparam int unsigned T = Cfg.tiles_per_side,
    localparam int unsigned IdxW = T > 1 ? $clog2(T) : 1,
    localparam int unsigned FlitBits = elh_pkg::VcWidth + 3 + DataBits,
    localparam int unsigned   InBits   = elh_pkg::AgeWidth + elh_pkg::PortWidth +
                                         elh_pkg::VcWidth + FlitBits
) (
    input logic                       clk,
    input logic                       gate_en,
    input logic                       send        [T],
    input logic [         InBits-1:0] send_bits   [T],
    input logic [           IdxW-1:0] watch_src,
    input logic                       tag,
    input logic [elh_pkg::NumVcs-1:0] vc_credit_ok,
    input logic                       egress_ready
);

  import elh_pkg::*;

  localparam int unsigned Depth = Cfg.col_buf_depth;
  localparam int unsigned CntW = $clog2(Depth + 1);
  localparam int unsigned Slots = Depth - NumVcs + 1;
  localparam int unsigned FlightW = 5;

  typedef logic [VcWidth-1:0] vc_t;
  typedef logic [IdxW-1:0] idx_t;

  typedef struct packed {
    logic [VcWidth-1:0]  vc;
    logic                head;
    logic                tail;
    logic                poison;
    logic [DataBits-1:0] data;
  } flit_t;

  typedef struct packed {
    logic [AgeWidth-1:0]  age;
    logic [PortWidth-1:0] out_port;
    logic [VcWidth-1:0]   in_vc;
    flit_t                flit;
  } iflit_t;

  // --------------------------------------------------------------------------
  // Reset in the first cycle
  // --------------------------------------------------------------------------
  logic rst_n;
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  // Source channel of the tagged flit, fixed in reset
  idx_t watch_src_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_src_q <= watch_src;
    end
  end

  // --------------------------------------------------------------------------
  // Senders
  // --------------------------------------------------------------------------
  // Each channel is driven as elh_sub_alloc drives it: a grant takes a credit
  // of its mirror and the flit leaves a cycle later from a register.
  logic                tracked_q;
  logic                delivered_q;
  logic                send_tagged;
  iflit_t              send_flit   [T];
  logic                ch_valid_q  [T];
  iflit_t              ch_flit_q   [T];
  crd_t                ch_crd      [T];
  logic   [NumVcs-1:0] send_ok     [T];
  logic   [  CntW-1:0] send_occ    [T] [NumVcs];
  logic   [  CntW-1:0] send_total  [T];

  assign send_tagged = tag && !tracked_q && !delivered_q && send[watch_src_q];

  for (genvar r = 0; r < T; r++) begin : g_send
    always_comb begin
      send_flit[r] = iflit_t'(send_bits[r]);
      send_flit[r].flit.data[0] = send_tagged && idx_t'(r) == watch_src_q;
    end

    elh_credit_mirror #(
        .Depth (Depth),
        .NumVcs(NumVcs)
    ) u_mirror (
        .clk        (clk),
        .rst_n      (rst_n),
        .take_i     (send[r]),
        .take_vc_i  (send_flit[r].flit.vc),
        .free_i     (ch_crd[r].valid),
        .free_vc_i  (ch_crd[r].vc),
        .ok_o       (send_ok[r]),
        .occupancy_o(send_occ[r]),
        .total_o    (send_total[r])
    );

    elh_formal_mirror_check #(
        .Depth (Depth),
        .NumVcs(NumVcs)
    ) u_mirror_check (
        .rst_n      (rst_n),
        .ok         (send_ok[r]),
        .occupancy  (send_occ[r]),
        .idle       (u_mirror.idle_q),
        .total      (send_total[r]),
        .shared_used(u_mirror.shared_used_q),
        .shared_room(u_mirror.shared_room_q)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ch_valid_q[r] <= 1'b0;
      end else begin
        ch_valid_q[r] <= send[r];
      end
    end

    always_ff @(posedge clk) begin
      if (send[r]) begin
        ch_flit_q[r] <= send_flit[r];
      end
    end

    always_comb begin
      if (rst_n && send[r]) begin
        assume (send_ok[r][send_flit[r].flit.vc]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Column of port 0
  // --------------------------------------------------------------------------
  logic               grant_valid;
  flit_t              grant_flit;
  idx_t               grant_src;
  logic  [NumVcs-1:0] vc_held_q;
  idx_t               vc_owner_q   [NumVcs];
  logic  [       7:0] occupancy;
  logic               busy;
  logic  [NumVcs-1:0] vc_queued;
  logic               colbuf_clk_on[     T];

  elh_col #(
      .Cfg    (Cfg),
      .flit_t (flit_t),
      .iflit_t(iflit_t)
  ) u_col (
      .clk            (clk),
      .rst_n          (rst_n),
      .gate_en_i      (gate_en),
      .ch_valid_i     (ch_valid_q),
      .ch_flit_i      (ch_flit_q),
      .ch_crd_o       (ch_crd),
      .grant_valid_o  (grant_valid),
      .grant_flit_o   (grant_flit),
      .grant_src_o    (grant_src),
      .vc_held_i      (vc_held_q),
      .vc_owner_i     (vc_owner_q),
      .vc_credit_ok_i (vc_credit_ok),
      .egress_ready_i (egress_ready),
      .occupancy_o    (occupancy),
      .busy_o         (busy),
      .vc_queued_o    (vc_queued),
      .colbuf_clk_on_o(colbuf_clk_on)
  );

  // Output VC state, as elh_out_port keeps it (the egress proof)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vc_held_q  <= '0;
      vc_owner_q <= '{default: '0};
    end else if (grant_valid) begin
      if (grant_flit.head && !grant_flit.tail) begin
        vc_held_q[grant_flit.vc]  <= 1'b1;
        vc_owner_q[grant_flit.vc] <= grant_src;
      end else if (!grant_flit.head && grant_flit.tail) begin
        vc_held_q[grant_flit.vc] <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Flits held in the column
  // --------------------------------------------------------------------------
  // A flit is held from the channel register of its sender until its grant,
  // in the channel register, one of the two stages or its list.
  logic [    CntW-1:0] list_count [T][NumVcs];
  logic                list_head  [T][NumVcs] [Slots];
  logic                list_tail  [T][NumVcs] [Slots];
  logic                list_poison[T][NumVcs] [Slots];
  logic [DataBits-1:0] list_data  [T][NumVcs] [Slots];

  for (genvar r = 0; r < T; r++) begin : g_list
    always_comb begin
      for (int v = 0; v < NumVcs; v++) begin
        list_count[r][v] = u_col.g_buf[r].u_buf.count_q[v];
        for (int s = 0; s < Slots; s++) begin
          list_head[r][v][s]   = u_col.g_buf[r].u_buf.meta_q[v][s].head;
          list_tail[r][v][s]   = u_col.g_buf[r].u_buf.meta_q[v][s].tail;
          list_poison[r][v][s] = u_col.g_buf[r].u_buf.data_q[v][s].poison;
          list_data[r][v][s]   = u_col.g_buf[r].u_buf.data_q[v][s].data;
        end
      end
    end
  end

  logic [FlightW-1:0] held_vc   [T] [NumVcs];
  logic [FlightW-1:0] held_tags;
  logic [FlightW-1:0] tag_place;
  logic [FlightW-1:0] loop_vc   [T] [NumVcs];

  always_comb begin
    held_tags = '0;
    tag_place = '0;
    for (int r = 0; r < T; r++) begin
      for (int v = 0; v < NumVcs; v++) begin
        logic [FlightW-1:0] listed;
        logic [FlightW-1:0] staged2;
        logic [FlightW-1:0] staged1;
        logic [FlightW-1:0] sent;
        listed = FlightW'(list_count[r][v]);
        staged2 = FlightW'(u_col.stage2_valid_q[r] && u_col.stage2_entry_q[r].flit.vc == vc_t'(v));
        staged1 = FlightW'(u_col.stage1_valid_q[r] && u_col.stage1_entry_q[r].flit.vc == vc_t'(v));
        sent = FlightW'(ch_valid_q[r] && ch_flit_q[r].flit.vc == vc_t'(v));
        held_vc[r][v] = listed + staged2 + staged1 + sent;
        loop_vc[r][v] = held_vc[r][v] +
            FlightW'(u_col.crd_stage1_q[r].valid && u_col.crd_stage1_q[r].vc == vc_t'(v)) +
            FlightW'(u_col.crd_stage2_q[r].valid && u_col.crd_stage2_q[r].vc == vc_t'(v));

        // Tags and the place of the tag in its stream
        for (int s = 0; s < Slots; s++) begin
          if (CntW'(s) < list_count[r][v] && list_data[r][v][s][0]) begin
            held_tags += 1'b1;
            tag_place = FlightW'(s);
          end
        end
        if (u_col.stage2_valid_q[r] && u_col.stage2_entry_q[r].flit.vc == vc_t'(v) &&
            u_col.stage2_entry_q[r].flit.data[0]) begin
          held_tags += 1'b1;
          tag_place = listed;
        end
        if (u_col.stage1_valid_q[r] && u_col.stage1_entry_q[r].flit.vc == vc_t'(v) &&
            u_col.stage1_entry_q[r].flit.data[0]) begin
          held_tags += 1'b1;
          tag_place = listed + staged2;
        end
        if (ch_valid_q[r] && ch_flit_q[r].flit.vc == vc_t'(v) && ch_flit_q[r].flit.data[0]) begin
          held_tags += 1'b1;
          tag_place = listed + staged2 + staged1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Tagged flit
  // --------------------------------------------------------------------------
  // ahead_q counts the flits of its source and output VC that entered before
  // it and have not left.
  logic                stream_out;
  logic                tag_out;
  logic  [FlightW-1:0] ahead_q;
  flit_t               tagged_q;
  vc_t                 tagged_vc;

  logic  [FlightW-1:0] entry_ahead;

  assign tagged_vc = tagged_q.vc;
  assign entry_ahead = held_vc[watch_src_q][send_flit[watch_src_q].flit.vc] -
      FlightW'(grant_valid && grant_src == watch_src_q &&
               grant_flit.vc == send_flit[watch_src_q].flit.vc);
  assign stream_out = grant_valid && grant_src == watch_src_q && grant_flit.vc == tagged_vc;
  assign tag_out = grant_valid && grant_flit.data[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked_q   <= 1'b0;
      delivered_q <= 1'b0;
      ahead_q     <= '0;
      tagged_q    <= '0;
    end else begin
      if (send_tagged) begin
        tracked_q <= 1'b1;
        tagged_q  <= send_flit[watch_src_q].flit;
        ahead_q   <= entry_ahead;
      end else if (tracked_q && stream_out && ahead_q != '0) begin
        ahead_q <= ahead_q - 1'b1;
      end
      if (tracked_q && tag_out) begin
        tracked_q   <= 1'b0;
        delivered_q <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Invariants
  // --------------------------------------------------------------------------
  // The credit loop of each channel, the pick against its list head and the
  // place and fields of the tagged flit
  always_comb begin
    if (rst_n) begin
      for (int r = 0; r < T; r++) begin
        for (int v = 0; v < NumVcs; v++) begin
          assert (FlightW'(send_occ[r][v]) == loop_vc[r][v]);
          for (int s = 0; s < Slots; s++) begin
            if (CntW'(s) < list_count[r][v] && list_data[r][v][s][0]) begin
              assert (tracked_q && idx_t'(r) == watch_src_q && vc_t'(v) == tagged_vc);
              assert (list_head[r][v][s] == tagged_q.head && list_tail[r][v][s] == tagged_q.tail &&
                      list_poison[r][v][s] == tagged_q.poison &&
                      list_data[r][v][s] == tagged_q.data);
            end
          end
        end
        if (u_col.stage2_valid_q[r] && u_col.stage2_entry_q[r].flit.data[0]) begin
          assert (tracked_q && idx_t'(r) == watch_src_q);
          assert (u_col.stage2_entry_q[r].flit == tagged_q);
        end
        if (u_col.stage1_valid_q[r] && u_col.stage1_entry_q[r].flit.data[0]) begin
          assert (tracked_q && idx_t'(r) == watch_src_q);
          assert (u_col.stage1_entry_q[r].flit == tagged_q);
        end
        if (ch_valid_q[r] && ch_flit_q[r].flit.data[0]) begin
          assert (tracked_q && idx_t'(r) == watch_src_q);
          assert (ch_flit_q[r].flit == tagged_q);
        end
      end
      if (u_col.pick_valid_q) begin
        assert (u_col.head_valid[u_col.pick_src_q][u_col.pick_vc_q]);
        assert (u_col.head_meta[u_col.pick_src_q][u_col.pick_vc_q].head == u_col.pick_head_q);
        assert (u_col.head_meta[u_col.pick_src_q][u_col.pick_vc_q].tail == u_col.pick_tail_q);
      end
      assert (u_col.held_now == vc_held_q);
      if (tracked_q) begin
        assert (tag_place == ahead_q);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  // The tagged flit is held exactly once until its grant and leaves once,
  // unchanged, after every flit of its list that entered before it. Every
  // credit returns for a flit that the column has read, and every grant has
  // room in the egress FIFO and a downstream credit.
  always_comb begin
    if (rst_n) begin
      p_one_copy : assert (held_tags == FlightW'(tracked_q));
      p_once : assert (!tag_out || tracked_q);
      p_order : assert (!tag_out || ahead_q == '0);
      p_not_passed : assert (!(stream_out && tracked_q && ahead_q == '0) || tag_out);
      p_intact : assert (!tag_out || grant_flit == tagged_q);
      p_ahead : assert (!tracked_q || ahead_q < held_vc[watch_src_q][tagged_vc]);
      p_grant_room : assert (!grant_valid || (egress_ready && vc_credit_ok[grant_flit.vc]));
      for (int r = 0; r < T; r++) begin
        assert (!ch_crd[r].valid || send_occ[r][ch_crd[r].vc] != '0);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Covers
  // --------------------------------------------------------------------------
  logic behind_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      behind_q <= 1'b0;
    end else if (send_tagged) begin
      behind_q <= entry_ahead != '0;
    end
  end

  always_comb begin
    if (rst_n) begin
      c_delivered : cover (tracked_q && tag_out);
      c_delivered_behind : cover (tracked_q && tag_out && behind_q);
      c_stall : cover (!send_ok[0][0] && list_count[0][0] != '0);
      c_vc_full : cover (32'(list_count[0][0]) == Slots);
    end
  end

endmodule
