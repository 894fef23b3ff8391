// ============================================================================
// clock_gate_open.sv : open clock gate for equivalence proofs
// ============================================================================

// Stands in for the PDK gate cell in both designs of a proof. The solver
// takes no clock that a latch may leave undefined, and a mutant outside the
// gate and its enable is compared on the same clock either way.

module ICGx1_ASAP7_75t_R (
    output logic GCLK,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic ENA,
    input  logic SE,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic CLK
);
  assign GCLK = CLK;
endmodule
