// ============================================================================
// tb_in_port_credits.svh : tests of packet credits toward the row buffer
// ============================================================================

// --------------------------------------------------------------------------
// Mirror check
// --------------------------------------------------------------------------
// Every mirror holds the flits of the row buffer once the port is quiet
function automatic void check_mirror_quiet(string label);
  for (int c = 0; c < T; c++) begin
    for (int v = 0; v < NumVcs; v++) begin
      if (int'(mirror_occ[c][v]) != row_occ[c][v] || mirror_restore[c][v] != '0)
        fail($sformatf(
             "%s: mirror of column %0d VC %0d holds %0d with %0d restores, row buffer %0d, lock %0b of queue %0d with %0d to send, %0d flits in that queue",
             label,
             c,
             v,
             mirror_occ[c][v],
             mirror_restore[c][v],
             row_occ[c][v],
             dut.u_queue.lock_q,
             dut.u_queue.lock_queue_q,
             dut.u_queue.lock_rest_q,
             dut.count[v*int'(T)+c]
             ));
    end
  end
endfunction

// In every cycle each mirror holds the flits of the row buffer, the flit in
// the decode stage and on the row bus, the flits a reserved packet has still
// to send, the credits given back in one step and the pending restores. A
// squashed flit of a reserved packet is counted in the credits given back.
function automatic void check_mirror_balance();
  int expected;
  for (int c = 0; c < T; c++) begin
    for (int v = 0; v < NumVcs; v++) begin
      expected = row_occ[c][v] + int'(mirror_restore[c][v]);
      if (row_valid && int'(row_flit.in_vc) == v && int'(row_flit.out_port) % int'(T) == c)
        expected++;
      if (dut.u_read.check_valid_q && int'(dut.u_read.check_vc_q) == v &&
          int'(dut.u_read.check_col_q) == c && !(dut.u_read.squash && dut.u_read.check_held_q))
        expected++;
      if (dut.u_queue.lock_q && int'(dut.u_queue.lock_queue_q) == v * int'(T) + c)
        expected += int'(dut.u_queue.lock_rest_q);
      if (dut.give && int'(dut.give_vc) == v && int'(dut.give_col) == c)
        expected += int'(dut.give_count);
      if (int'(mirror_occ[c][v]) != expected)
        fail($sformatf(
             "cycle %0d: mirror of column %0d VC %0d holds %0d, expected %0d",
             cycle,
             c,
             v,
             mirror_occ[c][v],
             expected
             ));
    end
  end
endfunction

// --------------------------------------------------------------------------
// Reserved packet beside a waiting packet of its VC
// --------------------------------------------------------------------------
// A one-flit packet of the VC waits for credits in another column, so the
// packet under test is held while open and reserved once its tail is in.
// The column's returns are held until the packet has left, so the mirror
// must then equal the flits in the row buffer exactly.
task automatic wait_tail_link(int vc);
  longint start;
  start = cycle;
  do begin
    @(posedge clk);
    if (cycle - start > 2000) fail("tail never reached the link stage");
  end while (
      !(dut.u_link.link_valid_q && dut.u_link.link_tail_q && int'(dut.u_link.link_vc_q) == vc));
endtask

task automatic reserve_case(string label, int vc, int column, int length, int target,
                            int first_bit = -1, int second_bit = -1);
  flit_t  packet       [$];
  int     blocker;
  int     in_buffer;
  int     grants;
  int     sent;
  int     expect_count;
  longint start;

  blocker = other_column(column);
  $display("cycle %0d: %s, %0d flits on VC %0d toward column %0d", cycle, label, length, vc,
           column);
  use_row_credits(blocker, vc);
  queue_packet(vc, probe_head(blocker, vc), 1);
  wait_sent();
  wait_cycles(10);

  row_hold[column] = 1'b1;
  grants           = grant_count;
  in_buffer        = int'(mirror_occ[column][vc]);
  build_packet(vc, probe_head(column, vc), length, packet);
  foreach (packet[i]) queue_flit(packet[i], 1'b0, i == 0 ? 0 : 2);
  wait_tail_link(vc);
  if (target >= 0) begin
    flip_bits(packet[target].data, first_bit, second_bit);
    expect_cut(vc, packet[target].data);
  end

  // The head is granted in the cycle after the close and takes every credit
  start = cycle;
  while (grant_count == grants) begin
    @(posedge clk);
    if (cycle - start > 5) fail($sformatf("%s: closed packet not reserved", label));
  end
  if (grant_length[$] != length)
    fail($sformatf("%s: reserved %0d credits for %0d flits", label, grant_length[$], length));
  @(posedge clk);
  if (int'(mirror_occ[column][vc]) != in_buffer + length)
    fail($sformatf(
         "%s: mirror went from %0d to %0d at the grant of %0d flits",
         label,
         in_buffer,
         mirror_occ[column][vc],
         length
         ));

  // Sent flits stay in the row buffer, the rest of a cut packet is given back
  wait_cycles(length + 20);
  sent = target >= 0 ? target + 1 : length;
  if (row_occ[column][vc] != in_buffer + sent || int'(mirror_occ[column][vc]) != in_buffer + sent ||
      mirror_restore[column][vc] != '0)
    fail($sformatf(
         "%s: %0d flits in the row buffer, mirror %0d with %0d restores, expected %0d",
         label,
         row_occ[column][vc],
         mirror_occ[column][vc],
         mirror_restore[column][vc],
         in_buffer + sent
         ));

  // Returns come back one per cycle
  expect_count = in_buffer + sent;
  @(negedge clk);
  row_hold[column] = 1'b0;
  start            = cycle;
  while (expect_count > 0) begin
    @(posedge clk);
    #1;
    if (int'(mirror_occ[column][vc]) < expect_count - 1)
      fail($sformatf("%s: mirror fell by more than one credit in a cycle", label));
    expect_count = int'(mirror_occ[column][vc]);
    if (cycle - start > 200) fail($sformatf("%s: credits never returned", label));
  end
  release_column(blocker, vc);
  drain();
  check_mirror_quiet(label);
endtask

// --------------------------------------------------------------------------
// Tests
// --------------------------------------------------------------------------
task automatic test_pc_length();
  for (int length = 1; length <= int'(MaxPacketFlits); length++) begin
    reserve_case($sformatf("length %0d", length), rand_below(NumVcs), rand_below(int'(T)), length,
                 -1);
  end
  if (lock_other != 0) fail($sformatf("%0d grants of other queues during a lock", lock_other));
  $display("MEASURE pc_length: %0d reserved grants, %0d locked grants, %0d bank stalls",
           grant_count, lock_grants, lock_stalls);
endtask

task automatic test_pc_dbe();
  int payload;
  int length;
  payload = HdrWidth + 3;
  for (int round = 0; round < 2; round++) begin
    length = round == 0 ? int'(MaxPacketFlits) : 2 + rand_below(int'(MaxPacketFlits) - 2);
    reserve_case("double-bit error on the head", rand_below(NumVcs), rand_below(int'(T)), length, 0,
                 HdrRouterLsb, HdrGroupLsb + 1);
    reserve_case("double-bit error on a middle flit", rand_below(NumVcs), rand_below(int'(T)),
                 length, rand_range(1, length - 2 > 1 ? length - 2 : 1), payload, payload + 5);
    reserve_case("double-bit error on the flit in_buffer the tail", rand_below(NumVcs), rand_below(
                 int'(T)), length, length - 2, payload, payload + 3);
    reserve_case("double-bit error on the tail", rand_below(NumVcs), rand_below(int'(T)), length,
                 length - 1, payload, DataW - 1);
  end
endtask

// Marks above the header survive the rebuild after a double-bit error
task automatic test_pc_marks();
  flit_t packet[$];
  int    vc;
  int    column;
  data_t head;
  for (int marks = 0; marks < 4; marks++) begin
    vc               = rand_below(NumVcs);
    column           = rand_below(int'(T));
    row_hold[column] = 1'b1;
    queue_packet(vc, probe_head(column, vc), int'(MaxPacketFlits));
    queue_packet(vc, probe_head(column, vc), 1);
    head            = probe_head(column, vc);
    head[HdrEctBit] = marks[0];
    head[HdrCeBit]  = marks[1];
    build_packet(vc, head, 3, packet);
    foreach (packet[i]) queue_flit(packet[i]);
    wait_sent();
    wait_cycles(30);
    flip_bits(packet[0].data, HdrRouterLsb, HdrGroupLsb + 1);
    expect_cut(vc, packet[0].data);
    row_hold[column] = 1'b0;
    drain();
  end
endtask

// Route misses and level errors among reserved packets take no credit
task automatic test_pc_miss();
  int    vc;
  int    column;
  int    grants;
  data_t head;
  grants        = grant_count;
  row_delay_min = 1;
  row_delay_max = 12;
  for (int round = 0; round < 60; round++) begin
    vc     = rand_below(NumVcs);
    column = rand_below(int'(T));
    case (rand_below(
        4
    ))
      0: head = head_data((own_group + 1 + InvalidIndex) % int'(G), 0, 0, vc[2], 1'b0, 1'b0, 0);
      1: begin
        vc   = 3 + 4 * rand_below(2);
        head = global_head(vc);
      end
      default: head = probe_head(column, vc);
    endcase
    queue_packet(vc, head, rand_range(1, int'(MaxPacketFlits)));
    if (chance(30)) wait_cycles(rand_below(12));
  end
  wait_sent();
  drain();
  check_mirror_quiet("route misses");
  if (grant_count == grants) fail("no packet was reserved among the route misses");
  $display("MEASURE pc_miss: %0d reserved grants", grant_count - grants);
endtask

// Locked packets read back to back around bank writes of other traffic. The
// backlog is capped so that one bank stays awake and every arrival writes the
// bank the locked packet reads, and slow row returns make queues form.
task automatic test_pc_stream();
  start_random(600, 100, int'(MaxPacketFlits) - 2, int'(MaxPacketFlits));
  random_cap    = (BankDepth > 32) ? int'(BankDepth) - 16 : int'(BankDepth) - 2;
  row_delay_min = 8;
  row_delay_max = 24;
  wait_random_done();
  drain();
  check_mirror_quiet("stream");
  if (lock_other != 0) fail($sformatf("%0d grants of other queues during a lock", lock_other));
  if (lock_stalls == 0 || lock_grants == 0)
    fail($sformatf("%0d locked grants and %0d bank stalls, both expected", lock_grants, lock_stalls
         ));
  $display("MEASURE pc_stream: %0d reserved grants, %0d locked grants, %0d bank stalls",
           grant_count, lock_grants, lock_stalls);
endtask

// A 9-flit packet beside a waiting packet of its VC, then a train of them
task automatic test_pc_beside();
  for (int round = 0; round < 4; round++) begin
    reserve_case("nine flits beside a waiting packet", rand_below(NumVcs), rand_below(int'(T)),
                 int'(MaxPacketFlits), -1);
  end
  start_random(300, 80, int'(MaxPacketFlits), int'(MaxPacketFlits));
  wait_random_done();
endtask

// Core reset while a reserved packet is being read
task automatic test_pc_reset();
  longint start;
  for (int round = 0; round < 4; round++) begin
    start_random(100000, 100, int'(MaxPacketFlits) - 3, int'(MaxPacketFlits));
    row_delay_min = 10;
    row_delay_max = 40;
    start         = cycle;
    do begin
      @(posedge clk);
      if (cycle - start > 20000) fail("no lock seen before the reset");
    end while (!(dut.u_queue.lock_q && dut.pop_held && !dut.pop_last));
    $display("cycle %0d: reset during the lock of queue %0d", cycle, dut.u_queue.lock_queue_q);
    apply_reset(3);
    @(posedge clk);
    #1;
    if (dut.u_queue.lock_q || dut.u_queue.front_known_q != '0 || dut.u_queue.next_known_q != '0 ||
        dut.u_queue.head_queued_q != '0)
      fail("lock or lengths kept over a core reset");
    for (int c = 0; c < T; c++) begin
      for (int v = 0; v < NumVcs; v++) begin
        if (mirror_occ[c][v] != '0 || mirror_restore[c][v] != '0)
          fail($sformatf("mirror of column %0d VC %0d not clear after a core reset", c, v));
      end
    end
    wait_ready();
    fill_tables();
  end
  start_random(400, 90, 1, int'(MaxPacketFlits));
  wait_random_done();
endtask
