// ============================================================================
// elh_in_row_credit.sv : credits toward the row buffers
// ============================================================================

module elh_in_row_credit #(
    parameter  elh_pkg::cfg_t Cfg  = elh_pkg::CfgDefault,
    localparam int unsigned   T    = Cfg.tiles_per_side,
    localparam int unsigned   ColW = T > 1 ? $clog2(T) : 1
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic          [               T-1:0] take_i,
    input  logic          [elh_pkg::VcWidth-1:0] take_vc_i,
    input  logic                                 restore_i,
    input  logic          [            ColW-1:0] restore_col_i,
    input  logic          [elh_pkg::VcWidth-1:0] restore_vc_i,
    input  elh_pkg::crd_t                        row_crd_i    [T],
    output logic          [ elh_pkg::NumVcs-1:0] ok_o         [T]
);

  import elh_pkg::*;

  localparam int unsigned Depth = Cfg.row_buf_depth;
  localparam int unsigned CountW = $clog2(Depth + 1);

  // --------------------------------------------------------------------------
  // One mirror per tile column
  // --------------------------------------------------------------------------
  // A squashed flit gives its credit back through a pending count, because
  // the mirror takes one free per cycle and the row may return one too.
  for (genvar c = 0; c < T; c++) begin : g_column
    logic [ CountW-1:0] restore_q       [NumVcs];
    logic [ NumVcs-1:0] restore_waiting;
    logic [VcWidth-1:0] restore_vc;
    logic               restore;
    logic [ CountW-1:0] occupancy       [NumVcs];
    logic [ CountW-1:0] total;

    for (genvar v = 0; v < NumVcs; v++) begin : g_waiting
      assign restore_waiting[v] = restore_q[v] != '0;
    end

    always_comb begin
      restore_vc = '0;
      for (int v = NumVcs - 1; v >= 0; v--) begin
        if (restore_waiting[v]) begin
          restore_vc = VcWidth'(v);
        end
      end
    end

    assign restore = !row_crd_i[c].valid && (|restore_waiting);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int unsigned v = 0; v < NumVcs; v++) begin
          restore_q[v] <= '0;
        end
      end else begin
        for (int unsigned v = 0; v < NumVcs; v++) begin
          restore_q[v] <= restore_q[v]
              + CountW'(restore_i && restore_col_i == ColW'(c) && restore_vc_i == VcWidth'(v))
              - CountW'(restore && restore_vc == VcWidth'(v));
        end
      end
    end

    elh_credit_mirror #(
        .Depth (Depth),
        .NumVcs(NumVcs)
    ) u_mirror (
        .clk        (clk),
        .rst_n      (rst_n),
        .take_i     (take_i[c]),
        .take_vc_i  (take_vc_i),
        .free_i     (row_crd_i[c].valid || restore),
        .free_vc_i  (row_crd_i[c].valid ? row_crd_i[c].vc : restore_vc),
        .ok_o       (ok_o[c]),
        .occupancy_o(occupancy),
        .total_o    (total)
    );

    // ------------------------------------------------------------------------
    // Assertions
    // ------------------------------------------------------------------------
`ifndef SYNTHESIS
    // The reset also disables the checks, which is not a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    a_total :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(total) <= Depth);

    // Folded over the VCs to keep the simulation model's scopes few
    logic [NumVcs-1:0] vc_restore_held;

    always_comb begin
      for (int v = 0; v < NumVcs; v++) begin
        vc_restore_held[v] = restore_q[v] <= occupancy[v];
      end
    end

    a_restore_held :
    assert property (@(posedge clk) disable iff (!rst_n) &vc_restore_held);
    /* verilator lint_on SYNCASYNCNET */
`endif
  end

endmodule
