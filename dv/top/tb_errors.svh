// ============================================================================
// tb_errors.svh : error block, interrupt and counter tests
// ============================================================================

// ----------------------------------------------------------------------------
// Error and counter registers
// ----------------------------------------------------------------------------
localparam int IrqStatusOffset = 'h0A00;
localparam int IrqEnableOffset = 'h0A04;
localparam int WdCfgOffset = 'h0A08;
localparam int EccCaptureOffset = 'h0A10;
localparam int DbeCaptureOffset = 'h0A14;
localparam int RouteCaptOffset = 'h0A18;
localparam int RouteDestOffset = 'h0A1C;
localparam int WdCaptureOffset = 'h0A20;
localparam int ErrReservedOffset = 'h0A24;
localparam int CounterBase = 'h1000;
localparam int CounterPortStride = 'h80;
localparam int CounterStride = 8;

localparam logic [31:0] WdCfgReset = 32'h0000_0CFF;
localparam logic [31:0] IrqEnableMask = 32'h0000_001F;
localparam logic [31:0] WdCfgMask = 32'h0000_1FFF;

// Watchdog bound slack: the cause flop and the irq flop after the event, and
// the egress FIFO between the last grant of a VC and its last flit at the pins
localparam int WdPipeline = 8;

function automatic int counter_addr(int port, int k);
  return CounterBase + CounterPortStride * port + CounterStride * k;
endfunction

function automatic logic [31:0] cause_bit(cause_e cause);
  return 32'h1 << int'(cause);
endfunction

function automatic string counter_name(int k);
  counter_e id;
  id = counter_e'(k);
  return id.name();
endfunction

// ----------------------------------------------------------------------------
// Pin monitor
// ----------------------------------------------------------------------------
// Counts since the last core reset, kept from the pins and the power state
// signals, and the interrupt and egress history used by the watchdog cases
longint                 mon_count          [P] [NumCounters];
longint                 last_out_cycle     [P] [     NumVcs];
longint                 vc_out_count       [P] [     NumVcs];
longint                 err_reset_time;
longint                 irq_rise_cycle;
int                     irq_rises;
logic                   irq_last;
int                     ecc_injected       [P] [          3];
sleep_e                 sleep_last         [P];

// Interrupt enable as written by the test; the pin may be high only for an
// enabled cause, and the old enable stays allowed until a write has settled
logic   [NumCauses-1:0] irq_enable_allowed;

always @(posedge clk) begin
  if (!rst_n) begin
    foreach (mon_count[p, k]) mon_count[p][k] = 0;
    foreach (ecc_injected[p, kind]) ecc_injected[p][kind] = 0;
    err_reset_time     = $time;
    irq_enable_allowed = '0;
  end else begin
    for (int p = 0; p < P; p++) begin
      if (in_valid[p] && in_ready[p]) begin
        mon_count[p][CntFlitsIn]++;
        if (in_flit[p].head) mon_count[p][CntPacketsIn]++;
      end
      if (out_valid[p] && out_ready[p]) begin
        mon_count[p][CntFlitsOut]++;
        if (out_flit[p].head) mon_count[p][CntPacketsOut]++;
        last_out_cycle[p][out_flit[p].vc] = $time / ClkPeriod;
        vc_out_count[p][out_flit[p].vc]++;
      end
`ifndef ELH_TB_NO_PEEK
      if (u_dut.port_sleep[p] == SleepAsleep) begin
        mon_count[p][CntCyclesAsleep]++;
        if (sleep_last[p] != SleepAsleep) mon_count[p][CntSleepEntries]++;
      end
      sleep_last[p] = u_dut.port_sleep[p];
`endif
    end
  end
  if (!rst_n) foreach (sleep_last[p]) sleep_last[p] = SleepAwake;
  if (irq === 1'b1 && irq_last !== 1'b1) begin
    irq_rises++;
    irq_rise_cycle = $time / ClkPeriod;
  end
  irq_last = irq;
end

// Called every cycle from the pin checks of tb_top
function automatic void check_irq_pin();
  if (!rst_n && reset_edges <= 1) return;
  if (irq !== 1'b0 && irq !== 1'b1) env.fail("irq is not driven");
  if (!rst_n && irq !== 1'b0) env.fail("irq high in core reset");
  if (rst_n && irq === 1'b1 && irq_enable_allowed == '0)
    env.fail("irq high with every cause disabled");
endfunction

// ----------------------------------------------------------------------------
// Register helpers
// ----------------------------------------------------------------------------
task automatic irq_enable(logic [31:0] value);
  irq_enable_allowed = irq_enable_allowed | value[NumCauses-1:0];
  reg_write(IrqEnableOffset, value);
  run_cycles(3);
  irq_enable_allowed = value[NumCauses-1:0];
endtask

task automatic irq_clear(logic [31:0] bits);
  reg_write(IrqStatusOffset, bits);
endtask

task automatic wd_program(int limit, int shift);
  reg_write(WdCfgOffset, (32'(shift) << 8) | 32'(limit));
endtask

// irq equals the OR of the enabled cause bits once both registers are stable
task automatic check_irq_level(string when);
  logic [31:0] status;
  logic [31:0] enable;
  reg_read(IrqStatusOffset, status);
  reg_read(IrqEnableOffset, enable);
  run_cycles(2);
  if (irq !== |(status & enable & IrqEnableMask))
    env.fail($sformatf(
             "%s: irq %b with IRQ_STATUS %08h and IRQ_ENABLE %08h", when, irq, status, enable));
endtask

// A clear drops the valid bit; the other fields may keep the old event
task automatic expect_invalid(int addr, string what);
  logic [31:0] data;
  reg_read(addr, data);
  if (data[0] !== 1'b0) env.fail($sformatf("%s reads %08h, still valid", what, data));
endtask

function automatic logic [31:0] ecc_capture_value(int port, int bank, int addr);
  return 32'h1 | (32'(port) << 8) | (32'(bank) << 16) | (32'(addr) << 24);
endfunction

// ----------------------------------------------------------------------------
// Counters against the scoreboard
// ----------------------------------------------------------------------------
// Counts of the reference model for one port, stable once traffic is quiet.
// Route drops that several table versions explain differently are returned
// as either, and the check allows them on both counters.
function automatic void model_counts(int port, ref longint counts[NumCounters],
                                     output longint either);
  int lo;
  int hi;
  bit miss;
  bit level;
  route_t r;
  elh_tb_packet pkt;
  foreach (counts[k]) counts[k] = 0;
  either = 0;
  counts[CntDropHeadless] = longint'(env.headless[port]);
  counts[CntDropNoCredit] = longint'(env.no_credit_drops[port]);
  counts[CntEccCorrected] = longint'(ecc_injected[port][EccSingle]);
  counts[CntEccUncorrected] = longint'(ecc_injected[port][EccDouble]);
  counts[CntMarked] = longint'(env.marked[port]);
  foreach (env.pkts[id]) begin
    pkt = env.pkts[id];
    if (pkt.src != port || !pkt.head_taken || pkt.t_in < err_reset_time) continue;
    if (pkt.no_credit) continue;
    if (pkt.malformed) begin
      counts[CntDropMalformed]++;
      continue;
    end
    if (pkt.overlong) counts[CntDropOverlong]++;
    if (pkt.delivered_head) begin
      if (pkt.diverted) counts[CntNonmin]++;
      continue;
    end
    miss  = 1'b0;
    level = 1'b0;
    env.versions_for(pkt.t_in, lo, hi);
    for (int v = lo; v <= hi; v++) begin
      r = env.route(v, pkt.in_vc, pkt.taken[0].data);
      if (r.kind == RouteMiss) miss = 1'b1;
      if (r.kind == RouteLevel) level = 1'b1;
    end
    if (miss && level) either++;
    else if (miss) counts[CntRouteMiss]++;
    else if (level) counts[CntLevelError]++;
  end
endfunction

function automatic void pin_counts(int port, ref longint counts[NumCounters]);
  foreach (counts[k]) begin
    if (k == CntPacketsIn || k == CntFlitsIn || k == CntPacketsOut || k == CntFlitsOut ||
        k == CntSleepEntries || k == CntCyclesAsleep)
      counts[k] = mon_count[port][k];
  end
endfunction

// Reads every counter of a port, low word then high word. The snapshot may
// be taken in any cycle of the low-word access, so the pin counts are taken
// on both sides of it. In a build without counters every access must fail.
task automatic check_port_counters(int port);
  longint model[NumCounters];
  longint at_start[NumCounters];
  longint at_end[NumCounters];
  longint either;
  longint value;
  longint route_total;
  logic [31:0] low;
  logic [31:0] high;
  bit err;
  model_counts(port, model, either);
  route_total = 0;
  for (int k = 0; k < NumCounters; k++) begin
    at_start = model;
    pin_counts(port, at_start);
    apb_read(counter_addr(port, k), low, err);
    at_end = model;
    pin_counts(port, at_end);
    if (!Cfg.en_counters) begin
      if (!err) env.fail($sformatf("port %0d %s read without PSLVERR", port, counter_name(k)));
      apb_read(counter_addr(port, k) + 4, high, err);
      if (!err) env.fail($sformatf("port %0d %s high word without PSLVERR", port, counter_name(k)));
      continue;
    end
    if (err) env.fail($sformatf("port %0d %s low word: PSLVERR", port, counter_name(k)));
    reg_read(counter_addr(port, k) + 4, high);
    value = {high, low};
    if (k == CntRouteMiss || k == CntLevelError) begin
      route_total += value;
      at_end[k] += either;
    end
    if (value < at_start[k] || value > at_end[k]) begin
      env.fail($sformatf(
               "port %0d %s reads %0d, scoreboard %0d to %0d",
               port,
               counter_name(
                   k
               ),
               value,
               at_start[k],
               at_end[k]
               ));
    end
  end
  if (Cfg.en_counters && route_total != model[CntRouteMiss] + model[CntLevelError] + either) begin
    env.fail($sformatf(
             "port %0d route drops %0d, scoreboard %0d",
             port,
             route_total,
             model[CntRouteMiss] + model[CntLevelError] + either
             ));
  end
endtask

task automatic check_counters();
  int none[$];
  check_counters_of(none, P);
endtask

// The given ports plus a few drawn at random, because each port takes about
// 2,000 cycles of APB accesses
task automatic check_counters_of(int ports[$], int extra);
  bit chosen[P];
  int count;
  foreach (chosen[p]) chosen[p] = extra >= P;
  foreach (ports[i]) chosen[ports[i]] = 1'b1;
  for (int i = 0; i < extra && i < P; i++) chosen[env.rand_range(0, P-1)] = 1'b1;
  count = 0;
  for (int p = 0; p < P; p++) begin
    if (!chosen[p]) continue;
    check_port_counters(p);
    count++;
  end
  $display("counters of %0d ports match the scoreboard", count);
endtask

// ----------------------------------------------------------------------------
// Fault injection
// ----------------------------------------------------------------------------
// Flips one or two bits of flit index of a packet held in its input buffer;
// bank and address report where the flit was found
task automatic inject_fault(elh_tb_packet target, int kind, int index, output int bank,
                            output int addr);
  logic [WordW-1:0] flip;
  int bit_a;
  int bit_b;
  int hits;
  bit_a = env.rand_range(0, WordW - 1);
  do bit_b = env.rand_range(0, WordW - 1); while (bit_b == bit_a);
  flip = '0;
  flip[bit_a] = 1'b1;
  if (kind == EccDouble) flip[bit_b] = 1'b1;
  @(negedge clk);
  hook_port = target.src;
  hook_data = target.sent[index].data;
  hook_flip = flip;
  hook_go   = 1'b1;
  @(negedge clk);
  hook_go = 1'b0;
  hits = 0;
  bank = -1;
  addr = -1;
  for (int b = 0; b < NumBanks; b++) begin
    hits += hook_hits[target.src][b];
    if (hook_hits[target.src][b] > 0) begin
      bank = b;
      addr = hook_addr[target.src][b];
    end
  end
  if (hits != 1)
    env.fail($sformatf(
             "flit %0d of packet %0d found %0d times in the input buffer", index, target.id, hits));
  target.ecc_kind  = kind;
  target.ecc_index = index;
  ecc_injected[target.src][kind]++;
endtask

// A packet from src to dst held in the input buffer behind 80 flits on its
// VC while dst takes nothing, then one fault, then release
task automatic held_fault(int src, int dst, int kind, int index, int len,
                          output elh_tb_packet target, output int bank, output int addr);
  int waited;
  env.ready_hold[dst] = 1'b1;
  for (int k = 0; k < 10; k++) void'(env.packet_to(src, dst, 8, 0, 0));
  target = env.packet_to(src, dst, len, 0, 0);
  waited = 0;
  while (target.taken.size() != len) begin
    run_cycles(16);
    waited += 16;
    if (waited > 3000) env.fail($sformatf("held packet %0d was not taken whole", target.id));
  end
  run_cycles(20);
  inject_fault(target, kind, index, bank, addr);
  env.ready_hold[dst] = 1'b0;
endtask

// ----------------------------------------------------------------------------
// Tests
// ----------------------------------------------------------------------------
// Reset values, fields, write rules and reserved space of the new registers
task automatic test_err_regs();
  logic [31:0] data;
  logic [31:0] value;
  int ports[$];
  reset_all();
  wait_core_ready();
  reg_expect(reg_addr(RegBuild), (32'(Cfg.en_nonminimal) << fld(FldBuildNonmin
             )) | (32'(Cfg.en_sleep) << fld(FldBuildSleep)) | (32'(Cfg.en_counters) << 2), "BUILD");

  // Reset values
  reg_expect(IrqStatusOffset, 32'h0, "IRQ_STATUS");
  reg_expect(IrqEnableOffset, 32'h0, "IRQ_ENABLE");
  reg_expect(WdCfgOffset, WdCfgReset, "WD_CFG");
  reg_expect(EccCaptureOffset, 32'h0, "ECC_CAPTURE");
  reg_expect(DbeCaptureOffset, 32'h0, "DBE_CAPTURE");
  reg_expect(RouteCaptOffset, 32'h0, "ROUTE_CAPT");
  reg_expect(RouteDestOffset, 32'h0, "ROUTE_DEST");
  reg_expect(WdCaptureOffset, 32'h0, "WD_CAPTURE");

  // High word before any low word since the core reset
  if (Cfg.en_counters) begin
    reg_expect(counter_addr(P - 1, CntCyclesAsleep) + 4, 32'h0, "first high word");
  end

  // Writable fields; no cause is set, so irq stays low with every enable set
  value = $urandom;
  irq_enable(value);
  reg_expect(IrqEnableOffset, value & IrqEnableMask, "IRQ_ENABLE");
  irq_enable(IrqEnableMask);
  run_cycles(4);
  if (irq !== 1'b0) env.fail("irq high with no cause set");
  value = $urandom;
  reg_write(WdCfgOffset, value);
  reg_expect(WdCfgOffset, value & WdCfgMask, "WD_CFG");
  reg_write(WdCfgOffset, WdCfgReset);
  reg_write(IrqStatusOffset, 32'hFFFF_FFFF);
  reg_expect(IrqStatusOffset, 32'h0, "IRQ_STATUS after clearing nothing");

  // Read-only registers and counters refuse writes; reserved space refuses all
  reg_write(EccCaptureOffset, 32'h1, 1'b1);
  reg_write(DbeCaptureOffset, 32'h1, 1'b1);
  reg_write(RouteCaptOffset, 32'h1, 1'b1);
  reg_write(RouteDestOffset, 32'h1, 1'b1);
  reg_write(WdCaptureOffset, 32'h1, 1'b1);
  reg_expect(EccCaptureOffset, 32'h0, "ECC_CAPTURE after a refused write");
  reg_write(IrqEnableOffset, 32'h0, 1'b1, 4'h3);
  reg_read('h0A0C, data, 1'b1);
  reg_read(ErrReservedOffset, data, 1'b1);
  reg_write(ErrReservedOffset, 32'h1, 1'b1);
  reg_read('h0FFC, data, 1'b1);
  reg_read('h0BFC, data, 1'b1);
  reg_read('h0C18, data, 1'b1);
  reg_read(CounterBase + 'h78, data);
  reg_read(CounterBase + CounterPortStride * (P - 1) + 'h7C, data);
  reg_write(counter_addr(0, CntMarked), 32'h0, 1'b1);
  reg_write(counter_addr(0, CntFlitsIn), 32'h0, 1'b1);
  reg_write(counter_addr(P - 1, CntFlitsOut) + 4, 32'h0, 1'b1);
  if (P < 64) reg_read(counter_addr(P, CntPacketsIn), data, 1'b1);
  reg_read(counter_addr(0, CntPacketsIn) + 2, data, 1'b1);

  // Counters read zero, or fail in a build without them
  ports.push_back(0);
  ports.push_back(P - 1);
  check_counters_of(ports, 4);
  irq_enable(32'h0);
endtask

// Use case 6: tables rewritten and swapped under full traffic while single-bit
// and double-bit errors are placed in held packets
task automatic test_ecc_traffic();
  localparam int Rounds = 6;
  int local_ports[$];
  int endpoint_ports[$];
  int same_role[$];
  int src;
  int dst;
  int kind;
  int index;
  int len;
  int bank;
  int addr;
  int first_port[3];
  int first_bank[3];
  int first_addr[3];
  int entry;
  int port;
  int faulted[$];
  logic [31:0] expected;
  elh_tb_packet target;
  boot();
  env.interleave = 1'b1;
  set_line_rate();
  ports_of(RoleLocal, local_ports);
  ports_of(RoleEndpoint, endpoint_ports);
  irq_enable(cause_bit(CauseEccCorrected) | cause_bit(CauseEccUncorrected));
  first_port = '{-1, -1, -1};
  generate_all(1'b1);
  run_cycles(400);
  for (int round = 0; round < Rounds; round++) begin
    // Group entry moved to another port of the same role, so no level changes
    do
    entry = env.rand_range(0, GroupEntries - 1);
    while (!env.versions[$].group_entry[entry][7] || entry % 97 == 5 || entry == 102);
    port = int'(env.versions[$].group_entry[entry][5:0]);
    ports_of(env.role[port], same_role);
    table_write(0, entry, entry_of(same_role[env.rand_range(0, same_role.size()-1)]));
    swap();

    // Faults alternate between kinds, on flits other than the header
    src   = local_ports[env.rand_range(0, local_ports.size()-1)];
    dst   = endpoint_ports[env.rand_range(0, endpoint_ports.size()-1)];
    kind  = round % 2 == 0 ? EccSingle : EccDouble;
    len   = env.rand_range(2, MaxPacketFlits);
    index = env.rand_range(1, len - 1);
    held_fault(src, dst, kind, index, len, target, bank, addr);
    faulted.push_back(src);
    faulted.push_back(dst);
    if (first_port[kind] < 0) begin
      first_port[kind] = src;
      first_bank[kind] = bank;
      first_addr[kind] = addr;
    end
    wait_done(target, 4000);
    $display("round %0d: %s error in flit %0d of %0d, port %0d bank %0d address %0d", round,
             kind == EccSingle ? "single-bit" : "double-bit", index, len, src, bank, addr);
  end
  generate_all(1'b0);
  wait_quiet(20000);

  expected = cause_bit(CauseEccCorrected) | cause_bit(CauseEccUncorrected);
  reg_expect(IrqStatusOffset, expected, "IRQ_STATUS");
  if (irq !== 1'b1) env.fail("irq low with both ECC causes set and enabled");
  reg_expect(EccCaptureOffset, ecc_capture_value(
             first_port[EccSingle], first_bank[EccSingle], first_addr[EccSingle]), "ECC_CAPTURE");
  reg_expect(DbeCaptureOffset, ecc_capture_value(
             first_port[EccDouble], first_bank[EccDouble], first_addr[EccDouble]), "DBE_CAPTURE");
  reg_expect(RouteCaptOffset, 32'h0, "ROUTE_CAPT");
  check_counters_of(faulted, 2);

  // Clearing a cause clears its capture
  irq_clear(cause_bit(CauseEccCorrected));
  reg_expect(IrqStatusOffset, cause_bit(CauseEccUncorrected), "IRQ_STATUS after one clear");
  expect_invalid(EccCaptureOffset, "ECC_CAPTURE after its clear");
  reg_expect(DbeCaptureOffset, ecc_capture_value(
             first_port[EccDouble], first_bank[EccDouble], first_addr[EccDouble]), "DBE_CAPTURE");
  irq_clear(IrqEnableMask);
  expect_invalid(DbeCaptureOffset, "DBE_CAPTURE after its clear");
  check_irq_level("after the clears");
  irq_enable(32'h0);
endtask

// Double-bit error on a header, with the interrupt enabled, masked and cleared
task automatic test_ecc_header();
  int local_ports[$];
  int endpoint_ports[$];
  int src;
  int dst;
  int bank;
  int addr;
  longint waited;
  elh_tb_packet target;
  boot();
  ports_of(RoleLocal, local_ports);
  ports_of(RoleEndpoint, endpoint_ports);
  src = local_ports[env.rand_range(0, local_ports.size()-1)];
  dst = endpoint_ports[env.rand_range(0, endpoint_ports.size()-1)];
  irq_enable(cause_bit(CauseEccUncorrected));

  // The scoreboard takes the one-flit poisoned packet only as the rebuild of Table 9
  held_fault(src, dst, EccDouble, 0, env.rand_range(2, MaxPacketFlits), target, bank, addr);
  waited = 0;
  while (!irq) begin
    run_cycles(1);
    waited++;
    if (waited > 2000) env.fail("irq not raised by the double-bit error");
  end
  wait_quiet(6000);
  if (!target.done || target.out_port != dst)
    env.fail($sformatf("rebuilt header of packet %0d not delivered on port %0d", target.id, dst));
  reg_expect(IrqStatusOffset, cause_bit(CauseEccUncorrected), "IRQ_STATUS");
  reg_expect(DbeCaptureOffset, ecc_capture_value(src, bank, addr), "DBE_CAPTURE");
  reg_expect(EccCaptureOffset, 32'h0, "ECC_CAPTURE");
  check_port_counters(src);
  check_port_counters(dst);

  // Masked, enabled again, then cleared
  irq_enable(32'h0);
  if (irq !== 1'b0) env.fail("irq high after its enable was cleared");
  irq_enable(cause_bit(CauseEccUncorrected));
  if (irq !== 1'b1) env.fail("irq low after its enable was set again");
  irq_clear(cause_bit(CauseEccUncorrected));
  run_cycles(2);
  if (irq !== 1'b0) env.fail("irq high after the cause was cleared");
  reg_expect(IrqStatusOffset, 32'h0, "IRQ_STATUS after the clear");
  expect_invalid(DbeCaptureOffset, "DBE_CAPTURE after the clear");

  // The next event is captured again, from another port
  src = local_ports[(local_ports.size()>1)?1 : 0];
  held_fault(src, dst, EccDouble, 0, 1, target, bank, addr);
  wait_quiet(6000);
  reg_expect(DbeCaptureOffset, ecc_capture_value(src, bank, addr), "second DBE_CAPTURE");
  check_port_counters(src);
  irq_clear(IrqEnableMask);
  check_irq_level("after the second clear");
  irq_enable(32'h0);
endtask

// Route misses and level errors among traffic that must still be delivered
task automatic test_route_capture();
  int local_ports[$];
  int global_ports[$];
  int src;
  int vc;
  int waited;
  dest_t dest;
  logic [DataW-1:0] bits;
  logic [31:0] data;
  logic [31:0] first;
  elh_tb_packet pkt;
  boot();
  env.interleave = 1'b1;
  set_line_rate();
  for (int p = 0; p < P; p++) env.inject_num[p] = 4;
  ports_of(RoleLocal, local_ports);
  ports_of(RoleGlobal, global_ports);
  irq_enable(cause_bit(CauseRouteDrop));
  generate_all(1'b1);
  run_cycles(300);

  // First miss, to an entry whose valid bit is clear or whose port is unused
  src  = local_ports[env.rand_range(0, local_ports.size()-1)];
  dest = env.miss_dests[env.rand_range(0, env.miss_dests.size()-1)];
  while (dest.nonmin) dest = env.miss_dests[env.rand_range(0, env.miss_dests.size()-1)];
  bits = env.header_data(dest, 0);
  pkt = env.make_packet(src, env.rand_range(0, 3), bits, env.rand_range(1, MaxPacketFlits));
  waited = 0;
  do begin
    run_cycles(50);
    waited += 50;
    reg_read(RouteCaptOffset, data);
    if (waited > 3000) env.fail("route miss not captured");
  end while (!data[0]);
  if (data !== (32'h1 | (32'(src) << 8)))
    env.fail($sformatf("ROUTE_CAPT %08h, expected port %0d and a route miss", data, src));
  first = data;
  reg_expect(RouteDestOffset, 32'(bits[18:0]), "ROUTE_DEST");
  if (irq !== 1'b1) env.fail("irq low after a route miss with route_drop enabled");

  // More misses and level errors from every local port; the capture keeps the first
  for (int k = 0; k < 24; k++) begin
    src = local_ports[k%local_ports.size()];
    if (k % 3 == 2) begin
      pkt = env.packet_to(src, global_ports[k%global_ports.size()], env.rand_range(1, 9), 3);
    end else begin
      dest = env.miss_dests[env.rand_range(0, env.miss_dests.size()-1)];
      vc = env.rand_range(0, NumVcs - 1);
      pkt = env.make_packet(src, vc, env.header_data(dest, vc / NumLevels),
                            env.rand_range(1, MaxPacketFlits));
    end
    run_cycles(env.rand_range(0, 40));
  end
  reg_expect(RouteCaptOffset, first, "ROUTE_CAPT after more drops");
  generate_all(1'b0);
  wait_quiet(20000);
  check_counters_of(local_ports, 2);

  // Cleared, then a level error is captured as such
  irq_clear(cause_bit(CauseRouteDrop));
  expect_invalid(RouteCaptOffset, "ROUTE_CAPT after its clear");
  check_irq_level("after the clear");
  src = global_ports[env.rand_range(0, global_ports.size()-1)];
  pkt = env.packet_to(src, global_ports[(global_ports.size()>1)?1 : 0], 3, 3);
  wait_quiet(3000);
  reg_expect(RouteCaptOffset, 32'h3 | (32'(src) << 8), "ROUTE_CAPT of a level error");
  reg_expect(RouteDestOffset, 32'(pkt.sent[0].data[18:0]), "ROUTE_DEST of a level error");
  check_port_counters(src);
  irq_clear(IrqEnableMask);
  irq_enable(32'h0);
endtask

// ----------------------------------------------------------------------------
// Watchdog
// ----------------------------------------------------------------------------
// Output VC vc of dst gets no credit back, and more packets are queued for it
// than its far-buffer share holds, so a flit waits from the last move on
task automatic stall_vc(int dst, int vc, ref int sources[$], ref elh_tb_packet stuck[$]);
  longint base;
  int share;
  int waited;
  base = vc_out_count[dst][vc];
  share = FarDepth - NumVcs + 1;
  env.drain_num[dst] = 0;
  fill_vc(dst, vc, 1'b1, sources, stuck);
  for (int k = 0; k < 4; k++) stuck.push_back(fixed_packet(sources[k%sources.size()], dst, vc, 9));
  waited = 0;
  while (vc_out_count[dst][vc] - base < longint'(share)) begin
    run_cycles(1);
    waited++;
    if (waited > 20000)
      env.fail($sformatf(
               "port %0d vc %0d sent %0d of its %0d credits",
               dst,
               vc,
               vc_out_count[dst][vc] - base,
               share
               ));
  end
endtask

// The event must come between limit and limit + 1 ticks after the last flit
// of the VC, within the pipeline slack
task automatic stall_and_expect(int dst, int vc, int limit, int shift, ref int sources[$],
                                ref elh_tb_packet stuck[$]);
  int lo;
  int hi;
  int delta;
  int rises;
  int waited;
  rises = irq_rises;
  stall_vc(dst, vc, sources, stuck);
  waited = 0;
  while (irq_rises == rises) begin
    run_cycles(1);
    waited++;
    if (waited > ((limit + 2) << shift) + 2000)
      env.fail($sformatf("watchdog silent on port %0d vc %0d", dst, vc));
  end
  delta = int'(irq_rise_cycle - last_out_cycle[dst][vc]);
  lo = (limit << shift) - WdPipeline;
  hi = ((limit + 1) << shift) + WdPipeline;
  $display("watchdog: port %0d vc %0d, irq %0d cycles after the last flit, bound %0d to %0d", dst,
           vc, delta, lo, hi);
  if (delta < lo || delta > hi)
    env.fail($sformatf(
             "watchdog event %0d cycles after the last flit of port %0d vc %0d, bound %0d to %0d",
             delta,
             dst,
             vc,
             lo,
             hi
             ));
  run_cycles(4);
  if (rises + 1 != irq_rises) env.fail("irq rose more than once for one stall");
endtask

task automatic release_stall(int dst, ref elh_tb_packet stuck[$]);
  env.drain_num[dst] = 1;
  env.drain_den[dst] = 1;
  wait_all(stuck, 5000, "stalled");
  stuck.delete();
  wait_quiet(5000);
endtask

// A VC held without credits on an awake port fires once, with its capture
task automatic test_watchdog();
  localparam int Limit = 3;
  localparam int Shift = 6;
  int local_ports[$];
  int endpoint_ports[$];
  int sources[$];
  int dst;
  int vc;
  logic [31:0] data;
  int queue_events;
  elh_tb_packet stuck[$];
  boot_awake();
  ports_of(RoleLocal, local_ports);
  ports_of(RoleEndpoint, endpoint_ports);
  dst = endpoint_ports[env.rand_range(0, endpoint_ports.size()-1)];
  sources = local_ports;
  foreach (endpoint_ports[i]) if (endpoint_ports[i] != dst) sources.push_back(endpoint_ports[i]);
  env.interleave = 1'b1;
  wd_program(Limit, Shift);
  irq_enable(cause_bit(CauseWatchdog));
  vc = env.rand_range(0, 1) * NumLevels;
  stall_and_expect(dst, vc, Limit, Shift, sources, stuck);
  reg_expect(IrqStatusOffset, cause_bit(CauseWatchdog), "IRQ_STATUS");
  reg_expect(WdCaptureOffset, 32'h1 | (32'(dst) << 8) | (32'(vc) << 16), "WD_CAPTURE");

  // The VC's count holds until the VC moves, so a cleared stall raises no
  // output-VC event again. The input queues that wait behind it are scanned
  // on their own and report the stall as queue (vc, column of dst) of a
  // source port.
  irq_clear(cause_bit(CauseWatchdog));
  queue_events = 0;
  for (int k = 0; k < 4; k++) begin
    run_cycles((Limit + 3) << Shift);
    reg_read(WdCaptureOffset, data);
    if (data[0]) begin
      if (!data[1] || data[18:16] != 3'(vc) || 32'(data[26:24]) != dst % T ||
          !(int'(data[13:8]) inside {sources}))
        env.fail($sformatf("WD_CAPTURE %08h while the stall of port %0d VC %0d lasts", data, dst, vc
                 ));
      queue_events++;
      irq_clear(cause_bit(CauseWatchdog));
    end
  end
  if (queue_events == 0) env.fail("no input queue behind the stall raised the watchdog event");
  release_stall(dst, stuck);

  // A limit of 0 turns the watchdog off
  wd_program(0, Shift);
  vc = NumLevels - vc;
  stall_vc(dst, vc, sources, stuck);
  run_cycles((Limit + 3) << Shift);
  reg_read(IrqStatusOffset, data);
  if (data != 0) env.fail($sformatf("IRQ_STATUS %08h with the watchdog off", data));
  release_stall(dst, stuck);
  check_port_counters(dst);
  check_irq_level("after the stalls");
  irq_enable(32'h0);
endtask

// Review case DR10: a VC that waits on a sleeping or waking port longer than
// the limit raises nothing, while the same settings fire on an awake stall
task automatic test_watchdog_sleep();
  localparam int Limit = 2;
  localparam int Shift = 5;
  localparam int Idle = 200;
  int local_ports[$];
  int endpoint_ports[$];
  int sources[$];
  int dst;
  int vc;
  int rises;
  int latency;
  elh_tb_packet pkt[$];
  elh_tb_packet stuck[$];
  boot();
  ports_of(RoleLocal, local_ports);
  ports_of(RoleEndpoint, endpoint_ports);
  dst = endpoint_ports[env.rand_range(0, endpoint_ports.size()-1)];
  sources = local_ports;
  elh_tb_sleep_pkg::wake_time[dst] = elh_tb_sleep_pkg::WakeMax;
  elh_tb_sleep_pkg::entry_time[dst] = 20;
  set_idle(Idle);
  wd_program(Limit, Shift);
  irq_enable(cause_bit(CauseWatchdog));
  rises = irq_rises;

  for (int round = 0; round < 3; round++) begin
    vc = (round % 2) * NumLevels;
    wait_asleep(dst, Idle + 4000);
    pkt.delete();
    pkt.push_back(fixed_packet(sources[0], dst, vc, 9));
    // Third round: a second packet arrives while the lane is waking
    if (round == 2) begin
      while (out_sleep_req[dst]) run_cycles(1);
      run_cycles(elh_tb_sleep_pkg::WakeMax / 2);
      pkt.push_back(fixed_packet(sources[1], dst, vc, 9));
    end
    for (int k = 1; k < 3; k++) pkt.push_back(fixed_packet(sources[k%sources.size()], dst, vc, 9));
    wait_all(pkt, 5000, "woken");
    latency = int'((pkt[0].t_out - pkt[0].t_in) / ClkPeriod);
    $display("round %0d: first packet waited %0d cycles for the wake of port %0d", round, latency,
             dst);
    if (latency <= ((Limit + 1) << Shift) + WdPipeline)
      env.fail($sformatf(
               "packet %0d waited only %0d cycles, so the wake did not outlast the limit",
               pkt[0].id,
               latency
               ));
    wait_quiet(3000);
  end
  if (irq_rises != rises) env.fail("watchdog fired on a VC waiting for a wake");
  reg_expect(IrqStatusOffset, 32'h0, "IRQ_STATUS after the wakes");
  reg_expect(WdCaptureOffset, 32'h0, "WD_CAPTURE after the wakes");

  // The same settings on an awake port with no credits
  set_idle('hFFFF);
  env.interleave = 1'b1;
  stall_and_expect(dst, NumLevels, Limit, Shift, sources, stuck);
  reg_expect(WdCaptureOffset, 32'h1 | (32'(dst) << 8) | (32'(NumLevels) << 16), "WD_CAPTURE");
  release_stall(dst, stuck);
  irq_clear(IrqEnableMask);
  irq_enable(32'h0);
endtask

// ----------------------------------------------------------------------------
// Resets
// ----------------------------------------------------------------------------
// Causes and a capture before the reset: a route miss and a malformed header
task automatic raise_drops(output int src, output logic [31:0] capture);
  int local_ports[$];
  int endpoint_ports[$];
  dest_t dest;
  ports_of(RoleLocal, local_ports);
  ports_of(RoleEndpoint, endpoint_ports);
  src = local_ports[env.rand_range(0, local_ports.size()-1)];
  do dest = env.miss_dests[env.rand_range(0, env.miss_dests.size()-1)]; while (dest.nonmin);
  void'(env.make_packet(src, 0, env.header_data(dest, 0), 3));
  void'(env.make_packet(endpoint_ports[0], 1, env.header_data(env.pick_dest(src), 0), 3));
  wait_quiet(3000);
  reg_expect(IrqStatusOffset, cause_bit(CauseRouteDrop) | cause_bit(CauseIngressDrop),
             "IRQ_STATUS before the reset");
  capture = 32'h1 | (32'(src) << 8);
  reg_expect(RouteCaptOffset, capture, "ROUTE_CAPT before the reset");
  if (irq !== 1'b1) env.fail("irq low before the reset");
endtask

// One counter read while traffic runs, against the pin counts around it
task automatic check_live_counter(int port, int k, string when);
  longint at_start;
  longint at_end;
  longint value;
  logic [31:0] low;
  logic [31:0] high;
  bit err;
  at_start = mon_count[port][k];
  apb_read(counter_addr(port, k), low, err);
  at_end = mon_count[port][k];
  if (!Cfg.en_counters) begin
    if (!err) env.fail($sformatf("%s: counter read without PSLVERR", when));
    return;
  end
  if (err) env.fail($sformatf("%s: counter read with PSLVERR", when));
  reg_read(counter_addr(port, k) + 4, high);
  value = {high, low};
  if (value < at_start || value > at_end)
    env.fail($sformatf(
             "%s: port %0d %s reads %0d, pins %0d to %0d",
             when,
             port,
             counter_name(
                 k
             ),
             value,
             at_start,
             at_end
             ));
endtask

// Core reset alone clears status, captures, enable and counters; APB reset
// alone leaves them
task automatic test_err_resets();
  int src;
  int ports[$];
  int rises;
  logic [31:0] capture;
  logic [31:0] data;
  logic [31:0] enable;
  bit err;
  bit aborted;
  boot();
  env.interleave = 1'b1;
  set_line_rate();
  enable = cause_bit(CauseRouteDrop) | cause_bit(CauseIngressDrop);
  irq_enable(enable);
  raise_drops(src, capture);
  ports_of(RoleEndpoint, ports);
  ports = ports[0:0];

  // Core reset in mid-traffic, accesses in the sweep and right after it
  generate_all(1'b1);
  run_cycles(600);
  generate_all(1'b0);
  core_reset_async(40);
  apb_read(IrqStatusOffset, data, err);
  if (!err) env.fail("IRQ_STATUS read in the sweep completed without PSLVERR");
  apb_read(counter_addr(src, CntFlitsIn), data, err);
  if (!err) env.fail("counter read in the sweep completed without PSLVERR");
  if (in_ready[0] !== 1'b1) @(posedge in_ready[0]);
  apb_read(IrqStatusOffset, data, err);
  if (err || data !== 32'h0)
    env.fail($sformatf("IRQ_STATUS after the sweep: PSLVERR %0d data %08h", err, data));
  if (irq !== 1'b0) env.fail("irq high after a core reset");
  if (Cfg.en_counters) reg_expect(counter_addr(src, CntFlitsIn) + 4, 32'h0, "first high word");
  check_live_counter(src, CntFlitsIn, "after the core reset");
  reg_expect(IrqEnableOffset, 32'h0, "IRQ_ENABLE after a core reset");
  reg_expect(WdCfgOffset, WdCfgReset, "WD_CFG after a core reset");
  reg_expect(RouteCaptOffset, 32'h0, "ROUTE_CAPT after a core reset");
  reg_expect(RouteDestOffset, 32'h0, "ROUTE_DEST after a core reset");
  ports.push_back(src);
  check_counters_of(ports, 2);

  // APB reset in mid-traffic, abandoning a counter read
  program_router();
  irq_enable(enable);
  raise_drops(src, capture);
  generate_all(1'b1);
  run_cycles(300);
  rises = irq_rises;
  fork
    u_apb.transfer(1'b0, 16'(counter_addr(src, CntFlitsIn)), '0, 4'h0, 1'b0, data, err, aborted);
    begin
      repeat (env.rand_range(1, 6)) @(posedge pclk);
      random_delay(int'(PclkPeriod));
      presetn = 1'b0;
    end
  join
  repeat (3) @(posedge pclk);
  fork
    begin
      @(posedge pclk);
      presetn <= 1'b1;
    end
  join_none
  apb_read(IrqStatusOffset, data, err);
  if (err || data !== (cause_bit(CauseRouteDrop) | cause_bit(CauseIngressDrop)))
    env.fail($sformatf("IRQ_STATUS first after the APB reset: PSLVERR %0d data %08h", err, data));
  check_live_counter(src, CntFlitsIn, "after the APB reset");
  reg_expect(IrqEnableOffset, enable, "IRQ_ENABLE after an APB reset");
  reg_expect(RouteCaptOffset, capture, "ROUTE_CAPT after an APB reset");
  if (irq !== 1'b1 || irq_rises != rises) env.fail("irq fell in an APB reset");
  generate_all(1'b0);
  wait_quiet(20000);
  ports.push_back(src);
  check_counters_of(ports, 3);
  irq_clear(IrqEnableMask);
  irq_enable(32'h0);
endtask

// ----------------------------------------------------------------------------
// Build without counters
// ----------------------------------------------------------------------------
task automatic test_no_counters();
  logic [31:0] data;
  bit err;
  reset_all();
  wait_core_ready();
  if (Cfg.en_counters) env.fail("this test needs a build with ELH_NO_COUNTERS");
  reg_read(reg_addr(RegBuild), data);
  if (data[2] !== 1'b0) env.fail($sformatf("BUILD %08h reports counters", data));
  for (int p = 0; p < P; p++) begin
    for (int k = 0; k < NumCounters; k++) begin
      apb_read(counter_addr(p, k), data, err);
      if (!err) env.fail($sformatf("port %0d %s read without PSLVERR", p, counter_name(k)));
      apb_read(counter_addr(p, k) + 4, data, err);
      if (!err) env.fail($sformatf("port %0d %s high word without PSLVERR", p, counter_name(k)));
    end
  end
  reg_write(counter_addr(0, CntPacketsIn), 32'h0, 1'b1);
  reg_read(CounterBase + 'h78, data, 1'b1);

  // The error block stays
  reg_expect(IrqStatusOffset, 32'h0, "IRQ_STATUS");
  reg_expect(WdCfgOffset, WdCfgReset, "WD_CFG");
  irq_enable(IrqEnableMask);
  reg_expect(IrqEnableOffset, IrqEnableMask, "IRQ_ENABLE");
  irq_enable(32'h0);
endtask

// ----------------------------------------------------------------------------
// Ingress legality and the credit rule
// ----------------------------------------------------------------------------
// A header with nonmin set and an inter_group at or beyond the number of
// groups is malformed. The same field is ignored while nonmin is clear, and
// the last group is a legal intermediate group.
task automatic test_inter_group();
  localparam int Rounds = 12;
  int local_ports[$];
  int global_ports[$];
  int sources[$];
  int src;
  int dst;
  int level;
  int tclass;
  int len;
  int last_group_port;
  dest_t dest;
  logic [DataW-1:0] data;
  logic [31:0] status;
  logic [31:0] capture;
  elh_tb_packet bad[$];
  elh_tb_packet good[$];
  elh_tb_packet last[$];

  // Own group 0 puts the last group in the last group-table row
  boot(0);
  env.interleave = 1'b1;
  ports_of(RoleLocal, local_ports);
  ports_of(RoleGlobal, global_ports);
  last_group_port = local_ports[env.rand_range(0, local_ports.size()-1)];
  table_write(0, env.group_index(NumGroups - 1), entry_of(last_group_port));
  swap();
  env.build_dests();

  for (int round = 0; round < Rounds; round++) begin
    if (round % 2 == 0) src = local_ports[$urandom%local_ports.size()];
    else src = global_ports[$urandom%global_ports.size()];
    sources.push_back(src);
    tclass = int'($urandom % 2);
    level = env.role[src] == RoleGlobal ? env.rand_range(1, NumLevels - 1) :
        env.rand_range(0, NumLevels - 1);

    // Malformed: nonmin with an intermediate group out of range
    dest = env.pick_dest(env.pick_output());
    dest.nonmin = 1'b1;
    case (round)
      0:       dest.inter_group = NumGroups;
      1:       dest.inter_group = (1 << GroupWidth) - 1;
      default: dest.inter_group = env.rand_range(NumGroups, (1 << GroupWidth) - 1);
    endcase
    len = env.rand_range(1, MaxPacketFlits);
    bad.push_back(env.make_packet(
                  src, tclass * NumLevels + level, env.header_data(dest, tclass), len));

    // The next packet on the same VC is delivered
    do dst = env.pick_output(); while (level + (env.role[dst] == RoleGlobal) > 3);
    good.push_back(env.packet_to(src, dst, env.rand_range(1, MaxPacketFlits), level, tclass));

    // Out-of-range inter_group with nonmin clear
    dest = env.pick_dest(dst);
    if (!dest.nonmin) begin
      data = env.header_data(dest, tclass);
      data[HdrInterLsb+:GroupWidth] = GroupWidth'(env.rand_range(NumGroups, (1 << GroupWidth) - 1));
      good.push_back(env.make_packet(
                     src, tclass * NumLevels + level, data, env.rand_range(1, MaxPacketFlits)));
    end

    // The last group as intermediate group
    dest = env.pick_dest(env.pick_output());
    dest.nonmin = 1'b1;
    dest.inter_group = NumGroups - 1;
    last.push_back(env.make_packet(
                   src,
                   tclass * NumLevels + level,
                   env.header_data(
                       dest, tclass
                   ),
                   env.rand_range(
                       1, MaxPacketFlits)
                   ));
    if (round % 4 == 3) wait_quiet(5000);
  end
  wait_quiet(10000);

  foreach (bad[i]) begin
    if (!bad[i].head_taken || !bad[i].malformed || bad[i].delivered_head)
      env.fail($sformatf(
               "packet %0d with inter_group %0d was not dropped as malformed",
               bad[i].id,
               int'(bad[i].sent[0].data[HdrInterLsb+:GroupWidth])
               ));
  end
  foreach (good[i]) begin
    if (!good[i].done) env.fail($sformatf("packet %0d was not delivered", good[i].id));
  end
  foreach (last[i]) begin
    if (!last[i].done || last[i].out_port != last_group_port)
      env.fail($sformatf(
               "packet %0d through the last group left on port %0d, expected %0d",
               last[i].id,
               last[i].out_port,
               last_group_port
               ));
  end

  // Counted and reported as ingress drops, never as route drops
  reg_read(IrqStatusOffset, status);
  if (status !== cause_bit(CauseIngressDrop))
    env.fail($sformatf("IRQ_STATUS %08h, expected %08h", status, cause_bit(CauseIngressDrop)));
  reg_read(RouteCaptOffset, capture);
  if (capture[0] !== 1'b0) env.fail($sformatf("ROUTE_CAPT %08h holds a route drop", capture));
  check_counters_of(sources, 0);
endtask

// Waits until port src has taken no flit and seen no credit for 64 cycles
task automatic settle_input(int src, int limit);
  int quiet;
  int waited;
  quiet  = 0;
  waited = 0;
  while (quiet < 64) begin
    @(posedge clk);
    waited++;
    if ((in_valid[src] && in_ready[src]) || in_crd_valid[src] || env.up_pending[src] != 0)
      quiet = 0;
    else quiet++;
    if (waited > limit) env.fail($sformatf("port %0d did not settle", src));
  end
endtask

// One-flit packets from src on vc toward dst, which takes nothing, until the
// credit rule allows no further flit on vc. One packet stays queued.
task automatic fill_input(int src, int dst, int vc);
  int quiet;
  int waited;
  quiet  = 0;
  waited = 0;
  forever begin
    if (env.tx_q[src][vc].size() == 0)
      void'(env.packet_to(src, dst, 1, vc % NumLevels, vc / NumLevels));
    @(posedge clk);
    waited++;
    if ((in_valid[src] && in_ready[src]) || in_crd_valid[src] || env.up_pending[src] != 0)
      quiet = 0;
    else quiet++;
    if (quiet >= 64) break;
    if (waited > 20000) env.fail($sformatf("input buffer of port %0d never filled", src));
  end
  if (credit_ok(env.up_occ[src], vc, InDepth))
    env.fail($sformatf("port %0d vc %0d still has a credit after the fill", src, vc));
endtask

// Sends the next queued flit of vc although the credit rule allows no entry
task automatic force_flit(int src, int vc);
  int drops;
  if (credit_ok(env.up_occ[src], vc, InDepth) || env.up_pending[src] != 0)
    env.fail($sformatf("port %0d vc %0d has a credit, nothing to force", src, vc));
  drops = env.no_credit_drops[src];
  env.force_vc[src] = vc;
  settle_input(src, 2000);
  if (env.no_credit_drops[src] != drops + 1)
    env.fail($sformatf("forced flit on port %0d vc %0d was not taken", src, vc));
  if (env.up_occ[src][vc] == 0 || credit_ok(env.up_occ[src], vc, InDepth))
    env.fail($sformatf("port %0d vc %0d: credit count moved after a forced flit", src, vc));
endtask

// Lets dst take flits until pkt's flit index is taken at src
task automatic release_until(int dst, elh_tb_packet pkt, int index);
  int waited;
  waited = 0;
  env.ready_hold[dst] = 1'b0;
  while (pkt.taken.size() <= index) begin
    @(posedge clk);
    waited++;
    if (waited > 2000) env.fail($sformatf("flit %0d of packet %0d was not taken", index, pkt.id));
  end
  env.ready_hold[dst] = 1'b1;
endtask

// A full input buffer: a head, a body and a tail that arrive without a credit
// are dropped, each returns its credit, and the packets around them follow the
// error table
task automatic test_no_credit();
  int local_ports[$];
  int endpoint_ports[$];
  int sources[$];
  int src;
  int dst;
  int vc;
  int other_vc;
  int index;
  logic [31:0] status;
  elh_tb_packet single;
  elh_tb_packet body_drop;
  elh_tb_packet tail_drop;
  elh_tb_packet closer;
  boot_awake();
  env.interleave = 1'b1;
  ports_of(RoleLocal, local_ports);
  ports_of(RoleEndpoint, endpoint_ports);
  src      = local_ports[$urandom%local_ports.size()];
  dst      = endpoint_ports[$urandom%endpoint_ports.size()];
  vc       = int'($urandom % 2) * NumLevels + env.rand_range(0, NumLevels - 1);
  other_vc = vc ^ NumLevels;
  sources.push_back(src);
  env.ready_hold[dst] = 1'b1;

  // Head of a one-flit packet
  fill_input(src, dst, vc);
  single = env.pkts[int'(env.tx_q[src][vc][0].data[IdLsb+:32])];
  force_flit(src, vc);

  // Body: the head goes in on a freed entry, the shared part is refilled on
  // the other class, and the tail follows once the port drains
  body_drop = env.packet_to(src, dst, 3, vc % NumLevels, vc / NumLevels, 1'b0);
  env.tx_q[src][vc].push_back(body_drop.sent[0]);
  release_until(dst, body_drop, 0);
  fill_input(src, dst, other_vc);
  env.tx_q[src][vc].push_back(body_drop.sent[1]);
  force_flit(src, vc);
  env.tx_q[src][vc].push_back(body_drop.sent[2]);

  // Tail: the packet stays open, and the tail of the next packet closes it
  tail_drop = env.packet_to(src, dst, 3, vc % NumLevels, vc / NumLevels, 1'b0);
  env.tx_q[src][vc].push_back(tail_drop.sent[0]);
  env.tx_q[src][vc].push_back(tail_drop.sent[1]);
  release_until(dst, tail_drop, 1);
  fill_input(src, dst, other_vc);
  env.tx_q[src][vc].push_back(tail_drop.sent[2]);
  force_flit(src, vc);
  closer = env.packet_to(src, dst, 3, vc % NumLevels, vc / NumLevels);

  env.ready_hold[dst] = 1'b0;
  wait_quiet(20000);

  // Outcomes of Table 9
  if (!single.no_credit || single.delivered_head)
    env.fail($sformatf("one-flit packet %0d was not dropped", single.id));
  if (!body_drop.done || body_drop.taken.size() != 2 || !body_drop.taken[1].poison)
    env.fail($sformatf("packet %0d did not end in a poisoned tail", body_drop.id));
  if (!tail_drop.done || tail_drop.taken.size() != 4 || !closer.malformed)
    env.fail($sformatf(
             "packet %0d was not closed by the tail of packet %0d", tail_drop.id, closer.id));
  if (env.no_credit_drops[src] != 3)
    env.fail($sformatf(
             "%0d flits dropped for want of a credit, expected 3", env.no_credit_drops[src]));

  reg_read(IrqStatusOffset, status);
  if (status !== cause_bit(CauseIngressDrop))
    env.fail($sformatf("IRQ_STATUS %08h, expected %08h", status, cause_bit(CauseIngressDrop)));
  check_counters_of(sources, 0);
endtask

// ----------------------------------------------------------------------------
// Dispatch
// ----------------------------------------------------------------------------
task automatic run_error_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "err_regs":       test_err_regs();
    "ecc_traffic":    test_ecc_traffic();
    "ecc_header":     test_ecc_header();
    "route_capture":  test_route_capture();
    "watchdog":       test_watchdog();
    "watchdog_sleep": test_watchdog_sleep();
    "err_resets":     test_err_resets();
    "no_counters":    test_no_counters();
    "inter_group":    test_inter_group();
    "no_credit":      test_no_credit();
    default:          found = 1'b0;
  endcase
endtask
