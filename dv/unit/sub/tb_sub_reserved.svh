// ============================================================================
// tb_sub_reserved.svh : packets under packet credits in the row buffer
// ============================================================================

// ----------------------------------------------------------------------------
// Helpers
// ----------------------------------------------------------------------------
// Marks the head of the packet that starts at position first of a VC's
// pending flits
function automatic void reserve_head(int unsigned input_idx, int unsigned in_vc,
                                     int unsigned first);
  pending[input_idx][in_vc][first].pkt_credit = 1'b1;
endfunction

// Fills the column buffer of held_port on out_vc, so that a head for that
// port and VC has no column credit while the returns are stopped
task automatic reserved_fill(int unsigned column, int unsigned fill_input, int unsigned held_port,
                             int unsigned out_vc);
  localparam int unsigned FillFlits = 1 + ColDepth - NumVcs;
  localparam int unsigned FillLimit = 40;
  int unsigned start;
  drain_percent = 0;
  foreach (blocked_first[slot]) begin
    blocked_first[slot]  = 0;
    blocked_length[slot] = 0;
    blocked_seen[slot]   = 0;
  end
  blocked_add(0, fill_input, $urandom % NumVcs, held_port, out_vc, FillFlits);
  start = now;
  while (blocked_seen[0] < FillFlits && !failed) begin
    blocked_cycle(column);
    if (now - start > FillLimit) fail("column buffer fill not delivered");
  end
endtask

// Every flit of a packet, by sequence number, left exactly Latency cycles
// after it was sent, unless it was sent before the cycle from
function automatic void expect_cut(string what, int unsigned first, int unsigned length,
                                   int unsigned from);
  for (int unsigned n = first; n < first + length; n++) begin
    if (!sent_cycle.exists(n) || sent_cycle[n] < from) continue;
    if (!out_cycle.exists(n)) begin
      fail($sformatf("%s: flit %0d sent in cycle %0d not delivered", what, n - first, sent_cycle[n]
           ));
    end else if (out_cycle[n] != sent_cycle[n] + Latency) begin
      fail($sformatf(
           "%s: flit %0d sent in cycle %0d delivered in cycle %0d, expected %0d",
           what,
           n - first,
           sent_cycle[n],
           out_cycle[n],
           sent_cycle[n] + Latency
           ));
    end
  end
endfunction

// ----------------------------------------------------------------------------
// Head behind a waiting packet of its VC
// ----------------------------------------------------------------------------
// Slot 1 is a packet held in the row buffer for a port without column
// credits, slot 2 a packet of the same input VC for another port of the
// column, whose tail is held back at the input. A marked head leaves as soon
// as it is written, and each flit of it Latency cycles after it is sent. An
// unmarked head waits while its tail is missing and another packet of its VC
// is in the row buffer, and follows its tail by Latency cycles once it is
// sent.
task automatic test_reserved_pass(bit reserved);
  localparam int unsigned Rounds = 12;
  localparam int unsigned HeldFlits = 2;
  localparam int unsigned HoldCycles = 40;
  localparam int unsigned ReleaseLimit = 40;
  string       what;
  int unsigned column;
  int unsigned input_idx;
  int unsigned fill_input;
  int unsigned in_vc;
  int unsigned out_vc;
  int unsigned held_port;
  int unsigned free_port;
  int unsigned length;
  int unsigned first;
  int unsigned release_at;
  int unsigned start;

  what         = reserved ? "marked head" : "unmarked head";
  send_percent = 100;
  for (int round = 0; round < Rounds && !failed; round++) begin
    column     = $urandom % T;
    held_port  = column + T * ($urandom % T);
    free_port  = column + T * ((chan_of(held_port) + 1 + $urandom % (T - 1)) % T);
    input_idx  = $urandom % T;
    fill_input = (input_idx + 1 + $urandom % (T - 1)) % T;
    in_vc      = $urandom % NumVcs;
    out_vc     = $urandom % NumVcs;

    // Waiting packet of the VC
    reserved_fill(column, fill_input, held_port, out_vc);
    blocked_add(1, input_idx, in_vc, held_port, out_vc, HeldFlits);
    repeat (2 * Latency) blocked_cycle(column);
    if (pending[input_idx][in_vc].size() != 0) fail("waiting packet not sent to the row buffer");

    // Passing packet, its credits taken beside the waiting one
    length = 2 + $urandom % (RowDepth - NumVcs - HeldFlits);
    first  = seq;
    blocked_add(2, input_idx, in_vc, free_port, $urandom % NumVcs, length);
    if (reserved) reserve_head(input_idx, in_vc, 0);
    if (reserved && !packet_ok(row_occ[input_idx][column], in_vc, length, RowDepth)) begin
      fail("passing packet does not fit its row credits");
    end
    hold_tail[input_idx][in_vc] = 1'b1;
    start = now;
    repeat (HoldCycles) blocked_cycle(column);

    if (!sent_cycle.exists(first) || sent_cycle[first] < start) fail("passing head not sent");
    if (blocked_seen[1] != 0) fail("waiting packet left without a column credit");
    if (reserved) begin
      expect_cut(what, first, length - 1, start);
      if (blocked_seen[2] != length - 1) begin
        fail($sformatf(
             "%s: %0d of %0d flits left while the tail was held", what, blocked_seen[2], length - 1
             ));
      end
    end else if (blocked_seen[2] != 0) begin
      fail($sformatf(
           "%s: left %0d flits before its tail was written beside another packet",
           what,
           blocked_seen[2]
           ));
    end

    // Tail sent
    hold_tail[input_idx][in_vc] = 1'b0;
    release_at = now;
    while (blocked_seen[2] < length && !failed) begin
      blocked_cycle(column);
      if (now - release_at > ReleaseLimit) fail($sformatf("%s: tail not delivered", what));
    end
    if (!failed) begin
      int unsigned tail_sent;
      tail_sent = sent_cycle[first+length-1];
      if (reserved) begin
        expect_cut(what, first, length, start);
      end else begin
        // The waiting head leaves as a head written with the tail would,
        // and the list then moves a flit each cycle.
        for (int unsigned n = 0; n < length; n++) begin
          if (out_cycle[first+n] != tail_sent + Latency + n) begin
            fail($sformatf(
                 "%s: flit %0d delivered in cycle %0d, expected %0d",
                 what,
                 n,
                 out_cycle[first+n],
                 tail_sent + Latency + n
                 ));
          end
        end
      end
    end
    if (blocked_seen[1] != 0) fail("waiting packet left without a column credit");

    drain_all();
  end
endtask

// ----------------------------------------------------------------------------
// Nine-flit packet streamed through the row buffer
// ----------------------------------------------------------------------------
// A one-flit packet of another input VC waits in the row buffer for a port
// without column credits. The nine flits take the reserved entry of their
// VC and the whole shared part, go out with gaps in odd rounds, and each
// leaves Latency cycles after it is sent, so a back-to-back packet leaves
// back to back.
task automatic test_reserved_stream();
  localparam int unsigned Rounds = 12;
  localparam int unsigned Length = MaxPacketFlits;
  localparam int unsigned StreamLimit = 60;
  int unsigned column;
  int unsigned input_idx;
  int unsigned fill_input;
  int unsigned in_vc;
  int unsigned other_vc;
  int unsigned out_vc;
  int unsigned held_port;
  int unsigned free_port;
  int unsigned first;
  int unsigned start;
  bit          gaps;

  send_percent = 100;
  for (int round = 0; round < Rounds && !failed; round++) begin
    gaps       = round % 2 == 1;
    column     = $urandom % T;
    held_port  = column + T * ($urandom % T);
    free_port  = column + T * ((chan_of(held_port) + 1 + $urandom % (T - 1)) % T);
    input_idx  = $urandom % T;
    fill_input = (input_idx + 1 + $urandom % (T - 1)) % T;
    in_vc      = $urandom % NumVcs;
    other_vc   = (in_vc + 1 + $urandom % (NumVcs - 1)) % NumVcs;
    out_vc     = $urandom % NumVcs;

    reserved_fill(column, fill_input, held_port, out_vc);
    blocked_add(1, input_idx, other_vc, held_port, out_vc, 1);
    repeat (2 * Latency) blocked_cycle(column);

    first = seq;
    blocked_add(2, input_idx, in_vc, free_port, $urandom % NumVcs, Length);
    reserve_head(input_idx, in_vc, 0);
    if (!packet_ok(row_occ[input_idx][column], in_vc, Length, RowDepth)) begin
      fail("nine-flit packet does not fit its row credits");
    end
    start = now;
    while (blocked_seen[2] < Length && !failed) begin
      stall_vc[input_idx][in_vc] = gaps && percent(40);
      blocked_cycle(column);
      if (now - start > StreamLimit) fail("nine-flit packet not delivered");
    end
    stall_vc[input_idx][in_vc] = 1'b0;

    if (!failed) begin
      expect_cut("nine-flit packet", first, Length, start);
      if (!gaps && out_cycle[first+Length-1] != out_cycle[first] + Length - 1) begin
        fail($sformatf(
             "nine-flit packet took %0d cycles on the channel",
             out_cycle[first+Length-1] - out_cycle[first] + 1
             ));
      end
    end
    if (blocked_seen[1] != 0) fail("waiting packet left without a column credit");

    drain_all();
  end
endtask
