// ============================================================================
// elh_status.sv : congestion status network
// ============================================================================

module elh_status #(
    parameter  elh_pkg::cfg_t Cfg   = elh_pkg::CfgDefault,
    localparam int unsigned   P     = Cfg.num_ports,
    localparam int unsigned   HintW = elh_pkg::HintWidth
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  elh_pkg::port_cfg_t              port_cfg_i    [P],
    input  elh_pkg::adapt_cfg_t             adapt_cfg_i,
    input  elh_pkg::status_t                status_i      [P],
    input  elh_pkg::sel_t                   sel_i         [P],
    input  logic                [    P-1:0] head_granted_i,
    input  logic                [      7:0] col_flits_i   [P],
    output elh_pkg::port_cost_t             cost_o        [P],
    output logic                [HintW-1:0] global_hint_o,
    output logic                [      7:0] queue_flits_o [P]
);

  import elh_pkg::*;

  // --------------------------------------------------------------------------
  // Status network
  // --------------------------------------------------------------------------
  // The global hint is the highest backlog level among global ports. With
  // 3-bit levels it is built as one wide OR per level instead of a chain of
  // comparisons across every port.
  status_t                status_stage1_q[P];
  logic    [   HintW-1:0] global_hint;
  logic    [2**HintW-1:1] level_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned p = 0; p < P; p++) begin
        status_stage1_q[p] <= '0;
      end
    end else begin
      for (int unsigned p = 0; p < P; p++) begin
        status_stage1_q[p] <= status_i[p];
      end
    end
  end

  always_comb begin
    level_seen = '0;
    for (int unsigned p = 0; p < P; p++) begin
      for (int unsigned level = 1; level < 2 ** HintW; level++) begin
        if (port_cfg_i[p].role == RoleGlobal && 32'(status_stage1_q[p].backlog[3:1]) >= level) begin
          level_seen[level] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    global_hint = '0;
    for (int unsigned level = 1; level < 2 ** HintW; level++) begin
      if (level_seen[level]) begin
        global_hint = HintW'(level);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      global_hint_o <= '0;
    end else begin
      global_hint_o <= global_hint;
    end
  end

  // --------------------------------------------------------------------------
  // Cost broadcast
  // --------------------------------------------------------------------------
  // Every field is a plain 10-bit sum. The queue term is at most 120 and each
  // ADAPT field at most 255, so the largest, divert_limit, stays at 750.
  typedef logic [CostSumWidth-1:0] sum_t;

  localparam int unsigned ProductW = 4 + HintW;
  localparam int unsigned QueueTermMax = (2 ** BacklogWidth - 1) + 15 * (2 ** HintW - 1);
  localparam int unsigned CostMax = QueueTermMax + 2 ** CostWidth - 1;

  sum_t                      restore_bound;
  logic       [ProductW-1:0] hint_product  [P];
  sum_t                      queue         [P];
  sum_t                      wake          [P];
  logic                      awake         [P];
  port_cost_t                cost_next     [P];

  assign restore_bound = sum_t'(adapt_cfg_i.wake_cost) + sum_t'(adapt_cfg_i.divert_threshold);

  always_comb begin
    for (int unsigned p = 0; p < P; p++) begin
      awake[p] = status_stage1_q[p].sleep == SleepAwake && !status_stage1_q[p].shed;
      hint_product[p] = ProductW'(adapt_cfg_i.hint_weight) * ProductW'(status_stage1_q[p].hint);
      queue[p] = sum_t'(status_stage1_q[p].backlog) + sum_t'(hint_product[p]);
      wake[p] = awake[p] ? '0 : sum_t'(adapt_cfg_i.wake_cost);

      cost_next[p].awake = awake[p];
      cost_next[p].cost = queue[p] + wake[p];
      cost_next[p].divert_limit = (queue[p] << 1) + wake[p] + sum_t'(adapt_cfg_i.divert_threshold);
      cost_next[p].hold_limit = awake[p] ? queue[p] + sum_t'(adapt_cfg_i.divert_threshold) : '1;
      cost_next[p].hold_clear = queue[p] < sum_t'(adapt_cfg_i.return_threshold) || !awake[p];
      cost_next[p].restore = queue[p] + wake[p] > restore_bound;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned p = 0; p < P; p++) begin
        cost_o[p] <= PortCostReset;
      end
    end else begin
      for (int unsigned p = 0; p < P; p++) begin
        cost_o[p] <= cost_next[p];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Routed packets
  // --------------------------------------------------------------------------
  // Packets routed to each output and not yet granted there. Four flits a
  // packet stand in for the queue ahead of the output arbiter, because the
  // column occupancy alone misses packets still held in the input buffers
  // and shows a slow port only after hundreds of packets have been routed to
  // it.
  localparam int unsigned RoutedW = $clog2(P * in_buf_depth(Cfg.bank_depth) + 1);
  localparam int unsigned AddW = $clog2(P + 1);
  localparam int unsigned QueueW = 8;
  localparam int unsigned QueueMax = (1 << QueueW) - 1;

  logic [      P-1:0] routed_hit  [P];
  logic [   AddW-1:0] routed_add_q[P];
  logic [RoutedW-1:0] routed_q    [P];
  logic [RoutedW+1:0] routed_flits[P];

  // One loop level per output keeps the unrolled count under the
  // elaborator's limit at 64 ports.
  for (genvar o = 0; o < P; o++) begin : g_routed_hit
    always_comb begin
      for (int unsigned i = 0; i < P; i++) begin
        routed_hit[o][i] = sel_i[i].valid && 32'(sel_i[i].port) == o;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned o = 0; o < P; o++) begin
        routed_add_q[o] <= '0;
        routed_q[o]     <= '0;
      end
    end else begin
      for (int unsigned o = 0; o < P; o++) begin
        routed_add_q[o] <= AddW'($countones(routed_hit[o]));
        routed_q[o]     <= routed_q[o] + RoutedW'(routed_add_q[o]) - RoutedW'(head_granted_i[o]);
      end
    end
  end

  always_comb begin
    for (int unsigned o = 0; o < P; o++) begin
      routed_flits[o] = {routed_q[o], 2'b00};
      if (routed_flits[o] > (RoutedW + 2)'(QueueMax)) begin
        queue_flits_o[o] = QueueW'(QueueMax);
      end else if (QueueW'(routed_flits[o]) > col_flits_i[o]) begin
        queue_flits_o[o] = QueueW'(routed_flits[o]);
      end else begin
        queue_flits_o[o] = col_flits_i[o];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The reset also disables the checks, which is not a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  for (genvar o = 0; o < P; o++) begin : g_routed_check
    // Every routed head is granted once at its output, never before the
    // count has taken it.
    a_routed_grant :
    assert property (@(posedge clk) disable iff (!rst_n) head_granted_i[o] |-> routed_q[o] != '0);

    // No field wraps, and a port that is not awake never qualifies under the
    // hold rule.
    a_cost_no_wrap :
    assert property (@(posedge clk) disable iff (!rst_n)
        cost_o[o].cost <= cost_o[o].divert_limit && 32'(cost_o[o].cost) <= CostMax);
    a_asleep_fields :
    assert property (@(posedge clk) disable iff (!rst_n)
        !cost_o[o].awake |-> cost_o[o].hold_clear && cost_o[o].hold_limit == '1);
    a_awake_hold_limit :
    assert property (@(posedge clk) disable iff (!rst_n)
        cost_o[o].awake |-> 32'(cost_o[o].hold_limit) <= CostMax);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
