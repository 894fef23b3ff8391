// ============================================================================
// elh_gate_top.sv : router top with packed ports for synthesis
// ============================================================================

// The top-level testbench carries 256-bit flits at every preset, and
// read_slang does not apply a type parameter given on its command line, so
// the whole-top netlist is synthesized from this wrapper. Port arrays are
// packed, element p at bits [p*W +: W], so the netlist ports have a known
// order.

module elh_gate_top #(
    parameter  elh_pkg::cfg_t Cfg   = elh_pkg::CfgDefault,
    localparam int unsigned   P     = Cfg.num_ports,
    localparam int unsigned   VcW   = elh_pkg::VcWidth,
    localparam int unsigned   HintW = elh_pkg::HintWidth
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              pclk,
    input  logic                              presetn,
    input  logic                              PSEL,
    input  logic                              PENABLE,
    input  logic                              PWRITE,
    input  logic           [ 15:0]            PADDR,
    input  logic           [ 31:0]            PWDATA,
    input  logic           [  3:0]            PSTRB,
    input  logic           [  2:0]            PPROT,
    output logic                              PREADY,
    output logic           [ 31:0]            PRDATA,
    output logic                              PSLVERR,
    output logic                              irq,
    input  logic           [P-1:0]            in_valid,
    output logic           [P-1:0]            in_ready,
    input  elh_pkg::flit_t [P-1:0]            in_flit,
    output logic           [P-1:0]            in_crd_valid,
    output logic           [P-1:0][  VcW-1:0] in_crd_vc,
    output logic           [P-1:0][HintW-1:0] in_hint,
    output logic           [P-1:0]            out_valid,
    input  logic           [P-1:0]            out_ready,
    output elh_pkg::flit_t [P-1:0]            out_flit,
    input  logic           [P-1:0]            out_crd_valid,
    input  logic           [P-1:0][  VcW-1:0] out_crd_vc,
    input  logic           [P-1:0][HintW-1:0] out_hint,
    output logic           [P-1:0]            out_sleep_req,
    input  logic           [P-1:0]            out_sleep_ack
);

  // --------------------------------------------------------------------------
  // Port arrays
  // --------------------------------------------------------------------------
  logic                       top_in_valid     [P];
  logic                       top_in_ready     [P];
  elh_pkg::flit_t             top_in_flit      [P];
  logic                       top_in_crd_valid [P];
  logic           [  VcW-1:0] top_in_crd_vc    [P];
  logic           [HintW-1:0] top_in_hint      [P];
  logic                       top_out_valid    [P];
  logic                       top_out_ready    [P];
  elh_pkg::flit_t             top_out_flit     [P];
  logic                       top_out_crd_valid[P];
  logic           [  VcW-1:0] top_out_crd_vc   [P];
  logic           [HintW-1:0] top_out_hint     [P];
  logic                       top_out_sleep_req[P];
  logic                       top_out_sleep_ack[P];

  for (genvar p = 0; p < P; p++) begin : g_port
    assign top_in_valid[p]      = in_valid[p];
    assign in_ready[p]          = top_in_ready[p];
    assign top_in_flit[p]       = in_flit[p];
    assign in_crd_valid[p]      = top_in_crd_valid[p];
    assign in_crd_vc[p]         = top_in_crd_vc[p];
    assign in_hint[p]           = top_in_hint[p];
    assign out_valid[p]         = top_out_valid[p];
    assign top_out_ready[p]     = out_ready[p];
    assign out_flit[p]          = top_out_flit[p];
    assign top_out_crd_valid[p] = out_crd_valid[p];
    assign top_out_crd_vc[p]    = out_crd_vc[p];
    assign top_out_hint[p]      = out_hint[p];
    assign out_sleep_req[p]     = top_out_sleep_req[p];
    assign top_out_sleep_ack[p] = out_sleep_ack[p];
  end

  // --------------------------------------------------------------------------
  // Router
  // --------------------------------------------------------------------------
  elh_top #(
      .Cfg    (Cfg),
      .flit_t (elh_pkg::flit_t),
      .iflit_t(elh_pkg::iflit_t)
  ) u_top (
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
      .in_valid     (top_in_valid),
      .in_ready     (top_in_ready),
      .in_flit      (top_in_flit),
      .in_crd_valid (top_in_crd_valid),
      .in_crd_vc    (top_in_crd_vc),
      .in_hint      (top_in_hint),
      .out_valid    (top_out_valid),
      .out_ready    (top_out_ready),
      .out_flit     (top_out_flit),
      .out_crd_valid(top_out_crd_valid),
      .out_crd_vc   (top_out_crd_vc),
      .out_hint     (top_out_hint),
      .out_sleep_req(top_out_sleep_req),
      .out_sleep_ack(top_out_sleep_ack)
  );

endmodule
