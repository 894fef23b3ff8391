// ============================================================================
// tb_sub_blocked.svh : list head blocked by held column credits
// ============================================================================

// ----------------------------------------------------------------------------
// Blocked list head
// ----------------------------------------------------------------------------
// Flits of one packet, found on the channels by the sequence numbers that
// add_packet gives them
int unsigned blocked_first[3];
int unsigned blocked_length[3];
int unsigned blocked_seen[3];
int unsigned blocked_channel[3];

task automatic blocked_add(int unsigned slot, int unsigned input_idx, int unsigned in_vc,
                           int unsigned port, int unsigned out_vc, int unsigned length);
  blocked_first[slot]   = seq;
  blocked_length[slot]  = length;
  blocked_seen[slot]    = 0;
  blocked_channel[slot] = chan_of(port);
  add_packet(input_idx, in_vc, port, out_vc, length);
endtask

task automatic blocked_cycle(int unsigned column);
  int unsigned flit_seq;
  run_cycle(1'b0);
  for (int j = 0; j < tiles; j++) begin
    if (!ch_valid[column][j]) continue;
    flit_seq = 32'(ch_flit[column][j].flit.data[31:8]);
    for (int slot = 0; slot < 3; slot++) begin
      if (flit_seq >= blocked_first[slot] && flit_seq < blocked_first[slot] + blocked_length[slot])
      begin
        if (j != blocked_channel[slot])
          fail($sformatf("tile %0d: flit %0d left on channel %0d", column, flit_seq, j));
        blocked_seen[slot]++;
      end
    end
  end
endtask

// Slots: 0 fills the column buffer of the held port, 1 is the held packet and
// 2 the packet of the same input VC that must pass it. The fill takes every
// entry that one output VC may hold, so the held head has no credit while the
// returns are stopped. The passing packets of one round fit the free port's
// column buffer and, beside the held packet, the input VC's row credits.
task automatic test_blocked_head();
  localparam int unsigned Rounds = 12;
  localparam int unsigned FillFlits = 1 + ColDepth - NumVcs;
  localparam int unsigned RowShare = 1 + RowDepth - NumVcs;
  localparam int unsigned HeldFlits = 2;
  localparam int unsigned PassLimit = 40;
  localparam int unsigned ReleaseLimit = 40;
  int unsigned column;
  int unsigned input_idx;
  int unsigned fill_input;
  int unsigned in_vc;
  int unsigned out_vc;
  int unsigned held_port;
  int unsigned free_port;
  int unsigned length;
  int unsigned budget;
  int unsigned start;

  send_percent = 100;
  for (int round = 0; round < Rounds && !failed; round++) begin
    column     = $urandom % T;
    held_port  = column + T * ($urandom % T);
    free_port  = column + T * ((chan_of(held_port) + 1 + $urandom % (T - 1)) % T);
    input_idx  = $urandom % T;
    fill_input = (input_idx + 1 + $urandom % (T - 1)) % T;
    in_vc      = $urandom % NumVcs;
    out_vc     = $urandom % NumVcs;
    foreach (blocked_first[slot]) begin
      blocked_first[slot]  = 0;
      blocked_length[slot] = 0;
    end

    // Held port's column buffer full
    drain_percent = 0;
    blocked_add(0, fill_input, $urandom % NumVcs, held_port, out_vc, FillFlits);
    start = now;
    while (blocked_seen[0] < FillFlits && !failed) begin
      blocked_cycle(column);
      if (now - start > PassLimit) fail("column buffer fill not delivered");
    end

    // Held packet written to its row buffer
    blocked_add(1, input_idx, in_vc, held_port, out_vc, HeldFlits);
    repeat (2 * Latency) blocked_cycle(column);
    if (pending[input_idx][in_vc].size() != 0) fail("held packet not sent to the row buffer");

    // Packets behind it, one at a time, each whole in the row buffer before it may leave
    budget = FillFlits;
    while (budget != 0 && !failed) begin
      length = 1 + $urandom % (RowShare - HeldFlits);
      if (length > budget) length = budget;
      budget -= length;
      blocked_add(2, input_idx, in_vc, free_port, $urandom % NumVcs, length);
      start = now;
      while (blocked_seen[2] < length && !failed) begin
        blocked_cycle(column);
        if (now - start > PassLimit) begin
          fail($sformatf(
               "input %0d VC %0d: %0d of %0d flits for port %0d left behind a head held for port %0d",
               input_idx,
               in_vc,
               blocked_seen[2],
               length,
               free_port,
               held_port
               ));
        end
      end
      if (blocked_seen[1] != 0) fail("held packet left without a column credit");
    end

    // Credits back
    drain_percent = 100;
    start = now;
    while (blocked_seen[1] < HeldFlits && !failed) begin
      blocked_cycle(column);
      if (now - start > ReleaseLimit) begin
        fail($sformatf(
             "held packet for port %0d not delivered %0d cycles after the credits returned",
             held_port,
             ReleaseLimit
             ));
      end
    end
    drain_all();
  end
endtask
