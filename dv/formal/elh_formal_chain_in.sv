// ============================================================================
// elh_formal_chain_in.sv : input buffer link of the delivery chain
// ============================================================================

module elh_formal_chain_in #(
    parameter  int unsigned   BankDepth = 3,
    parameter  int unsigned   Vcs       = 2,
    parameter  bit            Reduced   = 1'b0,
    localparam elh_pkg::cfg_t Base      = elh_pkg::CfgFormal,
    localparam int unsigned   T         = Base.tiles_per_side,
    localparam int unsigned   ColW      = T > 1 ? $clog2(T) : 1,
    localparam int unsigned   DataBits  = elh_pkg::HdrWidth + 1,
    localparam int unsigned   FlitBits  = elh_pkg::VcWidth + 3 + DataBits
) (
    input logic                                    clk,
    input logic                                    in_valid,
    input logic             [        FlitBits-1:0] in_bits,
    input logic                                    tag,
    input elh_pkg::role_e                          role,
    input elh_pkg::tbl_wr_t                        route,
    input logic                                    sweep,
    input logic                                    crd_valid[T],
    input logic             [elh_pkg::VcWidth-1:0] crd_vc   [T]
);

  import elh_pkg::*;

  // Bank power and the adaptive choice are left out, the banks are cut to
  // three entries each, and the link sends on the first two VCs only. The
  // reduced model also holds the payload at zero but for the tag, sends
  // single-flit packets without a sweep and fixes the local role.
  localparam cfg_t Cfg = '{
      num_ports: Base.num_ports,
      tiles_per_side: Base.tiles_per_side,
      num_groups: Base.num_groups,
      routers_per_group: Base.routers_per_group,
      endpoints_per_router: Base.endpoints_per_router,
      bank_depth: BankDepth,
      row_buf_depth: Base.row_buf_depth,
      col_buf_depth: Base.col_buf_depth,
      egress_fifo_depth: Base.egress_fifo_depth,
      far_buf_depth: Base.far_buf_depth,
      data_width: Base.data_width,
      en_nonminimal: 1'b0,
      en_sleep: 1'b0,
      en_counters: Base.en_counters
  };
  localparam int unsigned P = Cfg.num_ports;
  localparam int unsigned BufDepth = in_buf_depth(BankDepth);
  localparam int unsigned RowDepth = Cfg.row_buf_depth;
  localparam int unsigned CountW = $clog2(BufDepth + 1);
  localparam int unsigned RowCntW = $clog2(RowDepth + 1);
  localparam int unsigned QueueW = $clog2(NumVcs * T);
  localparam int unsigned PtrW = $clog2(NumBanks) + (BankDepth > 1 ? $clog2(BankDepth) : 1);
  // The tag is the data bit above the header
  localparam int unsigned TagBit = HdrWidth;
  localparam int unsigned VcLimit = BufDepth - NumVcs + 1;

  typedef logic [VcWidth-1:0] vc_t;
  typedef logic [ColW-1:0] col_t;
  typedef logic [QueueW-1:0] queue_t;

  typedef struct packed {
    logic [VcWidth-1:0]  vc;
    logic                head;
    logic                tail;
    logic                poison;
    logic [DataBits-1:0] data;
  } flit_t;

  typedef struct packed {
    logic                 pkt_credit;
    logic [AgeWidth-1:0]  age;
    logic [PortWidth-1:0] out_port;
    logic [VcWidth-1:0]   in_vc;
    flit_t                flit;
  } iflit_t;

  // Header bits that the read stage rewrites in a head
  localparam logic [DataBits-1:0] Rewritten =
      (DataBits'(1) << HdrNonminBit) | (((DataBits'(1) << GroupWidth) - 1'b1) << HdrInterLsb);

  // --------------------------------------------------------------------------
  // Reset in the first cycle
  // --------------------------------------------------------------------------
  logic rst_n;
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  role_e role_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      role_q <= Reduced ? RoleLocal : role;
    end
  end

  // --------------------------------------------------------------------------
  // Input port 0
  // --------------------------------------------------------------------------
  logic                       chosen_q;
  logic                       tagging;
  flit_t                      in_flit;
  logic                       in_ready;
  crd_t                       crd;
  port_cfg_t                  port_cfg    [P];
  port_cost_t                 cost        [P];
  logic                       row_valid;
  iflit_t                     row_flit;
  crd_t                       row_crd     [T];
  sel_t                       sel;
  logic                       restore;
  sel_t                       commit;
  sel_t                       release_sel;
  in_event_t                  event_out;
  in_scan_t                   scan;
  /* verilator lint_off UNUSEDSIGNAL */
  tbl_rd_rsp_t                tbl_rd_rsp;
  logic                       copy_busy;
  logic                       sweep_busy;
  logic        [NumBanks-1:0] bank_awake;
  /* verilator lint_on UNUSEDSIGNAL */

  assign tagging = tag && u_in.accept && !chosen_q;

  always_comb begin
    in_flit = flit_t'(in_bits);
    if (Reduced) begin
      in_flit.data = '0;
    end
    in_flit.data[TagBit] = tagging;
    for (int p = 0; p < P; p++) begin
      port_cfg[p]      = '0;
      port_cfg[p].role = role_q;
      cost[p]          = PortCostReset;
    end
  end

  for (genvar c = 0; c < T; c++) begin : g_row_crd
    assign row_crd[c].valid = crd_valid[c];
    assign row_crd[c].vc    = crd_vc[c];
  end

  elh_in_port #(
      .Cfg    (Cfg),
      .flit_t (flit_t),
      .iflit_t(iflit_t),
      .Port   (0)
  ) u_in (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid_i   (in_valid),
      .in_ready_o   (in_ready),
      .in_flit_i    (in_flit),
      .crd_o        (crd),
      .own_i        ('0),
      .port_cfg_i   (port_cfg),
      .tbl_wr_i     (route),
      .tbl_swap_i   (sweep),
      .tbl_rd_req_i ('0),
      .tbl_rd_rsp_o (tbl_rd_rsp),
      .copy_busy_o  (copy_busy),
      .sweep_busy_o (sweep_busy),
      .cost_i       (cost),
      .pwr_cfg_i    (PwrCfgReset),
      .class_awake_i('1),
      .bank_awake_o (bank_awake),
      .sel_o        (sel),
      .restore_o    (restore),
      .commit_o     (commit),
      .release_o    (release_sel),
      .row_valid_o  (row_valid),
      .row_flit_o   (row_flit),
      .row_crd_i    (row_crd),
      .event_o      (event_out),
      .scan_o       (scan)
  );

  // --------------------------------------------------------------------------
  // Sender mirror of the link
  // --------------------------------------------------------------------------
  // It stands for the far credits of the output port at the other end, with a
  // cable of no delay. A delay only holds credits back longer, so a sender
  // behind a cable keeps this rule too.
  logic [NumVcs-1:0] send_ok;
  logic [CountW-1:0] send_occ[NumVcs];
  logic [CountW-1:0] send_total;

  elh_credit_mirror #(
      .Depth (BufDepth),
      .NumVcs(NumVcs)
  ) u_sender (
      .clk        (clk),
      .rst_n      (rst_n),
      .take_i     (u_in.accept),
      .take_vc_i  (in_flit.vc),
      .free_i     (crd.valid),
      .free_vc_i  (crd.vc),
      .ok_o       (send_ok),
      .occupancy_o(send_occ),
      .total_o    (send_total)
  );

  // --------------------------------------------------------------------------
  // Row credit mirrors at the bus input
  // --------------------------------------------------------------------------
  // Each takes when a flit is on the row bus, as the input-end mirror of
  // chain_row does, where the mirror of the port takes at the pop.
  logic [ NumVcs-1:0] near_ok   [T];
  logic [RowCntW-1:0] near_occ  [T] [NumVcs];
  logic [RowCntW-1:0] near_total[T];
  logic [      T-1:0] row_take;

  for (genvar c = 0; c < T; c++) begin : g_near
    assign row_take[c] = row_valid && row_flit.out_port[ColW-1:0] == col_t'(c);

    elh_credit_mirror #(
        .Depth (RowDepth),
        .NumVcs(NumVcs)
    ) u_near (
        .clk        (clk),
        .rst_n      (rst_n),
        .take_i     (row_take[c]),
        .take_vc_i  (row_flit.in_vc),
        .free_i     (row_crd[c].valid),
        .free_vc_i  (row_crd[c].vc),
        .ok_o       (near_ok[c]),
        .occupancy_o(near_occ[c]),
        .total_o    (near_total[c])
    );

  end

  // --------------------------------------------------------------------------
  // Neighbours
  // --------------------------------------------------------------------------
  // The link sends under the credit rule of its sender mirror (link), and the
  // tile returns a row credit only for an entry that it holds (chain_row).
  always_comb begin
    if (rst_n) begin
      if (u_in.accept) begin
        assume (send_ok[in_flit.vc]);
      end
      for (int c = 0; c < T; c++) begin
        if (crd_valid[c]) begin
          assume (near_occ[c][crd_vc[c]] != '0);
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (in_flit.vc < vc_t'(Vcs));

      // Reduced model of the deep tasks
      if (Reduced) begin
        assume (!sweep);
        assume (in_flit.head && in_flit.tail);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Tagged flit
  // --------------------------------------------------------------------------
  // The wrapper follows the tagged flit stage by stage. In the queue it
  // counts the flits ahead of it, which every pop of its queue takes down.
  logic                tracked_q;
  logic                delivered_q;
  logic                dropped_q;
  logic                at_ingress_q;
  logic                at_write_q;
  logic                at_link_q;
  logic                queued_q;
  logic                at_check_q;
  logic                at_row_q;
  flit_t               tagged_q;
  queue_t              tag_queue_q;
  logic   [  PtrW-1:0] tag_ptr_q;
  logic   [CountW-1:0] ahead_q;
  logic                behind_q;
  logic                behind_full_q;
  logic                stalled_q;
  queue_t              link_queue;
  queue_t              pop_queue;
  logic                queue_pop;
  logic                tag_pop;
  logic   [CountW-1:0] link_ahead;

  assign link_queue = {u_in.link_vc, u_in.link_col};
  assign pop_queue  = {u_in.pop_vc, u_in.pop_col};
  assign queue_pop  = queued_q && u_in.pop && pop_queue == tag_queue_q;
  assign tag_pop    = queue_pop && ahead_q == '0;
  assign link_ahead = u_in.count[link_queue] - CountW'(u_in.pop && pop_queue == link_queue);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chosen_q      <= 1'b0;
      tracked_q     <= 1'b0;
      delivered_q   <= 1'b0;
      dropped_q     <= 1'b0;
      at_ingress_q  <= 1'b0;
      at_write_q    <= 1'b0;
      at_link_q     <= 1'b0;
      queued_q      <= 1'b0;
      at_check_q    <= 1'b0;
      at_row_q      <= 1'b0;
      tagged_q      <= '0;
      tag_queue_q   <= '0;
      tag_ptr_q     <= '0;
      ahead_q       <= '0;
      behind_q      <= 1'b0;
      behind_full_q <= 1'b0;
      stalled_q     <= 1'b0;
    end else begin
      at_ingress_q <= tagging;
      at_write_q   <= at_ingress_q && u_in.store;
      at_link_q    <= at_write_q;
      at_check_q   <= (at_link_q && u_in.cut) || tag_pop;
      at_row_q     <= at_check_q;

      if (tagging) begin
        chosen_q  <= 1'b1;
        tracked_q <= 1'b1;
        tagged_q  <= in_flit;
      end
      if (at_ingress_q) begin
        tagged_q.tail   <= u_in.store_tail;
        tagged_q.poison <= u_in.store_poison;
        if (!u_in.store) begin
          tracked_q <= 1'b0;
          dropped_q <= 1'b1;
        end
      end

      if (at_link_q) begin
        tag_queue_q <= link_queue;
      end
      if (at_link_q && !u_in.cut) begin
        queued_q      <= 1'b1;
        tag_ptr_q     <= PtrW'(u_in.link_ptr_q);
        ahead_q       <= link_ahead;
        behind_q      <= link_ahead != '0;
        behind_full_q <= 32'(link_ahead) == VcLimit - 1;
      end else if (tag_pop) begin
        queued_q <= 1'b0;
      end else if (queue_pop) begin
        ahead_q <= ahead_q - 1'b1;
      end
      if (queued_q && !u_in.row_ok[tag_queue_q[ColW-1:0]][tag_queue_q[QueueW-1:ColW]]) begin
        stalled_q <= 1'b1;
      end

      if (at_row_q) begin
        tracked_q   <= 1'b0;
        delivered_q <= 1'b1;
      end
    end
  end

  // Tag bits in the stages of the port
  logic ingress_tag;
  logic write_tag;
  logic link_tag;
  logic check_tag;
  logic row_tag;

  assign ingress_tag = u_in.ingress_valid_q && u_in.ingress_flit_q.data[TagBit];
  assign write_tag   = u_in.write_valid_q && u_in.write_word_q[TagBit];
  assign link_tag    = u_in.link_valid && u_in.link_data_q[TagBit];
  assign check_tag   = u_in.u_read.check_valid_q && u_in.u_read.row_flit.flit.data[TagBit];
  assign row_tag     = row_valid && row_flit.flit.data[TagBit];

  logic [2:0] held_tags;

  assign held_tags = 3'(at_ingress_q) + 3'(at_write_q) + 3'(at_link_q) + 3'(queued_q) +
                     3'(at_check_q) + 3'(at_row_q);

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  // The tagged flit is held exactly once from the link input to the row bus,
  // leaves once, unchanged, behind every earlier flit of its queue, and is
  // dropped only at ingress under a rule other than the credit rule. The row
  // bus side meets the credit rule that chain_row assumes.
  always_comb begin
    if (rst_n) begin
      p_one_copy : assert (held_tags == 3'(tracked_q));
      p_ingress_tag : assert (ingress_tag == at_ingress_q);
      p_write_tag : assert (write_tag == at_write_q);
      p_link_tag : assert (link_tag == at_link_q);
      p_check_tag : assert (check_tag == at_check_q);
      p_once : assert (row_tag == at_row_q);
      p_order : assert (!(queued_q && u_in.pop && PtrW'(u_in.pop_ptr) == tag_ptr_q) || tag_pop);
      p_pop_tag : assert (!tag_pop || (PtrW'(u_in.pop_ptr) == tag_ptr_q && !u_in.pop_discard));
      p_intact :
      assert (!at_row_q || (row_flit.in_vc == tagged_q.vc && row_flit.flit.head == tagged_q.head &&
                            row_flit.flit.tail == tagged_q.tail &&
                            row_flit.flit.poison == tagged_q.poison &&
                            ((row_flit.flit.data ^ tagged_q.data) &
                             ~(tagged_q.head ? Rewritten : '0)) == '0));
      p_column : assert (!at_row_q || row_flit.out_port[ColW-1:0] == tag_queue_q[ColW-1:0]);
      p_no_credit_drop : assert (!(u_in.ingress_valid_q && u_in.drop_no_credit));
      p_no_squash : assert (!u_in.squash && !u_in.ecc_corrected && !u_in.ecc_uncorrected);
      p_row_rule : assert (!row_valid || near_ok[row_flit.out_port[ColW-1:0]][row_flit.in_vc]);
      p_row_port : assert (!row_valid || 32'(row_flit.out_port) < P);
      p_mark_head : assert (!row_valid || !row_flit.pkt_credit || row_flit.flit.head);
      p_return_held : assert (!crd.valid || send_occ[crd.vc] != '0);
      p_free_held : assert (!u_in.leave || u_in.link_occupancy[u_in.leave_vc] != '0);
    end
  end

  always_comb begin
    if (rst_n) begin
      c_delivered : cover (at_row_q);
      c_stall :
      cover (queued_q && stalled_q && !u_in.row_ok[tag_queue_q[ColW-1:0]][tag_queue_q[QueueW-1:ColW]]);
      c_delivered_stalled : cover (at_row_q && behind_q && stalled_q);
      c_delivered_full : cover (at_row_q && behind_full_q && stalled_q);
      if (!Reduced) begin
        c_dropped : cover (dropped_q);
      end
    end
  end

endmodule
