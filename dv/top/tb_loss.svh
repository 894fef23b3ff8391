// ============================================================================
// tb_loss.svh : where line-rate throughput is lost
// ============================================================================

// ----------------------------------------------------------------------------
// Causes of a lost output slot
// ----------------------------------------------------------------------------
typedef enum int {
  LossDownstream,
  LossCandidateCredit,
  LossEgress,
  LossColumnHeld,
  LossColumnTransit,
  LossRowHead,
  LossRowHeld,
  LossRowOpen,
  LossRowCredit,
  LossRowBehind,
  LossRowTransit,
  LossRowSlow,
  LossInputCredit,
  LossInputBank,
  LossInputLocked,
  LossInputRead,
  LossInputSlow,
  LossInputBehind,
  LossNoDemand,
  LossOther,
  LossCauses
} loss_cause_e;

function automatic string loss_name(loss_cause_e cause);
  case (cause)
    LossDownstream:      return "downstream_credit";
    LossCandidateCredit: return "candidate_far_credit";
    LossEgress:          return "egress_blocked";
    LossColumnHeld:      return "column_vc_held";
    LossColumnTransit:   return "column_transit";
    LossRowHead:         return "row_buffer_allocation";
    LossRowHeld:         return "row_buffer_vc_held";
    LossRowOpen:         return "row_buffer_open_packet";
    LossRowCredit:       return "row_buffer_column_credit";
    LossRowBehind:       return "row_buffer_behind";
    LossRowTransit:      return "row_transit";
    LossRowSlow:         return "row_buffer_slow_flits";
    LossInputCredit:     return "input_row_credit";
    LossInputBank:       return "input_bank";
    LossInputLocked:     return "input_locked";
    LossInputRead:       return "input_read_lost";
    LossInputSlow:       return "input_behind_slow";
    LossInputBehind:     return "input_behind";
    LossNoDemand:        return "no_demand";
    default:             return "other";
  endcase
endfunction

// ----------------------------------------------------------------------------
// Counters
// ----------------------------------------------------------------------------
bit          loss_on;
longint      loss_cycles;
real         loss_slot       [LossCauses];
longint      loss_row_heads;
longint      loss_row_idle;
longint      loss_bank_heads;
longint      loss_bank_idle;
longint      loss_sub_lost;
longint      loss_sub_blocked;
longint      loss_sub_none;
longint      loss_col_lost;
longint      loss_col_backlog;
longint      loss_out_credit;
longint      loss_out_full;
longint      loss_slow_heads;
longint      loss_slow_flits;
longint      loss_tracking_errors;
longint      loss_slow_queued;
longint      loss_locked;
longint      loss_row_heads_out;
longint      loss_row_reserved;
longint      loss_row_cut;
real         loss_group_slot [3][LossCauses];
int          loss_slow_waiting;

// Output port that the link model drains slowly in the congestion tests, or -1
int          loss_slow;

// Flits of each output port between the input queues and the column unit
int          loss_queued     [P];
int          loss_transit    [P];
int          loss_held       [P];
// Packets by input queue (vc x T + column), and the queue each VC appends to
int          loss_route      [P] [NumVcs*T][$];
int          loss_current    [P] [NumVcs*T];
int          loss_appending  [P] [NumVcs];
int          loss_append_queue[P] [NumVcs];
loss_cause_e loss_cause_q    [P];

// Lengths of the queued packets beside their routes, and the locked queue of
// each input with the flits it still has to pop, or -1
int          loss_length     [P] [NumVcs*T][$];
bit          loss_listed     [P] [NumVcs];
int          loss_pop_queue  [P];
int          loss_pop_length [P];
int          loss_pop_count  [P];
int          loss_lock_queue [P];
int          loss_lock_left  [P];

// Flits of each row buffer by channel
int          loss_row_count  [T] [T][T][T];

// The packet of each input VC whose tail is not yet in its row buffer came
// with the pkt_credit mark
logic [NumVcs-1:0] loss_marked [T][T][T];

task automatic loss_start();
  loss_on     = 1'b1;
  loss_cycles = 0;
  foreach (loss_slot[k]) loss_slot[k] = 0.0;
  loss_row_heads   = 0;
  loss_row_idle    = 0;
  loss_bank_heads  = 0;
  loss_bank_idle   = 0;
  loss_sub_lost    = 0;
  loss_sub_blocked = 0;
  loss_sub_none    = 0;
  loss_col_lost    = 0;
  loss_col_backlog = 0;
  loss_out_credit  = 0;
  loss_out_full    = 0;
  loss_slow_heads  = 0;
  loss_slow_flits  = 0;
  loss_slow_queued = 0;
  loss_locked        = 0;
  loss_row_heads_out = 0;
  loss_row_reserved  = 0;
  loss_row_cut       = 0;
  loss_slow        = env.hot_mode ? env.hot_port : -1;
  loss_tracking_errors = 0;
  foreach (loss_group_slot[g, k]) loss_group_slot[g][k] = 0.0;
endtask

// Port groups of the congestion tests: the slow port, the non-minimal
// candidates and the endpoint ports
function automatic int loss_group(int port);
  if (port == loss_slow) return 0;
  return env.role[port] == RoleEndpoint ? 2 : 1;
endfunction

// Downstream credit of a non-minimal candidate: a local or global port other
// than the slow one
function automatic bit loss_candidate(int port);
  return loss_slow >= 0 && port != loss_slow &&
      (env.role[port] == RoleLocal || env.role[port] == RoleGlobal);
endfunction

`ifndef ELH_TB_NO_PEEK
// ----------------------------------------------------------------------------
// Taps into the design
// ----------------------------------------------------------------------------
logic              tap_append     [P];
logic              tap_append_head[P];
logic [VcWidth-1:0] tap_append_vc [P];
int                tap_append_port[P];
logic              tap_append_bad [P];
logic              tap_cut        [P];
int                tap_queue_total[P];
logic              tap_pop        [P];
logic [VcWidth-1:0] tap_pop_vc    [P];
logic              tap_pop_first  [P];
int                tap_pop_col    [P];
logic              tap_pop_read   [P];
logic [NumVcs*T-1:0] tap_head_live [P];
logic [NumVcs*T-1:0] tap_head_first[P];
logic [NumVcs*T-1:0] tap_head_wait [P];
logic [NumVcs*T-1:0] tap_head_bank [P];
logic [      T-1:0] tap_sub_lost   [T][T];
logic [      T-1:0] tap_sub_blocked[T][T];
logic [      T-1:0] tap_sub_none   [T][T];
logic [      T-1:0] tap_sub_chan   [T][T];
logic [      T-1:0] tap_sub_open   [T][T];
logic [      T-1:0] tap_sub_ready  [T][T];
logic [      T-1:0] tap_sub_credit [T][T];
logic [      T-1:0] tap_sub_read   [T][T];
int                tap_sub_read_chan[T][T][T];
int                tap_row_total  [T][T][T];
logic              tap_row_head   [T][T][T];
logic              tap_row_mark   [T][T][T];
loss_cause_e       tap_col_cause  [P];
int                tap_col_lost   [P];
int                tap_col_backlog[P];
logic              tap_out_credit [P];
logic              tap_out_full   [P];
int                tap_tokens     [P];

for (genvar p = 0; p < P; p++) begin : g_loss_in
  // Heads of the input queues
  for (genvar q = 0; q < NumVcs * T; q++) begin : g_queue
    assign tap_head_live[p][q] = u_dut.g_port[p].u_in_port.u_queue.count_q[q] != '0 &&
        !u_dut.g_port[p].u_in_port.u_queue.discard[q];
    assign tap_head_first[p][q] = u_dut.g_port[p].u_in_port.u_queue.front_q[q].first;
    assign tap_head_wait[p][q] = tap_head_live[p][q] &&
        !u_dut.g_port[p].u_in_port.u_queue.row_ok_i[q%T][q/T];
    assign tap_head_bank[p][q] = u_dut.g_port[p].u_in_port.u_queue.blocked_o[q];
  end

  assign tap_append[p]      = u_dut.g_port[p].u_in_port.u_link.link_valid_q;
  assign tap_append_head[p] = u_dut.g_port[p].u_in_port.u_link.link_head_q;
  assign tap_append_vc[p]   = u_dut.g_port[p].u_in_port.u_link.link_vc_q;
  assign tap_append_port[p] = int'(u_dut.g_port[p].u_in_port.u_link.chosen.port);
  assign tap_append_bad[p]  = u_dut.g_port[p].u_in_port.u_link.link_front.bad;

  int queued;

  always_comb begin
    queued = 0;
    for (int q = 0; q < NumVcs * T && loss_on; q++)
      queued += int'(u_dut.g_port[p].u_in_port.u_queue.count_q[q]);
  end

  assign tap_queue_total[p] = queued;
  assign tap_cut[p]         = u_dut.g_port[p].u_in_port.u_queue.cut_i;
  assign tap_pop[p]         = u_dut.g_port[p].u_in_port.pop;
  assign tap_pop_vc[p]      = u_dut.g_port[p].u_in_port.pop_vc;
  assign tap_pop_first[p]   = u_dut.g_port[p].u_in_port.pop_first;
  assign tap_pop_col[p]     = int'(u_dut.g_port[p].u_in_port.u_queue.pop_col_o);
  assign tap_pop_read[p]    = u_dut.g_port[p].u_in_port.pop_read;
end

for (genvar r = 0; r < T; r++) begin : g_loss_row
  for (genvar c = 0; c < T; c++) begin : g_loss_tile
    for (genvar i = 0; i < T; i++) begin : g_in
      logic live;
      logic ok;
      logic granted;

      assign live    = u_dut.g_row[r].g_col[c].u_sub.u_alloc.prop_live[i];
      assign ok      = u_dut.g_row[r].g_col[c].u_sub.u_alloc.prop_ok[i];
      assign granted = u_dut.g_row[r].g_col[c].u_sub.u_alloc.rd_valid_o[i];
      assign tap_sub_lost[r][c][i] = ok && !granted;
      assign tap_sub_blocked[r][c][i] = live && !ok;
      assign tap_sub_none[r][c][i] = !live && !u_dut.g_row[r].g_col[c].u_sub.empty[i];
      assign tap_sub_read[r][c][i] = u_dut.g_row[r].g_col[c].u_sub.rd_valid[i];
      assign tap_sub_read_chan[r][c][i] = int'(u_dut.g_row[r].g_col[c].u_sub.rd_chan[i]);

      int total;

      always_comb begin
        total = 0;
        for (int v = 0; v < NumVcs && loss_on; v++)
          total += int'(u_dut.g_row[r].g_col[c].u_sub.count[i][v]);
      end

      assign tap_row_total[r][c][i] = total;
      assign tap_row_head[r][c][i] = u_dut.tile_valid[r][c][i] &&
          u_dut.tile_flit[r][c][i].flit.head;
      assign tap_row_mark[r][c][i] = tap_row_head[r][c][i] && u_dut.tile_flit[r][c][i].pkt_credit;
    end

    // List heads of the tile's row buffers by channel: any, eligible for a
    // proposal, short of column credit. The list of input VC v toward
    // channel j is v x T + j, and the pending proposal counts while stage 2
    // would take it.
    logic [T-1:0] chan;
    logic [T-1:0] open;
    logic [T-1:0] ready;
    logic [T-1:0] credit;

    always_comb begin
      chan   = '0;
      open   = '0;
      ready  = '0;
      credit = '0;
      for (int i = 0; i < T && loss_on; i++) begin
        ready |= u_dut.g_row[r].g_col[c].u_sub.u_alloc.base_chan[i];
        if (u_dut.g_row[r].g_col[c].u_sub.u_alloc.prop_ok[i])
          ready[u_dut.g_row[r].g_col[c].u_sub.u_alloc.prop_chan_q[i]] = 1'b1;
        for (int j = 0; j < T; j++) begin
          for (int v = 0; v < NumVcs; v++) begin
            if (u_dut.g_row[r].g_col[c].u_sub.head_valid[i][v*T+j]) begin
              chan[j] = 1'b1;
              if (u_dut.g_row[r].g_col[c].u_sub.head_meta[i][v*T+j].head &&
                  u_dut.g_row[r].g_col[c].u_sub.head_open[i][v*T+j] && !loss_marked[r][c][i][v] &&
                  u_dut.g_row[r].g_col[c].u_sub.u_alloc.shared_vc[i][v])
                open[j] = 1'b1;
              if (!u_dut.g_row[r].g_col[c].u_sub.u_alloc.crd_ok
                  [j][u_dut.g_row[r].g_col[c].u_sub.head_meta[i][v*T+j].out_vc])
                credit[j] = 1'b1;
            end
          end
        end
      end
    end

    assign tap_sub_chan[r][c]   = chan;
    assign tap_sub_open[r][c]   = open;
    assign tap_sub_ready[r][c]  = ready;
    assign tap_sub_credit[r][c] = credit;
  end
end

for (genvar p = 0; p < P; p++) begin : g_loss_col
  logic             pick;
  logic [VcWidth-1:0] pick_vc;
  logic             credit;
  logic             ready;
  logic             granted;
  logic             room;
  logic [T-1:0]     held;
  logic [T-1:0]     moving;

  assign pick    = u_dut.g_port[p].u_col.pick_valid_q;
  assign pick_vc = u_dut.g_port[p].u_col.pick_vc_q;
  assign credit  = u_dut.g_port[p].u_col.vc_credit_ok_i[pick_vc];
  assign ready   = u_dut.g_port[p].u_col.egress_ready_i;
  assign granted = u_dut.g_port[p].u_col.grant_valid;
  assign room    = u_dut.g_port[p].u_out_port.u_far_credit.shared_room_q;
  assign held    = ~u_dut.g_port[p].u_col.buf_empty;
  for (genvar r = 0; r < T; r++) begin : g_channel
    assign moving[r] = u_dut.g_port[p].u_col.ch_valid_i[r] ||
        u_dut.g_port[p].u_col.stage1_valid_q[r] || u_dut.g_port[p].u_col.stage2_valid_q[r];
  end

  assign tap_out_credit[p] = pick && !credit;
  assign tap_out_full[p]   = pick && !ready;

  int          lost;
  int          backlog;
  loss_cause_e cause;

  always_comb begin
    lost    = 0;
    backlog = 0;
    for (int r = 0; r < T && loss_on; r++) begin
      if (|u_dut.g_port[p].u_col.stay_request[r] &&
          !(granted && int'(u_dut.g_port[p].u_col.pick_src_q) == r)) begin
        if (granted) lost++;
        else backlog++;
      end
    end
  end

  // Stages nearest the output first
  always_comb begin
    if (pick && !credit) cause = LossDownstream;
    else if (pick && !ready) cause = LossEgress;
    else if (pick) cause = LossOther;
    else if (!room) cause = LossDownstream;
    else if (|held) cause = LossColumnHeld;
    else if (|moving) cause = LossColumnTransit;
    else cause = LossCauses;
  end

  assign tap_col_lost[p]    = lost;
  assign tap_col_backlog[p] = backlog;
  assign tap_col_cause[p]   = cause;
  assign tap_tokens[p]      = g_link[p].u_link.ready_tokens;
end

// ----------------------------------------------------------------------------
// Sampling
// ----------------------------------------------------------------------------
// Samples are taken on the falling edge, when the design and the link models
// have settled after the rising edge.
bit loss_for_wait[P];
bit loss_for_bank[P];
bit loss_for_want[P];
bit loss_for_locked[P];
bit loss_for_slow_row[P];
bit loss_for_slow_behind[P];

// Output port of the packet at the head of an input queue, or -1
function automatic int loss_head_port(int input_port, int queue);
  if (!tap_head_first[input_port][queue]) return loss_current[input_port][queue];
  if (loss_route[input_port][queue].size() > 0) return loss_route[input_port][queue][0];
  return -1;
endfunction

// Input queue heads by the output port of their packet
function automatic void loss_heads();
  int port;
  int row;
  foreach (loss_for_wait[q]) begin
    loss_for_wait[q]        = 1'b0;
    loss_for_bank[q]        = 1'b0;
    loss_for_want[q]        = 1'b0;
    loss_for_locked[q]      = 1'b0;
    loss_for_slow_row[q]    = 1'b0;
    loss_for_slow_behind[q] = 1'b0;
  end
  loss_slow_waiting = 0;
  for (int p = 0; p < P; p++) begin
    row = p / T;
    for (int v = 0; v < NumVcs * T; v++) begin
      if (!tap_head_live[p][v]) continue;
      port = loss_head_port(p, v);
      if (port < 0) continue;

      // The flits of a locked packet take no row credit, and the other
      // queues of a locked input wait for it
      if (loss_lock_queue[p] == v) begin
        if (tap_head_bank[p][v]) loss_for_bank[port] = 1'b1;
        else loss_for_want[port] = 1'b1;
        continue;
      end
      if (tap_head_wait[p][v]) loss_for_wait[port] = 1'b1;
      else if (tap_head_bank[p][v]) loss_for_bank[port] = 1'b1;
      else if (loss_lock_queue[p] >= 0) loss_for_locked[port] = 1'b1;
      else loss_for_want[port] = 1'b1;
      if (loss_slow < 0 || !tap_head_wait[p][v]) continue;

      // Row buffer toward the slow port's column holding its flits
      if (port != loss_slow && port % T == loss_slow % T &&
          loss_row_count[row][port%T][p%T][loss_slow/T] > 0)
        loss_for_slow_row[port] = 1'b1;

      // Packets queued behind a head of the slow port that cannot move
      if (port == loss_slow) begin
        loss_slow_waiting++;
        for (int k = tap_head_first[p][v] ? 1 : 0; k < loss_route[p][v].size(); k++) begin
          if (loss_route[p][v][k] != loss_slow) loss_for_slow_behind[loss_route[p][v][k]] = 1'b1;
        end
      end
    end
  end
endfunction

function automatic loss_cause_e loss_upstream(int port);
  int row;
  int col;
  row = port / T;
  col = port % T;
  for (int r = 0; r < T; r++) if (tap_sub_ready[r][col][row]) return LossRowHead;
  for (int r = 0; r < T; r++) if (tap_sub_credit[r][col][row]) return LossRowCredit;
  for (int r = 0; r < T; r++) if (tap_sub_open[r][col][row]) return LossRowOpen;
  for (int r = 0; r < T; r++) if (tap_sub_chan[r][col][row]) return LossRowHeld;
  if (loss_held[port] > 0) return LossRowBehind;
  if (loss_transit[port] > 0) return LossRowTransit;
  if (loss_queued[port] <= 0) return LossNoDemand;
  if (loss_for_slow_row[port]) return LossRowSlow;
  if (loss_for_wait[port]) return LossInputCredit;
  if (loss_for_bank[port]) return LossInputBank;
  if (loss_for_locked[port]) return LossInputLocked;
  if (loss_for_want[port]) return LossInputRead;
  if (loss_for_slow_behind[port]) return LossInputSlow;
  return LossInputBehind;
endfunction

// Tracked flits against the input queue and row buffer counts of the design
function automatic int loss_tracking_check();
  int errors;
  int tracked;
  int held;
  errors  = 0;
  tracked = 0;
  held    = 0;
  foreach (loss_queued[p]) tracked += loss_queued[p];
  foreach (tap_queue_total[p]) held += tap_queue_total[p];
  if (tracked != held) errors++;
  for (int r = 0; r < T; r++) begin
    for (int c = 0; c < T; c++) begin
      for (int i = 0; i < T; i++) begin
        tracked = 0;
        for (int k = 0; k < T; k++) tracked += loss_row_count[r][c][i][k];
        if (tracked != tap_row_total[r][c][i]) errors++;
      end
    end
  end
  return errors;
endfunction

always @(negedge clk) begin
  int port;
  int clip;
  if (!u_dut.core_rst_n) begin
    foreach (loss_queued[p]) begin
      loss_queued[p]  = 0;
      loss_transit[p] = 0;
      loss_held[p]    = 0;
      loss_cause_q[p] = LossOther;
      foreach (loss_route[p][q]) begin
        loss_route[p][q].delete();
        loss_length[p][q].delete();
        loss_current[p][q] = 0;
      end
      foreach (loss_appending[p][v]) begin
        loss_appending[p][v]    = 0;
        loss_append_queue[p][v] = 0;
        loss_listed[p][v]       = 1'b0;
      end
      loss_pop_queue[p]  = -1;
      loss_pop_length[p] = 0;
      loss_pop_count[p]  = 0;
      loss_lock_queue[p] = -1;
      loss_lock_left[p]  = 0;
    end
    foreach (loss_row_count[r, c, i, k]) loss_row_count[r][c][i][k] = 0;
    foreach (loss_marked[r, c, i]) loss_marked[r][c][i] = '0;
  end else if (env != null && loss_on) begin

    // Lost output slots: ready tokens of the link model cut at their cap
    if (env.window_on) begin
      loss_cycles++;
      for (int p = 0; p < P; p++) begin
        if (env.role[p] == RoleUnused) continue;
        clip = tap_tokens[p] - (out_valid[p] && out_ready[p] ? env.ready_den[p] : 0) +
            env.ready_num[p] - 2 * env.ready_den[p];
        if (clip <= 0) continue;
        loss_slot[loss_cause_q[p]] += real'(clip) / real'(env.ready_den[p]);
        if (loss_slow >= 0)
          loss_group_slot[loss_group(p)][loss_cause_q[p]] += real'(clip) / real'(env.ready_den[p]);
      end
      loss_tracking_errors += longint'(loss_tracking_check());
    end

    // Causes for the next cycle
    loss_heads();
    for (int p = 0; p < P; p++) begin
      loss_cause_q[p] = tap_col_cause[p] != LossCauses ? tap_col_cause[p] : loss_upstream(p);
      if (loss_cause_q[p] == LossDownstream && loss_candidate(p))
        loss_cause_q[p] = LossCandidateCredit;
    end

    // Stage counts
    if (env.window_on) begin
      for (int p = 0; p < P; p++) begin
        loss_row_heads  += longint'($countones(tap_head_wait[p]));
        loss_bank_heads += longint'($countones(tap_head_bank[p]));
        if (!tap_pop[p] && |tap_head_live[p]) begin
          if (|tap_head_bank[p]) loss_bank_idle++;
          else loss_row_idle++;
        end
        loss_col_lost    += longint'(tap_col_lost[p]);
        loss_col_backlog += longint'(tap_col_backlog[p]);
        if (loss_lock_queue[p] >= 0) loss_locked++;
        loss_out_credit  += longint'(tap_out_credit[p]);
        loss_out_full    += longint'(tap_out_full[p]);
      end
      for (int r = 0; r < T; r++) begin
        for (int c = 0; c < T; c++) begin
          loss_sub_lost    += longint'($countones(tap_sub_lost[r][c]));
          loss_sub_blocked += longint'($countones(tap_sub_blocked[r][c]));
          loss_sub_none    += longint'($countones(tap_sub_none[r][c]));
        end
      end
      if (loss_slow >= 0) begin
        loss_slow_heads  += longint'(loss_slow_waiting);
        loss_slow_queued += longint'(loss_queued[loss_slow]);
        for (int r = 0; r < T; r++) begin
          for (int i = 0; i < T; i++)
            loss_slow_flits += longint'(loss_row_count[r][loss_slow%T][i][loss_slow/T]);
        end
      end
    end

    // Flits by output port: queued in an input, read or cut through and on
    // the row bus, held in a row buffer
    for (int p = 0; p < P; p++) begin
      if (tap_pop[p]) begin
        int queue;
        queue = int'(tap_pop_vc[p]) * T + tap_pop_col[p];
        if (tap_pop_first[p] && loss_route[p][queue].size() > 0) begin
          loss_current[p][queue] = loss_route[p][queue].pop_front();
          loss_pop_queue[p]      = queue;
          loss_pop_length[p]     = loss_length[p][queue].pop_front();
          loss_pop_count[p]      = 0;
        end else if (tap_pop_first[p] && env.window_on) loss_tracking_errors++;
        if (queue == loss_pop_queue[p]) loss_pop_count[p]++;
        if (queue == loss_lock_queue[p]) begin
          loss_lock_left[p]--;
          if (loss_lock_left[p] <= 0) loss_lock_queue[p] = -1;
        end
        port = loss_current[p][queue];
        if (tap_pop_read[p] && port % T != tap_pop_col[p] && env.window_on) loss_tracking_errors++;
        loss_queued[port]--;
        if (tap_pop_read[p]) loss_transit[port]++;
      end
      if (tap_append[p]) begin
        int vc;
        vc = int'(tap_append_vc[p]);

        // A head that cuts through is never popped, so its packet opens here.
        // A route miss or level error joins the queue of column 0.
        if (tap_append_head[p]) begin
          loss_appending[p][vc]    = tap_append_port[p];
          loss_append_queue[p][vc] = vc * T + (tap_append_bad[p] ? 0 : tap_append_port[p] % T);
          loss_listed[p][vc]       = !tap_cut[p];
          if (tap_cut[p] && env.window_on) loss_row_cut++;
          if (tap_cut[p]) begin
            loss_current[p][loss_append_queue[p][vc]] = tap_append_port[p];
          end else begin
            loss_route[p][loss_append_queue[p][vc]].push_back(tap_append_port[p]);
            loss_length[p][loss_append_queue[p][vc]].push_back(0);
          end
        end

        // Flits behind a head that cut through belong to no listed packet
        if (loss_listed[p][vc]) begin
          int queue;
          int last;
          queue = loss_append_queue[p][vc];
          last  = loss_length[p][queue].size() - 1;
          if (last >= 0) loss_length[p][queue][last] += 1;
          else if (loss_pop_queue[p] == queue) loss_pop_length[p]++;
        end
        if (tap_cut[p]) loss_transit[loss_appending[p][vc]]++;
        else loss_queued[loss_appending[p][vc]]++;
      end
    end
    for (int r = 0; r < T; r++) begin
      for (int c = 0; c < T; c++) begin
        for (int i = 0; i < T; i++) begin
          if (u_dut.tile_valid[r][c][i]) begin
            port = int'(u_dut.tile_flit[r][c][i].out_port);
            loss_transit[port]--;
            loss_held[port]++;
            loss_row_count[r][c][i][port/T]++;
          end

          // Mark of the open packet of each input VC
          if (u_dut.tile_valid[r][c][i]) begin
            int vc;
            vc = int'(u_dut.tile_flit[r][c][i].in_vc);
            if (tap_row_head[r][c][i]) loss_marked[r][c][i][vc] = tap_row_mark[r][c][i];
            if (u_dut.tile_flit[r][c][i].flit.tail) loss_marked[r][c][i][vc] = 1'b0;
          end

          // A marked head on the row bus was granted two cycles earlier, so
          // the lock of its queue is taken up here with the pops since then
          if (tap_row_mark[r][c][i]) begin
            int source;
            source = r * T + i;
            if (env.window_on) loss_row_reserved++;
            if (loss_pop_count[source] < loss_pop_length[source]) begin
              loss_lock_queue[source] = loss_pop_queue[source];
              loss_lock_left[source]  = loss_pop_length[source] - loss_pop_count[source];
            end
          end
          if (tap_row_head[r][c][i] && env.window_on) loss_row_heads_out++;
          if (tap_sub_read[r][c][i]) loss_row_count[r][c][i][tap_sub_read_chan[r][c][i]]--;
          if (u_dut.sub_ch_valid[r][c][i]) loss_held[i*T+c]--;
        end
      end
    end
  end
end
`endif

// ----------------------------------------------------------------------------
// Report
// ----------------------------------------------------------------------------
task automatic loss_report();
  real offered;
  real total;
  real cycles;
  real lost;
  int  active;
  loss_on = 1'b0;
  active  = env.active_count();
  cycles  = real'(loss_cycles);
  offered = real'(active) * cycles * real'(ReadyNum) / real'(ReadyDen);
  if (offered <= 0.0) begin
    $display("MEASURE loss_window_cycles 0");
    return;
  end
  total = 0.0;
  foreach (loss_slot[k]) total += loss_slot[k];
  $display("MEASURE loss_window_cycles %0d", loss_cycles);
  $display("MEASURE loss_output_slots_percent %0.2f", 100.0 * total / offered);
  for (int k = 0; k < LossCauses; k++) begin
    lost = 100.0 * loss_slot[k] / offered;
    $display("MEASURE loss_slot_%s_percent %0.2f", loss_name(loss_cause_e'(k)), lost);
  end
  $display("MEASURE loss_in_row_credit_heads %0.3f", real'(loss_row_heads) / (cycles * P));
  $display("MEASURE loss_in_row_credit_idle_percent %0.2f",
           100.0 * real'(loss_row_idle) / (cycles * P));
  $display("MEASURE loss_in_bank_heads %0.3f", real'(loss_bank_heads) / (cycles * P));
  $display("MEASURE loss_in_bank_idle_percent %0.2f",
           100.0 * real'(loss_bank_idle) / (cycles * P));
  $display("MEASURE loss_sub_lost_percent %0.2f",
           100.0 * real'(loss_sub_lost) / (cycles * T * T * T));
  $display("MEASURE loss_sub_blocked_percent %0.2f",
           100.0 * real'(loss_sub_blocked) / (cycles * T * T * T));
  $display("MEASURE loss_sub_idle_percent %0.2f",
           100.0 * real'(loss_sub_none) / (cycles * T * T * T));
  $display("MEASURE loss_col_lost_percent %0.2f",
           100.0 * real'(loss_col_lost) / (cycles * P * T));
  $display("MEASURE loss_col_backlog_percent %0.2f",
           100.0 * real'(loss_col_backlog) / (cycles * P * T));
  $display("MEASURE loss_out_credit_percent %0.2f", 100.0 * real'(loss_out_credit) / (cycles * P));
  $display("MEASURE loss_out_full_percent %0.2f", 100.0 * real'(loss_out_full) / (cycles * P));
  $display("MEASURE loss_in_locked_percent %0.2f", 100.0 * real'(loss_locked) / (cycles * P));
  $display("MEASURE loss_row_cut_heads_percent %0.2f",
           loss_row_heads_out > 0 ? 100.0 * real'(loss_row_cut) / real'(loss_row_heads_out) : 0.0);
  $display("MEASURE loss_row_reserved_heads_percent %0.2f",
           loss_row_heads_out > 0 ? 100.0 * real'(loss_row_reserved) / real'(loss_row_heads_out) :
                                    0.0);
  if (loss_slow >= 0) begin
    $display("MEASURE loss_in_slow_heads %0.3f", real'(loss_slow_heads) / (cycles * P));
    $display("MEASURE loss_in_slow_flits %0.3f", real'(loss_slow_queued) / (cycles * P));
    $display("MEASURE loss_row_slow_flits %0.3f", real'(loss_slow_flits) / (cycles * T * T));
  end
  $display("MEASURE loss_tracking_errors %0d", loss_tracking_errors);

  // Lost slots of each port group by cause, the causes seen listed
  if (loss_slow >= 0) begin
    foreach (loss_group_slot[g]) begin
      string line;
      string group;
      total = 0.0;
      line  = "";
      for (int k = 0; k < LossCauses; k++) begin
        lost = 100.0 * loss_group_slot[g][k] / offered;
        total += lost;
        if (lost >= 0.005) line = {line, $sformatf(" %s %0.2f", loss_name(loss_cause_e'(k)), lost)};
      end
      case (g)
        0:       group = "slow";
        1:       group = "candidate";
        default: group = "endpoint";
      endcase
      $display("MEASURE loss_%s_ports_percent %0.2f%s", group, total, line);
    end
  end
endtask
