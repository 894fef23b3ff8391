// ============================================================================
// elh_in_credit.sv : link credit return with pending counts
// ============================================================================

module elh_in_credit #(
    parameter int unsigned Depth = 384
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 drop_i,
    input  logic          [elh_pkg::VcWidth-1:0] drop_vc_i,
    input  logic                                 free_i,
    input  logic          [elh_pkg::VcWidth-1:0] free_vc_i,
    output elh_pkg::crd_t                        crd_o
);

  import elh_pkg::*;

  localparam int unsigned CountW = $clog2(Depth + 1);

  // --------------------------------------------------------------------------
  // Pending counts
  // --------------------------------------------------------------------------
  logic [ CountW-1:0] pending_q[NumVcs];
  logic [ NumVcs-1:0] waiting;
  logic [ NumVcs-1:0] grant;
  logic [VcWidth-1:0] grant_vc;
  crd_t               crd_q;

  for (genvar v = 0; v < NumVcs; v++) begin : g_vc
    logic add_drop;
    logic add_free;
    logic sent;

    assign waiting[v] = pending_q[v] != '0;
    assign add_drop   = drop_i && drop_vc_i == VcWidth'(v);
    assign add_free   = free_i && free_vc_i == VcWidth'(v);
    assign sent       = grant[v];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pending_q[v] <= '0;
      end else begin
        pending_q[v] <= pending_q[v] + CountW'(add_drop) + CountW'(add_free) - CountW'(sent);
      end
    end
  end

  elh_arb_rr #(
      .N(NumVcs)
  ) u_return_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_i    (waiting),
      .advance_i(1'b1),
      .gnt_o    (grant),
      .gnt_idx_o(grant_vc)
  );

  // --------------------------------------------------------------------------
  // Return register
  // --------------------------------------------------------------------------
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crd_q <= '0;
    end else begin
      crd_q.valid <= |waiting;
      crd_q.vc    <= grant_vc;
    end
  end

  assign crd_o = crd_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The reset also disables the checks, which is not a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  for (genvar v = 0; v < NumVcs; v++) begin : g_check
    a_pending_bound :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(pending_q[v]) <= Depth);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
