// ============================================================================
// elh_arb_rr.sv : round-robin arbiter
// ============================================================================

module elh_arb_rr #(
    parameter int unsigned N    = 4,
    localparam int unsigned IdxW = N > 1 ? $clog2(N) : 1
) (
    input  logic            clk,
    input  logic            rst_n,
    input  logic [   N-1:0] req_i,
    input  logic            advance_i,
    output logic [   N-1:0] gnt_o,
    output logic [IdxW-1:0] gnt_idx_o
);

  // --------------------------------------------------------------------------
  // Priority mask
  // --------------------------------------------------------------------------
  // mask_q marks the indices at or after the pointer, so the pointer itself is
  // never decoded.
  logic [N-1:0] mask_q;
  logic [N-1:0] masked_req;
  logic [N-1:0] pick_from;
  logic [N-1:0] mask_next;

  assign masked_req = req_i & mask_q;
  assign pick_from  = (|masked_req) ? masked_req : req_i;
  assign gnt_o      = pick_from & (~pick_from + 1'b1);

  always_comb begin
    gnt_idx_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (gnt_o[i]) begin
        gnt_idx_o |= IdxW'(i);
      end
    end
  end

  assign mask_next = ~(gnt_o | (gnt_o - 1'b1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '1;
    end else if (advance_i && (|req_i)) begin
      mask_q <= mask_next;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The reset also disables the checks, which is not a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  a_gnt_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(gnt_o));
  a_gnt_in_req :
  assert property (@(posedge clk) disable iff (!rst_n) (gnt_o & ~req_i) == '0);
  a_gnt_when_req :
  assert property (@(posedge clk) disable iff (!rst_n) (|req_i) |-> (|gnt_o));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
