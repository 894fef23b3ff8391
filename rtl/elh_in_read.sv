// ============================================================================
// elh_in_read.sv : input-port SECDED check and header rewrite
// ============================================================================

module elh_in_read #(
    parameter  elh_pkg::cfg_t Cfg       = elh_pkg::CfgDefault,
    parameter  type           iflit_t   = elh_pkg::iflit_default_t,
    parameter  type           ptr_t     = logic,
    parameter  type           route_t   = logic,
    parameter  int unsigned   DataW     = 256,
    localparam int unsigned   T         = Cfg.tiles_per_side,
    localparam int unsigned   NumVcs    = elh_pkg::NumVcs,
    localparam int unsigned   NumQueues = NumVcs * T,
    localparam int unsigned   NumBanks  = elh_pkg::NumBanks,
    localparam int unsigned   VcWidth   = elh_pkg::VcWidth,
    localparam int unsigned   AgeWidth  = elh_pkg::AgeWidth,
    localparam int unsigned   ColW      = T > 1 ? $clog2(T) : 1,
    localparam int unsigned   QueueW    = $clog2(NumQueues),
    localparam int unsigned   WordW     = DataW + 1 + elh_pkg::secded_check_bits(DataW + 1),
    localparam int unsigned   LenW      = $clog2(elh_pkg::MaxPacketFlits + 1)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          pop_i,
    input  logic          [  VcWidth-1:0] pop_vc_i,
    input  logic          [     ColW-1:0] pop_col_i,
    input  ptr_t                          pop_ptr_i,
    input  logic                          pop_first_i,
    input  logic                          pop_last_i,
    input  logic          [ AgeWidth-1:0] pop_age_i,
    input  logic                          pop_discard_i,
    input  logic                          pop_reserve_i,
    input  logic                          pop_held_i,
    input  logic          [     LenW-1:0] pop_rest_i,
    input  logic                          cut_i,
    input  logic          [  VcWidth-1:0] cut_vc_i,
    input  logic                          cut_first_i,
    input  logic                          cut_last_i,
    input  logic          [     ColW-1:0] cut_col_i,
    input  logic          [ AgeWidth-1:0] cut_age_i,
    input  logic          [    DataW-1:0] cut_data_i,
    input  logic                          cut_poison_i,
    input  route_t                        cut_route_i,
    input  logic          [    WordW-1:0] bank_rdata_i     [NumBanks],
    input  route_t                        route_rdata_i    [NumBanks],
    output logic                          row_valid_o,
    output iflit_t                        row_flit_o,
    output logic                          read_valid_o,
    output logic          [  VcWidth-1:0] read_vc_o,
    output logic          [     ColW-1:0] read_col_o,
    output logic          [NumQueues-1:0] drop_o,
    output logic                          squash_o,
    output logic          [     ColW-1:0] squash_col_o,
    output logic                          restore_o,
    output logic                          give_o,
    output logic          [  VcWidth-1:0] give_vc_o,
    output logic          [     ColW-1:0] give_col_o,
    output logic          [     LenW-1:0] give_count_o,
    output logic                          unlock_o,
    output elh_pkg::sel_t                 release_o,
    output logic                          ecc_corrected_o,
    output logic                          ecc_uncorrected_o,
    output ptr_t                          ecc_ptr_o
);

  import elh_pkg::*;

  // --------------------------------------------------------------------------
  // Read stage
  // --------------------------------------------------------------------------
  logic                   pop_read;
  logic                   check_valid_q;
  logic                   check_cut_q;
  logic   [    DataW-1:0] cut_data_q;
  logic                   cut_poison_q;
  route_t                 cut_route_q;
  ptr_t                   check_ptr_q;
  logic   [  VcWidth-1:0] check_vc_q;
  logic                   check_first_q;
  logic                   check_last_q;
  logic   [     ColW-1:0] check_col_q;
  logic   [ AgeWidth-1:0] check_age_q;
  logic                   check_mark_q;
  logic                   check_held_q;
  logic   [     LenW-1:0] check_rest_q;
  route_t                 check_route;
  logic   [NumQueues-1:0] drop_q;

  assign pop_read = pop_i && !pop_discard_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid_q <= 1'b0;
      check_cut_q   <= 1'b0;
      check_held_q  <= 1'b0;
    end else begin
      check_valid_q <= pop_read || cut_i;
      check_cut_q   <= cut_i;
      check_held_q  <= pop_read && pop_held_i;
    end
  end

  // A grant and a cut-through never meet, so the cut-through takes the read
  // stage's registers, and its word and route come from their own.
  always_ff @(posedge clk) begin
    if (pop_read) begin
      check_ptr_q   <= pop_ptr_i;
      check_vc_q    <= pop_vc_i;
      check_first_q <= pop_first_i;
      check_last_q  <= pop_last_i;
      check_col_q   <= pop_col_i;
      check_age_q   <= pop_age_i;
      check_mark_q  <= pop_reserve_i;
      check_rest_q  <= pop_rest_i;
    end else if (cut_i) begin
      check_vc_q    <= cut_vc_i;
      check_first_q <= cut_first_i;
      check_last_q  <= cut_last_i;
      check_col_q   <= cut_col_i;
      check_age_q   <= cut_age_i;
      check_mark_q  <= 1'b0;
    end
    if (cut_i) begin
      cut_data_q   <= cut_data_i;
      cut_poison_q <= cut_poison_i;
    end
    if (cut_i && cut_first_i) begin
      cut_route_q <= cut_route_i;
    end
  end

  // --------------------------------------------------------------------------
  // Check and rewrite
  // --------------------------------------------------------------------------
  logic   [DataW:0] decoded;
  logic   [DataW:0] corrected;
  logic             single_found;
  logic             double_found;
  logic             single_error;
  logic             double_error;
  logic             squash;
  logic             deliver;
  hdr_t             rebuilt;
  iflit_t           row_flit;

  elh_secded_dec #(
      .DataWidth(DataW + 1)
  ) u_decode (
      .code_i(bank_rdata_i[check_ptr_q.bank]),
      .data_o(decoded),
      .sbe_o (single_found),
      .dbe_o (double_found)
  );

  // A flit that cut through comes from flops and has no check bits
  assign corrected    = check_cut_q ? {cut_poison_q, cut_data_q} : decoded;
  assign single_error = single_found && !check_cut_q;
  assign double_error = double_found && !check_cut_q;

  // Route of the packet being read from each queue. A flit that is not a
  // head needs only the output port and VC of its packet.
  typedef struct packed {
    logic [PortWidth-1:0] port;
    logic [VcWidth-1:0]   vc;
  } follow_t;

  logic    [QueueW-1:0] check_queue;
  follow_t              follow_q    [NumQueues];

  assign check_queue = {check_vc_q, check_col_q};

  // A flit of the failing packet's queue read right behind it is squashed.
  assign squash = check_valid_q && drop_q[check_queue] && !check_first_q;
  assign deliver = check_valid_q && !squash;

  always_comb begin
    if (!check_first_q) begin
      check_route      = '0;
      check_route.port = follow_q[check_queue].port;
      check_route.vc   = follow_q[check_queue].vc;
    end else if (check_cut_q) begin
      check_route = cut_route_q;
    end else begin
      check_route = route_rdata_i[check_ptr_q.bank];
    end
  end

  always_ff @(posedge clk) begin
    if (check_valid_q && check_first_q) begin
      follow_q[check_queue].port <= check_route.port;
      follow_q[check_queue].vc   <= check_route.vc;
    end
  end

  always_comb begin
    rebuilt             = '0;
    rebuilt.inter_group = check_route.inter_group;
    rebuilt.nonmin      = check_route.nonmin;
    rebuilt.ordered     = check_route.ordered;
    rebuilt.tclass      = check_route.vc[VcWidth-1];
    rebuilt.group       = check_route.group;
    rebuilt.router      = check_route.router;
    rebuilt.endpoint    = check_route.endpoint;
  end

  logic [DataW-1:0] rebuilt_data;

  if (DataW > HdrCeBit) begin : g_marks
    always_comb begin
      rebuilt_data            = DataW'(rebuilt);
      rebuilt_data[HdrEctBit] = check_route.ect;
      rebuilt_data[HdrCeBit]  = check_route.ce;
    end
  end else begin : g_no_marks
    assign rebuilt_data = DataW'(rebuilt);
  end

  always_comb begin
    row_flit             = '0;
    row_flit.pkt_credit  = check_first_q && check_mark_q;
    row_flit.age         = check_age_q;
    row_flit.out_port    = check_route.port;
    row_flit.in_vc       = check_vc_q;
    row_flit.flit.vc     = check_route.vc;
    row_flit.flit.head   = check_first_q;
    row_flit.flit.tail   = check_last_q || double_error;
    row_flit.flit.poison = corrected[DataW] || double_error;
    row_flit.flit.data   = corrected[DataW-1:0];
    if (check_first_q) begin
      if (double_error) begin
        row_flit.flit.data = rebuilt_data;
      end else begin
        row_flit.flit.data[HdrNonminBit]            = check_route.nonmin;
        row_flit.flit.data[HdrInterLsb+:GroupWidth] = check_route.inter_group;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_valid_o <= 1'b0;
    end else begin
      row_valid_o <= deliver;
    end
  end

  always_ff @(posedge clk) begin
    if (deliver) begin
      row_flit_o <= row_flit;
    end
  end

  // --------------------------------------------------------------------------
  // Packet discard state per queue
  // --------------------------------------------------------------------------
  // The state covers only flits that are not heads, so a head behind the
  // failing packet is handled by its own route result.
  logic [QueueW-1:0] pop_queue;
  logic              fail;

  assign pop_queue = {pop_vc_i, pop_col_i};
  assign fail      = deliver && double_error && !check_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_q <= '0;
    end else begin
      for (int unsigned q = 0; q < NumQueues; q++) begin
        if (pop_i && pop_queue == QueueW'(q) && (pop_first_i || (pop_discard_i && pop_last_i))) begin
          drop_q[q] <= 1'b0;
        end
        if (squash && check_queue == QueueW'(q) && check_last_q) begin
          drop_q[q] <= 1'b0;
        end
        if (pop_i && pop_queue == QueueW'(q) && pop_first_i && pop_discard_i && !pop_last_i) begin
          drop_q[q] <= 1'b1;
        end
        if (fail && check_queue == QueueW'(q)) begin
          drop_q[q] <= 1'b1;
        end
      end
    end
  end

  // A reserved packet cut short gives back the credits of its flits behind
  // the failing one in the next cycle, and its squashed flit restores none.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      give_o <= 1'b0;
    end else begin
      give_o <= unlock_o;
    end
  end

  always_ff @(posedge clk) begin
    if (unlock_o) begin
      give_vc_o    <= check_vc_q;
      give_col_o   <= check_col_q;
      give_count_o <= check_rest_q;
    end
  end

  // --------------------------------------------------------------------------
  // Release of committed flits
  // --------------------------------------------------------------------------
  // A packet discarded behind a double-bit error was committed, one behind a
  // route miss or a level error never was. The discard release waits one
  // cycle longer than a squash, so the two never meet. A squash comes one
  // cycle after a read or a cut-through, and neither shares a cycle with a
  // discard grant.
  logic [NumQueues-1:0] drop_counted_q;
  logic                 discard_counted_q;
  logic [   QueueW-1:0] discard_queue_q;
  logic [   QueueW-1:0] release_queue;
  logic                 release_valid_q;
  logic [PortWidth-1:0] release_port_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_counted_q    <= '0;
      discard_counted_q <= 1'b0;
      release_valid_q   <= 1'b0;
    end else begin
      for (int unsigned q = 0; q < NumQueues; q++) begin
        if (pop_i && pop_queue == QueueW'(q) && pop_first_i && pop_discard_i) begin
          drop_counted_q[q] <= 1'b0;
        end
        if (fail && check_queue == QueueW'(q)) begin
          drop_counted_q[q] <= 1'b1;
        end
      end
      discard_counted_q <= pop_i && pop_discard_i && !pop_first_i && drop_counted_q[pop_queue];
      release_valid_q   <= squash || discard_counted_q;
    end
  end

  assign release_queue = squash ? check_queue : discard_queue_q;

  always_ff @(posedge clk) begin
    if (pop_i) begin
      discard_queue_q <= pop_queue;
    end
    release_port_q <= follow_q[release_queue].port;
  end

  assign release_o.valid   = release_valid_q;
  assign release_o.port    = release_port_q;

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign read_valid_o      = check_valid_q && !check_cut_q;
  assign read_vc_o         = check_vc_q;
  assign read_col_o        = check_col_q;
  assign drop_o            = drop_q;
  assign squash_o          = squash;
  assign squash_col_o      = check_col_q;
  assign restore_o         = squash && !check_held_q;
  assign unlock_o          = fail && check_held_q;
  assign ecc_corrected_o   = deliver && single_error;
  assign ecc_uncorrected_o = deliver && double_error;
  assign ecc_ptr_o         = check_ptr_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The reset also disables the checks, which is not a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  logic [NumQueues-1:0] route_known_q;
  logic [NumQueues-1:0] failed_q;

  // Queues whose packet failed, from the decode outcome alone
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      route_known_q <= '0;
      failed_q      <= '0;
    end else begin
      if (check_valid_q && check_first_q) begin
        route_known_q[check_queue] <= 1'b1;
      end
      if (check_valid_q && check_last_q) begin
        failed_q[check_queue] <= 1'b0;
      end
      if (pop_i && pop_discard_i && pop_last_i) begin
        failed_q[pop_queue] <= 1'b0;
      end
      if (fail) begin
        failed_q[check_queue] <= 1'b1;
      end
    end
  end

  a_head_not_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_valid_q && check_first_q |-> !drop_q[check_queue]);
  a_cut_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(cut_i && pop_i));
  a_route_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_valid_q && !check_first_q |-> route_known_q[check_queue]);
  a_give_rest :
  assert property (@(posedge clk) disable iff (!rst_n) unlock_o |-> check_rest_q != '0);
  a_held_rest :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_valid_q && check_held_q && !squash |-> check_last_q == (check_rest_q == '0));
  a_release_apart :
  assert property (@(posedge clk) disable iff (!rst_n) !(squash && discard_counted_q));
  a_squash_counted :
  assert property (@(posedge clk) disable iff (!rst_n) squash |-> drop_counted_q[check_queue]);
  a_squash_failed_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_valid_q && !check_first_q |-> squash == failed_q[check_queue]);
  a_discard_failed_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      pop_i && pop_discard_i && !pop_first_i && drop_counted_q[pop_queue] |-> failed_q[pop_queue]);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
