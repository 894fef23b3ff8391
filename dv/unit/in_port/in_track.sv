// ============================================================================
// in_track.sv : tagged flit from link input to row bus
// ============================================================================

module in_track #(
    parameter elh_pkg::cfg_t Cfg = elh_pkg::CfgDefault,
    parameter type flit_t = elh_pkg::flit_default_t,
    parameter type iflit_t = elh_pkg::iflit_default_t,
    localparam int unsigned T = Cfg.tiles_per_side,
    localparam int unsigned ColW = T > 1 ? $clog2(T) : 1,
    localparam int unsigned QueueW = $clog2(elh_pkg::NumVcs * T),
    localparam int unsigned CountW = $clog2(elh_pkg::in_buf_depth(Cfg.bank_depth) + 1),
    localparam int unsigned PtrW = $clog2(
        elh_pkg::NumBanks
    ) + (Cfg.bank_depth > 1 ? $clog2(
        Cfg.bank_depth
    ) : 1)
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 accept,
    input flit_t                                in_flit,
    input logic                                 ingress_valid,
    input logic                                 store,
    input logic                                 store_tail,
    input logic                                 store_poison,
    input logic          [elh_pkg::VcWidth-1:0] link_vc,
    input logic          [            ColW-1:0] link_col,
    input logic          [            PtrW-1:0] link_ptr,
    input logic                                 cut,
    input logic                                 pop,
    input logic          [elh_pkg::VcWidth-1:0] pop_vc,
    input logic          [            ColW-1:0] pop_col,
    input logic          [            PtrW-1:0] pop_ptr,
    input logic                                 pop_discard,
    input logic          [          CountW-1:0] count        [elh_pkg::NumVcs * T],
    input logic                                 squash,
    input logic                                 uncorrected,
    input logic                                 row_valid,
    input iflit_t                               row_flit,
    input elh_pkg::crd_t                        row_crd      [                  T],
    input elh_pkg::crd_t                        crd
);

  import elh_pkg::*;

  localparam int unsigned RowDepth = Cfg.row_buf_depth;
  localparam int unsigned RowCntW = $clog2(RowDepth + 1);
  localparam int unsigned DataW = $bits(in_flit.data);

  typedef logic [QueueW-1:0] queue_t;
  typedef logic [PtrW-1:0] ptr_t;

  // Header bits that the read stage rewrites in a head
  localparam logic [DataW-1:0] Rewritten =
      (DataW'(1) << HdrNonminBit) | (((DataW'(1) << GroupWidth) - 1'b1) << HdrInterLsb);

  // --------------------------------------------------------------------------
  // Row credit mirrors at the bus input
  // --------------------------------------------------------------------------
  logic [ NumVcs-1:0] near_ok   [T];
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RowCntW-1:0] near_occ  [T] [NumVcs];
  logic [RowCntW-1:0] near_total[T];
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar c = 0; c < T; c++) begin : g_near
    elh_credit_mirror #(
        .Depth (RowDepth),
        .NumVcs(NumVcs)
    ) u_near (
        .clk        (clk),
        .rst_n      (rst_n),
        .take_i     (row_valid && row_flit.out_port[ColW-1:0] == ColW'(c)),
        .take_vc_i  (row_flit.in_vc),
        .free_i     (row_crd[c].valid),
        .free_vc_i  (row_crd[c].vc),
        .ok_o       (near_ok[c]),
        .occupancy_o(near_occ[c]),
        .total_o    (near_total[c])
    );
  end

  // Link credits owed per VC, flits accepted less credits returned
  int owed_q[NumVcs];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '{default: 0};
    end else begin
      for (int v = 0; v < NumVcs; v++) begin
        owed_q[v] <= owed_q[v] + int'(accept && in_flit.vc == VcWidth'(v)) -
            int'(crd.valid && crd.vc == VcWidth'(v));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Tagged flit
  // --------------------------------------------------------------------------
  // A flit is tagged at the link input some cycles after the last one has
  // left or was dropped, and followed stage by stage as in chain_in. A drop,
  // discard or squash ends the tracking.
  logic        tracked_q;
  logic        at_ingress_q;
  logic        at_write_q;
  logic        at_link_q;
  logic        queued_q;
  logic        at_check_q;
  logic        at_row_q;
  logic        uncorrected_q;
  logic        tag_cut_q;
  flit_t       tagged_q;
  queue_t      tag_queue_q;
  ptr_t        tag_ptr_q;
  int unsigned ahead_q;
  int unsigned arm_q;
  int unsigned tracked_total;
  int unsigned delivered_total;
  logic        tagging;
  queue_t      link_queue;
  queue_t      pop_queue;
  logic        queue_pop;
  logic        tag_pop;

  assign tagging    = accept && !tracked_q && arm_q == 0;
  assign link_queue = {link_vc, link_col};
  assign pop_queue  = {pop_vc, pop_col};
  assign queue_pop  = queued_q && pop && pop_queue == tag_queue_q;
  assign tag_pop    = queue_pop && ahead_q == 0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked_q       <= 1'b0;
      at_ingress_q    <= 1'b0;
      at_write_q      <= 1'b0;
      at_link_q       <= 1'b0;
      queued_q        <= 1'b0;
      at_check_q      <= 1'b0;
      at_row_q        <= 1'b0;
      uncorrected_q   <= 1'b0;
      ahead_q         <= 0;
      arm_q           <= 16;
      tracked_total   <= 0;
      delivered_total <= 0;
    end else begin
      if (arm_q != 0 && !tracked_q) arm_q <= arm_q - 1;

      at_ingress_q <= tagging;
      at_write_q   <= at_ingress_q && store;
      at_link_q    <= at_write_q;
      at_check_q   <= (at_link_q && cut) || (tag_pop && !pop_discard);
      if (at_link_q) tag_cut_q <= cut;
      at_row_q      <= at_check_q && !squash;
      uncorrected_q <= at_check_q && uncorrected;

      if (tagging) begin
        tracked_q     <= 1'b1;
        tagged_q      <= in_flit;
        tracked_total <= tracked_total + 1;
      end
      if (at_ingress_q) begin
        tagged_q.tail   <= store_tail;
        tagged_q.poison <= store_poison;
      end
      if (at_link_q) begin
        tag_queue_q <= link_queue;
      end
      if (at_link_q && !cut) begin
        queued_q  <= 1'b1;
        tag_ptr_q <= link_ptr;
        ahead_q   <= int'(count[link_queue]) - int'(pop && pop_queue == link_queue);
      end else if (tag_pop) begin
        queued_q <= 1'b0;
      end else if (queue_pop) begin
        ahead_q <= ahead_q - 1;
      end

      if ((at_ingress_q && !store) || (tag_pop && pop_discard) || (at_check_q && squash) ||
          at_row_q) begin
        tracked_q <= 1'b0;
        arm_q     <= 1 + (tracked_total * 7) % 64;
      end
      if (at_row_q) delivered_total <= delivered_total + 1;
    end
  end

  logic intact;

  always_comb begin
    intact = row_flit.in_vc == tagged_q.vc && row_flit.flit.head == tagged_q.head &&
        row_flit.flit.tail == tagged_q.tail && row_flit.flit.poison == tagged_q.poison &&
        ((row_flit.flit.data ^ tagged_q.data) & ~(tagged_q.head ? Rewritten : '0)) == '0;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  // The reset also disables the checks, which is not a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  a_row_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_valid |-> near_ok[row_flit.out_port[ColW-1:0]][row_flit.in_vc]);
  a_credit_owed :
  assert property (@(posedge clk) disable iff (!rst_n) crd.valid |-> owed_q[crd.vc] > 0);
  a_track_ingress :
  assert property (@(posedge clk) disable iff (!rst_n) at_ingress_q |-> ingress_valid);
  a_track_held :
  assert property (@(posedge clk) disable iff (!rst_n) at_check_q || queued_q |-> tracked_q);
  a_track_pop :
  assert property (@(posedge clk) disable iff (!rst_n) tag_pop |-> pop_ptr == tag_ptr_q);
  a_track_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      queued_q && pop && pop_ptr == tag_ptr_q |-> tag_pop);
  a_track_once :
  assert property (@(posedge clk) disable iff (!rst_n) at_row_q |-> row_valid);
  a_track_intact :
  assert property (@(posedge clk) disable iff (!rst_n) at_row_q && !uncorrected_q |-> intact);
  a_mark_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      row_valid && row_flit.pkt_credit |-> row_flit.flit.head);
  a_track_cut_unmarked :
  assert property (@(posedge clk) disable iff (!rst_n) at_row_q && tag_cut_q |-> !row_flit.pkt_credit);
  a_track_column :
  assert property (@(posedge clk) disable iff (!rst_n)
      at_row_q |-> row_flit.out_port[ColW-1:0] == tag_queue_q[ColW-1:0]);
  /* verilator lint_on SYNCASYNCNET */

endmodule
