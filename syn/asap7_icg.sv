// ============================================================================
// asap7_icg.sv : model of the ASAP7 clock-gate cell
// ============================================================================

// Read with SYNTHESIS defined by make elab, and by make gate-top, as the
// PDK's cell model does not build in Verilator. The flow reads the Liberty
// view, and the Icarus reset tests the PDK's cell model.

module ICGx1_ASAP7_75t_R (
    output logic GCLK,
    input  logic ENA,
    input  logic SE,
    input  logic CLK
);
  logic enable_latched;

  always_latch begin
    if (!CLK) begin
      enable_latched = ENA | SE;
    end
  end

  assign GCLK = CLK & enable_latched;
endmodule
