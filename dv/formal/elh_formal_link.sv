// ============================================================================
// elh_formal_link.sv : credit loop of one link into an input port
// ============================================================================

module elh_formal_link #(
    parameter int unsigned Depth  = 10,
    parameter int unsigned NumVcs = 8,
    parameter int unsigned Stages = 2
) (
    input logic                        clk,
    input logic                        send,
    input logic [elh_pkg::VcWidth-1:0] send_vc,
    input logic                        pop,
    input logic [elh_pkg::VcWidth-1:0] pop_vc
);

  import elh_pkg::*;

  localparam int unsigned CntW = $clog2(Depth + 1);
  localparam int unsigned SumW = CntW + 3;

  // --------------------------------------------------------------------------
  // Reset in the first cycle
  // --------------------------------------------------------------------------
  // The solver starts every other register at a free value.
  logic rst_n;
  logic started_q = 1'b0;

  always_ff @(posedge clk) started_q <= 1'b1;
  assign rst_n = started_q;

  // --------------------------------------------------------------------------
  // Sender mirror, as in the far credits of elh_out_port
  // --------------------------------------------------------------------------
  logic [NumVcs-1:0] send_ok;
  logic [  CntW-1:0] send_occupancy[NumVcs];
  logic [  CntW-1:0] send_total;
  crd_t              returned;

  elh_credit_mirror #(
      .Depth (Depth),
      .NumVcs(NumVcs)
  ) u_sender (
      .clk        (clk),
      .rst_n      (rst_n),
      .take_i     (send),
      .take_vc_i  (send_vc),
      .free_i     (returned.valid),
      .free_vc_i  (returned.vc),
      .ok_o       (send_ok),
      .occupancy_o(send_occupancy),
      .total_o    (send_total)
  );

  // --------------------------------------------------------------------------
  // Cable, both directions
  // --------------------------------------------------------------------------
  crd_t forward_q[Stages];
  crd_t return_q [Stages];
  crd_t credit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < Stages; s++) begin
        forward_q[s] <= '0;
        return_q[s]  <= '0;
      end
    end else begin
      forward_q[0] <= '{valid: send, vc: send_vc};
      return_q[0]  <= credit;
      for (int s = 1; s < Stages; s++) begin
        forward_q[s] <= forward_q[s-1];
        return_q[s]  <= return_q[s-1];
      end
    end
  end

  assign returned = return_q[Stages-1];

  // --------------------------------------------------------------------------
  // Receiver, as in elh_in_port
  // --------------------------------------------------------------------------
  // An arriving flit is stored when the buffer's own mirror allows it and
  // dropped otherwise. Both return a credit through elh_in_credit.
  logic [ NumVcs-1:0] store_ok;
  logic [   CntW-1:0] held       [NumVcs];
  logic [   CntW-1:0] held_total;
  logic               arrive;
  logic [VcWidth-1:0] arrive_vc;
  logic               store;
  logic               drop;

  assign arrive    = forward_q[Stages-1].valid;
  assign arrive_vc = forward_q[Stages-1].vc;
  assign store     = arrive && store_ok[arrive_vc];
  assign drop      = arrive && !store_ok[arrive_vc];

  elh_credit_mirror #(
      .Depth (Depth),
      .NumVcs(NumVcs)
  ) u_receiver (
      .clk        (clk),
      .rst_n      (rst_n),
      .take_i     (store),
      .take_vc_i  (arrive_vc),
      .free_i     (pop),
      .free_vc_i  (pop_vc),
      .ok_o       (store_ok),
      .occupancy_o(held),
      .total_o    (held_total)
  );

  elh_in_credit #(
      .Depth(Depth)
  ) u_credit (
      .clk      (clk),
      .rst_n    (rst_n),
      .drop_i   (drop),
      .drop_vc_i(arrive_vc),
      .free_i   (pop),
      .free_vc_i(pop_vc),
      .crd_o    (credit)
  );

  // --------------------------------------------------------------------------
  // Sender rule and buffer reads
  // --------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      assume (32'(send_vc) < NumVcs && 32'(pop_vc) < NumVcs);
      assume (!send || send_ok[send_vc]);
      assume (!pop || held[pop_vc] != '0);
    end
  end

  // --------------------------------------------------------------------------
  // Loop accounting
  // --------------------------------------------------------------------------
  // Per VC the sender counts every flit in the cable, in the buffer, owed as
  // a credit and on its way back.
  logic [SumW-1:0] in_loop     [NumVcs];
  logic [SumW-1:0] send_shared;
  logic [SumW-1:0] held_shared;
  logic [SumW-1:0] send_sum;
  logic [SumW-1:0] held_sum;

  always_comb begin
    send_shared = '0;
    held_shared = '0;
    send_sum    = '0;
    held_sum    = '0;
    for (int unsigned v = 0; v < NumVcs; v++) begin
      in_loop[v] = SumW'(held[v]) + SumW'(u_credit.pending_q[v]) +
                   SumW'(u_credit.crd_q.valid && u_credit.crd_q.vc == VcWidth'(v));
      for (int s = 0; s < Stages; s++) begin
        in_loop[v] += SumW'(forward_q[s].valid && forward_q[s].vc == VcWidth'(v));
        in_loop[v] += SumW'(return_q[s].valid && return_q[s].vc == VcWidth'(v));
      end
      send_sum += SumW'(send_occupancy[v]);
      held_sum += SumW'(held[v]);
      if (send_occupancy[v] > CntW'(1)) begin
        send_shared += SumW'(send_occupancy[v]) - 1'b1;
      end
      if (held[v] > CntW'(1)) begin
        held_shared += SumW'(held[v]) - 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      p_no_drop : assert (!arrive || store_ok[arrive_vc]);
      p_return_held : assert (!returned.valid || send_occupancy[returned.vc] != '0);
      p_send_bound : assert (32'(send_total) <= Depth && SumW'(send_total) == send_sum);
      p_held_bound : assert (32'(held_total) <= Depth && SumW'(held_total) == held_sum);
      p_send_shared :
      assert (SumW'(u_sender.shared_used_q) == send_shared && send_shared <= SumW'(Depth - NumVcs));
      p_held_shared :
      assert (SumW'(u_receiver.shared_used_q) == held_shared &&
                              held_shared <= SumW'(Depth - NumVcs));
      p_send_room : assert (u_sender.shared_room_q == (send_shared < SumW'(Depth - NumVcs)));
      p_held_room : assert (u_receiver.shared_room_q == (held_shared < SumW'(Depth - NumVcs)));
      for (int unsigned v = 0; v < NumVcs; v++) begin
        assert (SumW'(send_occupancy[v]) == in_loop[v]);
        assert (u_sender.idle_q[v] == (send_occupancy[v] == '0));
        assert (u_receiver.idle_q[v] == (held[v] == '0));
      end
      for (int unsigned v = NumVcs; v < elh_pkg::NumVcs; v++) begin
        assert (u_credit.pending_q[v] == '0);
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      c_buffer_full : cover (32'(held_total) == Depth);
      c_sender_full_in_flight :
      cover (32'(send_total) == Depth && held_total != '0 && returned.valid);
      // Only a flit stored and read at the receiver owes a credit, because no
      // arrival is dropped.
      c_round_trip : cover (returned.valid && send_occupancy[returned.vc] == CntW'(1));
    end
  end

endmodule
