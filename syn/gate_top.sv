// ============================================================================
// gate_top.sv : router netlist under the elh_top name
// ============================================================================

// Read by make gate-top in place of rtl/elh_top.sv, so the top-level
// testbench drives the synthesized elh_gate_top netlist through its own
// instance of elh_top. The netlist was built from one configuration, so a
// testbench of another configuration or flit type stops at time zero.

module elh_top #(
    parameter  elh_pkg::cfg_t Cfg     = elh_pkg::CfgDefault,
    parameter  type           flit_t  = elh_pkg::flit_t,
    parameter  type           iflit_t = elh_pkg::iflit_t,
    localparam int unsigned   P       = Cfg.num_ports,
    localparam int unsigned   VcW     = elh_pkg::VcWidth,
    localparam int unsigned   HintW   = elh_pkg::HintWidth
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              pclk,
    input  logic              presetn,
    input  logic              PSEL,
    input  logic              PENABLE,
    input  logic              PWRITE,
    input  logic  [     15:0] PADDR,
    input  logic  [     31:0] PWDATA,
    input  logic  [      3:0] PSTRB,
    input  logic  [      2:0] PPROT,
    output logic              PREADY,
    output logic  [     31:0] PRDATA,
    output logic              PSLVERR,
    output logic              irq,
    input  logic              in_valid     [P],
    output logic              in_ready     [P],
    input  flit_t             in_flit      [P],
    output logic              in_crd_valid [P],
    output logic  [  VcW-1:0] in_crd_vc    [P],
    output logic  [HintW-1:0] in_hint      [P],
    output logic              out_valid    [P],
    input  logic              out_ready    [P],
    output flit_t             out_flit     [P],
    input  logic              out_crd_valid[P],
    input  logic  [  VcW-1:0] out_crd_vc   [P],
    input  logic  [HintW-1:0] out_hint     [P],
    output logic              out_sleep_req[P],
    input  logic              out_sleep_ack[P]
);

  localparam int unsigned FlitW = $bits(flit_t);
  localparam int unsigned IflitW = $bits(iflit_t);

  // Netlist configuration: the formal preset with 256-bit flits
  localparam int unsigned NetlistPorts = elh_pkg::CfgFormal.num_ports;
  localparam int unsigned NetlistFlitW = $bits(elh_pkg::flit_t);
  localparam int unsigned NetlistIflitW = $bits(elh_pkg::iflit_t);
  localparam bit Matches = Cfg == elh_pkg::CfgFormal && FlitW == NetlistFlitW &&
      IflitW == NetlistIflitW;

  initial begin
    if (!Matches) begin
      $fatal(1, "gate_top: the netlist has %0d ports and %0d-bit flits, the testbench %0d and %0d",
             NetlistPorts, NetlistFlitW, P, FlitW);
    end
  end

  // --------------------------------------------------------------------------
  // Packed ports
  // --------------------------------------------------------------------------
  logic [      P-1:0] packed_in_valid;
  logic [      P-1:0] packed_in_ready;
  logic [P*FlitW-1:0] packed_in_flit;
  logic [      P-1:0] packed_in_crd_valid;
  logic [  P*VcW-1:0] packed_in_crd_vc;
  logic [P*HintW-1:0] packed_in_hint;
  logic [      P-1:0] packed_out_valid;
  logic [      P-1:0] packed_out_ready;
  logic [P*FlitW-1:0] packed_out_flit;
  logic [      P-1:0] packed_out_crd_valid;
  logic [  P*VcW-1:0] packed_out_crd_vc;
  logic [P*HintW-1:0] packed_out_hint;
  logic [      P-1:0] packed_out_sleep_req;
  logic [      P-1:0] packed_out_sleep_ack;

  for (genvar p = 0; p < P; p++) begin : g_port
    assign packed_in_valid[p]              = in_valid[p];
    assign in_ready[p]                     = packed_in_ready[p];
    assign packed_in_flit[p*FlitW+:FlitW]  = in_flit[p];
    assign in_crd_valid[p]                 = packed_in_crd_valid[p];
    assign in_crd_vc[p]                    = packed_in_crd_vc[p*VcW+:VcW];
    assign in_hint[p]                      = packed_in_hint[p*HintW+:HintW];
    assign out_valid[p]                    = packed_out_valid[p];
    assign packed_out_ready[p]             = out_ready[p];
    assign out_flit[p]                     = packed_out_flit[p*FlitW+:FlitW];
    assign packed_out_crd_valid[p]         = out_crd_valid[p];
    assign packed_out_crd_vc[p*VcW+:VcW]   = out_crd_vc[p];
    assign packed_out_hint[p*HintW+:HintW] = out_hint[p];
    assign out_sleep_req[p]                = packed_out_sleep_req[p];
    assign packed_out_sleep_ack[p]         = out_sleep_ack[p];
  end

  // --------------------------------------------------------------------------
  // Netlist
  // --------------------------------------------------------------------------
  elh_gate_top u_netlist (
      .clk          (clk),
      .rst_n        (rst_n),
      .pclk         (pclk),
      .presetn      (presetn),
      .PSEL         (PSEL),
      .PENABLE      (PENABLE),
      .PWRITE       (PWRITE),
      .PADDR        (PADDR),
      .PWDATA       (PWDATA),
      .PSTRB        (PSTRB),
      .PPROT        (PPROT),
      .PREADY       (PREADY),
      .PRDATA       (PRDATA),
      .PSLVERR      (PSLVERR),
      .irq          (irq),
      .in_valid     (packed_in_valid),
      .in_ready     (packed_in_ready),
      .in_flit      (packed_in_flit),
      .in_crd_valid (packed_in_crd_valid),
      .in_crd_vc    (packed_in_crd_vc),
      .in_hint      (packed_in_hint),
      .out_valid    (packed_out_valid),
      .out_ready    (packed_out_ready),
      .out_flit     (packed_out_flit),
      .out_crd_valid(packed_out_crd_valid),
      .out_crd_vc   (packed_out_crd_vc),
      .out_hint     (packed_out_hint),
      .out_sleep_req(packed_out_sleep_req),
      .out_sleep_ack(packed_out_sleep_ack)
  );

endmodule
