// ============================================================================
// elh_formal_mirror_check.sv : invariants of one credit mirror
// ============================================================================

// Bound to the registers of an elh_credit_mirror inside a unit proof. These
// are the properties of the mirror proofs, repeated so that the induction of
// the unit can lean on them.
module elh_formal_mirror_check #(
    parameter  int unsigned Depth  = 10,
    parameter  int unsigned NumVcs = 8,
    localparam int unsigned CntW   = $clog2(Depth + 1)
) (
    input logic              rst_n,
    input logic [NumVcs-1:0] ok,
    input logic [  CntW-1:0] occupancy  [NumVcs],
    input logic [NumVcs-1:0] idle,
    input logic [  CntW-1:0] total,
    input logic [  CntW-1:0] shared_used,
    input logic              shared_room
);

  localparam int unsigned SharedDepth = Depth - NumVcs;
  localparam int unsigned SumW = CntW + 3;

  logic [SumW-1:0] sum;
  logic [SumW-1:0] shared;

  always_comb begin
    sum    = '0;
    shared = '0;
    for (int unsigned v = 0; v < NumVcs; v++) begin
      sum += SumW'(occupancy[v]);
      if (occupancy[v] > CntW'(1)) begin
        shared += SumW'(occupancy[v]) - 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int unsigned v = 0; v < NumVcs; v++) begin
        assert (32'(occupancy[v]) <= Depth);
        assert (ok[v] == (occupancy[v] == '0 || shared < SumW'(SharedDepth)));
        assert (idle[v] == (occupancy[v] == '0));
      end
      assert (SumW'(total) == sum);
      assert (shared <= SumW'(SharedDepth));
      assert (SumW'(shared_used) == shared);
      assert (shared_room == (shared < SumW'(SharedDepth)));
    end
  end

endmodule
