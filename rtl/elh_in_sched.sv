// ============================================================================
// elh_in_sched.sv : input-port read pick over VCs and columns
// ============================================================================

module elh_in_sched #(
    parameter  int unsigned T         = 8,
    localparam int unsigned NumVcs    = elh_pkg::NumVcs,
    localparam int unsigned NumQueues = NumVcs * T,
    localparam int unsigned VcWidth   = elh_pkg::VcWidth,
    localparam int unsigned AgeWidth  = elh_pkg::AgeWidth,
    localparam int unsigned ColW      = T > 1 ? $clog2(T) : 1
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic [NumQueues-1:0] want_i,
    input  logic [ AgeWidth-1:0] age_i      [NumQueues],
    output logic                 pop_o,
    output logic [  VcWidth-1:0] pop_vc_o,
    output logic [   NumVcs-1:0] vc_grant_o,
    output logic [        T-1:0] col_grant_o[   NumVcs],
    output logic [     ColW-1:0] col_pick_o [   NumVcs],
    output logic [ AgeWidth-1:0] pick_age_o [   NumVcs]
);

  // --------------------------------------------------------------------------
  // Round robin over the columns of each VC
  // --------------------------------------------------------------------------
  // mask_q marks the columns at or after the pointer. The lowest wanted column
  // is found by prefix ORs rather than a carry chain, because the pick sits
  // in front of the age comparison on the pop path.
  logic [   T-1:0] mask_q  [NumVcs];
  logic [NumVcs-1:0] vc_want;

  for (genvar v = 0; v < NumVcs; v++) begin : g_column
    logic [T-1:0] want;
    logic [T-1:0] masked;
    logic [T-1:0] below_masked;
    logic [T-1:0] below_want;
    logic [T-1:0] grant;
    logic [T-1:0] after;
    logic         any_masked;

    assign want = want_i[v*T+:T];
    assign masked = want & mask_q[v];
    assign any_masked = |masked;

    always_comb begin
      below_masked[0] = 1'b0;
      below_want[0]   = 1'b0;
      for (int unsigned c = 1; c < T; c++) begin
        below_masked[c] = |(masked & ((T'(1) << c) - 1'b1));
        below_want[c]   = |(want & ((T'(1) << c) - 1'b1));
      end
    end

    assign grant = any_masked ? masked & ~below_masked : want & ~below_want;

    // Columns after the granted one
    always_comb begin
      after[0] = 1'b0;
      for (int unsigned c = 1; c < T; c++) begin
        after[c] = |(grant & ((T'(1) << c) - 1'b1));
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        mask_q[v] <= '1;
      end else if (vc_grant_o[v]) begin
        mask_q[v] <= after;
      end
    end

    always_comb begin
      col_pick_o[v] = '0;
      pick_age_o[v] = '0;
      for (int unsigned c = 0; c < T; c++) begin
        if (grant[c]) begin
          col_pick_o[v] |= ColW'(c);
          pick_age_o[v] |= age_i[v*T+c];
        end
      end
    end

    assign col_grant_o[v] = grant;
    assign vc_want[v]     = |want;
  end

  // --------------------------------------------------------------------------
  // Oldest pick over the VCs
  // --------------------------------------------------------------------------
  // This is the tournament of elh_arb_age, with every match that can occur
  // compared at once from the leaves instead of level by level, so only one
  // age comparison lies on the pop path. A VC wins a level when it won the
  // level below and beats the winner of the other half.
  localparam int unsigned Levels = $clog2(NumVcs);

  logic [NumVcs-1:0] ahead_q;
  logic [NumVcs-1:0] beats    [  NumVcs];
  logic [NumVcs-1:0] win      [Levels+1];
  logic [NumVcs-1:0] vc_grant;

  // The right contestant takes a match when it is older, or as old and
  // ahead of the round-robin mask while the left one is not.
  function automatic logic right_takes(
      logic left_req, logic right_req, logic [AgeWidth-1:0] left_age,
      logic [AgeWidth-1:0] right_age, logic left_ahead, logic right_ahead);
    logic [AgeWidth-1:0] diff;
    diff = left_age - right_age;
    return right_req && (!left_req || (diff != '0 && !diff[AgeWidth-1]) ||
                         (diff == '0 && right_ahead && !left_ahead));
  endfunction

  always_comb begin
    for (int unsigned i = 0; i < NumVcs; i++) begin
      for (int unsigned k = 0; k < NumVcs; k++) begin
        if (i < k) begin
          beats[i][k] = !right_takes(vc_want[i], vc_want[k], pick_age_o[i], pick_age_o[k],
                                     ahead_q[i], ahead_q[k]);
        end else if (i > k) begin
          beats[i][k] = right_takes(vc_want[k], vc_want[i], pick_age_o[k], pick_age_o[i],
                                    ahead_q[k], ahead_q[i]);
        end else begin
          beats[i][k] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    win[0] = '1;
    for (int unsigned level = 1; level <= Levels; level++) begin
      for (int unsigned i = 0; i < NumVcs; i++) begin
        logic rival;
        rival = 1'b0;
        for (int unsigned k = 0; k < NumVcs; k++) begin
          if ((k >> level) == (i >> level) && (k >> (level - 1)) != (i >> (level - 1))) begin
            rival |= win[level-1][k] && beats[i][k];
          end
        end
        win[level][i] = win[level-1][i] && rival;
      end
    end
  end

  // The arbiter grants whenever any head wants, so the pop and the
  // cut-through decision behind it skip the comparison.
  assign pop_o    = |want_i;
  assign vc_grant = pop_o ? win[Levels] : '0;

  always_comb begin
    pop_vc_o = '0;
    for (int unsigned v = 0; v < NumVcs; v++) begin
      if (vc_grant[v]) begin
        pop_vc_o |= VcWidth'(v);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_q <= '1;
    end else if (pop_o) begin
      ahead_q <= ~(vc_grant | (vc_grant - 1'b1));
    end
  end

  assign vc_grant_o = vc_grant;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The reset also disables the checks, which is not a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    assert (T >= 2 && (T & (T - 1)) == 0)
    else $fatal(1, "elh_in_sched: tiles per side must be a power of two");
  end

  for (genvar v = 0; v < NumVcs; v++) begin : g_check
    logic [T-1:0] ahead;

    // Wanted columns from the pointer on, as the pick must see them
    assign ahead = want_i[v*T+:T] & mask_q[v];

    a_col_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        col_grant_o[v]
    ) && (col_grant_o[v] != '0) == vc_want[v]);
    a_col_in_want :
    assert property (@(posedge clk) disable iff (!rst_n) (col_grant_o[v] & ~want_i[v*T+:T]) == '0);
    a_col_round_robin :
    assert property (@(posedge clk) disable iff (!rst_n)
        ahead != '0 |-> (col_grant_o[v] & ahead) != '0 &&
                        ((col_grant_o[v] - 1'b1) & ahead) == '0);
    a_col_pointer_moves :
    assert property (@(posedge clk) disable iff (!rst_n) vc_grant_o[v] |=> mask_q[v] == ~(($past(
        g_column[v].grant
    ) << 1) - 1'b1));
  end

  // The tournament against the arbiter it unrolls
  logic [ NumVcs-1:0] model_grant;
  logic [VcWidth-1:0] model_vc;

  elh_arb_age #(
      .N   (NumVcs),
      .AgeW(AgeWidth)
  ) u_model_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_i    (vc_want),
      .age_i    (pick_age_o),
      .advance_i(pop_o),
      .gnt_o    (model_grant),
      .gnt_idx_o(model_vc)
  );

  a_vc_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      vc_grant_o
  ) && pop_o == (vc_grant_o != '0) && (!pop_o || vc_grant_o[pop_vc_o]));
  a_vc_tournament :
  assert property (@(posedge clk) disable iff (!rst_n)
      vc_grant_o == model_grant && (!pop_o || pop_vc_o == model_vc));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
