// ============================================================================
// elh_formal_chain_egress.sv : egress link of the delivery chain
// ============================================================================

module elh_formal_chain_egress #(
    parameter  int unsigned   DataBits = 2,
    parameter  int unsigned   FarDepth = 10,
    localparam elh_pkg::cfg_t Base     = elh_pkg::CfgFormal,
    localparam int unsigned   T        = Base.tiles_per_side,
    localparam int unsigned   SrcW     = T > 1 ? $clog2(T) : 1,
    localparam int unsigned   FlitBits = elh_pkg::VcWidth + 3 + DataBits
) (
    input logic                                      clk,
    input logic                                      grant_valid,
    input logic            [           FlitBits-1:0] grant_bits,
    input logic            [               SrcW-1:0] grant_src,
    input logic            [                    7:0] col_occupancy,
    input logic            [elh_pkg::AllowWidth-1:0] allowance,
    input logic                                      out_ready,
    input logic                                      out_crd_valid,
    input logic            [   elh_pkg::VcWidth-1:0] out_crd_vc,
    input logic            [ elh_pkg::HintWidth-1:0] out_hint,
    input logic                                      block,
    input elh_pkg::sleep_e                           sleep,
    input logic                                      shed,
    input elh_pkg::crd_t                             in_crd,
    input logic            [ elh_pkg::HintWidth-1:0] hint,
    input logic                                      tag
);

  import elh_pkg::*;

  // The far buffer is cut to ten entries, because at 24 the induction did
  // not close in ten minutes.
  localparam cfg_t Cfg = '{
      num_ports: Base.num_ports,
      tiles_per_side: Base.tiles_per_side,
      num_groups: Base.num_groups,
      routers_per_group: Base.routers_per_group,
      endpoints_per_router: Base.endpoints_per_router,
      bank_depth: Base.bank_depth,
      row_buf_depth: Base.row_buf_depth,
      col_buf_depth: Base.col_buf_depth,
      egress_fifo_depth: Base.egress_fifo_depth,
      far_buf_depth: FarDepth,
      data_width: Base.data_width,
      en_nonminimal: Base.en_nonminimal,
      en_sleep: Base.en_sleep,
      en_counters: Base.en_counters
  };
  localparam int unsigned FifoDepth = Cfg.egress_fifo_depth;
  localparam int unsigned SpareDepth = FifoDepth - 1;
  localparam int unsigned FarW = $clog2(FarDepth + 1);
  localparam int unsigned SumW = FarW + 3;
  localparam int unsigned CountW = 4;

  typedef logic [VcWidth-1:0] vc_t;

  typedef struct packed {
    logic [VcWidth-1:0]  vc;
    logic                head;
    logic                tail;
    logic                poison;
    logic [DataBits-1:0] data;
  } flit_t;

  // --------------------------------------------------------------------------
  // Reset in the first cycle
  // --------------------------------------------------------------------------
  logic rst_n;
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  // --------------------------------------------------------------------------
  // Output port
  // --------------------------------------------------------------------------
  logic                    tracked_q;
  logic                    delivered_q;
  logic                    grant_tagged;
  flit_t                   grant_flit;
  logic    [   NumVcs-1:0] vc_held;
  logic    [     SrcW-1:0] vc_owner     [NumVcs];
  logic    [   NumVcs-1:0] vc_credit_ok;
  logic                    egress_ready;
  logic                    out_valid;
  flit_t                   out_flit;
  logic                    sent;
  logic                    sent_tail;
  logic                    in_crd_valid;
  vc_t                     in_crd_vc;
  logic    [HintWidth-1:0] in_hint;
  status_t                 status;
  logic                    drained;

  assign grant_tagged = tag && grant_valid && !tracked_q && !delivered_q;

  always_comb begin
    grant_flit         = flit_t'(grant_bits);
    grant_flit.data[0] = grant_tagged;
  end

  elh_out_port #(
      .Cfg   (Cfg),
      .flit_t(flit_t)
  ) u_out (
      .clk            (clk),
      .rst_n          (rst_n),
      .grant_valid_i  (grant_valid),
      .grant_flit_i   (grant_flit),
      .grant_src_i    (grant_src),
      .vc_held_o      (vc_held),
      .vc_owner_o     (vc_owner),
      .vc_credit_ok_o (vc_credit_ok),
      .egress_ready_o (egress_ready),
      .col_occupancy_i(col_occupancy),
      .allowance_i    (allowance),
      .out_valid_o    (out_valid),
      .out_ready_i    (out_ready),
      .out_flit_o     (out_flit),
      .out_crd_valid_i(out_crd_valid),
      .out_crd_vc_i   (out_crd_vc),
      .out_hint_i     (out_hint),
      .sent_o         (sent),
      .sent_tail_o    (sent_tail),
      .block_i        (block),
      .sleep_i        (sleep),
      .shed_i         (shed),
      .in_crd_i       (in_crd),
      .hint_i         (hint),
      .in_crd_valid_o (in_crd_valid),
      .in_crd_vc_o    (in_crd_vc),
      .in_hint_o      (in_hint),
      .status_o       (status),
      .drained_o      (drained)
  );

  elh_formal_mirror_check #(
      .Depth (FarDepth),
      .NumVcs(NumVcs)
  ) u_far_check (
      .rst_n      (rst_n),
      .ok         (vc_credit_ok),
      .occupancy  (u_out.far_occupancy),
      .idle       (u_out.u_far_credit.idle_q),
      .total      (u_out.far_total),
      .shared_used(u_out.u_far_credit.shared_used_q),
      .shared_room(u_out.u_far_credit.shared_room_q)
  );

  // --------------------------------------------------------------------------
  // Flits in the egress FIFO
  // --------------------------------------------------------------------------
  // The spare entry at ring offset k from the read pointer is the (k + 1)th
  // flit behind the head.
  logic [CountW-1:0] fifo_vc[NumVcs];
  logic [CountW-1:0] held_tags;
  logic [CountW-1:0] tag_place;
  logic [CountW-1:0] fifo_count;

  always_comb begin
    held_tags  = '0;
    tag_place  = '0;
    fifo_count = CountW'(u_out.head_valid_q) + CountW'(u_out.spare_count_q);
    for (int v = 0; v < NumVcs; v++) begin
      fifo_vc[v] = CountW'(u_out.head_valid_q && u_out.head_q.vc == vc_t'(v));
    end
    if (u_out.head_valid_q && u_out.head_q.data[0]) begin
      held_tags += 1'b1;
      tag_place = '0;
    end
    for (int k = 0; k < SpareDepth; k++) begin
      int unsigned slot;
      slot = (32'(u_out.rd_ptr_q) + k) % SpareDepth;
      if (CountW'(k) < CountW'(u_out.spare_count_q)) begin
        fifo_vc[u_out.spare_q[slot].vc] += 1'b1;
        if (u_out.spare_q[slot].data[0]) begin
          held_tags += 1'b1;
          tag_place = CountW'(k + 1);
        end
      end
    end
  end

  // Credits of the link side: the far count less the flits still here
  logic [FarW-1:0] link_occ[NumVcs];
  logic [SumW-1:0] link_shared;

  always_comb begin
    link_shared = '0;
    for (int v = 0; v < NumVcs; v++) begin
      link_occ[v] = u_out.far_occupancy[v] - FarW'(fifo_vc[v]);
      if (link_occ[v] > FarW'(1)) begin
        link_shared += SumW'(link_occ[v]) - 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Neighbours
  // --------------------------------------------------------------------------
  // The column grants only with room and a credit (chain_col, elh_col), and
  // the link returns a credit only for a flit that it holds (link).
  always_comb begin
    if (rst_n) begin
      if (grant_valid) begin
        assume (egress_ready && vc_credit_ok[grant_flit.vc]);
      end
      if (out_crd_valid) begin
        assume (link_occ[out_crd_vc] != '0);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Tagged flit
  // --------------------------------------------------------------------------
  logic               tag_sent;
  logic  [CountW-1:0] ahead_q;
  flit_t              tagged_q;
  logic               behind_q;

  assign tag_sent = sent && out_flit.data[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked_q   <= 1'b0;
      delivered_q <= 1'b0;
      ahead_q     <= '0;
      tagged_q    <= '0;
      behind_q    <= 1'b0;
    end else begin
      if (grant_tagged) begin
        tracked_q <= 1'b1;
        tagged_q  <= grant_flit;
        ahead_q   <= fifo_count - CountW'(sent);
        behind_q  <= fifo_count - CountW'(sent) != '0;
      end else if (tracked_q && sent && ahead_q != '0) begin
        ahead_q <= ahead_q - 1'b1;
      end
      if (tracked_q && tag_sent) begin
        tracked_q   <= 1'b0;
        delivered_q <= 1'b1;
      end
    end
  end

  // Output VC state as the column proof models it
  logic [NumVcs-1:0] held_model_q;
  logic [  SrcW-1:0] owner_model_q[NumVcs];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_model_q  <= '0;
      owner_model_q <= '{default: '0};
    end else if (grant_valid) begin
      if (grant_flit.head && !grant_flit.tail) begin
        held_model_q[grant_flit.vc]  <= 1'b1;
        owner_model_q[grant_flit.vc] <= grant_src;
      end else if (!grant_flit.head && grant_flit.tail) begin
        held_model_q[grant_flit.vc] <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Invariants and properties
  // --------------------------------------------------------------------------
  // The tagged flit leaves on the link once, unchanged and behind every flit
  // granted before it. The far count covers every flit still here, and a
  // flit goes onto the link only under the credit rule of the link side.
  always_comb begin
    if (rst_n) begin
      assert (32'(u_out.spare_count_q) <= SpareDepth && 32'(u_out.rd_ptr_q) < SpareDepth);
      assert (32'(u_out.wr_ptr_q) == (32'(u_out.rd_ptr_q) + 32'(u_out.spare_count_q)) % SpareDepth);
      assert (u_out.spare_count_q == '0 || u_out.head_valid_q);
      if (u_out.head_valid_q && u_out.head_q.data[0]) begin
        assert (tracked_q && u_out.head_q == tagged_q);
      end
      for (int k = 0; k < SpareDepth; k++) begin
        if (CountW'(k) < CountW'(u_out.spare_count_q) &&
            u_out.spare_q[(32'(u_out.rd_ptr_q) + k) % SpareDepth].data[0]) begin
          assert (tracked_q && u_out.spare_q[(32'(u_out.rd_ptr_q)+k)%SpareDepth] == tagged_q);
        end
      end
      if (tracked_q) begin
        assert (tag_place == ahead_q);
        assert (tagged_q.data[0]);
      end
      for (int v = 0; v < NumVcs; v++) begin
        assert (FarW'(fifo_vc[v]) <= u_out.far_occupancy[v]);
      end
      assert (link_shared <= SumW'(FarDepth - NumVcs));

      p_one_copy : assert (held_tags == CountW'(tracked_q));
      p_once : assert (!tag_sent || tracked_q);
      p_order : assert (!tag_sent || ahead_q == '0);
      p_intact : assert (!tag_sent || out_flit == tagged_q);
      p_link_rule :
      assert (!sent || link_occ[out_flit.vc] == '0 || link_shared < SumW'(FarDepth - NumVcs));
      p_held_view : assert (vc_held == held_model_q);
      for (int v = 0; v < NumVcs; v++) begin
        assert (!held_model_q[v] || vc_owner[v] == owner_model_q[v]);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      c_delivered : cover (tracked_q && tag_sent);
      c_delivered_behind : cover (tracked_q && tag_sent && behind_q);
      c_fifo_full : cover (32'(fifo_count) == FifoDepth && !out_ready);
      c_stall : cover (!vc_credit_ok[0] && u_out.far_occupancy[0] != '0);
    end
  end

endmodule
