// ============================================================================
// elh_tb_link.sv : link partner model of one router port
// ============================================================================

// ----------------------------------------------------------------------------
// Sleep side settings and records, shared by every link model
// ----------------------------------------------------------------------------
package elh_tb_sleep_pkg;

  import elh_tb_pkg::P;
  import elh_tb_pkg::ClkPeriod;

  localparam int EntryMax = 200;
  localparam int WakeMax = 300;
  localparam int WakeSlack = 64;
  localparam int IdleReset = 4000;

  // Entry time E and wake time W of each port, drawn at reset unless fixed
  bit times_fixed;
  int entry_time[P];
  int wake_time[P];

  // Programmed idle time, and the late bound for a port that stays idle
  int idle_time = IdleReset;
  bit idle_check;
  int idle_slack = WakeSlack;

  // Counts since the last core reset
  longint asleep_cycles[P];
  longint entering_cycles[P];
  longint waking_cycles[P];
  int req_rises[P];
  int ack_rises[P];
  int withdrawals[P];
  longint last_flit_cycle[P];
  longint req_rise_cycle[P];
  longint ack_fall_cycle[P];
  longint restore_cycle[P];

  // Spans with out_sleep_req or out_sleep_ack high, the last one open while end is -1
  longint span_start[P][$];
  longint span_end[P][$];
  int span_wake[P][$];

  function automatic void draw_times();
    for (int p = 0; p < P; p++) begin
      entry_time[p] = int'($urandom_range(0, EntryMax));
      wake_time[p]  = int'($urandom_range(1, WakeMax));
    end
  endfunction

  function automatic void clear_counts(int port);
    asleep_cycles[port]   = 0;
    entering_cycles[port] = 0;
    waking_cycles[port]   = 0;
    req_rises[port]       = 0;
    ack_rises[port]       = 0;
    withdrawals[port]     = 0;
    last_flit_cycle[port] = -1;
    req_rise_cycle[port]  = -1;
    ack_fall_cycle[port]  = -1;
    restore_cycle[port]   = -1;
    span_start[port].delete();
    span_end[port].delete();
    span_wake[port].delete();
  endfunction

  // Wake time of the first span of port that overlaps cycles first to last, -1 if none
  function automatic int span_overlap(int port, longint first, longint last);
    foreach (span_start[port][i]) begin
      if (span_start[port][i] <= last && (span_end[port][i] < 0 || span_end[port][i] >= first))
        return span_wake[port][i];
    end
    return -1;
  endfunction

  function automatic string span_text(int port, longint first, longint last);
    foreach (span_start[port][i]) begin
      if (span_start[port][i] <= last && (span_end[port][i] < 0 || span_end[port][i] >= first))
        return $sformatf(
            "lane down from cycle %0d to %0d, W %0d",
            span_start[port][i],
            span_end[port][i],
            span_wake[port][i]
        );
    end
    return "lane awake";
  endfunction

endpackage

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

  localparam int HintPeriod = 50;
  localparam int HintLineDepth = 512;

  // --------------------------------------------------------------------------
  // Upstream sender state
  // --------------------------------------------------------------------------
  int     up_occupancy  [       NumVcs];
  longint up_return_due [            $];
  int     up_return_vc  [            $];
  int     inject_tokens;
  int     send_vc;
  bit     mid_packet;
  bit     send_forced;

  // --------------------------------------------------------------------------
  // Downstream receiver state
  // --------------------------------------------------------------------------
  int     down_occupancy[       NumVcs];
  longint far_arrive_due[            $];
  int     far_arrive_vc [            $];
  int     far_queue     [            $];
  longint credit_due    [            $];
  int     credit_vc     [            $];
  int     ready_tokens;
  int     drain_tokens;
  bit     stalled;
  flit_t  stalled_flit;
  int     hint_timer;
  int     hint_line     [HintLineDepth];

  // --------------------------------------------------------------------------
  // Sleep side state
  // --------------------------------------------------------------------------
  int     entry_count;
  int     wake_count;
  bit     req_seen;
  bit     ack_seen;
  bit     waking;
  int     wake_used;
  bit     span_open;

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

  // The hint the far router would send: its queue beyond the cable allowance
  // in backlog steps of 32 flits, halved as the router quantizes its own
  function automatic int far_hint();
    int backlog;
    backlog = (far_queue.size() - env.allowance[Port]) / 32;
    if (backlog < 0) backlog = 0;
    if (backlog > 15) backlog = 15;
    return backlog / 2;
  endfunction

  // --------------------------------------------------------------------------
  // Router side of the sleep handshake
  // --------------------------------------------------------------------------
  longint awake_since;
  longint reset_end;

  function automatic void sleep_checks();
    longint now;
    longint since_flit;
    longint quiet;
    bit     lane_down;
    now       = now_cycle();
    lane_down = out_sleep_req || out_sleep_ack;
    // The router may count quiet cycles from reset, but raises nothing before the sweep ends
    if (reset_end < 0) reset_end = now;
    if (awake_since < 0 && in_ready) awake_since = now;
    if (awake_since < 0) begin
      if (out_sleep_req)
        env.fail($sformatf("port %0d: out_sleep_req high during the table sweep", Port));
      return;
    end
    since_flit = now - (elh_tb_sleep_pkg::last_flit_cycle[Port] >= 0 ?
        elh_tb_sleep_pkg::last_flit_cycle[Port] : reset_end);

    // Request rise: drained at the pins and idle for the programmed time
    if (out_sleep_req && !req_seen) begin
      elh_tb_sleep_pkg::req_rises[Port]++;
      elh_tb_sleep_pkg::req_rise_cycle[Port] = now;
      for (int v = 0; v < NumVcs; v++) begin
        if (env.out_open[Port][v] != null) begin
          env.fail($sformatf(
                   "port %0d: out_sleep_req rose while packet %0d holds output vc %0d",
                   Port,
                   env.out_open[Port][v].id,
                   v
                   ));
        end
      end
      if (out_sleep_ack || ack_seen) begin
        env.fail($sformatf(
                 "port %0d: out_sleep_req rose before out_sleep_ack had been low for a cycle", Port
                 ));
      end
      if (since_flit < longint'(elh_tb_sleep_pkg::idle_time) - 1) begin
        env.fail($sformatf(
                 "port %0d: out_sleep_req rose %0d cycles after the last flit, idle time %0d",
                 Port,
                 since_flit,
                 elh_tb_sleep_pkg::idle_time
                 ));
      end
    end
    // Spans of a lane that is not awake
    if (lane_down && !span_open) begin
      span_open = 1'b1;
      elh_tb_sleep_pkg::span_start[Port].push_back(now);
      elh_tb_sleep_pkg::span_end[Port].push_back(-1);
      elh_tb_sleep_pkg::span_wake[Port].push_back(elh_tb_sleep_pkg::wake_time[Port]);
    end else if (!lane_down && span_open) begin
      span_open = 1'b0;
      elh_tb_sleep_pkg::span_end[Port][$] = now;
      awake_since = now;
    end

    // A lane left idle past the programmed time plus slack must have asked to sleep
    quiet = now - awake_since;
    if (elh_tb_sleep_pkg::last_flit_cycle[Port] >= 0 &&
        now - elh_tb_sleep_pkg::last_flit_cycle[Port] < quiet)
      quiet = now - elh_tb_sleep_pkg::last_flit_cycle[Port];

    // A class restore wakes its ports whatever their state, and restarts the idle count
    if (elh_tb_sleep_pkg::restore_cycle[Port] >= 0 &&
        now - elh_tb_sleep_pkg::restore_cycle[Port] < quiet)
      quiet = now - elh_tb_sleep_pkg::restore_cycle[Port];
    if (elh_tb_sleep_pkg::idle_check && !lane_down && env.role[Port] != RoleUnused &&
        !env.ready_hold[Port] &&
        quiet > longint'(elh_tb_sleep_pkg::idle_time) + longint'(elh_tb_sleep_pkg::idle_slack)) begin
      env.fail($sformatf(
               "port %0d: idle for %0d cycles without out_sleep_req, idle time %0d",
               Port,
               quiet,
               elh_tb_sleep_pkg::idle_time
               ));
    end
  endfunction

  // --------------------------------------------------------------------------
  // Upstream sender
  // --------------------------------------------------------------------------
  always @(posedge clk or negedge rst_n) begin
    int vc;
    bit forced;
    if (!rst_n) begin
      in_valid <= 1'b0;
      in_flit  <= '0;
      foreach (up_occupancy[v]) up_occupancy[v] = 0;
      up_return_due.delete();
      up_return_vc.delete();
      inject_tokens = 0;
      send_vc       = 0;
      mid_packet    = 1'b0;
      send_forced <= 1'b0;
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
        env.in_no_credit[Port] = send_forced;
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
        forced = 1'b0;

        // A test may force one flit on a VC, with or without a credit
        if (inject_tokens >= env.inject_den[Port] && env.force_vc[Port] >= 0 &&
            env.tx_q[Port][env.force_vc[Port]].size() > 0) begin
          vc = env.force_vc[Port];
          forced = !credit_ok(up_occupancy, vc, InDepth);
          env.force_vc[Port] = -1;
        end else if (inject_tokens >= env.inject_den[Port]) begin
          vc = choose_vc();
        end
        if (vc >= 0) begin
          inject_tokens -= env.inject_den[Port];
          in_valid    <= 1'b1;
          in_flit     <= env.tx_q[Port][vc][0];
          send_forced <= forced;
        end else begin
          in_valid    <= 1'b0;
          send_forced <= 1'b0;
        end
      end
      env.link_up_busy[Port] = occupancy_sum(up_occupancy);
      foreach (up_occupancy[v]) env.up_occ[Port][v] = up_occupancy[v];
      env.up_pending[Port] = up_return_due.size();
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
      foreach (hint_line[i]) hint_line[i] = 0;
      entry_count                 = 0;
      wake_count                  = 0;
      req_seen                    = 1'b0;
      ack_seen                    = 1'b0;
      waking                      = 1'b0;
      wake_used                   = 0;
      span_open                   = 1'b0;
      awake_since                 = -1;
      reset_end                   = -1;
      elh_tb_sleep_pkg::idle_time = elh_tb_sleep_pkg::IdleReset;
      elh_tb_sleep_pkg::clear_counts(Port);
      if (!elh_tb_sleep_pkg::times_fixed) begin
        elh_tb_sleep_pkg::entry_time[Port] = int'($urandom_range(0, elh_tb_sleep_pkg::EntryMax));
        elh_tb_sleep_pkg::wake_time[Port]  = int'($urandom_range(1, elh_tb_sleep_pkg::WakeMax));
      end
    end else if (env != null) begin

      // Handshake rules
      if (out_valid && (out_sleep_req || out_sleep_ack)) begin
        env.fail($sformatf("port %0d: out_valid while sleep request or acknowledge is high", Port));
      end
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
        elh_tb_sleep_pkg::last_flit_cycle[Port] = now_cycle();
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

      // Neighbour hint: random, or the far side's own backlog sent back over the cable
      hint_line[int'((now_cycle()+longint'(env.cable_up[Port]))%longint'(HintLineDepth))] = far_hint();
      if (env.far_hint) begin
        out_hint <= HintWidth'(hint_line[int'(now_cycle()%longint'(HintLineDepth))]);
      end else if (hint_timer == 0) begin
        hint_timer = HintPeriod;
        out_hint <= HintWidth'($urandom);
      end else begin
        hint_timer--;
      end

      // Sleep side, drawn from the pins as sampled at this edge
      sleep_checks();
      if (out_sleep_ack) begin
        elh_tb_sleep_pkg::asleep_cycles[Port]++;

        // A test may set a new W while the lane sleeps. The wake keeps the W
        // in force when the request fell, and the span records that one.
        if (!out_sleep_req && !waking) begin
          waking = 1'b1;
          wake_used = elh_tb_sleep_pkg::wake_time[Port];
          elh_tb_sleep_pkg::span_wake[Port][$] = wake_used;
        end
        if (waking) begin
          elh_tb_sleep_pkg::waking_cycles[Port]++;
          wake_count++;
          if (wake_count >= wake_used) begin
            out_sleep_ack <= 1'b0;
            elh_tb_sleep_pkg::ack_fall_cycle[Port] = now_cycle();
            waking = 1'b0;
            wake_count = 0;
          end
        end
      end else if (out_sleep_req) begin
        elh_tb_sleep_pkg::entering_cycles[Port]++;
        if (entry_count >= elh_tb_sleep_pkg::entry_time[Port]) begin
          out_sleep_ack <= 1'b1;
          elh_tb_sleep_pkg::ack_rises[Port]++;
          entry_count = 0;
        end else begin
          entry_count++;
        end
      end else begin
        if (entry_count > 0) elh_tb_sleep_pkg::withdrawals[Port]++;
        entry_count = 0;
      end
      req_seen = out_sleep_req;
      ack_seen = out_sleep_ack;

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

  a_valid_only_awake :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !out_sleep_req && !out_sleep_ack)
  else $error("port %0d: out_valid while the lane is not awake", Port);
`endif

endmodule
