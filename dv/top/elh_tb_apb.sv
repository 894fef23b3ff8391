// ============================================================================
// elh_tb_apb.sv : APB4 master for the register tests
// ============================================================================

module elh_tb_apb (
    input  logic        pclk,
    input  logic        presetn,
    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [15:0] paddr,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic        pready,
    input  logic [31:0] prdata,
    input  logic        pslverr
);

  import elh_tb_pkg::*;

  localparam int WaitLimit = 20000;

  longint last_start;
  longint last_end;
  bit     busy;

  initial begin
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = '0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = '0;
    busy    = 1'b0;
  end

  // One transfer, starting with the setup phase at the next pclk edge. The
  // transfer is abandoned when presetn falls; aborted reports it.
  task automatic transfer(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, input bit is_swap, output logic [31:0] rdata,
                          output bit err, output bit aborted);
    int waited;
    busy    = 1'b1;
    aborted = 1'b0;
    err     = 1'b0;
    rdata   = '0;
    @(posedge pclk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= wdata;
    pstrb   <= write ? strb : 4'h0;
    pprot   <= 3'($urandom);
    last_start = $time;
    if (is_swap) env.swap_begin($time);
    @(posedge pclk);
    if (!presetn) aborted = 1'b1;
    penable <= 1'b1;
    waited = 0;
    while (!aborted) begin
      @(posedge pclk);
      if (!presetn) begin
        aborted = 1'b1;
      end else if (pready) begin
        rdata = prdata;
        err   = pslverr;
        break;
      end
      waited++;
      if (waited > WaitLimit) begin
        env.fail($sformatf("APB access to %04h held for %0d pclk cycles", addr, waited));
        break;
      end
    end
    last_end = $time;
    if (is_swap && !aborted) env.swap_done($time);
    psel    <= 1'b0;
    penable <= 1'b0;
    busy = 1'b0;
  endtask

endmodule
