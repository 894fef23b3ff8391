// ============================================================================
// elh_clk_gate.sv : integrated clock gate
// ============================================================================

module elh_clk_gate (
    input  logic clk,
    input  logic en_i,
    input  logic test_en_i,
    output logic gclk_o
);

`ifdef SYNTHESIS

  // ASAP7 gate cell
  ICGx1_ASAP7_75t_R u_icg (
      .GCLK(gclk_o),
      .ENA (en_i),
      .SE  (test_en_i),
      .CLK (clk)
  );

`else

  // --------------------------------------------------------------------------
  // Latch model
  // --------------------------------------------------------------------------
  logic en_latched;

  always_latch begin
    if (!clk) begin
      en_latched = en_i | test_en_i;
    end
  end

  assign gclk_o = clk & en_latched;

`endif

endmodule
