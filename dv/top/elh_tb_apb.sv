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

  // Request and result of the transfer in progress. One process drives the
  // bus, so its code is compiled once and not into every test that calls
  // transfer.
  bit          request;
  bit          req_write;
  logic [15:0] req_addr;
  logic [31:0] req_wdata;
  logic [ 3:0] req_strb;
  bit          req_is_swap;
  logic [31:0] res_rdata;
  bit          res_err;
  bit          res_aborted;
  event        done;

  // One transfer, starting with the setup phase at the next pclk edge. The
  // transfer is abandoned when presetn falls; aborted reports it.
  task automatic transfer(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, input bit is_swap, output logic [31:0] rdata,
                          output bit err, output bit aborted);
    req_write   = write;
    req_addr    = addr;
    req_wdata   = wdata;
    req_strb    = strb;
    req_is_swap = is_swap;
    request     = 1'b1;
    @(done);
    rdata   = res_rdata;
    err     = res_err;
    aborted = res_aborted;
  endtask

  task automatic drive();
    int waited;
    busy        = 1'b1;
    res_aborted = 1'b0;
    res_err     = 1'b0;
    res_rdata   = '0;
    @(posedge pclk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= req_write;
    paddr   <= req_addr;
    pwdata  <= req_wdata;
    pstrb   <= req_write ? req_strb : 4'h0;
    pprot   <= 3'($urandom);
    last_start = $time;
    if (req_is_swap) env.swap_begin($time);
    @(posedge pclk);
    if (!presetn) res_aborted = 1'b1;
    penable <= 1'b1;
    waited = 0;
    while (!res_aborted) begin
      @(posedge pclk);
      if (!presetn) begin
        res_aborted = 1'b1;
      end else if (pready) begin
        res_rdata = prdata;
        res_err   = pslverr;
        break;
      end
      waited++;
      if (waited > WaitLimit) begin
        env.fail($sformatf("APB access to %04h held for %0d pclk cycles", req_addr, waited));
        break;
      end
    end
    last_end = $time;
    if (req_is_swap && !res_aborted) env.swap_done($time);
    psel    <= 1'b0;
    penable <= 1'b0;
    busy = 1'b0;
  endtask

  initial begin : bus_process
    forever begin
      wait (request);
      request = 1'b0;
      drive();
      ->done;
    end
  end

endmodule
