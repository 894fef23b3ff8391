// ============================================================================
// elh_tb_link.sv : link partner model of one router port
// ============================================================================

module elh_tb_link #(
    parameter int Port = 0
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    output logic                                    in_valid,
    input  logic                                    in_ready,
    output elh_pkg::flit_t                          in_flit,
    input  logic                                    in_crd_valid,
    input  logic           [  elh_pkg::VcWidth-1:0] in_crd_vc,
    input  logic           [elh_pkg::HintWidth-1:0] in_hint,
    input  logic                                    out_valid,
    output logic                                    out_ready,
    input  elh_pkg::flit_t                          out_flit,
    output logic                                    out_crd_valid,
    output logic           [  elh_pkg::VcWidth-1:0] out_crd_vc,
    output logic           [elh_pkg::HintWidth-1:0] out_hint,
    input  logic                                    out_sleep_req,
    output logic                                    out_sleep_ack
);

  import elh_pkg::*;
  import elh_tb_pkg::*;

  localparam int WakeMax = 40;
  localparam int EntryMax = 30;
  localparam int HintPeriod = 50;

  // --------------------------------------------------------------------------
  // Upstream sender state
  // --------------------------------------------------------------------------
  int     up_occupancy  [NumVcs];
  longint up_return_due [     $];
  int     up_return_vc  [     $];
  int     inject_tokens;
  int     send_vc;
  bit     mid_packet;

  // --------------------------------------------------------------------------
  // Downstream receiver state
  // --------------------------------------------------------------------------
  int     down_occupancy[NumVcs];
  longint far_arrive_due[     $];
  int     far_arrive_vc [     $];
  int     far_queue     [     $];
  longint credit_due    [     $];
  int     credit_vc     [     $];
  int     ready_tokens;
  int     drain_tokens;
  bit     stalled;
  flit_t  stalled_flit;
  int     hint_timer;
  int     entry_timer;
  int     wake_timer;

  function automatic longint now_cycle();
    return $time / ClkPeriod;
  endfunction

  function automatic int occupancy_sum(int occupancy[NumVcs]);
    int total = 0;
    foreach (occupancy[v]) total += occupancy[v];
    return total;
  endfunction

  // Next VC to send on: stay on a packet under way unless the link interleaves
  function automatic int choose_vc();
    int ready_vcs[$];
    if (mid_packet && !env.interleave) begin
      if (env.tx_q[Port][send_vc].size() > 0 && credit_ok(up_occupancy, send_vc, InDepth))
        return send_vc;
      return -1;
    end
    for (int v = 0; v < NumVcs; v++) begin
      if (env.tx_q[Port][v].size() > 0 && credit_ok(up_occupancy, v, InDepth))
        ready_vcs.push_back(v);
    end
    if (ready_vcs.size() == 0) return -1;
    return ready_vcs[$urandom%ready_vcs.size()];
  endfunction

  // --------------------------------------------------------------------------
  // Upstream sender
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    int vc;
    if (!rst_n) begin
      in_valid <= 1'b0;
      in_flit  <= '0;
      foreach (up_occupancy[v]) up_occupancy[v] = 0;
      up_return_due.delete();
      up_return_vc.delete();
      inject_tokens = 0;
      send_vc       = 0;
      mid_packet    = 1'b0;
    end else if (env != null) begin

      // Reset and sweep
      if (!in_ready && (in_crd_valid || in_hint != '0)) begin
        env.fail($sformatf("port %0d: credit return or hint while in_ready is low", Port));
      end
      if (in_ready && env.first_ready_time[Port] < 0) env.first_ready_time[Port] = $time;

      // Flit taken
      if (in_valid && in_ready) begin
        vc = int'(in_flit.vc);
        void'(env.tx_q[Port][vc].pop_front());
        up_occupancy[vc]++;
        mid_packet = !in_flit.tail;
        send_vc    = vc;
        env.ingress(Port, in_flit, $time);
      end

      // Credit returns over the cable
      if (in_crd_valid) begin
        up_return_due.push_back(now_cycle() + longint'(env.cable_up[Port]));
        up_return_vc.push_back(int'(in_crd_vc));
      end
      while (up_return_due.size() > 0 && up_return_due[0] <= now_cycle()) begin
        vc = up_return_vc.pop_front();
        void'(up_return_due.pop_front());
        if (up_occupancy[vc] == 0) begin
          env.fail($sformatf(
                   "port %0d: credit returned on vc %0d with no flit outstanding", Port, vc));
        end else begin
          up_occupancy[vc]--;
        end
      end

      // Next flit at the programmed rate
      if (!(in_valid && !in_ready)) begin
        inject_tokens += env.inject_num[Port];
        if (inject_tokens > 2 * env.inject_den[Port]) inject_tokens = 2 * env.inject_den[Port];
        vc = -1;
        if (inject_tokens >= env.inject_den[Port]) vc = choose_vc();
        if (vc >= 0) begin
          inject_tokens -= env.inject_den[Port];
          in_valid <= 1'b1;
          in_flit  <= env.tx_q[Port][vc][0];
        end else begin
          in_valid <= 1'b0;
        end
      end
      env.link_up_busy[Port] = occupancy_sum(up_occupancy);
    end
  end

  // --------------------------------------------------------------------------
  // Downstream receiver and far buffer
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    int vc;
    if (!rst_n) begin
      out_ready     <= 1'b0;
      out_crd_valid <= 1'b0;
      out_crd_vc    <= '0;
      out_hint      <= '0;
      out_sleep_ack <= 1'b0;
      foreach (down_occupancy[v]) down_occupancy[v] = 0;
      far_arrive_due.delete();
      far_arrive_vc.delete();
      far_queue.delete();
      credit_due.delete();
      credit_vc.delete();
      ready_tokens = 0;
      drain_tokens = 0;
      stalled      = 1'b0;
      hint_timer   = 0;
      entry_timer  = 0;
      wake_timer   = 0;
    end else if (env != null) begin

      // Handshake rules
      if (out_valid && (out_sleep_req || out_sleep_ack)) begin
        env.fail($sformatf("port %0d: out_valid while sleep request or acknowledge is high", Port));
      end
      if (out_sleep_req)
        env.fail($sformatf("port %0d: out_sleep_req raised in this release", Port));
      if (!in_ready && out_valid)
        env.fail($sformatf("port %0d: out_valid during reset or sweep", Port));
      if (stalled && !(out_valid && out_flit == stalled_flit)) begin
        env.fail($sformatf("port %0d: egress flit changed or withdrawn before it was taken", Port));
      end

      // Flit taken against the far buffer credits
      if (out_valid && out_ready) begin
        vc = int'(out_flit.vc);
        if (!credit_ok(down_occupancy, vc, FarDepth)) begin
          env.fail($sformatf("port %0d: flit sent on vc %0d without a far credit", Port, vc));
        end
        down_occupancy[vc]++;
        ready_tokens -= env.ready_den[Port];
        far_arrive_due.push_back(now_cycle() + longint'(env.cable_down[Port]));
        far_arrive_vc.push_back(vc);
        env.egress(Port, out_flit, $time);
      end
      stalled      = out_valid && !out_ready;
      stalled_flit = out_flit;

      // Far buffer fill and drain
      while (far_arrive_due.size() > 0 && far_arrive_due[0] <= now_cycle()) begin
        void'(far_arrive_due.pop_front());
        far_queue.push_back(far_arrive_vc.pop_front());
      end
      if (far_queue.size() > FarDepth) env.fail($sformatf("port %0d: far buffer overflow", Port));
      drain_tokens += env.drain_num[Port];
      if (drain_tokens > 2 * env.drain_den[Port]) drain_tokens = 2 * env.drain_den[Port];
      if (drain_tokens >= env.drain_den[Port] && far_queue.size() > 0) begin
        drain_tokens -= env.drain_den[Port];
        credit_vc.push_back(far_queue.pop_front());
        credit_due.push_back(now_cycle() + longint'(env.cable_up[Port]));
      end

      // One credit return per cycle
      if (credit_due.size() > 0 && credit_due[0] <= now_cycle()) begin
        void'(credit_due.pop_front());
        vc = credit_vc.pop_front();
        down_occupancy[vc]--;
        out_crd_valid <= 1'b1;
        out_crd_vc    <= VcWidth'(vc);
      end else begin
        out_crd_valid <= 1'b0;
      end

      // Ready at the programmed rate
      ready_tokens += env.ready_num[Port];
      if (ready_tokens > 2 * env.ready_den[Port]) ready_tokens = 2 * env.ready_den[Port];
      out_ready <= !env.ready_hold[Port] && ready_tokens >= env.ready_den[Port];

      // Neighbour hint
      if (hint_timer == 0) begin
        hint_timer = HintPeriod;
        out_hint <= HintWidth'($urandom);
      end else begin
        hint_timer--;
      end

      // Sleep handshake: acknowledge only under a request, fall within the wake time
      if (out_sleep_ack) begin
        if (!out_sleep_req) begin
          if (wake_timer == 0) out_sleep_ack <= 1'b0;
          else wake_timer--;
        end
      end else if (out_sleep_req) begin
        if (entry_timer == 0) begin
          out_sleep_ack <= 1'b1;
          wake_timer = int'($urandom % WakeMax);
        end else begin
          entry_timer--;
        end
      end else begin
        entry_timer = int'($urandom % EntryMax);
      end

      env.link_down_busy[Port] = occupancy_sum(down_occupancy) + far_queue.size() +
          far_arrive_due.size();
    end
  end

`ifndef SYNTHESIS
  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  a_ack_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      out_sleep_ack
  ) |-> $past(
      out_sleep_req
  ))
  else $error("port %0d: sleep acknowledge without request", Port);
`endif

endmodule
