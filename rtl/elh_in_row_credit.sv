// ============================================================================
// elh_in_row_credit.sv : credits toward the row buffers
// ============================================================================

module elh_in_row_credit #(
    parameter  elh_pkg::cfg_t Cfg  = elh_pkg::CfgDefault,
    localparam int unsigned   T    = Cfg.tiles_per_side,
    localparam int unsigned   ColW = T > 1 ? $clog2(T) : 1,
    localparam int unsigned   LenW = $clog2(elh_pkg::MaxPacketFlits + 1)
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic          [               T-1:0] take_i,
    input  logic          [elh_pkg::VcWidth-1:0] take_vc_i,
    input  logic          [            LenW-1:0] take_count_i,
    input  logic                                 restore_i,
    input  logic          [            ColW-1:0] restore_col_i,
    input  logic          [elh_pkg::VcWidth-1:0] restore_vc_i,
    input  logic                                 give_i,
    input  logic          [            ColW-1:0] give_col_i,
    input  logic          [elh_pkg::VcWidth-1:0] give_vc_i,
    input  logic          [            LenW-1:0] give_count_i,
    input  elh_pkg::crd_t                        row_crd_i    [T],
    output logic          [ elh_pkg::NumVcs-1:0] ok_o         [T],
    output logic          [            LenW-1:0] fit_o        [T][elh_pkg::NumVcs]
);

  import elh_pkg::*;

  localparam int unsigned Depth = Cfg.row_buf_depth;
  localparam int unsigned CountW = $clog2(Depth + 1);

  // Room as a packet length, at most the longest packet
  function automatic logic [LenW-1:0] packet_fit(logic [CountW+2:0] room);
    return room > (CountW + 3)'(MaxPacketFlits) ? LenW'(MaxPacketFlits) : LenW'(room);
  endfunction

  // --------------------------------------------------------------------------
  // One mirror per tile column
  // --------------------------------------------------------------------------
  // A squashed flit sent flit by flit gives its credit back through a
  // pending count, because the row may return a credit in the same cycle.
  // The credits of a reserved packet cut short come back in one step beside
  // the row return.
  for (genvar c = 0; c < T; c++) begin : g_column
    logic [ CountW-1:0] restore_q       [NumVcs];
    logic [ NumVcs-1:0] restore_waiting;
    logic [VcWidth-1:0] restore_vc;
    logic               restore;
    logic [ CountW-1:0] occupancy       [NumVcs];
    logic [ CountW-1:0] total;

    for (genvar v = 0; v < NumVcs; v++) begin : g_waiting
      assign restore_waiting[v] = restore_q[v] != '0;
    end

    always_comb begin
      restore_vc = '0;
      for (int v = NumVcs - 1; v >= 0; v--) begin
        if (restore_waiting[v]) begin
          restore_vc = VcWidth'(v);
        end
      end
    end

    assign restore = !row_crd_i[c].valid && (|restore_waiting);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int unsigned v = 0; v < NumVcs; v++) begin
          restore_q[v] <= '0;
        end
      end else begin
        for (int unsigned v = 0; v < NumVcs; v++) begin
          restore_q[v] <= restore_q[v]
              + CountW'(restore_i && restore_col_i == ColW'(c) && restore_vc_i == VcWidth'(v))
              - CountW'(restore && restore_vc == VcWidth'(v));
        end
      end
    end

    elh_credit_mirror #(
        .Depth  (Depth),
        .NumVcs (NumVcs),
        .MaxTake(MaxPacketFlits)
    ) u_mirror (
        .clk         (clk),
        .rst_n       (rst_n),
        .take_i      (take_i[c]),
        .take_vc_i   (take_vc_i),
        .take_count_i(take_count_i),
        .free_i      (row_crd_i[c].valid || restore),
        .free_vc_i   (row_crd_i[c].valid ? row_crd_i[c].vc : restore_vc),
        .give_i      (give_i && give_col_i == ColW'(c)),
        .give_vc_i   (give_vc_i),
        .give_count_i(give_count_i),
        .ok_o        (ok_o[c]),
        .occupancy_o (occupancy),
        .total_o     (total)
    );

    // ------------------------------------------------------------------------
    // Room per VC
    // ------------------------------------------------------------------------
    // The largest packet that each VC may reserve is registered from the
    // mirror's next state, so the scheduler compares a length against flops.
    // The take is decided late, so the room after the frees is formed first,
    // from the mirror's registered counts. Every credit returned leaves the
    // shared part except the last one of a VC that empties. A take of L
    // credits then lowers the room of its own VC by L, and that of the others
    // by L - 1 when it lands in the reserved entry of an idle VC, else by L.
    logic [CountW+2:0] shared_now;
    logic [CountW-1:0] out_amount   [NumVcs];
    logic [CountW+2:0] out_total;
    logic [NumVcs-1:0] freed_idle;
    logic [CountW+2:0] emptied;
    logic [CountW+2:0] freed_shared;
    logic [CountW+2:0] limit        [NumVcs];
    logic [CountW+2:0] limit_above  [NumVcs];
    logic              take_idle;
    logic [  LenW-1:0] fit_kept     [NumVcs];
    logic [  LenW-1:0] fit_own      [NumVcs];
    logic [  LenW-1:0] fit_other    [NumVcs];
    logic [  LenW-1:0] fit_next     [NumVcs];
    logic [NumVcs-1:0] idle_next;
    logic [  LenW-1:0] fit_q        [NumVcs];
    logic [NumVcs-1:0] idle_q;

    always_comb begin
      shared_now = '0;
      for (int unsigned v = 0; v < NumVcs; v++) begin
        if (occupancy[v] > CountW'(1)) begin
          shared_now = shared_now + (CountW + 3)'(occupancy[v] - 1'b1);
        end
      end
    end

    always_comb begin
      out_total = (CountW + 3)'(row_crd_i[c].valid || restore) +
          (give_i && give_col_i == ColW'(c) ? (CountW + 3)'(give_count_i) : '0);
      emptied = '0;
      for (int unsigned v = 0; v < NumVcs; v++) begin
        out_amount[v] = CountW'(row_crd_i[c].valid ? row_crd_i[c].vc == VcWidth'(v) :
                                                     restore && restore_vc == VcWidth'(v))
            + (give_i && give_col_i == ColW'(c) && give_vc_i == VcWidth'(v) ?
               CountW'(give_count_i) : '0);
        freed_idle[v] = occupancy[v] == out_amount[v];
        emptied = emptied + (CountW + 3)'(freed_idle[v] && occupancy[v] != '0);
      end
      freed_shared = shared_now + emptied - out_total;
      for (int unsigned v = 0; v < NumVcs; v++) begin
        limit[v] = (CountW + 3)'(Depth - NumVcs) - freed_shared + (CountW + 3)'(freed_idle[v]);
        limit_above[v] = limit[v] + 1'b1;
      end
    end

    // The results of every VC are formed side by side, so the take, its VC
    // and the idle flag of that VC only select among them.
    assign take_idle = freed_idle[take_vc_i];

    always_comb begin
      for (int unsigned v = 0; v < NumVcs; v++) begin
        fit_kept[v]  = packet_fit(limit[v]);
        fit_own[v]   = packet_fit(limit[v] - (CountW + 3)'(take_count_i));
        fit_other[v] = packet_fit(limit_above[v] - (CountW + 3)'(take_count_i));
        fit_next[v]  = fit_kept[v];
        if (take_i[c]) begin
          fit_next[v] = take_idle && take_vc_i != VcWidth'(v) ? fit_other[v] : fit_own[v];
        end
        idle_next[v] = freed_idle[v] && !(take_i[c] && take_vc_i == VcWidth'(v));
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        idle_q <= '1;
        for (int unsigned v = 0; v < NumVcs; v++) begin
          fit_q[v] <= LenW'(Depth - NumVcs + 1 < MaxPacketFlits ? Depth - NumVcs + 1 : MaxPacketFlits);
        end
      end else begin
        idle_q <= idle_next;
        fit_q  <= fit_next;
      end
    end

    assign fit_o[c] = fit_q;

    // ------------------------------------------------------------------------
    // Assertions
    // ------------------------------------------------------------------------
`ifndef SYNTHESIS
    // The reset also disables the checks, which is not a synchronous use.
    /* verilator lint_off SYNCASYNCNET */
    a_total :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(total) <= Depth);

    // Folded over the VCs to keep the simulation model's scopes few
    logic [NumVcs-1:0] vc_restore_held;

    always_comb begin
      for (int v = 0; v < NumVcs; v++) begin
        vc_restore_held[v] = restore_q[v] <= occupancy[v];
      end
    end

    a_restore_held :
    assert property (@(posedge clk) disable iff (!rst_n) &vc_restore_held);

    // Room against the credit rule on the mirror's own counts
    int                shared_sum;
    logic [NumVcs-1:0] vc_room;

    always_comb begin
      shared_sum = 0;
      for (int v = 0; v < NumVcs; v++) begin
        if (occupancy[v] > 1) shared_sum += int'(occupancy[v]) - 1;
      end
      for (int v = 0; v < NumVcs; v++) begin
        int room;
        room = int'(Depth - NumVcs) - shared_sum + int'(occupancy[v] == '0);
        vc_room[v] = idle_q[v] == (occupancy[v] == '0) &&
            int'(fit_q[v]) == (room < int'(MaxPacketFlits) ? room : int'(MaxPacketFlits));
      end
    end

    a_room :
    assert property (@(posedge clk) disable iff (!rst_n) &vc_room);
    /* verilator lint_on SYNCASYNCNET */
`endif
  end

endmodule
