// ============================================================================
// elh_formal_mirror.sv : credit mirror bounds and credit rule
// ============================================================================

module elh_formal_mirror #(
    parameter  int unsigned Depth     = 24,
    parameter  int unsigned NumVcs    = 8,
    parameter  bit          CoverFull = 1'b1,
    parameter  int unsigned MaxTake   = 1,
    localparam int unsigned TakeW     = $clog2(MaxTake + 1)
) (
    input logic                        clk,
    input logic                        take,
    input logic [elh_pkg::VcWidth-1:0] take_vc,
    input logic [           TakeW-1:0] take_count,
    input logic                        free,
    input logic [elh_pkg::VcWidth-1:0] free_vc,
    input logic                        give,
    input logic [elh_pkg::VcWidth-1:0] give_vc,
    input logic [           TakeW-1:0] give_count
);

  localparam int unsigned CntW = $clog2(Depth + 1);
  localparam int unsigned SharedDepth = Depth - NumVcs;

  // --------------------------------------------------------------------------
  // Reset in the first cycle
  // --------------------------------------------------------------------------
  // The solver starts every other register at a free value.
  logic rst_n;
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  // --------------------------------------------------------------------------
  // Mirror
  // --------------------------------------------------------------------------
  logic [NumVcs-1:0] ok;
  logic [  CntW-1:0] occupancy[NumVcs];
  logic [  CntW-1:0] total;

  elh_credit_mirror #(
      .Depth  (Depth),
      .NumVcs (NumVcs),
      .MaxTake(MaxTake)
  ) u_mirror (
      .clk         (clk),
      .rst_n       (rst_n),
      .take_i      (take),
      .take_vc_i   (take_vc),
      .take_count_i(take_count),
      .free_i      (free),
      .free_vc_i   (free_vc),
      .give_i      (give),
      .give_vc_i   (give_vc),
      .give_count_i(give_count),
      .ok_o        (ok),
      .occupancy_o (occupancy),
      .total_o     (total)
  );

  // --------------------------------------------------------------------------
  // Rule of the specification
  // --------------------------------------------------------------------------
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

  // --------------------------------------------------------------------------
  // Sender and receiver
  // --------------------------------------------------------------------------
  // The sender takes only as many credits as the rule allows, and the
  // receiver returns only held entries, one at a time or several of one VC.
  // The loop proofs discharge the return assumptions against real buffers.
  logic [SumW-1:0] room;
  logic [SumW-1:0] held;

  assign room = SumW'(SharedDepth) - shared + SumW'(occupancy[take_vc] == '0);
  assign held = SumW'(occupancy[give_vc]) - SumW'(free && free_vc == give_vc);

  always_comb begin
    if (rst_n) begin
      assume (32'(take_vc) < NumVcs && 32'(free_vc) < NumVcs && 32'(give_vc) < NumVcs);
      assume (!take || (ok[take_vc] && take_count != '0 && SumW'(take_count) <= room));
      assume (!free || occupancy[free_vc] != '0);
      assume (!give || (give_count != '0 && SumW'(give_count) <= held));
      if (MaxTake == 1) begin
        assume (take_count == TakeW'(1) && !give);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      for (int unsigned v = 0; v < NumVcs; v++) begin
        assert (32'(occupancy[v]) <= Depth);
        assert (ok[v] == (occupancy[v] == '0 || shared < SumW'(SharedDepth)));
        assert (u_mirror.idle_q[v] == (occupancy[v] == '0));
      end
      p_total_bound : assert (32'(total) <= Depth);
      p_total_sum : assert (SumW'(total) == sum);
      p_shared_bound : assert (shared <= SumW'(SharedDepth));
      p_shared_count : assert (SumW'(u_mirror.shared_used_q) == shared);
      p_shared_room : assert (u_mirror.shared_room_q == (shared < SumW'(SharedDepth)));
    end
  end

  always_comb begin
    if (rst_n) begin
      c_shared_full : cover (shared == SumW'(SharedDepth) && 32'(total) < Depth);
      c_one_vc_all_shared : cover (32'(occupancy[0]) == SharedDepth + 1);
      c_returned_shared : cover (free && occupancy[free_vc] > CntW'(1));
      c_round_trip : cover (free && occupancy[free_vc] == CntW'(1));
    end
  end

  if (MaxTake > 1) begin : g_cover_packet
    always_comb begin
      if (rst_n) begin
        c_take_largest : cover (take && 32'(take_count) == SharedDepth + 1);
        c_take_beside_return :
        cover (take && take_count > TakeW'(1) && free && free_vc != take_vc &&
                                      occupancy[free_vc] == CntW'(1));
        c_give_beside_return : cover (give && free && give_vc == free_vc && give_count > TakeW'(1));
        c_all_three : cover (take && free && give && take_vc != give_vc);
        c_take_at_return :
        cover (take && take_count > TakeW'(1) && free && free_vc == take_vc &&
                                  occupancy[take_vc] == CntW'(1));
      end
    end
  end

  if (CoverFull) begin : g_cover_full
    always_comb begin
      if (rst_n) begin
        c_full : cover (32'(total) == Depth);
        c_full_free : cover (32'(total) == Depth && free);
      end
    end
  end

endmodule
