// ============================================================================
// elh_in_link.sv : input-port link stage and cut-through decision
// ============================================================================

module elh_in_link #(
    parameter  elh_pkg::cfg_t Cfg       = elh_pkg::CfgDefault,
    parameter  int unsigned   Port      = 0,
    parameter  type           route_t   = logic,
    parameter  type           front_t   = logic,
    localparam int unsigned   P         = Cfg.num_ports,
    localparam int unsigned   T         = Cfg.tiles_per_side,
    localparam int unsigned   NumVcs    = elh_pkg::NumVcs,
    localparam int unsigned   NumQueues = NumVcs * T,
    localparam int unsigned   VcWidth   = elh_pkg::VcWidth,
    localparam int unsigned   AgeWidth  = elh_pkg::AgeWidth,
    localparam int unsigned   PortWidth = elh_pkg::PortWidth,
    localparam int unsigned   ColW      = T > 1 ? $clog2(T) : 1
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                write_valid_i,
    input  logic                [  VcWidth-1:0] write_vc_i,
    input  logic                                write_head_i,
    input  logic                                write_tail_i,
    input  logic                [ AgeWidth-1:0] write_age_i,
    input  elh_pkg::hdr_t                       write_hdr_i,
    input  logic                [          1:0] write_marks_i,
    input  logic                                route_valid_i,
    input  logic                [PortWidth-1:0] route_port_i,
    input  logic                [  VcWidth-1:0] route_vc_i,
    input  logic                                route_miss_i,
    input  logic                                route_level_err_i,
    input  logic                                route_nonmin_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Read whole only by the adaptive choice, which a build without
    // non-minimal routing leaves out.
    input  elh_pkg::cand_t                      route_cand_i     [        2],
    input  logic                                route_eligible_i,
    input  elh_pkg::port_cost_t                 cost_i           [        P],
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                pop_i,
    input  logic                [NumQueues-1:0] empty_i,
    input  logic                [   NumVcs-1:0] vc_empty_i,
    input  logic                [NumQueues-1:0] drop_i,
    input  logic                [   NumVcs-1:0] row_ok_i         [        T],
    input  logic                [        T-1:0] column_wanted_i,
    input  logic                [ AgeWidth-1:0] follow_age_i     [NumQueues],
    output logic                                link_valid_o,
    output logic                [  VcWidth-1:0] link_vc_o,
    output logic                [     ColW-1:0] link_col_o,
    output front_t                              link_front_o,
    output route_t                              link_route_o,
    output logic                                divert_o,
    output logic                                restore_o,
    output elh_pkg::sel_t                       sel_o,
    output elh_pkg::sel_t                       commit_o,
    output logic                [   NumVcs-1:0] open_o,
    output logic                [     ColW-1:0] open_col_o       [   NumVcs],
    output logic                                cut_o,
    output logic                [        T-1:0] cut_take_o,
    output logic                [     ColW-1:0] cut_col_o,
    output logic                [ AgeWidth-1:0] cut_age_o
);

  import elh_pkg::*;

  // --------------------------------------------------------------------------
  // Candidate choice stage
  // --------------------------------------------------------------------------
  logic                  link_valid_q;
  logic   [ VcWidth-1:0] link_vc_q;
  logic                  link_head_q;
  logic                  link_tail_q;
  logic   [AgeWidth-1:0] link_age_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // Class and nonmin come from the route result, the reserved bit stays in the
  // stored flit.
  hdr_t                  link_hdr_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic   [         1:0] link_marks_q;
  route_t                chosen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_valid_q <= 1'b0;
    end else begin
      link_valid_q <= write_valid_i;
    end
  end

  always_ff @(posedge clk) begin
    if (write_valid_i) begin
      link_vc_q <= write_vc_i;
      link_head_q <= write_head_i;
      link_tail_q <= write_tail_i;
      link_age_q <= write_age_i;
      link_hdr_q <= write_hdr_i;
      link_marks_q <= write_marks_i;
    end
  end

  logic divert;
  logic pick;

  if (Cfg.en_nonminimal) begin : g_adapt
    elh_adapt #(
        .Cfg (Cfg),
        .Port(Port)
    ) u_adapt (
        .clk       (clk),
        .rst_n     (rst_n),
        .valid_i   (route_valid_i),
        .ordered_i (link_hdr_q.ordered),
        .eligible_i(route_eligible_i),
        .min_port_i(route_port_i),
        .min_bad_i (route_miss_i || route_level_err_i),
        .cand_i    (route_cand_i),
        .cost_i    (cost_i),
        .divert_o  (divert),
        .pick_o    (pick),
        .restore_o (restore_o)
    );
  end else begin : g_minimal
    assign divert = 1'b0;
    assign pick = 1'b0;
    assign restore_o = 1'b0;
  end

  always_comb begin
    chosen             = '0;
    chosen.port        = route_port_i;
    chosen.vc          = route_vc_i;
    chosen.nonmin      = route_nonmin_i;
    chosen.inter_group = link_hdr_q.inter_group;
    chosen.ordered     = link_hdr_q.ordered;
    chosen.group       = link_hdr_q.group;
    chosen.router      = link_hdr_q.router;
    chosen.endpoint    = link_hdr_q.endpoint;
    chosen.ect         = link_marks_q[0];
    chosen.ce          = link_marks_q[1];
    if (divert) begin
      chosen.port        = route_cand_i[pick].port;
      chosen.vc          = route_cand_i[pick].vc;
      chosen.nonmin      = 1'b1;
      chosen.inter_group = route_cand_i[pick].inter_group;
    end
  end

  front_t            link_front;
  logic              head_bad;
  logic   [ColW-1:0] min_col;
  logic   [ColW-1:0] cand_col   [     2];
  logic   [ColW-1:0] head_col;
  logic   [ColW-1:0] open_col_q [NumVcs];
  logic   [ColW-1:0] link_col;

  assign head_bad = route_miss_i || route_level_err_i;

  always_comb begin
    link_front.first = link_head_q;
    link_front.last  = link_tail_q;
    link_front.miss  = route_miss_i;
    link_front.bad   = head_bad;
    link_front.age   = link_age_q;
  end

  // Queue column of the link-stage flit. A head's column comes from the
  // adaptive choice late in the cycle, so the candidates' columns are formed
  // first and the choice only selects.
  assign min_col      = head_bad ? '0 : route_port_i[ColW-1:0];
  assign cand_col[0]  = route_cand_i[0].port[ColW-1:0];
  assign cand_col[1]  = route_cand_i[1].port[ColW-1:0];
  assign head_col     = divert ? cand_col[pick] : min_col;
  assign link_col     = link_head_q ? head_col : open_col_q[link_vc_q];

  assign link_valid_o = link_valid_q;
  assign link_vc_o    = link_vc_q;
  assign link_col_o   = link_col;
  assign link_front_o = link_front;
  assign link_route_o = chosen;
  assign divert_o     = divert;

  // Output port of a routable head, for the port wake. It leaves from a flop
  // because the adaptive choice already fills the link stage.
  sel_t sel_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_q <= '0;
    end else begin
      sel_q.valid <= link_valid_q && link_head_q && !link_front.bad;
      sel_q.port  <= chosen.port;
    end
  end

  assign sel_o = sel_q;

  // --------------------------------------------------------------------------
  // Open packet and commit
  // --------------------------------------------------------------------------
  // The chosen port goes into flops through selects that are known early,
  // because the adaptive choice fills the link stage. The open column is the
  // column of that port, or 0 for a head that is discarded, kept in flops of
  // its own because the read scheduler decodes it for every queue.
  logic [PortWidth-1:0] packet_port_q     [NumVcs];
  logic [   NumVcs-1:0] packet_routable_q;
  logic [   NumVcs-1:0] packet_open_q;
  logic                 commit_valid_q;
  logic [PortWidth-1:0] commit_port_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_routable_q <= '0;
      packet_open_q     <= '0;
      commit_valid_q    <= 1'b0;
      for (int unsigned v = 0; v < NumVcs; v++) begin
        open_col_q[v] <= '0;
      end
    end else if (link_valid_q && link_head_q) begin
      packet_routable_q[link_vc_q] <= !link_front.bad;
      packet_open_q[link_vc_q]     <= !link_tail_q;
      open_col_q[link_vc_q]        <= head_col;
      commit_valid_q               <= !link_front.bad;
    end else begin
      if (link_valid_q && link_tail_q) begin
        packet_open_q[link_vc_q] <= 1'b0;
      end
      commit_valid_q <= link_valid_q && packet_routable_q[link_vc_q];
    end
  end

  always_ff @(posedge clk) begin
    if (link_valid_q && link_head_q) begin
      packet_port_q[link_vc_q] <= chosen.port;
    end
    commit_port_q <= link_head_q ? chosen.port : packet_port_q[link_vc_q];
  end

  assign commit_o.valid = commit_valid_q;
  assign commit_o.port  = commit_port_q;
  assign open_o         = packet_open_q;
  assign open_col_o     = open_col_q;

  // --------------------------------------------------------------------------
  // Cut-through
  // --------------------------------------------------------------------------
  // The column of a head is known only after the adaptive choice, late in
  // the link stage, so its queue, the discard state and the row credit are
  // checked per column for the minimal route and both candidates, and the
  // choice picks one result at the end. A head also needs every queue of its
  // VC empty, so that it leaves only as the one packet of its VC here.
  logic         cut_ready;
  logic         min_free;
  logic [  1:0] cand_free;
  logic         head_free;
  logic         follow_free;
  logic [T-1:0] queue_free;
  logic [T-1:0] column_free;
  logic [T-1:0] min_take;
  logic [T-1:0] cand_take   [2];
  logic [T-1:0] follow_take;
  logic         cut;
  logic [T-1:0] cut_take;

  assign cut_ready = link_valid_q && !pop_i &&
      (link_head_q ? vc_empty_i[link_vc_q] && !head_bad : 1'b1);

  always_comb begin
    for (int unsigned c = 0; c < T; c++) begin
      queue_free[c]   = empty_i[{link_vc_q, ColW'(c)}] && !drop_i[{link_vc_q, ColW'(c)}];
      column_free[c]  = queue_free[c] && row_ok_i[c][link_vc_q] && !column_wanted_i[c];
      min_take[c]     = column_free[c] && min_col == ColW'(c);
      cand_take[0][c] = column_free[c] && cand_col[0] == ColW'(c);
      cand_take[1][c] = column_free[c] && cand_col[1] == ColW'(c);
      follow_take[c]  = column_free[c] && open_col_q[link_vc_q] == ColW'(c);
    end
    if (!cut_ready) begin
      cut_take = '0;
    end else if (!link_head_q) begin
      cut_take = follow_take;
    end else if (divert) begin
      cut_take = cand_take[pick];
    end else begin
      cut_take = min_take;
    end
  end

  // The decision itself picks one bit, not the column vector
  assign min_free     = column_free[min_col];
  assign cand_free[0] = column_free[cand_col[0]];
  assign cand_free[1] = column_free[cand_col[1]];
  assign head_free    = divert ? cand_free[pick] : min_free;
  assign follow_free  = column_free[open_col_q[link_vc_q]];

  assign cut          = cut_ready && (link_head_q ? head_free : follow_free);

  assign cut_o        = cut;
  assign cut_take_o   = cut_take;
  assign cut_col_o    = link_col;
  assign cut_age_o    = link_head_q ? link_age_q : follow_age_i[{link_vc_q, open_col_q[link_vc_q]}];

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The reset also disables the checks, which is not a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  a_route_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      route_valid_i == (link_valid_q && link_head_q));
  a_divert_routed :
  assert property (@(posedge clk) disable iff (!rst_n)
      divert |-> route_valid_i && !route_miss_i && !route_level_err_i);
  a_cut_routed :
  assert property (@(posedge clk) disable iff (!rst_n)
      cut && link_head_q |-> !route_miss_i && !route_level_err_i);
  a_cut_credit :
  assert property (@(posedge clk) disable iff (!rst_n) cut |-> row_ok_i[link_col][link_vc_q]);
  a_cut_column :
  assert property (@(posedge clk) disable iff (!rst_n) cut |-> cut_take == T'(1) << link_col);
  a_cut_no_grant :
  assert property (@(posedge clk) disable iff (!rst_n) cut |-> !pop_i);
  a_cut_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      cut |-> empty_i[{link_vc_q, link_col}] && !drop_i[{link_vc_q, link_col}] &&
              !column_wanted_i[link_col]);
  a_cut_head_alone :
  assert property (@(posedge clk) disable iff (!rst_n) cut && link_head_q |-> vc_empty_i[link_vc_q]);
  a_head_column :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_valid_q && link_head_q |-> link_col == (head_bad ? '0 : chosen.port[ColW-1:0]));

  // Ingress drops every flit whose packet has no stored head, so a flit that
  // is not a head always finds its head's port and column here, and every
  // flit of a packet joins the queue of its head.
  logic [NumVcs-1:0] packet_known_q;
  logic [NumVcs-1:0] model_open_q;
  logic [  ColW-1:0] model_col_q   [NumVcs];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_known_q <= '0;
      model_open_q   <= '0;
    end else if (link_valid_q) begin
      if (link_head_q) begin
        packet_known_q[link_vc_q] <= 1'b1;
        model_col_q[link_vc_q]    <= link_col;
      end
      model_open_q[link_vc_q] <= !link_tail_q;
    end
  end

  a_packet_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_valid_q && !link_head_q |-> link_col == model_col_q[link_vc_q]);
  a_packet_framed :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_valid_q |-> link_head_q == !model_open_q[link_vc_q]);

  a_packet_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_valid_q && !link_head_q |-> packet_known_q[link_vc_q]);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
