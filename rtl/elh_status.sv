// ============================================================================
// elh_status.sv : congestion status network
// ============================================================================

module elh_status #(
    parameter  elh_pkg::cfg_t Cfg     = elh_pkg::CfgDefault,
    localparam int unsigned   P       = Cfg.num_ports,
    localparam int unsigned   HintW   = elh_pkg::HintWidth,
    localparam int unsigned   CommitW = elh_pkg::CommitWidth
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  elh_pkg::port_cfg_t                port_cfg_i    [P],
    input  elh_pkg::adapt_cfg_t               adapt_cfg_i,
    input  elh_pkg::status_t                  status_i      [P],
    input  elh_pkg::sel_t                     commit_i      [P],
    input  elh_pkg::sel_t                     release_i     [P],
    input  logic                [      P-1:0] flit_granted_i,
    input  logic                [CommitW-1:0] commit_limit_i,
    input  logic                [      P-1:0] commit_read_i,
    output elh_pkg::port_cost_t               cost_o        [P],
    output logic                [  HintW-1:0] global_hint_o,
    output logic                [CommitW-1:0] count_o       [P],
    output logic                [CommitW-1:0] peak_o        [P],
    output logic                [        7:0] queue_flits_o [P]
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
  // Committed count
  // --------------------------------------------------------------------------
  // Each input port number is decoded once, in two halves of three bits, so
  // every (input, output) pair costs one AND gate for commits and one for
  // releases.
  localparam int unsigned AddW = $clog2(P + 1);
  localparam int unsigned QueueW = 8;
  localparam int unsigned QueueMax = (1 << QueueW) - 1;
  localparam int unsigned HalfW = PortWidth / 2;
  localparam int unsigned Ways = 1 << HalfW;

  typedef logic [CommitW-1:0] count_t;

  logic   [Ways-1:0] commit_low   [P];
  logic   [Ways-1:0] commit_high  [P];
  logic   [Ways-1:0] release_low  [P];
  logic   [Ways-1:0] release_high [P];
  logic   [   P-1:0] commit_hit   [P];
  logic   [   P-1:0] release_hit  [P];
  logic   [AddW-1:0] commit_add_q [P];
  logic   [AddW-1:0] release_add_q[P];
  count_t            count_q      [P];
  count_t            peak_q       [P];

  always_comb begin
    for (int unsigned i = 0; i < P; i++) begin
      commit_low[i] = '0;
      commit_high[i] = '0;
      release_low[i] = '0;
      release_high[i] = '0;
      commit_low[i][commit_i[i].port[HalfW-1:0]] = 1'b1;
      commit_high[i][commit_i[i].port[PortWidth-1:HalfW]] = commit_i[i].valid;
      release_low[i][release_i[i].port[HalfW-1:0]] = 1'b1;
      release_high[i][release_i[i].port[PortWidth-1:HalfW]] = release_i[i].valid;
    end
  end

  // One loop level per output keeps the unrolled count under the
  // elaborator's limit at 64 ports.
  for (genvar o = 0; o < P; o++) begin : g_count_hit
    always_comb begin
      for (int unsigned i = 0; i < P; i++) begin
        commit_hit[o][i]  = commit_high[i][o/Ways] && commit_low[i][o%Ways];
        release_hit[o][i] = release_high[i][o/Ways] && release_low[i][o%Ways];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned o = 0; o < P; o++) begin
        commit_add_q[o]  <= '0;
        release_add_q[o] <= '0;
        count_q[o]       <= '0;
      end
    end else begin
      for (int unsigned o = 0; o < P; o++) begin
        commit_add_q[o] <= AddW'($countones(commit_hit[o]));
        release_add_q[o] <= AddW'($countones(release_hit[o]));
        count_q[o]       <= count_q[o] + CommitW'(commit_add_q[o]) - CommitW'(release_add_q[o])
            - CommitW'(flit_granted_i[o]);
      end
    end
  end

  // Peak since the last read
  // A read returns the peak with the count of its own cycle, and the next
  // peak starts from that count.
  always_comb begin
    for (int unsigned o = 0; o < P; o++) begin
      peak_o[o] = peak_q[o] > count_q[o] ? peak_q[o] : count_q[o];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned o = 0; o < P; o++) begin
        peak_q[o] <= '0;
      end
    end else begin
      for (int unsigned o = 0; o < P; o++) begin
        peak_q[o] <= commit_read_i[o] ? count_q[o] : peak_o[o];
      end
    end
  end

  always_comb begin
    for (int unsigned o = 0; o < P; o++) begin
      count_o[o] = count_q[o];
      if (count_q[o] > CommitW'(QueueMax)) begin
        queue_flits_o[o] = QueueW'(QueueMax);
      end else begin
        queue_flits_o[o] = QueueW'(count_q[o]);
      end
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
      cost_next[p].full = count_q[p] >= commit_limit_i;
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
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The reset also disables the checks, which is not a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  for (genvar o = 0; o < P; o++) begin : g_count_check
    logic   [CommitW+1:0] count_gain;
    logic   [CommitW+1:0] count_loss;
    count_t               count_prev_q;
    count_t               limit_prev_q;

    assign count_gain = (CommitW + 2)'(count_q[o]) + (CommitW + 2)'(commit_add_q[o]);
    assign count_loss = (CommitW + 2)'(release_add_q[o]) + (CommitW + 2)'(flit_granted_i[o]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_prev_q <= '0;
        limit_prev_q <= '1;
      end else begin
        count_prev_q <= count_q[o];
        limit_prev_q <= commit_limit_i;
      end
    end

    // A grant or a release never meets a count of 0 net of the flits added
    // in its cycle, and no count passes its 16 bits.
    a_count_floor :
    assert property (@(posedge clk) disable iff (!rst_n) count_gain >= count_loss);
    a_count_ceiling :
    assert property (@(posedge clk) disable iff (!rst_n)
        count_gain - count_loss <= (CommitW + 2)'(count_t'('1)));

    // The full bit follows the count and limit of the cycle before. The
    // limit seen before the first cycle is taken as the largest, because the
    // broadcast leaves reset with the bit clear.
    a_full_follows_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        cost_o[o].full == (count_prev_q >= limit_prev_q));
    a_peak_covers_count :
    assert property (@(posedge clk) disable iff (!rst_n) peak_o[o] >= count_o[o]);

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
