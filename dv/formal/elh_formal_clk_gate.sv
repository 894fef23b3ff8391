// ============================================================================
// elh_formal_clk_gate.sv : clock gate as a wire for the proofs
// ============================================================================

// Each proof that uses it shows that its gated registers change only in
// cycles with the enable high, so the ungated clock gives the same states.
module elh_clk_gate (
    input  logic clk,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic en_i,
    input  logic test_en_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic gclk_o
);

  assign gclk_o = clk;

endmodule
