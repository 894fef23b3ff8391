// ============================================================================
// elh_out_port.sv : output VC allocation, egress FIFO, credit return
// ============================================================================

module elh_out_port #(
    parameter  elh_pkg::cfg_t Cfg    = elh_pkg::CfgDefault,
    parameter  type           flit_t = elh_pkg::flit_default_t,
    parameter  int unsigned   Port   = 0,
    localparam int unsigned   T      = Cfg.tiles_per_side,
    localparam int unsigned   SrcW   = T > 1 ? $clog2(T) : 1
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  logic                                             grant_valid_i,
    input  flit_t                                            grant_flit_i,
    input  logic               [                   SrcW-1:0] grant_src_i,
    output logic               [        elh_pkg::NumVcs-1:0] vc_held_o,
    output logic               [                   SrcW-1:0] vc_owner_o     [elh_pkg::NumVcs],
    output logic               [        elh_pkg::NumVcs-1:0] vc_credit_ok_o,
    output logic                                             egress_ready_o,
    input  logic               [                        7:0] col_occupancy_i,
    input  logic               [    elh_pkg::AllowWidth-1:0] allowance_i,
    output logic                                             out_valid_o,
    input  logic                                             out_ready_i,
    output flit_t                                            out_flit_o,
    input  logic                                             out_crd_valid_i,
    input  logic               [       elh_pkg::VcWidth-1:0] out_crd_vc_i,
    input  logic               [     elh_pkg::HintWidth-1:0] out_hint_i,
    output logic                                             sent_o,
    output logic                                             sent_tail_o,
    input  logic                                             block_i,
    input  elh_pkg::sleep_e                                  sleep_i,
    input  logic                                             shed_i,
    input  elh_pkg::crd_t                                    in_crd_i,
    input  logic               [     elh_pkg::HintWidth-1:0] hint_i,
    output logic                                             in_crd_valid_o,
    output logic               [       elh_pkg::VcWidth-1:0] in_crd_vc_o,
    output logic               [     elh_pkg::HintWidth-1:0] in_hint_o,
    output elh_pkg::status_t                                 status_o,
    output logic                                             drained_o,
    input  logic               [elh_pkg::MarkQueueWidth-1:0] col_flits_i,
    input  elh_pkg::mark_cfg_t                               mark_cfg_i,
    output logic               [elh_pkg::MarkQueueWidth-1:0] queue_o,
    output logic                                             mark_o,
    output logic               [ elh_pkg::MarkDrawWidth-1:0] draw_o,
    output logic                                             marked_o
);

  import elh_pkg::*;

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam int unsigned FifoDepth = Cfg.egress_fifo_depth;
  localparam int unsigned SpareDepth = FifoDepth - 1;
  localparam int unsigned PtrW = SpareDepth > 1 ? $clog2(SpareDepth) : 1;
  localparam int unsigned FillW = $clog2(FifoDepth + 1);
  localparam int unsigned FarDepth = Cfg.far_buf_depth;
  localparam int unsigned FarW = $clog2(FarDepth + 1);
  localparam int unsigned SumW = (FarW > AllowWidth ? FarW : AllowWidth) + 2;
  localparam int unsigned BacklogMax = (1 << BacklogWidth) - 1;
  localparam int unsigned BacklogShift = 5;

  logic [VcWidth-1:0] grant_vc;

  assign grant_vc = grant_flit_i.vc;

  // --------------------------------------------------------------------------
  // Output VC allocation
  // --------------------------------------------------------------------------
  logic [NumVcs-1:0] vc_held_q;
  logic [  SrcW-1:0] vc_owner_q[NumVcs];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vc_held_q  <= '0;
      vc_owner_q <= '{default: '0};
    end else if (grant_valid_i) begin
      if (grant_flit_i.head && !grant_flit_i.tail) begin
        vc_held_q[grant_vc]  <= 1'b1;
        vc_owner_q[grant_vc] <= grant_src_i;
      end else if (!grant_flit_i.head && grant_flit_i.tail) begin
        vc_held_q[grant_vc] <= 1'b0;
      end
    end
  end

  assign vc_held_o  = vc_held_q;
  assign vc_owner_o = vc_owner_q;

  // --------------------------------------------------------------------------
  // Downstream credits
  // --------------------------------------------------------------------------
  logic [FarW-1:0] far_occupancy[NumVcs];
  logic [FarW-1:0] far_total;

  elh_credit_mirror #(
      .Depth (FarDepth),
      .NumVcs(NumVcs)
  ) u_far_credit (
      .clk        (clk),
      .rst_n      (rst_n),
      .take_i     (grant_valid_i),
      .take_vc_i  (grant_vc),
      .free_i     (out_crd_valid_i),
      .free_vc_i  (out_crd_vc_i),
      .ok_o       (vc_credit_ok_o),
      .occupancy_o(far_occupancy),
      .total_o    (far_total)
  );

  // --------------------------------------------------------------------------
  // Congestion mark
  // --------------------------------------------------------------------------
  logic  [MarkQueueWidth-1:0] queue;
  logic                       mark;
  logic                       ect;
  logic                       ce;
  logic                       marked_q;
  flit_t                      fifo_flit;

  elh_mark #(
      .Port(Port)
  ) u_mark (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg_i  (mark_cfg_i),
      .queue_i(queue),
      .mark_o (mark),
      .draw_o (draw_o)
  );

  // A flit type too narrow for the mark bits, as in some formal wrappers, is
  // never marked. The indices fall back to 0 there to stay in range.
  localparam int unsigned DataBits = $bits(grant_flit_i.data);
  localparam bit HasMarks = DataBits > HdrCeBit;
  localparam int unsigned EctIndex = HasMarks ? HdrEctBit : 0;
  localparam int unsigned CeIndex = HasMarks ? HdrCeBit : 0;

  // The decision is registered, so the grant adds only one gate to ce
  assign ect = HasMarks && grant_flit_i.data[EctIndex];
  assign ce  = HasMarks && grant_flit_i.data[CeIndex];

  always_comb begin
    fifo_flit = grant_flit_i;
    if (HasMarks) begin
      fifo_flit.data[CeIndex] = ce || (grant_flit_i.head && ect && mark);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marked_q <= 1'b0;
    end else begin
      marked_q <= grant_valid_i && grant_flit_i.head && ect && !ce && mark;
    end
  end

  assign queue_o  = queue;
  assign mark_o   = mark;
  assign marked_o = marked_q;

  // --------------------------------------------------------------------------
  // Egress FIFO
  // --------------------------------------------------------------------------
  // The head entry is out_flit_o itself, the other entries wait behind it.
  flit_t             head_q;
  logic              head_valid_q;
  flit_t             spare_q       [SpareDepth];
  logic  [ PtrW-1:0] rd_ptr_q;
  logic  [ PtrW-1:0] wr_ptr_q;
  logic  [FillW-1:0] spare_count_q;
  logic  [FillW-1:0] fill;
  logic              sending;
  logic              head_free;
  logic              spare_empty;
  logic              load_spare;
  logic              load_grant;
  logic              spare_push;

  assign sending     = head_valid_q && out_ready_i;
  assign head_free   = !head_valid_q || sending;
  assign spare_empty = spare_count_q == '0;
  assign load_spare  = head_free && !spare_empty;
  assign load_grant  = head_free && spare_empty && grant_valid_i;
  assign spare_push  = grant_valid_i && !load_grant;

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (32'(ptr) == SpareDepth - 1) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q  <= 1'b0;
      rd_ptr_q      <= '0;
      wr_ptr_q      <= '0;
      spare_count_q <= '0;
    end else begin
      if (head_free) begin
        head_valid_q <= !spare_empty || grant_valid_i;
      end
      if (load_spare) begin
        rd_ptr_q <= next_ptr(rd_ptr_q);
      end
      if (spare_push) begin
        wr_ptr_q <= next_ptr(wr_ptr_q);
      end
      spare_count_q <= spare_count_q + FillW'(spare_push) - FillW'(load_spare);
    end
  end

  always_ff @(posedge clk) begin
    if (load_spare) begin
      head_q <= spare_q[rd_ptr_q];
    end else if (load_grant) begin
      head_q <= fifo_flit;
    end
    if (spare_push) begin
      spare_q[wr_ptr_q] <= fifo_flit;
    end
  end

  // The power controller blocks grants from the cycle a sleep request rises
  // until the acknowledge has fallen, and the FIFO is empty when the request
  // rises, so out_valid_o needs no gate.
  assign fill           = spare_count_q + FillW'(head_valid_q);
  assign egress_ready_o = 32'(fill) < FifoDepth && !block_i;
  assign out_valid_o    = head_valid_q;
  assign sent_o         = sending;
  assign sent_tail_o    = sending && head_q.tail;
  assign out_flit_o     = head_q;
  assign drained_o      = !head_valid_q && spare_empty && (vc_held_q == '0);

  // Both terms are registers and count exactly, so the sum needs no clamp
  assign queue          = col_flits_i + MarkQueueWidth'(fill);

  // --------------------------------------------------------------------------
  // Upstream credit and hint
  // --------------------------------------------------------------------------
  logic [  VcWidth-1:0] in_crd_vc_q;
  logic                 in_crd_valid_q;
  logic [HintWidth-1:0] in_hint_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_crd_valid_q <= 1'b0;
      in_crd_vc_q    <= '0;
      in_hint_q      <= '0;
    end else begin
      in_crd_valid_q <= in_crd_i.valid;
      in_crd_vc_q    <= in_crd_i.vc;
      in_hint_q      <= hint_i;
    end
  end

  assign in_crd_valid_o = in_crd_valid_q;
  assign in_crd_vc_o    = in_crd_vc_q;
  assign in_hint_o      = in_hint_q;

  // --------------------------------------------------------------------------
  // Status
  // --------------------------------------------------------------------------
  logic    [SumW-1:0] far_excess;
  logic    [SumW-1:0] backlog_sum;
  logic    [SumW-1:0] backlog_level;
  status_t            status_q;
  status_t            status_next;

  always_comb begin
    if (SumW'(far_total) > SumW'(allowance_i)) begin
      far_excess = SumW'(far_total) - SumW'(allowance_i);
    end else begin
      far_excess = '0;
    end
    backlog_sum   = far_excess + SumW'(col_occupancy_i);
    backlog_level = backlog_sum >> BacklogShift;

    status_next   = '0;
    if (32'(backlog_level) > BacklogMax) begin
      status_next.backlog = BacklogWidth'(BacklogMax);
    end else begin
      status_next.backlog = BacklogWidth'(backlog_level);
    end
    status_next.hint  = out_hint_i;
    status_next.sleep = sleep_i;
    status_next.shed  = shed_i;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
    end else begin
      status_q <= status_next;
    end
  end

  assign status_o = status_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The reset also disables the checks, which is not a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    assert (FifoDepth >= 2)
    else $fatal(1, "%m: egress FIFO below two entries");
    assert (T * Cfg.col_buf_depth + FifoDepth < (1 << MarkQueueWidth))
    else $fatal(1, "%m: queue measure does not fit its width");
  end

  flit_t grant_unmarked;
  flit_t fifo_unmarked;

  always_comb begin
    grant_unmarked               = grant_flit_i;
    grant_unmarked.data[CeIndex] = 1'b0;
    fifo_unmarked                = fifo_flit;
    fifo_unmarked.data[CeIndex]  = 1'b0;
  end

  a_ce_needs_ect :
  assert property (@(posedge clk) disable iff (!rst_n)
    HasMarks && grant_valid_i && fifo_flit.data[CeIndex] && !ce |-> ect && grant_flit_i.head);

  a_ce_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant_valid_i && ce |-> fifo_flit.data[CeIndex]);

  a_mark_one_bit :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid_i |-> fifo_unmarked == grant_unmarked);

  a_marked_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) marked_q |-> $past(
      grant_valid_i && fifo_flit.data[CeIndex] && !ce
  ));

  a_head_vc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant_valid_i && grant_flit_i.head |-> !vc_held_q[grant_vc]);

  a_body_vc_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant_valid_i && !grant_flit_i.head |->
      vc_held_q[grant_vc] && vc_owner_q[grant_vc] == grant_src_i);

  a_grant_credit :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid_i |-> vc_credit_ok_o[grant_vc]);

  a_grant_room :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid_i |-> egress_ready_o);

  a_grant_blocked :
  assert property (@(posedge clk) disable iff (!rst_n) block_i |-> !grant_valid_i);

  a_credit_free_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_crd_valid_i |-> far_occupancy[out_crd_vc_i] != '0);

  a_credit_total_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(far_total) <= FarDepth);

  for (genvar v = 0; v < NumVcs; v++) begin : g_credit_bound
    a_credit_vc_bound :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(far_occupancy[v]) <= FarDepth);
  end

  a_fifo_fill_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(spare_count_q) <= SpareDepth && 32'(fill) <= FifoDepth);

  a_fifo_head_first :
  assert property (@(posedge clk) disable iff (!rst_n) !spare_empty |-> head_valid_q);

  a_fifo_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
    32'(rd_ptr_q) < SpareDepth && 32'(wr_ptr_q) < SpareDepth);

  a_egress_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    head_valid_q && !sending |=> head_valid_q && $stable(
      out_flit_o
  ));

  a_egress_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_flit_o
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
