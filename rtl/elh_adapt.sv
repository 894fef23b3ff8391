// ============================================================================
// elh_adapt.sv : UGAL choice between minimal and non-minimal ports
// ============================================================================

module elh_adapt #(
    parameter  elh_pkg::cfg_t Cfg  = elh_pkg::CfgDefault,
    /* verilator lint_off UNUSEDPARAM */
    // Names the instance in assertion messages only.
    parameter  int unsigned   Port = 0,
    /* verilator lint_on UNUSEDPARAM */
    localparam int unsigned   P    = Cfg.num_ports
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  logic                                         valid_i,
    input  logic                                         ordered_i,
    input  logic                                         eligible_i,
    input  logic                [elh_pkg::PortWidth-1:0] min_port_i,
    input  logic                                         min_bad_i,
    input  elh_pkg::cand_t                               cand_i    [2],
    input  elh_pkg::status_t                             status_i  [P],
    input  elh_pkg::adapt_cfg_t                          cfg_i,
    output logic                                         divert_o,
    output logic                                         pick_o,
    output logic                                         restore_o
);

  import elh_pkg::*;

  // --------------------------------------------------------------------------
  // Sizes and cost terms
  // --------------------------------------------------------------------------
  localparam int unsigned PortIdxW = P > 1 ? $clog2(P) : 1;

  typedef logic [CostSumWidth-1:0] sum_t;

  /* verilator lint_off UNUSEDSIGNAL */
  // Each term reads its own fields of the status word.
  function automatic sum_t queue_term(status_t status, logic [3:0] weight);
    return sum_t'(status.backlog) + sum_t'(weight) * sum_t'(status.hint);
  endfunction

  // A port that sleeps, wakes, enters sleep or is shed pays the wake term.
  function automatic sum_t wake_term(status_t status, logic [CostWidth-1:0] wake);
    if (status.sleep != SleepAwake || status.shed) begin
      return sum_t'(wake);
    end
    return '0;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // --------------------------------------------------------------------------
  // Candidate side
  // --------------------------------------------------------------------------
  // cand_i and status_i come straight from registers, so this side runs
  // beside the group-table read that produces the minimal port.
  status_t cand_status   [2];
  sum_t    cand_queue    [2];
  sum_t    cand_cost     [2];
  logic    cand_any;
  logic    cheap_pick;
  sum_t    cheap_cost;
  logic    hold_ok       [2];
  logic    hold_any;
  logic    hold_pick;
  sum_t    divert_limit;
  sum_t    restore_limit;

  for (genvar k = 0; k < 2; k++) begin : g_cand
    assign cand_status[k] = status_i[cand_i[k].port[PortIdxW-1:0]];
    assign cand_queue[k]  = queue_term(cand_status[k], cfg_i.hint_weight);
    assign cand_cost[k]   = (cand_queue[k] << 1) + wake_term(cand_status[k], cfg_i.wake_cost);
  end

  assign cand_any      = cand_i[0].valid || cand_i[1].valid;
  assign cheap_pick    = cand_i[1].valid && (!cand_i[0].valid || cand_cost[1] < cand_cost[0]);
  assign cheap_cost    = cheap_pick ? cand_cost[1] : cand_cost[0];
  assign divert_limit  = cheap_cost + sum_t'(cfg_i.divert_threshold);
  assign restore_limit = sum_t'(cfg_i.wake_cost) + sum_t'(cfg_i.divert_threshold);

  // --------------------------------------------------------------------------
  // Minimal side and choice
  // --------------------------------------------------------------------------
  logic    [PortIdxW-1:0] min_idx;
  status_t                min_status;
  sum_t                   min_queue;
  sum_t                   min_wake;
  sum_t                   min_cost;
  logic                   min_over;
  logic                   min_below;
  logic                   steer;
  logic                   restore;
  logic                   restore_q;
  logic    [       P-1:0] hold_q;

  assign min_idx    = min_port_i[PortIdxW-1:0];
  assign min_status = status_i[min_idx];
  assign min_queue  = queue_term(min_status, cfg_i.hint_weight);
  assign min_wake   = wake_term(min_status, cfg_i.wake_cost);
  assign min_cost   = min_queue + min_wake;
  assign min_over   = min_cost > divert_limit;
  // Held ports divert only onto an awake candidate whose first hop is
  // shorter by more than the threshold
  for (genvar k = 0; k < 2; k++) begin : g_hold
    assign hold_ok[k] = cand_i[k].valid && wake_term(
        cand_status[k], cfg_i.wake_cost
    ) == '0 && min_cost > cand_queue[k] + sum_t'(cfg_i.divert_threshold);
  end

  assign hold_any  = hold_ok[0] || hold_ok[1];
  assign hold_pick = hold_ok[1] && (!hold_ok[0] || cand_queue[1] < cand_queue[0]);
  assign steer     = valid_i && !ordered_i && !min_bad_i && cand_any;

  // A hold bit is let go, and is not obeyed, once the port's queue has
  // drained or the port pays a wake term, so a stale bit never keeps packets
  // off a sleeping minimal port.
  assign min_below = min_queue < sum_t'(cfg_i.return_threshold) || min_wake != '0;

  assign divert_o  = steer && (min_over || (hold_q[min_idx] && !min_below && hold_any));
  assign pick_o    = min_over ? cheap_pick : hold_pick;

  // A packet that stays on a port dear enough to justify waking a candidate
  // asks the power controller to restore a shed class.
  assign restore   = valid_i && eligible_i && !min_bad_i && !divert_o && min_cost > restore_limit;

  // --------------------------------------------------------------------------
  // Hysteresis and restore request
  // --------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= '0;
    end else if (valid_i && !min_bad_i) begin
      if (divert_o) begin
        hold_q[min_idx] <= 1'b1;
      end else if (min_below) begin
        hold_q[min_idx] <= 1'b0;
      end
    end
  end

  // The request crosses to the power controller, so it leaves from a flop.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restore_q <= 1'b0;
    end else begin
      restore_q <= restore;
    end
  end

  assign restore_o = restore_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  initial begin
    assert (P <= (1 << PortWidth))
    else $fatal(1, "elh_adapt %0d: port count above the port field", Port);
  end

  // The reset also disables the checks, which is not a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  a_divert_needs_candidate :
  assert property (@(posedge clk) disable iff (!rst_n)
      divert_o |-> valid_i && !ordered_i && !min_bad_i && cand_i[pick_o].valid);
  a_candidate_needs_eligible :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_i && cand_any && !ordered_i |-> eligible_i);
  a_restore_minimal :
  assert property (@(posedge clk) disable iff (!rst_n)
      restore |-> !ordered_i && !divert_o && min_cost > sum_t'(cfg_i.wake_cost));
  a_min_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_i && !min_bad_i |-> 32'(min_port_i) < P);
  a_cand_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      valid_i && cand_any |-> (!cand_i[0].valid || 32'(cand_i[0].port) < P) &&
                              (!cand_i[1].valid || 32'(cand_i[1].port) < P));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
