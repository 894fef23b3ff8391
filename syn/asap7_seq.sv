// ============================================================================
// asap7_seq.sv : Verilator models of the ASAP7 flops and latches
// ============================================================================

// The PDK's own models of these cells are built on sequential UDP tables,
// which Verilator does not support, and take their data through the delayed
// nets of specify blocks, which it ignores. make gate-top reads these models
// in their place, beside the PDK's models of the combinational cells. Scan
// flops are left out, as the flow never uses them.

// ----------------------------------------------------------------------------
// Flops
// ----------------------------------------------------------------------------
module DFFHQNx1_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic CLK
);
  always_ff @(posedge CLK) QN <= ~D;
endmodule

module DFFHQNx2_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic CLK
);
  always_ff @(posedge CLK) QN <= ~D;
endmodule

module DFFHQNx3_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic CLK
);
  always_ff @(posedge CLK) QN <= ~D;
endmodule

module DFFHQx4_ASAP7_75t_R (
    output logic Q,
    input  logic D,
    input  logic CLK
);
  always_ff @(posedge CLK) Q <= D;
endmodule

module DFFLQNx1_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic CLK
);
  always_ff @(negedge CLK) QN <= ~D;
endmodule

module DFFLQNx2_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic CLK
);
  always_ff @(negedge CLK) QN <= ~D;
endmodule

module DFFLQNx3_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic CLK
);
  always_ff @(negedge CLK) QN <= ~D;
endmodule

module DFFLQx4_ASAP7_75t_R (
    output logic Q,
    input  logic D,
    input  logic CLK
);
  always_ff @(negedge CLK) Q <= D;
endmodule

// SETN wins over RESETN, as in the PDK's table
module DFFASRHQNx1_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic RESETN,
    input  logic SETN,
    input  logic CLK
);
  always_ff @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) begin
      QN <= 1'b0;
    end else if (!RESETN) begin
      QN <= 1'b1;
    end else begin
      QN <= ~D;
    end
  end
endmodule

// ----------------------------------------------------------------------------
// Latches
// ----------------------------------------------------------------------------
module DHLx1_ASAP7_75t_R (
    output logic Q,
    input  logic D,
    input  logic CLK
);
  always_latch begin
    if (CLK) Q = D;
  end
endmodule

module DHLx2_ASAP7_75t_R (
    output logic Q,
    input  logic D,
    input  logic CLK
);
  always_latch begin
    if (CLK) Q = D;
  end
endmodule

module DHLx3_ASAP7_75t_R (
    output logic Q,
    input  logic D,
    input  logic CLK
);
  always_latch begin
    if (CLK) Q = D;
  end
endmodule

module DLLx1_ASAP7_75t_R (
    output logic Q,
    input  logic D,
    input  logic CLK
);
  always_latch begin
    if (!CLK) Q = D;
  end
endmodule

module DLLx2_ASAP7_75t_R (
    output logic Q,
    input  logic D,
    input  logic CLK
);
  always_latch begin
    if (!CLK) Q = D;
  end
endmodule

module DLLx3_ASAP7_75t_R (
    output logic Q,
    input  logic D,
    input  logic CLK
);
  always_latch begin
    if (!CLK) Q = D;
  end
endmodule

// ----------------------------------------------------------------------------
// Clock gates
// ----------------------------------------------------------------------------
// ICGx1_ASAP7_75t_R is modeled in asap7_icg.sv
module ICGx2_ASAP7_75t_R (
    output logic GCLK,
    input  logic ENA,
    input  logic SE,
    input  logic CLK
);
  ICGx1_ASAP7_75t_R u_gate (
      .GCLK(GCLK),
      .ENA (ENA),
      .SE  (SE),
      .CLK (CLK)
  );
endmodule

module ICGx2p67DC_ASAP7_75t_R (
    output logic GCLK,
    input  logic ENA,
    input  logic SE,
    input  logic CLK
);
  ICGx1_ASAP7_75t_R u_gate (
      .GCLK(GCLK),
      .ENA (ENA),
      .SE  (SE),
      .CLK (CLK)
  );
endmodule

module ICGx3_ASAP7_75t_R (
    output logic GCLK,
    input  logic ENA,
    input  logic SE,
    input  logic CLK
);
  ICGx1_ASAP7_75t_R u_gate (
      .GCLK(GCLK),
      .ENA (ENA),
      .SE  (SE),
      .CLK (CLK)
  );
endmodule

module ICGx4DC_ASAP7_75t_R (
    output logic GCLK,
    input  logic ENA,
    input  logic SE,
    input  logic CLK
);
  ICGx1_ASAP7_75t_R u_gate (
      .GCLK(GCLK),
      .ENA (ENA),
      .SE  (SE),
      .CLK (CLK)
  );
endmodule

module ICGx4_ASAP7_75t_R (
    output logic GCLK,
    input  logic ENA,
    input  logic SE,
    input  logic CLK
);
  ICGx1_ASAP7_75t_R u_gate (
      .GCLK(GCLK),
      .ENA (ENA),
      .SE  (SE),
      .CLK (CLK)
  );
endmodule

module ICGx5_ASAP7_75t_R (
    output logic GCLK,
    input  logic ENA,
    input  logic SE,
    input  logic CLK
);
  ICGx1_ASAP7_75t_R u_gate (
      .GCLK(GCLK),
      .ENA (ENA),
      .SE  (SE),
      .CLK (CLK)
  );
endmodule

module ICGx5p33DC_ASAP7_75t_R (
    output logic GCLK,
    input  logic ENA,
    input  logic SE,
    input  logic CLK
);
  ICGx1_ASAP7_75t_R u_gate (
      .GCLK(GCLK),
      .ENA (ENA),
      .SE  (SE),
      .CLK (CLK)
  );
endmodule

module ICGx6p67DC_ASAP7_75t_R (
    output logic GCLK,
    input  logic ENA,
    input  logic SE,
    input  logic CLK
);
  ICGx1_ASAP7_75t_R u_gate (
      .GCLK(GCLK),
      .ENA (ENA),
      .SE  (SE),
      .CLK (CLK)
  );
endmodule

module ICGx8DC_ASAP7_75t_R (
    output logic GCLK,
    input  logic ENA,
    input  logic SE,
    input  logic CLK
);
  ICGx1_ASAP7_75t_R u_gate (
      .GCLK(GCLK),
      .ENA (ENA),
      .SE  (SE),
      .CLK (CLK)
  );
endmodule
