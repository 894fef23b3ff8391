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
    input  apb_req_t             apb_req_i,
    output apb_rsp_t             apb_rsp_o,
    // request toward the core, held while req_o is high
    output logic                 req_o,
    output logic     [AddrW-1:0] addr_o,
    output logic     [DataW-1:0] wdata_o,
    output logic     [StrbW-1:0] strb_o,
    output logic                 write_o,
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
    StDrain
  } state_e;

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
  // Handshake state
  // --------------------------------------------------------------------------
  // After reset, and after an access abandoned because the core went into
  // reset, the core may still act on a request level that fell a few cycles
  // ago. The settle count covers the synchronizer delay both ways, so a new
  // request never meets the acknowledge of an old one. SettleCycles pclk
  // periods must exceed three clk periods plus three pclk periods.
  state_e               state_q;
  logic   [SettleW-1:0] settle_q;
  logic                 abandoned_q;
  logic                 req_q;
  logic   [  DataW-1:0] rdata_q;
  logic                 err_q;
  logic                 handshake_idle;
  logic                 access_phase;

  assign handshake_idle = !ack_sync && !busy_sync;
  assign access_phase   = apb_req_i.psel && apb_req_i.penable;

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      state_q     <= StSettle;
      settle_q    <= '0;
      abandoned_q <= 1'b0;
      req_q       <= 1'b0;
      rdata_q     <= '0;
      err_q       <= 1'b0;
    end else begin
      unique case (state_q)
        StSettle: begin
          if (settle_q != SettleW'(SettleCycles)) begin
            settle_q <= settle_q + 1'b1;
          end else if (handshake_idle) begin
            state_q <= StIdle;
          end
        end

        StIdle: begin
          if (apb_req_i.psel && alive_sync) begin
            state_q <= StRequest;
            req_q   <= 1'b1;
          end else if (apb_req_i.psel) begin
            state_q     <= StRespond;
            abandoned_q <= 1'b0;
            rdata_q     <= '0;
            err_q       <= 1'b1;
          end
        end

        // an acknowledge wins over a core reset seen in the same cycle
        StRequest: begin
          if (ack_sync) begin
            state_q     <= StRespond;
            abandoned_q <= 1'b0;
            req_q       <= 1'b0;
            rdata_q     <= core_err_i ? '0 : core_rdata_i;
            err_q       <= core_err_i;
          end else if (!alive_sync) begin
            state_q     <= StRespond;
            abandoned_q <= 1'b1;
            req_q       <= 1'b0;
            rdata_q     <= '0;
            err_q       <= 1'b1;
          end
        end

        StRespond: begin
          if (access_phase) begin
            state_q  <= abandoned_q ? StSettle : StDrain;
            settle_q <= '0;
          end
        end

        StDrain: begin
          if (handshake_idle) begin
            state_q <= StIdle;
          end
        end

        default: state_q <= StSettle;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Payload
  // --------------------------------------------------------------------------
  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      addr_o  <= '0;
      wdata_o <= '0;
      strb_o  <= '0;
      write_o <= 1'b0;
    end else if (state_q == StIdle && apb_req_i.psel) begin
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
    apb_rsp_o.pready  = state_q == StRespond && access_phase;
    apb_rsp_o.pslverr = state_q == StRespond && access_phase && err_q;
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
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
