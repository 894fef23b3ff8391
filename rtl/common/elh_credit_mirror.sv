// ============================================================================
// elh_credit_mirror.sv : shared-buffer credit counters per VC
// ============================================================================

module elh_credit_mirror #(
    parameter  int unsigned Depth   = 16,
    parameter  int unsigned NumVcs  = 8,
    parameter  int unsigned MaxTake = 1,
    localparam int unsigned CntW    = $clog2(Depth + 1),
    localparam int unsigned TakeW   = $clog2(MaxTake + 1)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        take_i,
    input  logic [elh_pkg::VcWidth-1:0] take_vc_i,
    input  logic [           TakeW-1:0] take_count_i = TakeW'(1),
    input  logic                        free_i,
    input  logic [elh_pkg::VcWidth-1:0] free_vc_i,
    input  logic                        give_i = 1'b0,
    input  logic [elh_pkg::VcWidth-1:0] give_vc_i = '0,
    input  logic [           TakeW-1:0] give_count_i = '0,
    output logic [          NumVcs-1:0] ok_o,
    output logic [            CntW-1:0] occupancy_o             [NumVcs],
    output logic [            CntW-1:0] total_o
);

  localparam int unsigned SharedDepth = Depth - NumVcs;

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------
  // shared_used_q counts the entries above the first one of each VC. It moves
  // by the change of max(occupancy - 1, 0) of every VC, so it never needs a
  // sum over the VCs and never drifts from it.
  logic [  CntW-1:0] occupancy_q      [NumVcs];
  logic [NumVcs-1:0] idle_q;
  logic [  CntW-1:0] total_q;
  logic [  CntW-1:0] shared_used_q;
  logic              shared_room_q;

  logic [  CntW-1:0] shared_used_next;
  logic [  CntW-1:0] occupancy_next   [NumVcs];
  logic [  CntW-1:0] total_next;
  logic              shared_room_next;
  logic [NumVcs-1:0] idle_next;

  if (MaxTake == 1) begin : g_single
    // One credit in, one out, as every loop but the row credits has it
    logic same_vc;
    logic take_shared;
    logic free_shared;

    assign same_vc = take_i && free_i && (take_vc_i == free_vc_i);
    assign take_shared = take_i && !same_vc && !idle_q[take_vc_i];
    assign free_shared = free_i && !same_vc && (occupancy_q[free_vc_i] > CntW'(1));

    always_comb begin
      shared_used_next = shared_used_q;
      if (take_shared && !free_shared) begin
        shared_used_next = shared_used_q + 1'b1;
      end else if (free_shared && !take_shared) begin
        shared_used_next = shared_used_q - 1'b1;
      end
    end

    always_comb begin
      for (int unsigned v = 0; v < NumVcs; v++) begin
        occupancy_next[v] = occupancy_q[v];
        if (!same_vc) begin
          if (take_i && (take_vc_i == elh_pkg::VcWidth'(v))) begin
            occupancy_next[v] = occupancy_q[v] + 1'b1;
          end
          if (free_i && (free_vc_i == elh_pkg::VcWidth'(v))) begin
            occupancy_next[v] = occupancy_q[v] - 1'b1;
          end
        end
      end
    end

    assign shared_room_next = shared_used_next < CntW'(SharedDepth);

    for (genvar v = 0; v < NumVcs; v++) begin : g_idle
      assign idle_next[v] = occupancy_next[v] == '0;
    end

    always_comb begin
      total_next = total_q;
      if (take_i && !free_i) begin
        total_next = total_q + 1'b1;
      end else if (free_i && !take_i) begin
        total_next = total_q - 1'b1;
      end
    end
  end else begin : g_multi
    // Several credits of one VC in, one credit of any VC and several of one
    // VC out, all in one cycle. The take is decided late, so the state after
    // the frees is formed first and the take only adds its own count: L to
    // its VC, and L - 1 or L to the shared count as its VC is idle after the
    // frees or not.
    logic [  CntW-1:0] out_amount        [NumVcs];
    logic [  CntW-1:0] out_total;
    logic [  CntW-1:0] freed             [NumVcs];
    logic [NumVcs-1:0] freed_idle;
    logic [  CntW-1:0] emptied;
    logic [  CntW-1:0] freed_total;
    logic [  CntW-1:0] freed_shared;
    logic [  CntW-1:0] freed_room;
    logic [  CntW-1:0] limit             [NumVcs];
    logic [  CntW-1:0] shared_taken;
    logic [  CntW-1:0] shared_taken_idle;
    logic [NumVcs-1:0] room_left;
    logic [NumVcs-1:0] take_here;
    logic              take_idle;

    // State after the frees. Every credit returned leaves the shared part
    // except the last one of a VC that empties.
    always_comb begin
      out_total = CntW'(free_i) + (give_i ? CntW'(give_count_i) : '0);
      emptied   = '0;
      for (int unsigned v = 0; v < NumVcs; v++) begin
        out_amount[v] = CntW'(free_i && free_vc_i == elh_pkg::VcWidth'(v)) +
            (give_i && give_vc_i == elh_pkg::VcWidth'(v) ? CntW'(give_count_i) : '0);
        freed[v] = occupancy_q[v] - out_amount[v];
        freed_idle[v] = occupancy_q[v] == out_amount[v];
        emptied = emptied + CntW'(freed_idle[v] && !idle_q[v]);
      end
      freed_total  = total_q - out_total;
      freed_shared = shared_used_q + emptied - out_total;
      freed_room   = CntW'(SharedDepth) - freed_shared;
      for (int unsigned v = 0; v < NumVcs; v++) begin
        limit[v] = freed_room + CntW'(freed_idle[v]);
      end
    end

    // Take, its results formed beside each other and selected last
    assign take_idle = freed_idle[take_vc_i];
    assign shared_taken = freed_shared + CntW'(take_count_i);
    assign shared_taken_idle = shared_taken - 1'b1;

    always_comb begin
      for (int unsigned v = 0; v < NumVcs; v++) begin
        take_here[v] = take_i && take_vc_i == elh_pkg::VcWidth'(v);
        occupancy_next[v] = take_here[v] ? freed[v] + CntW'(take_count_i) : freed[v];
        idle_next[v] = freed_idle[v] && !take_here[v];
        room_left[v] = CntW'(take_count_i) < limit[v];
      end
      shared_used_next = freed_shared;
      total_next       = freed_total;
      shared_room_next = freed_room != '0;
      if (take_i) begin
        shared_used_next = take_idle ? shared_taken_idle : shared_taken;
        total_next       = freed_total + CntW'(take_count_i);
        shared_room_next = room_left[take_vc_i];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned v = 0; v < NumVcs; v++) begin
        occupancy_q[v] <= '0;
      end
      idle_q        <= '1;
      total_q       <= '0;
      shared_used_q <= '0;
      shared_room_q <= SharedDepth > 0;
    end else begin
      for (int unsigned v = 0; v < NumVcs; v++) begin
        occupancy_q[v] <= occupancy_next[v];
        idle_q[v]      <= idle_next[v];
      end
      total_q       <= total_next;
      shared_used_q <= shared_used_next;
      shared_room_q <= shared_room_next;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign ok_o        = idle_q | {NumVcs{shared_room_q}};
  assign occupancy_o = occupancy_q;
  assign total_o     = total_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The reset also disables the checks, which is not a synchronous use.
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    assert (Depth >= NumVcs)
    else $fatal(1, "elh_credit_mirror: Depth below NumVcs");
    assert (NumVcs <= (1 << elh_pkg::VcWidth))
    else $fatal(1, "elh_credit_mirror: NumVcs above the VC field");
    assert (MaxTake >= 1 && MaxTake <= Depth)
    else $fatal(1, "elh_credit_mirror: MaxTake outside 1 to Depth");
  end

  logic [31:0] occupancy_sum;
  logic [31:0] shared_sum;
  logic [31:0] out_sum;

  always_comb begin
    occupancy_sum = '0;
    shared_sum    = '0;
    for (int unsigned v = 0; v < NumVcs; v++) begin
      occupancy_sum += 32'(occupancy_q[v]);
      if (occupancy_q[v] > 1) begin
        shared_sum += 32'(occupancy_q[v]) - 1;
      end
    end
    out_sum = 32'(free_i && give_i && free_vc_i == give_vc_i) + 32'(give_i ? give_count_i : '0);
  end

  a_take_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_i |-> ok_o[take_vc_i] && take_count_i != '0 &&
                 32'(take_count_i) <= SharedDepth - shared_sum + 32'(idle_q[take_vc_i]));
  a_take_vc :
  assert property (@(posedge clk) disable iff (!rst_n) take_i |-> (32'(take_vc_i) < NumVcs));
  a_free_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_i |-> (32'(free_vc_i) < NumVcs) && (occupancy_q[free_vc_i] != '0));
  a_give_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      give_i |-> 32'(give_vc_i) < NumVcs && out_sum <= 32'(occupancy_q[give_vc_i]));
  a_total_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(total_q) <= Depth);
  a_total_sum :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy_sum == 32'(total_q));
  a_shared_sum :
  assert property (@(posedge clk) disable iff (!rst_n) shared_sum == 32'(shared_used_q));
  a_shared_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(shared_used_q) <= SharedDepth);

  // Credit rule of the specification, per VC, folded into one assertion each
  // to keep the simulation model's scopes few
  logic [NumVcs-1:0] vc_bound;
  logic [NumVcs-1:0] vc_idle;
  logic [NumVcs-1:0] vc_rule;

  always_comb begin
    for (int unsigned v = 0; v < NumVcs; v++) begin
      vc_bound[v] = 32'(occupancy_q[v]) <= Depth;
      vc_idle[v]  = idle_q[v] == (occupancy_q[v] == '0);
      vc_rule[v]  = ok_o[v] == ((occupancy_q[v] == '0) || (shared_sum < SharedDepth));
    end
  end

  a_vc_bound :
  assert property (@(posedge clk) disable iff (!rst_n) &vc_bound);
  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n) &vc_idle);
  a_rule :
  assert property (@(posedge clk) disable iff (!rst_n) &vc_rule);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
