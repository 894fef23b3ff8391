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
    /* verilator lint_off UNUSEDSIGNAL */
    // The awake bit is read by the route stage, and each side reads only its
    // own fields.
    input  elh_pkg::port_cost_t                          cost_i    [P],
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                         divert_o,
    output logic                                         pick_o,
    output logic                                         restore_o
);

  import elh_pkg::*;

  localparam int unsigned PortIdxW = P > 1 ? $clog2(P) : 1;

  typedef logic [CostSumWidth-1:0] sum_t;

  // --------------------------------------------------------------------------
  // Candidate side
  // --------------------------------------------------------------------------
  // cand_i comes from registers, so these selects run beside the group-table
  // read that produces the minimal port.
  sum_t       cand_divert_limit[2];
  sum_t       cand_hold_limit  [2];
  logic [1:0] cand_open;
  logic       cand_any;
  logic       open_any;
  logic       cheap_pick;
  logic       open_pick;
  logic       hold_pick;

  for (genvar k = 0; k < 2; k++) begin : g_cand
    assign cand_divert_limit[k] = cost_i[cand_i[k].port[PortIdxW-1:0]].divert_limit;
    assign cand_hold_limit[k]   = cost_i[cand_i[k].port[PortIdxW-1:0]].hold_limit;
    assign cand_open[k]         = cand_i[k].valid && !cost_i[cand_i[k].port[PortIdxW-1:0]].full;
  end

  assign cand_any = cand_i[0].valid || cand_i[1].valid;
  assign cheap_pick = cand_i[1].valid &&
      (!cand_i[0].valid || cand_divert_limit[1] < cand_divert_limit[0]);

  // Cheaper of the candidates below their commit limit
  assign open_any = |cand_open;
  assign open_pick = cand_open[1] && (!cand_open[0] || cand_divert_limit[1] < cand_divert_limit[0]);

  // --------------------------------------------------------------------------
  // Minimal side and choice
  // --------------------------------------------------------------------------
  logic [PortIdxW-1:0] min_idx;
  sum_t                min_cost;
  logic                min_hold_clear;
  logic                min_restore;
  logic                min_full;
  logic [         1:0] over;
  logic                min_over;
  logic [         1:0] hold_ok;
  logic                hold_any;
  logic                hold_divert;
  logic                limit_divert;
  logic                rule_divert;
  logic                steer;
  logic                restore;
  logic                restore_q;
  logic [       P-1:0] hold_q;

  assign min_idx        = min_port_i[PortIdxW-1:0];
  assign min_cost       = cost_i[min_idx].cost;
  assign min_hold_clear = cost_i[min_idx].hold_clear;
  assign min_restore    = cost_i[min_idx].restore;
  assign min_full       = cost_i[min_idx].full;

  for (genvar k = 0; k < 2; k++) begin : g_compare
    assign over[k]    = cand_i[k].valid && min_cost > cand_divert_limit[k];
    assign hold_ok[k] = cand_i[k].valid && min_cost > cand_hold_limit[k];
  end

  assign min_over     = |over;
  assign hold_any     = |hold_ok;
  assign hold_pick    = hold_ok[1] && (!hold_ok[0] || cand_hold_limit[1] < cand_hold_limit[0]);
  assign steer        = valid_i && !ordered_i && !min_bad_i;

  // The first rule goes before the hold rule, and both before the limit
  // rule. A diversion by the limit rule alone still raises the restore
  // request, so only the first two rules withhold it.
  assign hold_divert  = hold_q[min_idx] && !min_hold_clear && hold_any;
  assign limit_divert = min_full && open_any;
  assign rule_divert  = steer && cand_any && (min_over || hold_divert);
  assign divert_o     = rule_divert || (steer && limit_divert);
  assign pick_o       = min_over ? cheap_pick : (hold_divert ? hold_pick : open_pick);
  assign restore      = valid_i && eligible_i && !min_bad_i && !rule_divert && min_restore;

  // --------------------------------------------------------------------------
  // Hysteresis and restore request
  // --------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= '0;
    end else if (valid_i && !min_bad_i) begin
      if (divert_o) begin
        hold_q[min_idx] <= 1'b1;
      end else if (min_hold_clear) begin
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
  a_hold_onto_awake :
  assert property (@(posedge clk) disable iff (!rst_n)
      divert_o && !min_over && hold_divert |-> cand_hold_limit[pick_o] != '1);
  a_limit_onto_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      divert_o && !min_over && !hold_divert |-> min_full && cand_open[pick_o]);
  a_restore_minimal :
  assert property (@(posedge clk) disable iff (!rst_n)
      restore |-> !ordered_i && min_restore && min_cost != '0 &&
                  (!divert_o || (!min_over && !hold_divert)));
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
