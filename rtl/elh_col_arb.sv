// ============================================================================
// elh_col_arb.sv : oldest-first pick over column buffer heads
// ============================================================================

module elh_col_arb #(
    parameter  int unsigned T    = 8,
    localparam int unsigned SrcW = T > 1 ? $clog2(T) : 1
) (
    input  logic [  elh_pkg::NumVcs-1:0] request_i [T],
    input  logic [elh_pkg::AgeWidth-1:0] age_i     [T][elh_pkg::NumVcs],
    input  logic [  elh_pkg::NumVcs-1:0] head_i    [T],
    input  logic [  elh_pkg::NumVcs-1:0] tail_i    [T],
    input  logic [  elh_pkg::NumVcs-1:0] vc_mask_i [T],
    input  logic [                T-1:0] row_mask_i,
    output logic                         valid_o,
    output logic [             SrcW-1:0] src_o,
    output logic [ elh_pkg::VcWidth-1:0] vc_o,
    output logic                         head_o,
    output logic                         tail_o
);

  import elh_pkg::*;

  // --------------------------------------------------------------------------
  // Oldest VC of each column buffer
  // --------------------------------------------------------------------------
  logic [       T-1:0] local_valid;
  logic [AgeWidth-1:0] local_age   [T];
  logic [ VcWidth-1:0] local_vc    [T];
  logic [       T-1:0] local_head;
  logic [       T-1:0] local_tail;

  for (genvar r = 0; r < T; r++) begin : g_row
    logic [NumVcs-1:0] onehot;

    elh_col_oldest #(
        .N(NumVcs)
    ) u_oldest (
        .request_i(request_i[r]),
        .age_i    (age_i[r]),
        .ahead_i  (vc_mask_i[r]),
        .onehot_o (onehot)
    );

    always_comb begin
      local_age[r] = '0;
      local_vc[r]  = '0;
      for (int unsigned v = 0; v < NumVcs; v++) begin
        local_age[r] |= onehot[v] ? age_i[r][v] : '0;
        local_vc[r] |= onehot[v] ? VcWidth'(v) : '0;
      end
    end

    assign local_valid[r] = |request_i[r];
    assign local_head[r]  = |(onehot & head_i[r]);
    assign local_tail[r]  = |(onehot & tail_i[r]);
  end

  // --------------------------------------------------------------------------
  // Oldest column buffer
  // --------------------------------------------------------------------------
  logic [T-1:0] row_onehot;

  elh_col_oldest #(
      .N(T)
  ) u_oldest (
      .request_i(local_valid),
      .age_i    (local_age),
      .ahead_i  (row_mask_i),
      .onehot_o (row_onehot)
  );

  always_comb begin
    src_o = '0;
    vc_o  = '0;
    for (int unsigned r = 0; r < T; r++) begin
      src_o |= row_onehot[r] ? SrcW'(r) : '0;
      vc_o |= row_onehot[r] ? local_vc[r] : '0;
    end
  end

  assign valid_o = |local_valid;
  assign head_o  = |(row_onehot & local_head);
  assign tail_o  = |(row_onehot & local_tail);

endmodule
