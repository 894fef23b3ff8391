// ============================================================================
// elh_apb_bridge.sv : APB4 slave, pclk side of the register bridge
// ============================================================================

module elh_apb_bridge #(
    parameter  type         apb_req_t    = elh_pkg::apb_req_t,
    parameter  type         apb_rsp_t    = elh_pkg::apb_rsp_t,
    parameter  int unsigned SettleCycles = 16,
    localparam int unsigned AddrW        = elh_pkg::ApbAddrWidth,
    localparam int unsigned DataW        = elh_pkg::ApbDataWidth,
    localparam int unsigned StrbW        = elh_pkg::ApbDataWidth / 8
) (
    input  logic                 pclk,
    input  logic                 presetn,
    // core reset as the core receives it, asynchronous to pclk
    input  logic                 core_rst_ni,
    input  apb_req_t             apb_req_i,
    output apb_rsp_t             apb_rsp_o,
    // request toward the core, held while req_o is high
    output logic                 req_o,
    output logic     [AddrW-1:0] addr_o,
    output logic     [DataW-1:0] wdata_o,
    output logic     [StrbW-1:0] strb_o,
    output logic                 write_o,
    // core-lost flag toward the core, which takes no request while it is set
    output logic                 lost_o,
    // levels from the core, synchronized here
    input  logic                 core_ack_i,
    input  logic                 core_busy_i,
    input  logic                 core_alive_i,
    // response from the core, stable while core_ack_i is high
    input  logic     [DataW-1:0] core_rdata_i,
    input  logic                 core_err_i
);

  localparam int unsigned SettleW = $clog2(SettleCycles + 1);

  typedef enum logic [2:0] {
    StSettle,
    StIdle,
    StRequest,
    StRespond,
    StDrain,
    StAbandon
  } state_e;

  // next state with the registered PREADY and PSLVERR that go with it
  typedef struct packed {
    state_e state;
    logic   ready;
    logic   fail;
  } step_t;

  // --------------------------------------------------------------------------
  // Core levels into pclk
  // --------------------------------------------------------------------------
  logic ack_sync;
  logic busy_sync;
  logic alive_sync;

  elh_sync #(
      .Width     (3),
      .ResetValue(3'b000)
  ) u_sync_core (
      .clk  (pclk),
      .rst_n(presetn),
      .d_i  ({core_ack_i, core_busy_i, core_alive_i}),
      .q_o  ({ack_sync, busy_sync, alive_sync})
  );

  // --------------------------------------------------------------------------
  // Core reset into pclk
  // --------------------------------------------------------------------------
  // core_up falls as soon as the core reset is asserted and rises two pclk
  // edges after its release. It drives only the asynchronous set of lost_q.
  logic core_up;

  elh_rst_sync u_rst_sync_core (
      .clk   (pclk),
      .rst_n (core_rst_ni),
      .rst_no(core_up)
  );

  // --------------------------------------------------------------------------
  // Handshake state
  // --------------------------------------------------------------------------
  // After reset, and after an access abandoned because the core went into
  // reset, the core may still act on a request level that fell a few cycles
  // ago. The settle count covers the synchronizer delay both ways, so a new
  // request never meets the acknowledge of an old one. SettleCycles pclk
  // periods must exceed three clk periods plus three pclk periods.
  //
  // Every decision reads pclk flops and APB inputs only. The core reset
  // reaches them through lost_sync and alive_sync, so no APB output moves
  // between pclk edges when rst_n falls.
  state_e               state_q;
  logic   [SettleW-1:0] settle_q;
  logic                 abandoned_q;
  logic                 req_q;
  logic   [  DataW-1:0] rdata_q;
  logic                 ready_q;
  logic                 fail_q;
  logic                 lost_q;
  logic                 lost_sync;
  logic                 handshake_idle;
  logic                 access_phase;

  assign handshake_idle = !ack_sync && !busy_sync;
  assign access_phase   = apb_req_i.psel && apb_req_i.penable;

  // --------------------------------------------------------------------------
  // Next state
  // --------------------------------------------------------------------------
  // PSEL and PENABLE arrive late in the pclk cycle, so the step is formed for
  // each of their three cases from registers alone and picked by them last.
  // PREADY and PSLVERR are registered with the state. Each rises only at an
  // edge with PSEL high, in the access phase or at the end of its setup
  // phase, and falls at the edge that completes the access, so no path runs
  // from an APB input to an APB output.
  function automatic step_t state_step(input logic select, input logic access);
    step_t next;
    next.state = state_q;
    unique case (state_q)
      StSettle: begin
        if (settle_q == SettleW'(SettleCycles) && handshake_idle) begin
          next.state = StIdle;
        end
      end

      // A core in reset is answered at once. Once the flag has cleared, an
      // access waits with PREADY low until the core is alive again, which
      // takes a few core cycles after the flag is seen low there.
      StIdle: begin
        if (select && !alive_sync && lost_sync) begin
          next.state = StAbandon;
        end else if (select && alive_sync && !lost_sync) begin
          next.state = StRequest;
        end
      end

      // a core reset wins over an acknowledge seen in the same cycle
      StRequest: begin
        if (lost_sync || !alive_sync) begin
          next.state = StAbandon;
        end else if (ack_sync) begin
          next.state = StRespond;
        end
      end

      // The response was taken before the core reset was seen, so the access
      // completes with it.
      StRespond: begin
        if (access) begin
          next.state = StDrain;
        end
      end

      StAbandon: begin
        if (access) begin
          next.state = abandoned_q ? StSettle : StDrain;
        end
      end

      StDrain: begin
        if (handshake_idle) begin
          next.state = StIdle;
        end
      end

      default: next.state = StSettle;
    endcase

    next.ready = next.state == StRespond || next.state == StAbandon;
    next.fail  = next.state == StAbandon ||
                 next.state == StRespond && (state_q == StRespond ? fail_q : core_err_i);
    return next;
  endfunction

  step_t step_next;

  always_comb begin
    if (access_phase) begin
      step_next = state_step(1'b1, 1'b1);
    end else if (apb_req_i.psel) begin
      step_next = state_step(1'b1, 1'b0);
    end else begin
      step_next = state_step(1'b0, 1'b0);
    end
  end

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      state_q     <= StSettle;
      ready_q     <= 1'b0;
      fail_q      <= 1'b0;
      settle_q    <= '0;
      abandoned_q <= 1'b0;
      req_q       <= 1'b0;
      rdata_q     <= '0;
    end else begin
      state_q <= step_next.state;
      ready_q <= step_next.ready;
      fail_q  <= step_next.fail;
      unique case (state_q)
        StSettle: begin
          if (settle_q != SettleW'(SettleCycles)) begin
            settle_q <= settle_q + 1'b1;
          end
        end

        // PRDATA reads 0 unless the core's response is loaded.
        StIdle: begin
          if (apb_req_i.psel) begin
            rdata_q <= '0;
          end
          if (apb_req_i.psel && !alive_sync && lost_sync) begin
            abandoned_q <= 1'b0;
          end else if (apb_req_i.psel && alive_sync && !lost_sync) begin
            req_q <= 1'b1;
          end
        end

        StRequest: begin
          if (lost_sync || !alive_sync) begin
            abandoned_q <= 1'b1;
            req_q       <= 1'b0;
          end else if (ack_sync) begin
            req_q   <= 1'b0;
            rdata_q <= core_err_i ? '0 : core_rdata_i;
          end
        end

        StRespond: ;

        // the settle count starts from 0 in every entry to StSettle
        default: settle_q <= '0;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Core lost
  // --------------------------------------------------------------------------
  // Set while the core is in reset, the set winning, and cleared once core_up
  // is high in every cycle in which the bridge holds no access (StSettle or
  // StIdle). The APB reset holds the bridge in StSettle, so a core reset
  // inside it is forgotten before the first access. The flag changes at any
  // point of a pclk cycle, so it is read only through lost_sync.
  //
  // lost_sync resets to 1: after an APB reset the bridge does not know
  // whether the core was reset meanwhile, and 1 only makes an access wait in
  // StIdle, never start on a flag not yet seen. The settle time after the APB
  // reset refills the synchronizer from lost_q long before StIdle.
  always_ff @(posedge pclk or negedge core_up) begin
    if (!core_up) begin
      lost_q <= 1'b1;
    end else if (state_q == StIdle || state_q == StSettle) begin
      lost_q <= 1'b0;
    end
  end

  assign lost_o = lost_q;

  elh_sync #(
      .Width     (1),
      .ResetValue(1'b1)
  ) u_sync_lost (
      .clk  (pclk),
      .rst_n(presetn),
      .d_i  (lost_q),
      .q_o  (lost_sync)
  );

  // --------------------------------------------------------------------------
  // Payload
  // --------------------------------------------------------------------------
  // Data, loaded only at the start of an access and cleared by neither reset,
  // so an APB reset never changes a word the core may be capturing.
  always_ff @(posedge pclk) begin
    if (state_q == StIdle && apb_req_i.psel) begin
      addr_o  <= apb_req_i.paddr;
      wdata_o <= apb_req_i.pwdata;
      strb_o  <= apb_req_i.pstrb;
      write_o <= apb_req_i.pwrite;
    end
  end

  assign req_o = req_q;

  // --------------------------------------------------------------------------
  // Response
  // --------------------------------------------------------------------------
  always_comb begin
    apb_rsp_o         = '0;
    apb_rsp_o.pready  = ready_q;
    apb_rsp_o.pslverr = fail_q;
    apb_rsp_o.prdata  = rdata_q;
  end

  // --------------------------------------------------------------------------
  // Unused request fields
  // --------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  // PPROT carries no meaning for this register file.
  logic [2:0] unused_pprot;
  assign unused_pprot = apb_req_i.pprot;
  /* verilator lint_on UNUSEDSIGNAL */

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The reset also disables the checks, which is not a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  a_req_payload_stable :
  assert property (@(posedge pclk) disable iff (!presetn) req_q && $past(
      req_q
  ) |-> $stable(
      {addr_o, wdata_o, strb_o, write_o}
  ));
  a_req_starts_idle :
  assert property (@(posedge pclk) disable iff (!presetn) $rose(
      req_q
  ) |-> $past(
      state_q == StIdle
  ));
  a_no_stale_ack :
  assert property (@(posedge pclk) disable iff (!presetn) state_q == StIdle |-> !ack_sync);
  a_ready_in_access :
  assert property (@(posedge pclk) disable iff (!presetn) apb_rsp_o.pready |-> access_phase);
  a_access_held :
  assert property (@(posedge pclk) disable iff (!presetn)
    access_phase && !apb_rsp_o.pready |=> apb_req_i.psel && apb_req_i.penable
      && $stable(
      {apb_req_i.paddr, apb_req_i.pwrite}
  ));
  a_own_error :
  assert property (@(posedge pclk) disable iff (!presetn)
    state_q == StAbandon |-> fail_q && apb_rsp_o.prdata == '0);
  a_req_core_seen :
  assert property (@(posedge pclk) disable iff (!presetn) $rose(
      req_q
  ) |-> $past(
      alive_sync && !lost_sync
  ));
  a_ready_state :
  assert property (@(posedge pclk) disable iff (!presetn)
    ready_q == (state_q == StRespond || state_q == StAbandon));
  a_fail_with_ready :
  assert property (@(posedge pclk) disable iff (!presetn) fail_q |-> ready_q);
  a_abandon_settles :
  assert property (@(posedge pclk) disable iff (!presetn)
    apb_rsp_o.pready && state_q == StAbandon && abandoned_q |=> state_q == StSettle);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
