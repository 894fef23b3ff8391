// ============================================================================
// elh_pwr.sv : port sleep, wake and global port consolidation
// ============================================================================

module elh_pwr #(
    parameter  elh_pkg::cfg_t Cfg = elh_pkg::CfgDefault,
    localparam int unsigned   P   = Cfg.num_ports
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // The bank margin is for the input ports and the own router is not needed
    input  elh_pkg::pwr_cfg_t                             pwr_cfg_i,
    input  elh_pkg::own_cfg_t                             own_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  elh_pkg::port_cfg_t                            port_cfg_i     [P],
    input  logic                                          sweep_busy_i,
    input  elh_pkg::sel_t                                 sel_i          [P],
    input  logic                                          restore_i      [P],
    input  logic                                          sent_i         [P],
    input  logic                                          sent_tail_i    [P],
    input  logic                                          drained_i      [P],
    input  logic                                          col_busy_i     [P],
    input  logic                                          out_sleep_ack_i[P],
    output logic                                          out_sleep_req_o[P],
    output logic                                          block_o        [P],
    output elh_pkg::sleep_e                               sleep_o        [P],
    output logic                                          shed_o         [P],
    output logic               [elh_pkg::GlobalSlots-1:0] class_awake_o
);

  import elh_pkg::*;

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam int unsigned PendingW = 16;
  localparam int unsigned IncW = $clog2(P + 1);
  localparam int unsigned ClassW = $clog2(GlobalSlots);
  localparam int unsigned ShedW = $clog2(GlobalSlots + 1);
  localparam int unsigned GroupCalcW = GroupWidth + 2;
  localparam int unsigned MinWindow = 4;
  localparam int unsigned DemandGap = 32;
  localparam int unsigned PaceW = $clog2(DemandGap + 4);

  // Balanced adder tree over P bits, with P a power of two
  function automatic logic [IncW-1:0] popcount(logic [P-1:0] bits);
    logic [IncW-1:0] node[2*P];
    node[0] = '0;
    for (int i = 0; i < P; i++) begin
      node[P+i] = IncW'(bits[i]);
    end
    for (int k = P - 1; k >= 1; k--) begin
      node[k] = node[2*k] + node[2*k+1];
    end
    return node[1];
  endfunction

  if (Cfg.en_sleep) begin : g_sleep

    // ------------------------------------------------------------------------
    // Input registers
    // ------------------------------------------------------------------------
    sel_t [P-1:0] sel_q;
    logic [P-1:0] ack_q;
    logic [P-1:0] sent_q;
    logic [P-1:0] tail_q;
    logic [P-1:0] demand_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sel_q    <= '0;
        ack_q    <= '0;
        sent_q   <= '0;
        tail_q   <= '0;
        demand_q <= '0;
      end else begin
        for (int i = 0; i < P; i++) begin
          sel_q[i]    <= sel_i[i];
          ack_q[i]    <= out_sleep_ack_i[i];
          sent_q[i]   <= sent_i[i];
          tail_q[i]   <= sent_tail_i[i];
          demand_q[i] <= restore_i[i];
        end
      end
    end

    // ------------------------------------------------------------------------
    // Packets selected and not yet sent
    // ------------------------------------------------------------------------
    // Every input can select one port a cycle, so each port counts its
    // selects with an adder tree in the stage after the select register.
    logic [       P-1:0] hit      [P];
    logic [       P-1:0] sel_hit;
    logic [    IncW-1:0] inc_q    [P];
    logic [PendingW-1:0] pending_q[P];

    // One block per port keeps every procedural loop short for elaboration
    for (genvar p = 0; p < P; p++) begin : g_count
      for (genvar i = 0; i < P; i++) begin : g_hit
        assign hit[p][i] = sel_q[i].valid && 32'(sel_q[i].port) == p;
      end

      assign sel_hit[p] = |hit[p];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          inc_q[p]     <= '0;
          pending_q[p] <= '0;
        end else begin
          inc_q[p]     <= popcount(hit[p]);
          pending_q[p] <= pending_q[p] + PendingW'(inc_q[p]) - PendingW'(tail_q[p]);
        end
      end
    end

    // ------------------------------------------------------------------------
    // Consolidation
    // ------------------------------------------------------------------------
    logic [          P-1:0] global_q;
    logic [     ClassW-1:0] class_q          [P];
    logic [      ShedW-1:0] shed_count_q;
    logic [GlobalSlots-1:0] class_shed;
    logic [          P-1:0] port_shed;
    logic [          P-1:0] in_next_class;
    logic [          P-1:0] in_restore_class;
    logic [          P-1:0] restore_q;
    logic [          P-1:0] shed_q;
    logic [GlobalSlots-1:0] class_awake_q;
    logic [       IncW-1:0] unshed_q;
    logic [       IncW-1:0] next_class_q;
    logic [       IncW-1:0] sent_global_q;
    logic [WindowWidth-1:0] window_q;
    logic [WindowWidth-1:0] flits_q;
    logic [WindowWidth-1:0] window_len;
    logic [  WindowWidth:0] flits_sum;
    logic [WindowWidth-1:0] flits_total;
    logic                   window_end;
    logic                   window_first;
    logic                   shed_more;
    logic                   shed_more_q;
    logic                   shed_commit;
    logic                   restore_one;
    logic                   restore_any;
    logic [     ClassW-1:0] next_class;
    logic [     ClassW-1:0] restore_class;
    logic                   demand;
    logic                   demand_window_q;
    logic                   demand_before_q;
    logic                   demand_blocked;
    logic                   demand_restore;
    logic [      PaceW-1:0] since_demand_q;
    logic                   still_waking;

    // Offset class of a port from the group at its far end
    function automatic logic [ClassW-1:0] offset_class(logic [GroupWidth-1:0] far_group,
                                                       logic [GroupWidth-1:0] own_group);
      logic [GroupCalcW-1:0] offset;
      offset = GroupCalcW'(far_group) - GroupCalcW'(own_group) - GroupCalcW'(1);
      if (offset[GroupCalcW-1]) begin
        offset = offset + GroupCalcW'(Cfg.num_groups);
      end
      return offset[ClassW-1:0];
    endfunction

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        global_q <= '0;
        for (int p = 0; p < P; p++) begin
          class_q[p] <= '0;
        end
      end else begin
        for (int p = 0; p < P; p++) begin
          global_q[p] <= port_cfg_i[p].role == RoleGlobal;
          class_q[p]  <= offset_class(port_cfg_i[p].far_group, own_i.own_group);
        end
      end
    end

    // Classes are shed from the highest down
    assign next_class    = ClassW'(GlobalSlots - 1 - 32'(shed_count_q));
    assign restore_class = ClassW'(GlobalSlots - 32'(shed_count_q));

    // A shed is committed a cycle after its window ends, once the request of
    // the window's last cycle is known, so the class it sheds is added here
    // to keep the shed bits and class_awake on the window-end schedule.
    always_comb begin
      for (int k = 0; k < GlobalSlots; k++) begin
        class_shed[k] = k + 32'(shed_count_q) >= GlobalSlots ||
                        (shed_commit && ClassW'(k) == next_class);
      end
      for (int p = 0; p < P; p++) begin
        port_shed[p]        = global_q[p] && class_shed[class_q[p]];
        in_next_class[p]    = global_q[p] && class_q[p] == next_class;
        in_restore_class[p] = global_q[p] && class_q[p] == restore_class;
      end
    end

    // Window of flits sent on global ports
    assign window_len   = pwr_cfg_i.window > WindowWidth'(MinWindow) ?
                          pwr_cfg_i.window : WindowWidth'(MinWindow);
    assign window_end = {1'b0, window_q} + 1'b1 >= {1'b0, window_len};
    assign window_first = window_q == '0;
    assign flits_sum = {1'b0, flits_q} + (WindowWidth + 1)'(sent_global_q);
    assign flits_total = flits_sum[WindowWidth] ? '1 : flits_sum[WindowWidth-1:0];

    // Restore requests reach the controller a cycle before demand_q shows
    // them. The requests of a window up to its second last cycle are known
    // at its end, and the one of its last cycle cancels the shed a cycle
    // later.
    assign demand = |demand_q;
    assign demand_blocked = demand_window_q || demand || demand_before_q;
    assign shed_commit = shed_more_q && !demand;

    // The port counts trail the shed level by two cycles, which the minimum
    // window of four cycles covers.
    assign shed_more = window_end && flits_total < pwr_cfg_i.shed_below && !demand_blocked &&
                       32'(shed_count_q) < GlobalSlots && unshed_q >= next_class_q &&
                       32'(unshed_q - next_class_q) >= 32'(pwr_cfg_i.awake_global_min);
    assign restore_one = window_end && !shed_more && flits_total > pwr_cfg_i.restore_above &&
                         shed_count_q != '0;

    // A restore decided in cycle f shows in cycle f + 1, so a request seen
    // in cycle d is paced against the decisions of cycles d - 34 to d - 1.
    assign demand_restore = demand && shed_count_q != '0 && !still_waking &&
                            32'(since_demand_q) >= DemandGap + 3;
    assign restore_any = restore_one || demand_restore;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        window_q        <= '0;
        flits_q         <= '0;
        shed_count_q    <= '0;
        sent_global_q   <= '0;
        unshed_q        <= '0;
        next_class_q    <= '0;
        shed_q          <= '0;
        class_awake_q   <= '1;
        restore_q       <= '0;
        shed_more_q     <= 1'b0;
        demand_window_q <= 1'b0;
        demand_before_q <= 1'b0;
        since_demand_q  <= '1;
      end else begin
        sent_global_q <= popcount(sent_q & global_q);
        unshed_q      <= popcount(global_q & ~port_shed);
        next_class_q  <= popcount(in_next_class);
        shed_q        <= port_shed;
        class_awake_q <= ~class_shed;
        shed_more_q   <= shed_more;

        if (window_end) begin
          window_q <= '0;
          flits_q  <= '0;
        end else begin
          window_q <= window_q + 1'b1;
          flits_q  <= flits_total;
        end

        // A request seen in a window's first cycle reached the controller in
        // the window before.
        if (window_end) begin
          demand_before_q <= demand_window_q || demand;
          demand_window_q <= 1'b0;
        end else if (window_first) begin
          demand_before_q <= demand_before_q || demand;
        end else begin
          demand_window_q <= demand_window_q || demand;
        end

        if (shed_commit) begin
          shed_count_q <= shed_count_q + 1'b1;
        end else if (restore_any) begin
          shed_count_q <= shed_count_q - 1'b1;
        end

        if (demand_restore) begin
          since_demand_q <= PaceW'(1);
        end else if (since_demand_q != '1) begin
          since_demand_q <= since_demand_q + 1'b1;
        end

        // A restored port starts its wake at once
        for (int p = 0; p < P; p++) begin
          restore_q[p] <= restore_any && in_restore_class[p];
        end
      end
    end

    assign class_awake_o = class_awake_q;

    // ------------------------------------------------------------------------
    // Ports of the class last restored on demand
    // ------------------------------------------------------------------------
    // A port leaves the set once it has been seen awake, so a class that is
    // shed again and sleeps never holds off the next on-demand restore.
    logic [P-1:0] restoring_q;
    logic [P-1:0] restoring_late;

    for (genvar p = 0; p < P; p++) begin : g_restoring
      assign restoring_late[p] = restoring_q[p] &&
                                 (sleep_o[p] == SleepWaking || sleep_o[p] == SleepAsleep);
    end

    assign still_waking = |restoring_late;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        restoring_q <= '0;
      end else begin
        for (int p = 0; p < P; p++) begin
          if (demand_restore) begin
            restoring_q[p] <= in_restore_class[p];
          end else if (sleep_o[p] == SleepAwake) begin
            restoring_q[p] <= 1'b0;
          end
        end
      end
    end

    // ------------------------------------------------------------------------
    // Sleep handshake
    // ------------------------------------------------------------------------
    // The arbiter gate is built from flops only. The acknowledge can rise in
    // the cycle the request falls, so the request of the previous cycle
    // blocks grants too.
    logic [        P-1:0] req_q;
    logic [        P-1:0] req_d_q;
    logic [IdleWidth-1:0] idle_q    [P];
    logic [        P-1:0] block;
    logic [        P-1:0] wake;
    logic [        P-1:0] quiet;
    logic [        P-1:0] idle_done;
    logic [        P-1:0] req_next;

    always_comb begin
      for (int p = 0; p < P; p++) begin
        block[p] = req_q[p] || req_d_q[p] || ack_q[p];
        wake[p] = pending_q[p] != '0 || inc_q[p] != '0 || sel_hit[p] || col_busy_i[p] ||
                  restore_q[p];
        quiet[p] = !wake[p] && drained_i[p] && !sweep_busy_i;
        idle_done[p] = {1'b0, idle_q[p]} + 1'b1 >= {1'b0, pwr_cfg_i.idle_time};
        if (req_q[p]) begin
          req_next[p] = !wake[p];
        end else begin
          req_next[p] = !block[p] && quiet[p] && idle_done[p];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        req_q   <= '0;
        req_d_q <= '0;
        for (int p = 0; p < P; p++) begin
          idle_q[p] <= '0;
        end
      end else begin
        req_q   <= req_next;
        req_d_q <= req_q;
        for (int p = 0; p < P; p++) begin
          if (block[p] || req_next[p] || !quiet[p]) begin
            idle_q[p] <= '0;
          end else if (idle_q[p] != '1) begin
            idle_q[p] <= idle_q[p] + 1'b1;
          end
        end
      end
    end

    // ------------------------------------------------------------------------
    // Outputs
    // ------------------------------------------------------------------------
    for (genvar p = 0; p < P; p++) begin : g_port
      assign out_sleep_req_o[p] = req_q[p];
      assign block_o[p]         = block[p];
      assign shed_o[p]          = shed_q[p];

      always_comb begin
        if (req_q[p]) begin
          sleep_o[p] = ack_q[p] ? SleepAsleep : SleepEntering;
        end else if (block[p]) begin
          sleep_o[p] = SleepWaking;
        end else begin
          sleep_o[p] = SleepAwake;
        end
      end
    end

    // ------------------------------------------------------------------------
    // Assertions
    // ------------------------------------------------------------------------
`ifndef SYNTHESIS
    // The reset also disables the checks, which is not a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    for (genvar p = 0; p < P; p++) begin : g_check
      a_request_drained :
      assert property (@(posedge clk) disable iff (!rst_n)
        req_next[p] && !req_q[p] |->
          drained_i[p] && !col_busy_i[p] && pending_q[p] == '0 && inc_q[p] == '0);

      a_withdraw :
      assert property (@(posedge clk) disable iff (!rst_n) req_q[p] && wake[p] |=> !req_q[p]);

      a_block_covers_sleep :
      assert property (@(posedge clk) disable iff (!rst_n)
        req_q[p] || out_sleep_ack_i[p] |-> block[p]);

      a_ack_after_request :
      assert property (@(posedge clk) disable iff (!rst_n)
        out_sleep_ack_i[p] && !ack_q[p] |-> req_d_q[p]);

      a_pending_underflow :
      assert property (@(posedge clk) disable iff (!rst_n)
        tail_q[p] |-> pending_q[p] != '0 || inc_q[p] != '0);

      a_pending_overflow :
      assert property (@(posedge clk) disable iff (!rst_n)
        32'(pending_q[p]) + 32'(inc_q[p]) < (1 << PendingW));

      // Rule 6 of the sleep handshake
      a_request_after_ack :
      assert property (@(posedge clk) disable iff (!rst_n)
        req_next[p] && !req_q[p] |-> !ack_q[p] && !out_sleep_ack_i[p]);

      a_shed_global :
      assert property (@(posedge clk) disable iff (!rst_n) shed_q[p] |-> global_q[p]);
    end

    a_shed_count :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(shed_count_q) <= GlobalSlots);

    a_shed_or_restore :
    assert property (@(posedge clk) disable iff (!rst_n) !(shed_commit && restore_any));

    a_demand_paced :
    assert property (@(posedge clk) disable iff (!rst_n)
      demand_restore |=> !demand_restore [* DemandGap + 2]);
    /* verilator lint_on SYNCASYNCNET */
`endif

  end else begin : g_no_sleep

    // ------------------------------------------------------------------------
    // Ports never sleep
    // ------------------------------------------------------------------------
    /* verilator lint_off UNUSEDSIGNAL */
    // Inputs kept so the port list is the same in every build
    elh_pkg::pwr_cfg_t          unused_cfg;
    elh_pkg::own_cfg_t          unused_own;
    elh_pkg::port_cfg_t         unused_port_cfg[P];
    elh_pkg::sel_t              unused_sel     [P];
    logic               [P-1:0] unused_bits;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused_cfg      = pwr_cfg_i;
    assign unused_own      = own_i;
    assign unused_port_cfg = port_cfg_i;
    assign unused_sel      = sel_i;

    for (genvar p = 0; p < P; p++) begin : g_port
      assign unused_bits[p] = sent_i[p] ^ sent_tail_i[p] ^ drained_i[p] ^ col_busy_i[p] ^
                              out_sleep_ack_i[p] ^ restore_i[p] ^ clk ^ rst_n ^ sweep_busy_i;
      assign out_sleep_req_o[p] = 1'b0;
      assign block_o[p] = 1'b0;
      assign sleep_o[p] = SleepAwake;
      assign shed_o[p] = 1'b0;
    end

    assign class_awake_o = '1;

  end

endmodule
