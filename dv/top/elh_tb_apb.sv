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
    int          waited;
    int unsigned rises;
    busy        = 1'b1;
    rises       = ready_rises;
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
        if (ready_rises == rises)
          env.fail($sformatf("APB access to %04h ended with no PREADY rise seen", req_addr));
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

  // --------------------------------------------------------------------------
  // Response pin checks
  // --------------------------------------------------------------------------
  // Every change is judged 1 ps later, after all events of its time step. The
  // scheduler can wake a monitor on PREADY before the process that notes the
  // pclk edge of the same step.
  longint             cause_time;
  longint             cause_before;
  logic        [33:0] response_last;
  int unsigned        ready_rises;
  longint             error_time;
  logic        [ 3:0] error_pins;
  logic        [ 3:0] error_pins_before;

  // Time zero is taken as a cause, for the settling of the random initial values
  initial begin
    cause_time    = 0;
    cause_before  = 0;
    error_time    = 0;
    ready_rises   = 0;
    response_last = {pready, pslverr, prdata};
  end

  function automatic void note_cause();
    if ($time == cause_time) return;
    cause_before = cause_time;
    cause_time   = $time;
  endfunction

  always @(posedge pclk) note_cause();
  always @(negedge presetn) note_cause();

  function automatic string response_names(logic [33:0] changed);
    string names = "";
    if (changed[33]) names = "PREADY";
    if (changed[32]) names = {names, names == "" ? "" : ", ", "PSLVERR"};
    if (changed[31:0] != '0) names = {names, names == "" ? "" : ", ", "PRDATA"};
    return names;
  endfunction

  task automatic judge_response(longint at, bit in_reset, logic [33:0] changed);
    string names;
    #1;
    if (in_reset || at == cause_time || at == cause_before) return;
    names = response_names(changed);
    env.fail($sformatf("%s changed at %0t, away from a pclk edge", names, at));
  endtask

  initial
    forever begin
      @(pready or pslverr or prdata);
      if (pready && !response_last[33]) ready_rises++;
      fork
        automatic longint at = $time;
        automatic bit in_reset = !presetn;
        automatic logic [33:0] changed = {pready, pslverr, prdata} ^ response_last;
        judge_response(at, in_reset, changed);
      join_none
      response_last = {pready, pslverr, prdata};
    end

  // The last pin values of a time step are its settled ones
  task automatic judge_error(longint at);
    logic [3:0] pins;
    #1;
    pins = error_time == at ? error_pins : error_pins_before;
    if (pins == 4'b1101) env.fail($sformatf("PSLVERR high with PREADY low at %0t", at));
  endtask

  initial
    forever begin
      @(psel or penable or pready or pslverr);
      if ($time != error_time) begin
        error_pins_before = error_pins;
        error_time        = $time;
        fork
          automatic longint at = $time;
          judge_error(at);
        join_none
      end
      error_pins = {psel, penable, pready, pslverr};
    end

  initial begin : bus_process
    forever begin
      wait (request);
      request = 1'b0;
      drive();
      ->done;
    end
  end

endmodule
