// ============================================================================
// asap7_macros.sv : models of the ASAP7 RAM macros
// ============================================================================

// These stand in for the PDK's macros wherever the RTL is read with
// SYNTHESIS defined outside the flow: make elab, and gate-level simulation of
// a synthesized netlist. The flow reads the Liberty views instead. Writes are
// plain stores and rd_out holds between reads, unlike the PDK's own models.

// ----------------------------------------------------------------------------
// Common one-port model
// ----------------------------------------------------------------------------
module elh_asap7_ram_model #(
    parameter  int unsigned Words = 64,
    parameter  int unsigned Width = 8,
    localparam int unsigned AddrW = $clog2(Words)
) (
    output logic [Width-1:0] rd_out,
    input  logic [AddrW-1:0] addr_in,
    input  logic             we_in,
    input  logic [Width-1:0] wd_in,
    input  logic             clk,
    input  logic             ce_in
);
  logic [Width-1:0] mem[Words];

  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end
  end
endmodule

// ----------------------------------------------------------------------------
// One-port RAM macros
// ----------------------------------------------------------------------------
// Module and port names are those of the macros' LEF and Liberty views.
module fakeram_512x8 (
    output logic [7:0] rd_out,
    input  logic [8:0] addr_in,
    input  logic       we_in,
    input  logic [7:0] wd_in,
    input  logic       clk,
    input  logic       ce_in
);
  elh_asap7_ram_model #(
      .Words(512),
      .Width(8)
  ) u_ram (
      .rd_out (rd_out),
      .addr_in(addr_in),
      .we_in  (we_in),
      .wd_in  (wd_in),
      .clk    (clk),
      .ce_in  (ce_in)
  );
endmodule

module fakeram7_64x21 (
    output logic [20:0] rd_out,
    input  logic [ 5:0] addr_in,
    input  logic        we_in,
    input  logic [20:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);
  elh_asap7_ram_model #(
      .Words(64),
      .Width(21)
  ) u_ram (
      .rd_out (rd_out),
      .addr_in(addr_in),
      .we_in  (we_in),
      .wd_in  (wd_in),
      .clk    (clk),
      .ce_in  (ce_in)
  );
endmodule

module fakeram7_128x64 (
    output logic [63:0] rd_out,
    input  logic [ 6:0] addr_in,
    input  logic        we_in,
    input  logic [63:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);
  elh_asap7_ram_model #(
      .Words(128),
      .Width(64)
  ) u_ram (
      .rd_out (rd_out),
      .addr_in(addr_in),
      .we_in  (we_in),
      .wd_in  (wd_in),
      .clk    (clk),
      .ce_in  (ce_in)
  );
endmodule

module fakeram7_256x32 (
    output logic [31:0] rd_out,
    input  logic [ 7:0] addr_in,
    input  logic        we_in,
    input  logic [31:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);
  elh_asap7_ram_model #(
      .Words(256),
      .Width(32)
  ) u_ram (
      .rd_out (rd_out),
      .addr_in(addr_in),
      .we_in  (we_in),
      .wd_in  (wd_in),
      .clk    (clk),
      .ce_in  (ce_in)
  );
endmodule

module fakeram7_64x256 (
    output logic [255:0] rd_out,
    input  logic [  5:0] addr_in,
    input  logic         we_in,
    input  logic [255:0] wd_in,
    input  logic         clk,
    input  logic         ce_in
);
  elh_asap7_ram_model #(
      .Words(64),
      .Width(256)
  ) u_ram (
      .rd_out (rd_out),
      .addr_in(addr_in),
      .we_in  (we_in),
      .wd_in  (wd_in),
      .clk    (clk),
      .ce_in  (ce_in)
  );
endmodule

module fakeram7_256x256 (
    output logic [255:0] rd_out,
    input  logic [  7:0] addr_in,
    input  logic         we_in,
    input  logic [255:0] wd_in,
    input  logic         clk,
    input  logic         ce_in
);
  elh_asap7_ram_model #(
      .Words(256),
      .Width(256)
  ) u_ram (
      .rd_out (rd_out),
      .addr_in(addr_in),
      .we_in  (we_in),
      .wd_in  (wd_in),
      .clk    (clk),
      .ce_in  (ce_in)
  );
endmodule
