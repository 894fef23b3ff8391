// ============================================================================
// elh_mark.sv : congestion mark decision and its draw
// ============================================================================

module elh_mark #(
    parameter int unsigned Port = 0
) (
    input  logic                                             clk,
    input  logic                                             rst_n,
    input  elh_pkg::mark_cfg_t                               cfg_i,
    input  logic               [elh_pkg::MarkQueueWidth-1:0] queue_i,
    output logic                                             mark_o,
    output logic               [ elh_pkg::MarkDrawWidth-1:0] draw_o
);

  import elh_pkg::*;

  // --------------------------------------------------------------------------
  // Draw
  // --------------------------------------------------------------------------
  // Galois LFSR of x^32 + x^22 + x^2 + x + 1, advanced 32 steps a cycle. The
  // seed of port p lies p x 2^26 steps after StartState, so the draws of one
  // port repeat those of another only after about 2^21 cycles.
  localparam int unsigned LfsrWidth = 32;
  localparam logic [LfsrWidth-1:0] Taps = 32'h0040_0007;
  localparam logic [LfsrWidth-1:0] StartState = 32'h0000_0001;
  localparam int unsigned StepsPerCycle = 32;
  localparam int unsigned PortSpacingLog2 = 26;

  typedef logic [LfsrWidth-1:0][LfsrWidth-1:0] matrix_t;

  function automatic logic [LfsrWidth-1:0] lfsr_step(logic [LfsrWidth-1:0] state);
    return {state[LfsrWidth-2:0], 1'b0} ^ (state[LfsrWidth-1] ? Taps : '0);
  endfunction

  // Column j of a matrix is the image of state bit j
  function automatic logic [LfsrWidth-1:0] apply(matrix_t m, logic [LfsrWidth-1:0] v);
    logic [LfsrWidth-1:0] result = '0;
    for (int j = 0; j < LfsrWidth; j++) begin
      if (v[j]) result ^= m[j];
    end
    return result;
  endfunction

  function automatic matrix_t product(matrix_t a, matrix_t b);
    matrix_t result;
    for (int j = 0; j < LfsrWidth; j++) result[j] = apply(a, b[j]);
    return result;
  endfunction

  function automatic matrix_t step_matrix();
    matrix_t result;
    for (int j = 0; j < LfsrWidth; j++) result[j] = lfsr_step(LfsrWidth'(1) << j);
    return result;
  endfunction

  function automatic matrix_t power_of_two(int unsigned exponent_log2);
    matrix_t result = step_matrix();
    for (int i = 0; i < exponent_log2; i++) result = product(result, result);
    return result;
  endfunction

  // Row i holds the state bits that feed bit i of the next state
  function automatic matrix_t transpose(matrix_t m);
    matrix_t result;
    for (int i = 0; i < LfsrWidth; i++) begin
      for (int j = 0; j < LfsrWidth; j++) result[i][j] = m[j][i];
    end
    return result;
  endfunction

  function automatic logic [LfsrWidth-1:0] port_seed(int unsigned port);
    matrix_t                 jump = power_of_two(PortSpacingLog2);
    logic    [LfsrWidth-1:0] state = StartState;
    for (int unsigned i = 0; i < port; i++) state = apply(jump, state);
    return state;
  endfunction

  localparam matrix_t AdvanceRows = transpose(power_of_two($clog2(StepsPerCycle)));
  localparam logic [LfsrWidth-1:0] Seed = port_seed(Port);

  logic [LfsrWidth-1:0] lfsr_q;
  logic [LfsrWidth-1:0] lfsr_next;

  for (genvar i = 0; i < LfsrWidth; i++) begin : g_advance
    assign lfsr_next[i] = ^(lfsr_q & AdvanceRows[i]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lfsr_q <= Seed;
    end else begin
      lfsr_q <= lfsr_next;
    end
  end

  assign draw_o = lfsr_q[MarkDrawWidth-1:0];

  // --------------------------------------------------------------------------
  // Thresholds
  // --------------------------------------------------------------------------
  logic                      active_q;
  logic                      full_q;
  logic [MarkQueueWidth-1:0] excess_q;
  logic [MarkSlopeWidth-1:0] slope_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      full_q   <= 1'b0;
      excess_q <= '0;
      slope_q  <= '0;
    end else begin
      active_q <= cfg_i.enable;
      full_q   <= queue_i >= cfg_i.kmax;
      excess_q <= queue_i > cfg_i.kmin ? queue_i - cfg_i.kmin : '0;
      slope_q  <= cfg_i.slope;
    end
  end

  // --------------------------------------------------------------------------
  // Decision
  // --------------------------------------------------------------------------
  // The compare is folded into the multiplier as the carry of product plus
  // the inverted draw, so this stage holds one multiply-add and no separate
  // comparator. The carry is set exactly when the draw is below the product.
  localparam int unsigned ProductWidth = MarkQueueWidth + MarkSlopeWidth;

  logic [MarkDrawWidth-1:0] draw_inverse;
  logic [   ProductWidth:0] compare_sum;
  logic                     draw_below;
  logic                     mark_q;

  assign draw_inverse = ~draw_o;
  assign compare_sum  = (ProductWidth + 1)'(excess_q * slope_q) + (ProductWidth + 1)'(draw_inverse);
  assign draw_below   = compare_sum[ProductWidth];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_q <= 1'b0;
    end else begin
      mark_q <= active_q && (full_q || draw_below);
    end
  end

  assign mark_o = mark_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The reset also disables the checks, which is not a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  logic [1:0] history_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_q <= '0;
    end else begin
      history_q <= {history_q[0], 1'b1};
    end
  end

  initial begin
    assert (ProductWidth == MarkDrawWidth)
    else $fatal(1, "%m: product and draw widths differ");
    assert (Seed != '0)
    else $fatal(1, "%m: zero seed");
  end

  a_lfsr_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) lfsr_q != '0);

  a_lfsr_advance :
  assert property (@(posedge clk) disable iff (!rst_n) history_q[0] |-> lfsr_q == $past(lfsr_next));

  a_decision_pipeline :
  assert property (@(posedge clk) disable iff (!rst_n) history_q[1] |-> mark_o == ($past(
      cfg_i.enable, 2
  ) && ($past(
      queue_i, 2
  ) >= $past(
      cfg_i.kmax, 2
  ) || ($past(
      queue_i, 2
  ) > $past(
      cfg_i.kmin, 2
  ) && 32'($past(
      draw_o
  )) < 32'($past(
      queue_i, 2
  ) - $past(
      cfg_i.kmin, 2
  )) * 32'($past(
      cfg_i.slope, 2
  ))))));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
