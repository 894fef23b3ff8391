// ============================================================================
// elh_arb_age.sv : oldest-first arbiter with round-robin ties
// ============================================================================

module elh_arb_age #(
    parameter int unsigned N    = 4,
    parameter int unsigned AgeW = elh_pkg::AgeWidth,
    localparam int unsigned IdxW = N > 1 ? $clog2(N) : 1
) (
    input  logic            clk,
    input  logic            rst_n,
    input  logic [   N-1:0] req_i,
    input  logic [AgeW-1:0] age_i    [N],
    input  logic            advance_i,
    output logic [   N-1:0] gnt_o,
    output logic [IdxW-1:0] gnt_idx_o
);

  localparam int unsigned Levels = $clog2(N);
  localparam int unsigned Leaves = 1 << Levels;
  localparam int unsigned Nodes = 2 * Leaves - 1;

  typedef struct packed {
    logic            valid;
    logic            ahead;
    logic [AgeW-1:0] age;
    logic [IdxW-1:0] idx;
  } node_t;

  // --------------------------------------------------------------------------
  // Round-robin mask
  // --------------------------------------------------------------------------
  logic [N-1:0] mask_q;
  logic [N-1:0] mask_next;

  assign mask_next = ~(gnt_o | (gnt_o - 1'b1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_q <= '1;
    end else if (advance_i && (|req_i)) begin
      mask_q <= mask_next;
    end
  end

  // --------------------------------------------------------------------------
  // Comparison tree
  // --------------------------------------------------------------------------
  // Heap order: node k has children 2k+1 and 2k+2, leaves start at Leaves-1.
  // The left child always holds the lower indices, so on equal age and equal
  // mask rank the left one wins.
  node_t node[Nodes]  /* verilator split_var */;

  for (genvar i = 0; i < Leaves; i++) begin : g_leaf
    if (i < N) begin : g_used
      assign node[Leaves-1+i] = '{
              valid: req_i[i],
              ahead: mask_q[i],
              age: age_i[i],
              idx: IdxW'(i)
          };
    end else begin : g_pad
      assign node[Leaves-1+i] = '0;
    end
  end

  for (genvar k = 0; k < Leaves - 1; k++) begin : g_node
    node_t left;
    node_t right;
    logic [AgeW-1:0] diff;
    logic right_older;
    logic right_ahead;
    logic take_right;

    assign left = node[2*k+1];
    assign right = node[2*k+2];
    assign diff = left.age - right.age;
    assign right_older = (diff != '0) && !diff[AgeW-1];
    assign right_ahead = right.ahead && !left.ahead;
    assign take_right = right.valid &&
        (!left.valid || right_older || ((left.age == right.age) && right_ahead));
    assign node[k] = take_right ? right : left;
  end

  // --------------------------------------------------------------------------
  // Grant
  // --------------------------------------------------------------------------
  assign gnt_idx_o = node[0].idx;

  always_comb begin
    gnt_o = '0;
    if (node[0].valid) begin
      gnt_o[node[0].idx] = 1'b1;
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
