// ============================================================================
// tb_in_port_queues.svh : tests of the queues per VC and tile column
// ============================================================================

// --------------------------------------------------------------------------
// Queue watch
// --------------------------------------------------------------------------
localparam int QueueCount = int'(NumVcs) * int'(T);
localparam int MoveLimit = 40;
localparam int BlockWindow = 150;

int row_seen[T][NumVcs] = '{default: 0};
int row_at[longint];
bit block_on = 1'b0;
int block_vc = 0;
int block_column = 0;

bit scan_watch = 1'b0;
bit scan_exact = 1'b0;
bit scan_reset_check = 1'b0;
bit scan_reset_seen = 1'b0;
bit scan_prev_valid = 1'b0;
in_scan_t scan_prev;
logic [NumVcs-1:0] scan_busy = '0;

bit bank_watch = 1'b0;
logic [NumBanks-1:0] bank_last;
int bank_low = 0;
int bank_shutdowns = 0;
int bank_wakes = 0;

function automatic int queue_index(int vc, int column);
  return vc * int'(T) + column;
endfunction

// Column of a flit still owed on the row bus. These tests raise no
// congestion, so a packet that has not left takes its minimal port.
function automatic int expect_column(expect_t item);
  if (packet_column.exists(item.pkt)) return packet_column[item.pkt];
  return item.port % int'(T);
endfunction

function automatic int owed(int vc, int column);
  int count;
  count = 0;
  foreach (expect_q[vc][i]) if (expect_column(expect_q[vc][i]) == column) count++;
  return count;
endfunction

function automatic int owed_beside(int vc, int column);
  int count;
  count = 0;
  for (int c = 0; c < T; c++) if (c != column) count += owed(vc, c);
  return count;
endfunction

function automatic int seen_beside(int vc, int column);
  int count;
  count = 0;
  for (int c = 0; c < T; c++) if (c != column) count += row_seen[c][vc];
  return count;
endfunction

// Queues that hold a flit in the buffer, by the model
function automatic int queues_held();
  logic [QueueCount-1:0] held;
  int                    column;
  held = '0;
  for (int v = 0; v < NumVcs; v++) begin
    foreach (expect_q[v][i]) begin
      column = expect_column(expect_q[v][i]);
      if (expect_q[v][i].arrived <= cycle - 4) held[queue_index(v, column)] = 1'b1;
    end
  end
  return $countones(held);
endfunction

function automatic bit column_held(int column, int vc);
  return row_hold[column] || row_hold_vc[column][vc];
endfunction

// Flits that are not held back by their own row credits must have left
function automatic void blocked_only(string label);
  int column;
  for (int v = 0; v < NumVcs; v++) begin
    foreach (expect_q[v][i]) begin
      column = expect_column(expect_q[v][i]);
      if (!column_held(column, v))
        fail($sformatf(
             "%s: packet %0d flit %0d of VC %0d for free column %0d still waits, taken in cycle %0d",
             label,
             expect_q[v][i].pkt,
             expect_q[v][i].index,
             v,
             column,
             expect_q[v][i].arrived
             ));
    end
  end
endfunction

function automatic void watch_scan();
  int here;
  int next;
  if ($isunknown(scan)) fail($sformatf("cycle %0d: scan_o unknown", cycle));
  if (int'(scan.column) >= int'(T))
    fail($sformatf("cycle %0d: scan at column %0d", cycle, scan.column));
  here = queue_index(int'(scan.vc), int'(scan.column));
  if (scan.waiting && scan.step)
    fail($sformatf(
         "cycle %0d: scanned queue (%0d, %0d) waits and steps", cycle, scan.vc, scan.column));

  // Without discards a queue either waits or steps. A registered scan output
  // still shows its reset value in the first cycle after a reset, so that
  // cycle is let through.
  if (scan_exact && scan.waiting == scan.step && cycle != release_cycle)
    fail($sformatf(
         "cycle %0d: scanned queue (%0d, %0d) neither waits nor steps", cycle, scan.vc, scan.column
         ));

  // The pointer after a core reset
  if (scan_reset_check && cycle == release_cycle) begin
    if (here != 0)
      fail($sformatf("scan at queue (%0d, %0d) after a core reset", scan.vc, scan.column));
    scan_reset_seen = 1'b1;
  end

  // One queue further after a step, the same queue otherwise
  if (scan_prev_valid) begin
    next = queue_index(int'(scan_prev.vc), int'(scan_prev.column));
    if (scan_prev.step) next = (next + 1) % QueueCount;
    if (here != next)
      fail($sformatf(
           "cycle %0d: scan at queue (%0d, %0d), expected (%0d, %0d)",
           cycle,
           scan.vc,
           scan.column,
           next / int'(T),
           next % int'(T)
           ));
  end

  // A queue of a VC without traffic is empty
  if (!scan_busy[scan.vc] && (scan.waiting || (!scan.step && cycle != release_cycle)))
    fail($sformatf("cycle %0d: empty queue (%0d, %0d) held the scan", cycle, scan.vc, scan.column));
  scan_prev       = scan;
  scan_prev_valid = 1'b1;
endfunction

// Shutdowns and wakes of Section 11.2, counted while two queues hold flits
function automatic void watch_bank_rules();
  int falls;
  int rises;
  int free_awake;
  int margin;
  falls      = 0;
  rises      = 0;
  free_awake = 0;
  for (int b = 0; b < NumBanks; b++) begin
    if (bank_last[b] && !bank_awake[b]) falls++;
    if (!bank_last[b] && bank_awake[b]) rises++;
    if (bank_awake[b]) free_awake += free_prev[b];
  end
  if (falls > 1) fail($sformatf("cycle %0d: %0d banks shut down in one cycle", cycle, falls));
  if (falls > 0 && rises > 0) fail($sformatf("cycle %0d: bank shut down as a bank wakes", cycle));
  if (queues_held() >= 2) begin
    bank_shutdowns += falls;
    bank_wakes += rises;
  end

  // A margin below 20 acts as 20
  margin   = (int'(pwr_cfg.bank_margin) < 20) ? 20 : int'(pwr_cfg.bank_margin);
  bank_low = (bank_awake != '1 && free_awake < margin) ? bank_low + 1 : 0;
  if (bank_low > 4)
    fail($sformatf(
         "cycle %0d: %0d free in the awake banks %b, margin %0d, and no bank woken",
         cycle,
         free_awake,
         bank_awake,
         margin
         ));
  bank_last = bank_awake;
endfunction

function automatic void watch_queues();
  int column;
  if (row_valid) begin
    column = int'(row_flit.out_port) % int'(T);
    row_seen[column][row_flit.in_vc]++;
    row_at[cycle] = queue_index(int'(row_flit.in_vc), column);
    if (block_on && int'(row_flit.in_vc) == block_vc && column == block_column)
      fail($sformatf(
           "cycle %0d: flit of VC %0d left for column %0d without a row credit",
           cycle,
           block_vc,
           block_column
           ));
  end
  if (scan_watch) watch_scan();
  if (bank_watch) watch_bank_rules();
endfunction

// --------------------------------------------------------------------------
// Queue helpers
// --------------------------------------------------------------------------
function automatic int row_room(int column, int vc);
  int occupancy[NumVcs];
  int room;
  for (int v = 0; v < NumVcs; v++) occupancy[v] = row_occ[column][v] + reserved_left[column][v];
  room = 0;
  while (credit_ok(
      occupancy, int'(RowDepth), vc
  )) begin
    occupancy[vc]++;
    room++;
  end
  return room;
endfunction

function automatic int link_room(int vc);
  int occupancy[NumVcs];
  int room;
  occupancy = link_occ;
  room      = 0;
  while (credit_ok(
      occupancy, int'(InDepth), vc
  )) begin
    occupancy[vc]++;
    room++;
  end
  return room;
endfunction

function automatic int other_column(int column);
  return (column + 1 + rand_below(int'(T) - 1)) % int'(T);
endfunction

// Hold the row credits of one VC toward one column and use up all but leave
task automatic use_row_credits(int column, int vc, int leave = 0);
  int room;
  int length;
  row_hold_vc[column][vc] = 1'b1;
  room                    = row_room(column, vc) - leave;
  while (room > 0) begin
    length = (room > int'(MaxPacketFlits)) ? int'(MaxPacketFlits) : room;
    queue_packet(vc, probe_head(column, vc), length);
    room -= length;
  end
  wait_sent();
  wait_cycles(30);
  if (row_room(column, vc) != leave)
    fail($sformatf(
         "testbench: %0d row credits left toward column %0d on VC %0d, expected %0d",
         row_room(
             column, vc
         ),
         column,
         vc,
         leave
         ));
endtask

task automatic release_column(int column, int vc);
  @(negedge clk);
  row_hold_vc[column][vc] = 1'b0;
endtask

// Wait for the flits of one VC toward one column to reach a count
task automatic wait_row(int column, int vc, int target, int limit, string what);
  longint start;
  start = cycle;
  while (row_seen[column][vc] < target) begin
    @(posedge clk);
    if (cycle - start > longint'(limit))
      fail($sformatf(
           "cycle %0d: %s of VC %0d did not leave for column %0d within %0d cycles",
           cycle,
           what,
           vc,
           column,
           limit
           ));
  end
endtask

task automatic wait_owed(int column, int vc, int target, int limit, string what);
  longint start;
  start = cycle;
  while (owed(
      vc, column
  ) > target) begin
    @(posedge clk);
    if (cycle - start > longint'(limit))
      fail($sformatf(
           "cycle %0d: %s, %0d flits of VC %0d for column %0d still wait after %0d cycles",
           cycle,
           what,
           owed(
               vc, column
           ),
           vc,
           column,
           limit
           ));
  end
endtask

function automatic int packet_of(int vc, data_t data);
  foreach (expect_q[vc][i]) begin
    if (expect_q[vc][i].data[DataW-1-:SerialW] == data[DataW-1-:SerialW])
      return expect_q[vc][i].pkt;
  end
  fail("testbench: packet under test not found");
  return -1;
endfunction

// Head routed to the first global port, one level up
function automatic data_t global_head(int vc);
  return head_data(
      (own_group + 1 + GlobalIndex) % int'(G),
      rand_below(
          int'(R)
      ),
      rand_below(
          int'(E)
      ),
      vc[2],
      chance(
          50
      ),
      1'b0,
      0
  );
endfunction

// --------------------------------------------------------------------------
// col_block
// --------------------------------------------------------------------------
// The VC's heads for the held column stay at the front of their queue while
// full packets of the same VC for the other columns pass them.
task automatic col_block_case(int delay);
  int  vc;
  int  column;
  int  held;
  int  start;
  int  out;
  int  left;
  real rate;
  vc            = rand_below(NumVcs);
  column        = rand_below(int'(T));
  row_delay_min = delay;
  row_delay_max = delay;
  for (int c = 0; c < T; c++) use_row_credits(c, vc);
  queue_packet(vc, probe_head(column, vc), MaxPacketFlits);
  queue_packet(vc, probe_head(column, vc), 4);
  for (int n = 0; n < 28; n++)
    queue_packet(vc, probe_head(other_column(column), vc), MaxPacketFlits);
  wait_sent();
  wait_cycles(30);
  held = owed(vc, column);
  if (held != int'(MaxPacketFlits) + 4) fail($sformatf("testbench: %0d flits held", held));

  // Every other column of the VC gets its credits back
  block_on     = 1'b1;
  block_vc     = vc;
  block_column = column;
  @(negedge clk);
  for (int c = 0; c < T; c++) if (c != column) row_hold_vc[c][vc] = 1'b0;
  wait_cycles(20);
  start = seen_beside(vc, column);
  wait_cycles(BlockWindow);
  out  = seen_beside(vc, column) - start;
  left = owed_beside(vc, column);
  rate = real'(out) / real'(BlockWindow);
  $display("MEASURE col_block: VC %0d held on column %0d, row loop %0d, %.3f flits per cycle", vc,
           column, delay, rate);
  if (left < 20) fail($sformatf("backlog ran out during the window, %0d left", left));
  if (rate < 0.98)
    fail($sformatf(
         "VC %0d held on column %0d: %.3f flits per cycle to the other columns, target 0.98",
         vc,
         column,
         rate
         ));
  if (owed(vc, column) != held) fail("flits for the held column left");
  block_on = 1'b0;
  drain();
  check_events();
  check_commit_sums();
endtask

task automatic test_col_block();
  col_block_case(1);
  col_block_case(7);
  col_block_case(rand_range(1, 7));
endtask

// --------------------------------------------------------------------------
// alternate
// --------------------------------------------------------------------------
// One row credit at a time to each of two columns, so that the scheduler
// reads two packets of one VC flit by flit in turn. The second packet goes
// to a global port on the next level in half the rounds.
task automatic alternate_case(bit on_global);
  flit_t first [$];
  flit_t second[$];
  int    vc;
  int    first_column;
  int    second_column;
  int    first_base;
  int    second_base;
  data_t head;
  if (on_global) begin
    vc            = 4 * rand_below(2) + rand_below(3);
    second_column = 0;
    head          = global_head(vc);
  end else begin
    vc            = rand_below(NumVcs);
    second_column = rand_below(int'(T));
    head          = probe_head(second_column, vc);
  end
  first_column = other_column(second_column);
  use_row_credits(first_column, vc);
  use_row_credits(second_column, vc);
  build_packet(vc, probe_head(first_column, vc), rand_range(4, MaxPacketFlits), first);
  build_packet(vc, head, rand_range(4, MaxPacketFlits), second);
  if (chance(50)) begin
    foreach (first[i]) queue_flit(first[i]);
    foreach (second[i]) queue_flit(second[i]);
  end else begin
    foreach (second[i]) queue_flit(second[i]);
    foreach (first[i]) queue_flit(first[i]);
  end
  wait_sent();
  wait_cycles(30);

  first_base  = row_seen[first_column][vc];
  second_base = row_seen[second_column][vc];
  for (int turn = 0; turn < MaxPacketFlits; turn++) begin
    if (turn < first.size()) begin
      @(negedge clk);
      row_allow[first_column][vc]++;
      wait_row(first_column, vc, first_base + turn + 1, 40, $sformatf(
               "flit %0d of the first packet", turn));
    end
    if (turn < second.size()) begin
      @(negedge clk);
      row_allow[second_column][vc]++;
      wait_row(second_column, vc, second_base + turn + 1, 40, $sformatf(
               "flit %0d of the second packet", turn));
    end
  end
  wait_cycles(20);
  if (row_seen[first_column][vc] != first_base + first.size() ||
        row_seen[second_column][vc] != second_base + second.size())
    fail($sformatf(
         "%0d and %0d flits left for packets of %0d and %0d flits",
         row_seen[first_column][vc] - first_base,
         row_seen[second_column][vc] - second_base,
         first.size(),
         second.size()
         ));
  drain();
  check_events();
  check_commit_sums();
endtask

task automatic test_alternate();
  row_delay_min = 1;
  row_delay_max = 3;
  for (int round = 0; round < 12; round++) alternate_case(round % 2 == 1);
endtask

// --------------------------------------------------------------------------
// dbe_other
// --------------------------------------------------------------------------
// A double-bit error on a body flit while the scheduler alternates between
// the failing packet's queue and another queue of its VC, so that the other
// queue's flit is in the decode stage in the squash cycle. The next packet
// of each queue follows.
task automatic dbe_beside_case(output bit hit);
  flit_t failing[$];
  flit_t beside [$];
  int    vc;
  int    column;
  int    beside_column;
  int    length;
  int    target;
  int    pkt;
  longint row;
  vc            = rand_below(NumVcs);
  column        = rand_below(int'(T));
  beside_column = other_column(column);
  use_row_credits(column, vc);
  use_row_credits(beside_column, vc);
  length = rand_range(3, MaxPacketFlits);
  target = rand_range(1, length - 2);
  build_packet(vc, probe_head(column, vc), length, failing);
  build_packet(vc, probe_head(beside_column, vc), rand_range(length, MaxPacketFlits), beside);
  if (chance(50)) begin
    foreach (failing[i]) queue_flit(failing[i]);
    foreach (beside[i]) queue_flit(beside[i]);
  end else begin
    foreach (beside[i]) queue_flit(beside[i]);
    foreach (failing[i]) queue_flit(failing[i]);
  end
  queue_packet(vc, probe_head(column, vc), 3);
  queue_packet(vc, probe_head(beside_column, vc), 2);
  wait_sent();
  wait_cycles(30);
  pkt = packet_of(vc, failing[0].data);
  flip_bits(failing[target].data, HdrWidth + 3, HdrWidth + 7);
  expect_cut(vc, failing[target].data);

  row_at.delete();
  @(negedge clk);
  row_hold_vc[column][vc]        = 1'b0;
  row_hold_vc[beside_column][vc] = 1'b0;
  drain();
  if (!fail_row.exists(pkt)) fail("failing flit never left");
  row = fail_row[pkt];
  hit = row_at.exists(row + 1) && row_at[row+1] == queue_index(vc, beside_column);
  $display("dbe_other: flit %0d of %0d failed on VC %0d column %0d, left in cycle %0d, %s", target,
           length, vc, column, row, hit ? "other queue read next" : "other queue not read next");
  check_events();
  check_commit_sums();
endtask

// The next flit of the failing packet arrives at an offset that puts it in
// the link stage as the failing flit is decoded, so that it cuts through
// and is squashed. The packet is open when it is read, so the other queue
// of its VC is emptied first and gets the next packet right behind the
// failing packet's tail.
task automatic dbe_cut_beside_case(int length, int target, int gap, output bit hit);
  flit_t  failing       [$];
  flit_t  beside        [$];
  int     vc;
  int     column;
  int     beside_column;
  int     pkt;
  longint row;
  longint arrived;
  vc            = rand_below(NumVcs);
  column        = rand_below(int'(T));
  beside_column = other_column(column);
  use_row_credits(column, vc);
  use_row_credits(beside_column, vc, 1);
  build_packet(vc, probe_head(beside_column, vc), 4, beside);
  foreach (beside[i]) queue_flit(beside[i]);
  build_packet(vc, probe_head(column, vc), length, failing);
  for (int i = 0; i <= target; i++) queue_flit(failing[i]);
  wait_sent();
  wait_cycles(30);
  if (owed(vc, beside_column) != 3) fail("testbench: other packet not held after its head");
  pkt = packet_of(vc, failing[0].data);
  flip_bits(failing[target].data, HdrWidth + 2, HdrWidth + 9);
  expect_cut(vc, failing[target].data);

  release_column(beside_column, vc);
  wait_owed(beside_column, vc, 0, 60, "other packet");
  release_column(column, vc);
  queue_flit(failing[target+1], 1'b0, gap);
  for (int i = target + 2; i < length; i++) queue_flit(failing[i], 1'b0, 12);
  queue_packet(vc, probe_head(beside_column, vc), 3);
  queue_packet(vc, probe_head(column, vc), 3);
  drain();

  if (!fail_row.exists(pkt)) fail("failing flit never left");
  row     = fail_row[pkt];
  arrived = -1;
  foreach (release_log[i]) begin
    if (release_log[i].pkt == pkt && release_log[i].index == target + 1)
      arrived = release_log[i].arrived;
  end
  if (arrived < 0) fail("no release for the flit behind the failing flit");
  hit = arrived + 4 == row;
  $display("dbe_other: flit %0d of %0d failed on VC %0d column %0d, left in cycle %0d, %s", target,
           length, vc, column, row, $sformatf("next flit taken in cycle %0d", arrived));
  check_events();
  check_commit_sums();
endtask

task automatic test_dbe_other();
  bit hit;
  int beside_hits;
  int cut_hits   [2];
  row_delay_min = 1;
  row_delay_max = 3;
  beside_hits   = 0;
  for (int round = 0; round < 12; round++) begin
    dbe_beside_case(hit);
    beside_hits += int'(hit);
  end

  // The flit behind the failing flit is a body flit in the first half of the
  // rounds and the tail in the second
  cut_hits = '{default: 0};
  for (int round = 0; round < 32; round++) begin
    if (round % 8 == 0) keep_banks_awake(round % 16 >= 8);
    dbe_cut_beside_case(round < 16 ? 6 : 4, 2, round % 8, hit);
    cut_hits[round/16] += int'(hit);
  end
  $display("dbe_other: other queue read in the squash cycle in %0d of 12 rounds, %s", beside_hits,
           $sformatf("next flit in the link stage in the decode cycle in %0d and %0d of 16",
                     cut_hits[0], cut_hits[1]));
  if (beside_hits != 12)
    fail($sformatf("other queue of the VC read in the squash cycle in %0d of 12 rounds", beside_hits
         ));
  if (cut_hits[0] == 0 || cut_hits[1] == 0)
    fail("no flit behind a failing flit reached the link stage in its decode cycle");
endtask

// --------------------------------------------------------------------------
// vc_full
// --------------------------------------------------------------------------
// Every queue of one VC holds flits, and the VC's link credits are used up
// with its youngest packet open. The open packet stays while older packets
// of its VC wait, and passes them once whole.
task automatic test_vc_full();
  flit_t open_packet [$];
  int    vc;
  int    other;
  int    room;
  int    length;
  int    column;
  int    open_column;
  int    order       [$];
  int    drops;
  row_delay_min = 1;
  row_delay_max = 3;
  vc            = rand_below(NumVcs);
  other         = (vc + 1 + rand_below(NumVcs - 1)) % NumVcs;
  for (int c = 0; c < T; c++) use_row_credits(c, vc);

  // Packets to every column in turn until two credits are left
  room   = link_room(vc) - 2;
  column = 0;
  while (room > 0) begin
    length = rand_range(3, MaxPacketFlits);
    if (length > room) length = room;
    queue_packet(vc, probe_head(column, vc), length);
    room -= length;
    column = (column + 1) % int'(T);
  end
  open_column = rand_below(int'(T));
  build_packet(vc, probe_head(open_column, vc), 6, open_packet);
  queue_flit(open_packet[0]);
  queue_flit(open_packet[1]);
  wait_sent();
  wait_cycles(30);
  if (credit_ok(link_occ, int'(InDepth), vc)) fail("testbench: VC not at its credit limit");
  for (int c = 0; c < T; c++) begin
    if (owed(vc, c) == 0) fail($sformatf("testbench: queue (%0d, %0d) empty", vc, c));
  end
  $display("cycle %0d: VC %0d holds %0d flits, open packet for column %0d", cycle, vc,
           link_occ[vc], open_column);

  // A flit of the full VC is dropped, a flit of another VC takes its own entry
  drops = events_seen[EvNoCredit];
  queue_flit(open_packet[2], 1'b1);
  queue_packet(other, probe_head(rand_below(int'(T)), other), 1);
  wait_sent();
  wait_cycles(30);
  if (events_seen[EvNoCredit] != drops + 1) fail("flit without a credit not dropped once");
  if (expect_q[other].size() != 0) fail("flit of another VC held behind the full VC");

  // The open packet's column drains up to the open packet, which stays
  release_column(open_column, vc);
  wait_owed(open_column, vc, 2, 600, "older packets of the open packet's column");
  wait_cycles(40);
  if (owed(vc, open_column) != 2)
    fail("open packet left while older packets of its VC waited in other columns");

  // Once whole it passes the older packets
  for (int i = 3; i < open_packet.size(); i++) queue_flit(open_packet[i]);
  wait_owed(open_column, vc, 0, 100, "whole packet");

  // Refill the held columns to the limit, then release them one at a time
  row_hold_vc[open_column][vc] = 1'b1;
  room = link_room(vc);
  while (room > 0) begin
    length = rand_range(1, MaxPacketFlits);
    if (length > room) length = room;
    queue_packet(vc, probe_head(other_column(open_column), vc), length);
    room -= length;
  end
  wait_sent();
  wait_cycles(30);
  if (credit_ok(link_occ, int'(InDepth), vc))
    fail("testbench: VC not at its limit after the refill");
  for (int c = 0; c < T; c++) if (c != open_column) order.push_back(c);
  order.shuffle();
  foreach (order[i]) begin
    int waiting[T];
    for (int c = 0; c < T; c++) waiting[c] = owed(vc, c);
    release_column(order[i], vc);
    wait_owed(order[i], vc, 0, 8 * waiting[order[i]] + 100, "released column");
    for (int c = 0; c < T; c++) begin
      if (column_held(c, vc) && owed(vc, c) != waiting[c])
        fail($sformatf("flits left for held column %0d", c));
    end
  end
  drain();
  check_events();
  check_commit_sums();
endtask

// --------------------------------------------------------------------------
// bank_queues
// --------------------------------------------------------------------------
typedef struct {
  int vc;
  int column;
} pair_t;

function automatic bit pair_taken(pair_t pairs[$], int vc, int column);
  foreach (pairs[i]) if (pairs[i].vc == vc && pairs[i].column == column) return 1'b1;
  return 1'b0;
endfunction

function automatic void pick_pairs(int count, int vcs[$], ref pair_t pairs[$],
                                   output pair_t picked[$]);
  pair_t pair;
  picked.delete();
  while (picked.size() < count) begin
    pair.vc     = vcs[rand_below(vcs.size())];
    pair.column = rand_below(int'(T));
    if (pair_taken(pairs, pair.vc, pair.column)) continue;
    pairs.push_back(pair);
    picked.push_back(pair);
  end
endfunction

// Packets of every VC to columns that are not held, one in gap cycles
task automatic send_free(int packets, int gap_min, int gap_max, int length_max);
  flit_t flits[$];
  int    vc;
  int    column;
  for (int n = 0; n < packets; n++) begin
    do begin
      vc     = rand_below(NumVcs);
      column = rand_below(int'(T));
    end while (column_held(
        column, vc
    ));
    build_packet(vc, probe_head(column, vc), rand_range(1, length_max), flits);
    foreach (flits[i]) queue_flit(flits[i], 1'b0, (i == 0) ? rand_range(gap_min, gap_max) : 0);
  end
endtask

task automatic test_bank_queues();
  pair_t pairs [$];
  pair_t first [$];
  pair_t second[$];
  int    vcs   [$];
  if (!Cfg.en_sleep) fail("bank power is not built");
  row_delay_min  = 1;
  row_delay_max  = 4;
  bank_last      = bank_awake;
  bank_low       = 0;
  bank_shutdowns = 0;
  bank_wakes     = 0;
  bank_watch     = 1'b1;
  for (int round = 0; round < 4; round++) begin
    wait_one_bank(400);
    pairs.delete();

    // Low load beside three held queues, two of them of one VC
    vcs.delete();
    vcs.push_back(rand_below(NumVcs));
    pick_pairs(2, vcs, pairs, first);
    vcs.delete();
    vcs.push_back((first[0].vc + 1 + rand_below(NumVcs - 1)) % NumVcs);
    pick_pairs(1, vcs, pairs, second);
    first.push_back(second[0]);
    foreach (first[i]) use_row_credits(first[i].column, first[i].vc);
    foreach (first[i]) begin
      queue_packet(first[i].vc, probe_head(first[i].column, first[i].vc), rand_range(
                   3, MaxPacketFlits));
      queue_packet(first[i].vc, probe_head(first[i].column, first[i].vc), rand_range(
                   3, MaxPacketFlits));
    end
    send_free(30, 20, 60, MaxPacketFlits);
    wait_sent();
    wait_cycles(60);
    blocked_only("low load");

    // A burst into two more held queues wakes a bank
    vcs.delete();
    for (int v = 0; v < NumVcs; v++) vcs.push_back(v);
    pick_pairs(2, vcs, pairs, second);
    foreach (second[i]) use_row_credits(second[i].column, second[i].vc);
    for (int n = 0; n < 6; n++) begin
      foreach (second[i])
      queue_packet(second[i].vc, probe_head(second[i].column, second[i].vc), MaxPacketFlits);
    end
    wait_sent();
    wait_cycles(40);
    $display("cycle %0d: %0d flits stored, banks %b", cycle, link_total(), bank_awake);
    blocked_only("burst");

    // The burst queues drain and their bank shuts down beside the first queues
    foreach (second[i]) release_column(second[i].column, second[i].vc);
    foreach (second[i]) wait_owed(second[i].column, second[i].vc, 0, 400, "burst queue");
    wait_cycles(200);
    $display("cycle %0d: %0d flits stored, banks %b", cycle, link_total(), bank_awake);
    blocked_only("after the burst");

    // A second burst to the free columns, and the first queues released in turn
    send_free(20, 0, 0, MaxPacketFlits);
    foreach (first[i]) begin
      wait_cycles(rand_range(10, 60));
      release_column(first[i].column, first[i].vc);
    end
    drain();
    check_events();
    check_commit_sums();
  end
  bank_watch = 1'b0;
  $display("MEASURE bank_queues: %0d shutdowns and %0d wakes with two or more queues held",
           bank_shutdowns, bank_wakes);
  if (bank_shutdowns == 0) fail("no bank shut down while two queues held flits");
  if (bank_wakes == 0) fail("no bank woken while two queues held flits");
endtask

// --------------------------------------------------------------------------
// miss_beside
// --------------------------------------------------------------------------
// A route-miss or level-error packet joins queue (v, 0) behind a packet
// whose head has left and whose rest waits for its row credits, beside a
// packet in the same state in another column. The discard waits behind the
// routable flits ahead of it and goes without a row credit once at the front.
task automatic miss_beside_case(bit level);
  int    vc;
  int    column;
  int    free;
  int    misses;
  data_t head;
  if (level) begin
    vc   = 3 + 4 * rand_below(2);
    head = global_head(vc);
  end else begin
    vc   = rand_below(NumVcs);
    head = head_data((own_group + 1 + InvalidIndex) % int'(G), 0, 0, vc[2], 1'b0, 1'b0, 0);
  end
  column = 1 + rand_below(int'(T) - 1);
  free   = (T > 2) ? 1 + (column % (int'(T) - 1)) : -1;
  misses = events_seen[EvRouteMiss] + events_seen[EvLevel];
  use_row_credits(0, vc, 1);
  use_row_credits(column, vc, 1);
  queue_packet(vc, probe_head(0, vc), 4);
  queue_packet(vc, probe_head(column, vc), 4);
  queue_packet(vc, head, 3);
  queue_packet(vc, probe_head(0, vc), 3);
  if (free >= 0) queue_packet(vc, probe_head(free, vc), 2);
  wait_sent();
  wait_cycles(40);
  if (owed(vc, 0) != 6 || owed(vc, column) != 3)
    fail($sformatf(
         "%0d flits owed for column 0 and %0d for column %0d, expected 6 and 3",
         owed(
             vc, 0
         ),
         owed(
             vc, column
         ),
         column
         ));
  if (free >= 0 && owed(vc, free) != 0)
    fail($sformatf("packet for free column %0d held behind the waiting queues", free));
  if (link_occ[vc] != expect_q[vc].size() + 3)
    fail($sformatf(
         "%0d link credits out, %0d flits owed: the dropped packet left ahead of its queue",
         link_occ[vc],
         expect_q[vc].size()
         ));

  // Credits for the rest of the first packet, then the drop goes without one
  @(negedge clk);
  row_allow[0][vc] += 3;
  wait_owed(0, vc, 3, 60, "first packet of queue (v, 0)");
  wait_cycles(30);
  if (owed(vc, 0) != 3) fail("packet behind the dropped packet left without a row credit");
  if (link_occ[vc] != expect_q[vc].size())
    fail($sformatf(
         "%0d link credits out, %0d flits owed: the dropped packet stays at the front",
         link_occ[vc],
         expect_q[vc].size()
         ));
  if (events_seen[EvRouteMiss] + events_seen[EvLevel] != misses + 1)
    fail(
        $sformatf(
        "%0d drops counted for one packet", events_seen[EvRouteMiss] + events_seen[EvLevel] - misses
        ));

  release_column(column, vc);
  wait_owed(column, vc, 0, 60, "packet of the other column");
  drain();
  check_events();
  check_commit_sums();
endtask

task automatic test_miss_beside();
  row_delay_min = 1;
  row_delay_max = 3;
  for (int round = 0; round < 8; round++) miss_beside_case(round % 4 == 3);
endtask

// --------------------------------------------------------------------------
// scan_stuck
// --------------------------------------------------------------------------
// A queue held on its row credits while its VC moves toward the other
// columns. The scan must reach it within one move of every queue that holds
// flits and one cycle for every empty queue, stay on it while it waits and
// step once its head is granted.
task automatic test_scan_stuck();
  flit_t  flits       [$];
  int     vc;
  int     column;
  int     target;
  int     here;
  int     start_other;
  int     reach;
  longint held_from;
  longint reached;
  longint bound;
  longint released;

  // Pointer at queue (0, 0) after a core reset, every queue empty
  scan_watch = 1'b0;
  apply_reset(3);
  scan_prev_valid  = 1'b0;
  scan_reset_check = 1'b1;
  scan_reset_seen  = 1'b0;
  scan_busy        = '0;
  scan_exact       = 1'b1;
  scan_watch       = 1'b1;
  wait_ready();
  fill_tables();
  if (!scan_reset_seen) fail("scan not seen after the core reset");
  scan_reset_check = 1'b0;

  vc               = rand_below(NumVcs);
  column           = rand_below(int'(T));
  target           = queue_index(vc, column);
  scan_busy[vc]    = 1'b1;
  row_delay_min    = 1;
  row_delay_max    = 3;
  use_row_credits(column, vc);
  queue_packet(vc, probe_head(column, vc), 3);
  for (int n = 0; n < 120; n++) begin
    build_packet(vc, probe_head(other_column(column), vc), rand_range(1, 4), flits);
    foreach (flits[i]) queue_flit(flits[i], 1'b0, (i == 0) ? rand_range(0, 3) : 0);
  end
  while (owed(vc, column) == 0) @(posedge clk);
  held_from = -1;
  foreach (expect_q[vc][i]) begin
    if (held_from < 0 && expect_column(expect_q[vc][i]) == column)
      held_from = expect_q[vc][i].arrived + 4;
  end

  // Reach
  reach   = QueueCount + (int'(T) - 1) * MoveLimit;
  bound   = held_from + longint'(reach);
  reached = -1;
  while (reached < 0) begin
    @(posedge clk);
    here = queue_index(int'(scan.vc), int'(scan.column));
    if (cycle >= held_from && here == target && scan.waiting === 1'b1) reached = cycle;
    else if (cycle > bound)
      fail($sformatf(
           "scan did not reach queue (%0d, %0d) by cycle %0d, held from cycle %0d",
           vc,
           column,
           bound,
           held_from
           ));
  end
  $display("MEASURE scan_stuck: queue (%0d, %0d) held from cycle %0d, reached in cycle %0d", vc,
           column, held_from, reached);

  // Waiting while the other queues of the VC move
  start_other = seen_beside(vc, column);
  repeat (300) begin
    @(posedge clk);
    if (queue_index(
            int'(scan.vc), int'(scan.column)
        ) != target || scan.waiting !== 1'b1 || scan.step !== 1'b0)
      fail($sformatf(
           "cycle %0d: scan at queue (%0d, %0d) waiting %b step %b, expected (%0d, %0d) waiting",
           cycle,
           scan.vc,
           scan.column,
           scan.waiting,
           scan.step,
           vc,
           column
           ));
  end
  if (seen_beside(vc, column) - start_other < 60)
    fail($sformatf(
         "testbench: %0d flits for the other columns during the wait",
         seen_beside(
             vc, column
         ) - start_other
         ));

  // Step on the first grant after the release
  release_column(column, vc);
  released = cycle;
  while (!(queue_index(
      int'(scan.vc), int'(scan.column)
  ) == target && scan.step === 1'b1)) begin
    @(posedge clk);
    if (queue_index(int'(scan.vc), int'(scan.column)) != target)
      fail($sformatf("cycle %0d: scan left queue (%0d, %0d) without a step", cycle, vc, column));
    if (cycle - released > 40) fail("scan did not step after the held queue's release");
  end
  $display("scan_stuck: step %0d cycles after the release", cycle - released);
  drain();
  scan_watch = 1'b0;
endtask

// --------------------------------------------------------------------------
// discard_cut
// --------------------------------------------------------------------------
// A double-bit error on the flit before a tail, with the tail squashed behind
// it. The squash ends the queue's discard, so the next packet into the empty
// queue and one toward another column of its VC must cut through.

// Every flit of one packet into an idle port leaves ClaimedLatency cycles
// after its own ingress handshake
task automatic send_through(int vc, int column, int length, string label);
  flit_t  flits   [$];
  longint taken   [$];
  longint left    [$];
  longint start;
  int     arrived;
  int     seen;
  build_packet(vc, probe_head(column, vc), length, flits);
  foreach (flits[i]) begin
    taken.push_back(-1);
    left.push_back(-1);
    queue_flit(flits[i]);
  end
  start   = cycle;
  arrived = 0;
  seen    = 0;
  while (seen < length) begin
    @(posedge clk);
    if (in_valid && in_ready && arrived < length &&
        in_flit.data[DataW-1-:SerialW] == flits[arrived].data[DataW-1-:SerialW]) begin
      taken[arrived] = cycle;
      arrived++;
    end
    if (row_valid && int'(row_flit.in_vc) == vc && seen < length &&
        row_flit.flit.data[DataW-1-:SerialW] == flits[seen].data[DataW-1-:SerialW]) begin
      left[seen] = cycle;
      seen++;
    end
    if (cycle - start > 60)
      fail($sformatf(
           "%s: %0d of %0d flits of VC %0d left for column %0d within 60 cycles",
           label,
           seen,
           length,
           vc,
           column
           ));
  end
  foreach (flits[i]) begin
    if (left[i] - taken[i] != longint'(ClaimedLatency))
      fail($sformatf(
           "%s: flit %0d of VC %0d for column %0d taken in cycle %0d, on the row bus in cycle %0d, cut-through takes %0d",
           label,
           i,
           vc,
           column,
           taken[i],
           left[i],
           ClaimedLatency
           ));
  end
endtask

// The flit before the tail fails in the decode stage, and the tail behind
// it is squashed, read from the buffer when late is clear and otherwise cut
// through after a gap. A squash shows as a release in the cycle after the
// failing flit leaves. Returns whether the tail was squashed.
task automatic discard_cut_case(bit late, int gap, output bit squashed);
  flit_t  failing [$];
  int     vc;
  int     column;
  int     length;
  int     target;
  int     pkt;
  int     first;
  int     cuts;
  longint row;
  string  outcome;
  vc     = rand_below(NumVcs);
  column = rand_below(int'(T));
  length = late ? 4 : rand_range(3, MaxPacketFlits);
  target = length - 2;
  use_row_credits(column, vc);
  build_packet(vc, probe_head(column, vc), length, failing);
  for (int i = 0; i < (late ? length - 1 : length); i++) queue_flit(failing[i]);
  wait_sent();
  wait_cycles(30);
  pkt = packet_of(vc, failing[0].data);
  flip_bits(failing[target].data, HdrWidth + 4, HdrWidth + 11);
  expect_cut(vc, failing[target].data);

  first = release_log.size();
  cuts  = cut_squashed;
  release_column(column, vc);
  if (late) queue_flit(failing[length-1], 1'b0, gap);
  drain();
  if (!fail_row.exists(pkt)) fail("failing flit never left");
  row      = fail_row[pkt];
  squashed = 1'b0;
  for (int i = first; i < release_log.size(); i++) begin
    if (release_log[i].pkt == pkt && release_log[i].index == length - 1)
      squashed = release_log[i].cycle == row + 1;
  end
  outcome = squashed ? "squashed" : "discarded";
  if (cut_squashed != cuts) outcome = {outcome, " after a cut-through"};
  $display("discard_cut: flit %0d of %0d failed on VC %0d column %0d, tail %s", target, length, vc,
           column, outcome);
  check_events();
  check_commit_sums();

  // Idle port, same queue, then another column of the VC
  wait_cycles(20);
  send_through(vc, column, rand_range(1, MaxPacketFlits), "packet into the emptied queue");
  drain();
  send_through(vc, other_column(column), rand_range(1, MaxPacketFlits),
               "packet toward another column");
  drain();
  check_events();
  check_commit_sums();
endtask

task automatic test_discard_cut();
  bit squashed;
  int hits     [2];
  int cuts;
  row_delay_min = 1;
  row_delay_max = 3;
  hits          = '{default: 0};
  for (int round = 0; round < 12; round++) begin
    discard_cut_case(1'b0, 0, squashed);
    hits[0] += int'(squashed);
  end

  // A late tail can meet the failing read only with three banks awake,
  // because with one bank its write blocks that read.
  cuts = cut_squashed;
  for (int round = 0; round < 16; round++) begin
    if (round % 8 == 0) keep_banks_awake(round >= 8);
    discard_cut_case(1'b1, round % 8, squashed);
    hits[1] += int'(squashed);
  end
  keep_banks_awake(1'b0);
  $display("discard_cut: tail squashed in %0d of 12 buffered and %0d of 16 late rounds, %s",
           hits[0], hits[1], $sformatf("%0d after a cut-through", cut_squashed - cuts));
  if (hits[0] != 12) fail($sformatf("buffered tail squashed in %0d of 12 rounds", hits[0]));
  if (cut_squashed == cuts) fail("no late tail squashed after a cut-through");
endtask
