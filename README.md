# Elpasolite-HRR

Elpasolite-HRR is a 64-port, 3.2 Tb/s high-radix router for dragonfly fabrics,
written in SystemVerilog for the ASAP7 PDK at 333 MHz. Every port carries a
256-bit flit interface with valid, ready and credit return on eight virtual
channels. Flits are checked, routed, stored in a four-bank input buffer with
SECDED and switched through 8 by 8 tiles, on their minimal route or, when the
minimal port is congested, on one of two non-minimal candidates. Idle egress
lanes sleep, and configuration goes through an APB4 port.

This is release 1.0 with later additions that are not yet part of a
release: packet credits toward the row buffers, congestion marking toward
endpoints, and a register bridge that keeps every APB access whole across a
reset of either clock domain, laid out under constraints that clock `pclk`
and give every unit boundary a budget that fits one period. Section 4 gives
the figures measured on this RTL and says which figures still come from the
release 1.0 RTL, Section 6 the synthesis and layout of this RTL, and Section
5 the known issues, among them the missed throughput target under congestion
(use case 2) and the register block's layout, which misses `pclk` by 21.7 ps.

## 1. Block diagram

The diagram shows one input port, one tile and one output port of the
switch. Credits run against every arrow that carries flits.

```
               link in                                         link out
                  |                                               ^
      +-----------v-----------+                       +-----------+-----------+
      | elh_in_port           |                       | elh_out_port          |
      |  header check, route  |                       |  output VC allocation |
      |  4 x 96 flit buffer   |                       |  downstream credits   |
      +-----------+-----------+                       +-----------^-----------+
                  | row bus (elh_row)                             | grant
      +-----------v-----------+   column channels     +-----------+-----------+
      | elh_sub (tile r, c)   +----------------------->  elh_col              |
      |  row buffers, switch  |                       |  column buffers,      |
      |  allocation           |                       |  output arbitration   |
      +-----------------------+                       +-----------------------+

      APB4 ---> elh_csr: registers, route table writes and swaps, counters
      elh_pwr:    port sleep and wake, consolidation of global ports
      elh_err:    error captures, stuck-VC watchdog, irq
      elh_status: congestion status network to every input port
```

## 2. Features

The features below are in the RTL and covered by `make test`.

- One configuration struct with three presets: full (64 ports, 8 by 8 tiles),
  mid (16 ports, 4 by 4 tiles) and formal (4 ports, 2 by 2 tiles).
- Header check that drops malformed headers, headless flits and flits without
  a credit, and poisons the ninth flit of an over-long packet.
- A 384-flit input buffer per port in four one-port banks with SECDED and a
  route RAM beside each bank, write priority over reads, one queue per input
  VC and tile column and one reserved entry per VC. A flit whose queue is
  empty cuts through to the row bus 5 cycles after the ingress handshake.
- Group, router and endpoint tables with active and shadow copies, atomic swap
  and background copy-back, and a table sweep after core reset.
- Adaptive routing by a UGAL choice with hysteresis among the minimal port, a
  prefetched intermediate group and an awake global port, on backlog and
  neighbour hints in units of 32 flits, with sleeping or shed ports costed at
  their wake time. An exact count of the flits committed to every output
  (COMMIT[p], with its peak) sends eligible packets past a commit limit
  (ADAPT_LIMIT) to a candidate below its own limit. VC levels rise at every
  global hop, and ordered packets keep their minimal route.
- Port sleep with drain before sleep, withdrawal when traffic returns and wake
  started by the route result, and consolidation of global ports by offset
  class with restore on demand. The handshake is model-checked in Murphi
  (`make model`).
- Input-buffer banks shut down and woken by free space and read pressure, and
  self-gating row and column buffer clocks, forced on by PWR_CLOCK.
- Single-bit errors corrected, a poisoned tail after a double-bit error and a
  rebuilt one-flit poisoned packet after a header error.
- Row buses, row buffers with one list per input VC and output port, a
  two-stage age-aware allocator that retries on another channel after a loss,
  column channels, output arbitration and output VC allocation, with every
  credit loop under one credit rule.
- Packet credits toward the row buffer: a packet whose tail is in the input
  buffer takes the row credits of all its flits at the grant of its head and
  is read back to back from its queue, and its head passes the other packets
  of its input VC in the row buffer at once.
- Congestion marking toward endpoints: every output port sets the ce bit of
  ECN-capable headers from its own queue (column buffers and egress FIFO) on
  a RED ramp or a step set per port role (MARK_K, MARK_SLOPE), with a
  counter of marked headers per port.
- APB4 registers for tables, adaptive and power settings behind a clock-domain
  bridge that survives a reset of either domain alone, with a C register
  header (`sw/elh_regs.h`).
- Error block with write-one-to-clear causes, enables, an `irq` from a flop,
  captures of the first corrected and uncorrected ECC error, route drop and
  stuck VC or queue, and a watchdog on every output VC and input queue that
  pauses while a port it waits for sleeps or wakes.
- Sixteen 64-bit counters per port (packets and flits in and out, drops by
  cause, ECC errors, diverted packets, sleep entries, cycles asleep and
  marked headers) in a
  RAM behind a sweeper that counts every increment of every port, with a
  snapshot rule for the two words of a counter.
- Reduced builds without non-minimal routing (`ELH_NO_NONMIN`), port sleep
  (`ELH_NO_SLEEP`) or counters (`ELH_NO_COUNTERS`), each with its own test
  list.

The Elpasolite-HRR Interface Specification, Test Plan and Design Review are in
`doc/`. `make formal` proves the credit loops, the VC buffer lists, the
delivery chain, the route levels and drain before sleep on small models.

## 3. Running

The mid preset is built by default, and the define `ELH_PRESET_FULL` or
`ELH_PRESET_FORMAL` selects another. The following targets are provided.

| Command            | Action                                                                                   |
|--------------------|------------------------------------------------------------------------------------------|
| `make lint`        | Verilator `-Wall` and slang on every preset and reduced build, Verible format check      |
| `make elab`        | Yosys `read_slang` on every preset, checking latches, loops and drivers                  |
| `make test`        | Unit testbenches and the mid-preset top-level testbench in Verilator                     |
| `make coverage`    | Line, branch and cover-point coverage of `make test` against 90 % (test plan, section 8) |
| `make formal`      | SymbiYosys proofs on the formal preset (test plan, section 7)                            |
| `make formal-deep` | chain_in to 22 cycles on a reduced model, outside CI (test plan, section 7)              |
| `make mutants`     | The deliberate test bugs of `dv/mutants/mutants.tsv`, each against its test              |
| `make eqy`         | eqy proof that the waived mutant m013 is equivalent to the RTL, outside CI               |
| `make measure`     | Top-level measurements on the full preset (`PRESET=mid` for the mid preset)              |
| `make model`       | Murphi model of the sleep handshake (`dv/model/sleep.m`), outside CI                     |
| `make synth`       | Synthesis and slow-corner timing of every unit of the full preset (Section 6.3)          |
| `make pnr`         | Layout of every unit, four at the formal preset, with sign-off checks (Section 6.4)      |
| `make gate-top`    | Top-level test `pairs` on the synthesized formal-preset top, run last by `make pnr`      |
| `make clean`       | Removes `build/`                                                                         |

`make test` also runs the top-level lists of the reduced builds
(`dv/top/tests_no_nonmin.txt`, `dv/top/tests_no_sleep.txt` and
`dv/top/tests_no_counters.txt`). Verdicts, time limits and known failures
follow the test plan, section 1.

On the full preset, Verilator lints every unit, slang checks the whole top
and Yosys elaborates each unit alone. `make lint` also lints the whole
full-preset top with Verilator (`make lint-full-top`), which needs more than
24 GB (Section 5). Continuous integration runs `.ci/run`
(Section 6.5), whose `lint-units` target is `make lint` without
`lint-full-top` (Section 5).

## 4. Results

The targets are those of the requirements, set for the full preset. Every
figure was measured on the RTL of this release by the target named in its row,
except where stated, and Section 5 lists each missed target.

### 4.1 Mid preset

The mid preset has 16 ports in 4 by 4 tiles. A target marked (full) is the
full-preset target, applied to the mid preset. The figures are listed below.

| Figure                                                  | Target                                          | Measured                                                                                        | Run                                       |
|---------------------------------------------------------|-------------------------------------------------|-------------------------------------------------------------------------------------------------|-------------------------------------------|
| Zero-load latency, every port pair                      | at most 18 cycles                               | 14 cycles (worst pair)                                                                          | `make test` (top latency)                 |
| Zero-load latency, diverted, every pair                 | at most 20 cycles                               | 14 cycles (132 pairs)                                                                           | `make test` (top latency_nonmin)          |
| Latency at line rate, one bank awake                    | 18 and 20 cycles                                | 14 and 14 cycles                                                                                | `make test` (top latency_paced)           |
| Header through one input port, line rate, one bank      | at most 5 cycles (zero-load)                    | 5 cycles, queue at most 4 flits                                                                 | `make test` (in_port bank_return)         |
| Throughput, 4-flit                                      | at least 95 % (full)                            | 98.52 % mean (98.17 to 98.69), every seed met                                                   | `make measure PRESET=mid` (throughput4)   |
| Throughput, 9-flit                                      | at least 92 % (full)                            | 96.17 % mean (95.91 to 96.37), every seed met                                                   | `make measure PRESET=mid` (throughput9)   |
| Throughput under congestion                             | at least 80 %                                   | 65.86 %, missed (bound 83.58 %)                                                                 | `make test` (top congestion)              |
| Same, cold start with every port asleep                 | at least 80 %                                   | 66.02 %, missed                                                                                 | `make test` (top congestion +cold=1)      |
| Ordered flow beside a backed-up column, same input VC   | test bound: 80 % of its share, in order         | met                                                                                             | `make test` (top ordered_share)           |
| Other columns of an input VC behind a backed-up one     | test bound: 80 % of the rate beside it          | met                                                                                             | `make test` (top column_block)            |
| Fast output passing a blocked row-buffer list           | test bound: 80 % of line rate                   | met                                                                                             | `make test` (top row_pass)                |
| Committed flits of the slow port at a burst             | at most L - 1 + P x (4 + 8n), 270 here          | 140 (limit 64)                                                                                  | `make test` (top commit_burst)            |
| Committed count and peak read over APB                  | exact                                           | met, and every count 0 once traffic drains, in every test                                       | `make test` (top commit_peak, all)        |
| Wait for a sleeping port, random wake times             | at most W + 64 cycles                           | met                                                                                             | `make test` (top wake_random)             |
| Wait with a header racing the sleep request             | at most W + 64 cycles                           | met                                                                                             | `make test` (top sleep_race)              |
| Wait with a header during sleep entry                   | at most W + 64 cycles                           | met                                                                                             | `make test` (top wake_in_entry)           |
| Wait with two sleeping ports in one column              | at most W + 64 cycles                           | met                                                                                             | `make test` (top column_wake)             |
| Adaptive cost cases (saturated, idle, sleeping minimal) | as the specification, section 8.7               | met, except the wake bound of one packet in cost_saturated                                      | `make test` (top cost_*)                  |
| Shed class restored on demand                           | as the specification, section 11.3              | met                                                                                             | `make test` (top restore_on_demand)       |
| Restore of shed ports after a load step                 | awake within the bound                          | 144 cycles, bound 2,412                                                                         | `make test` (top load_step)               |
| Accepted of offered at 10 % load                        | equal to offered                                | 100.01 %                                                                                        | `make test` (top low_load)                |
| Input-buffer bank-cycles in shutdown, 10 %              | at least 60 %                                   | 75.00 %                                                                                         | `make test` (top low_load)                |
| Row-buffer clock enables off, 10 %                      | at least 50 %                                   | 92.73 %                                                                                         | `make test` (top low_load)                |
| Buffer clock gates with PWR_CLOCK set                   | every enable high                               | met, under traffic and idle                                                                     | `make test` (top clock_force)             |
| Global ports awake, 10 %                                | 8 of 16 full; test: 2 of 3                      | 2.00 of 3 on average, max 2                                                                     | `make test` (top low_load)                |
| Global ports awake, 10 %, 8 global ports                | 4 of 8 (minimum 4)                              | 4.00 of 8 on average, max 4                                                                     | `make test` (top low_load)                |
| Input-buffer bank-cycles in shutdown, one port          | at least 60 %                                   | 75.0 %                                                                                          | `make test` (in_port bank_power)          |
| Watchdog event after a stall                            | limit x 2^shift to (limit + 1) x 2^shift cycles | met                                                                                             | `make test` (top watchdog)                |
| Watchdog quiet while a port wakes                       | no event                                        | met                                                                                             | `make test` (top watchdog_sleep)          |
| Counters against the scoreboard                         | equal                                           | met, every port                                                                                 | `make test` (top random)                  |
| Line coverage of the RTL                                | at least 90 %                                   | 2,669 of 2,701 points (98.8 %)                                                                  | `make coverage`                           |
| Branch coverage of the RTL                              | at least 90 %                                   | 777 of 788 (98.6 %)                                                                             | `make coverage`                           |
| Cover points of the test plan                           | every one hit                                   | 22 of 22                                                                                        | `make coverage`                           |
| Formal proofs, formal preset and smaller models         | every proof closed                              | 14 of 16 by induction, path and chain_in bounded at 10 and 15, 16 of 16 covers reached          | `make formal`                             |
| Input port to 22 cycles on a reduced model, chain_in    | delivery behind a full queue and a credit stall | passed on the release 1.0 RTL, 31.8 CPU min; that delivery is at step 21, 4 of 4 covers reached | `make formal-deep`                        |
| Sleep handshake model                                   | no error, no deadlock                           | 506 states, no error (release 1.0 RTL)                                                          | `make model`                              |
| Mutants killed                                          | every row, at most 2 waived                     | 73 killed, 2 waived of 75 (Section 6.5)                                                         | `make mutants`                            |
| Waived mutant m013 equivalent                           | proved                                          | proved, 25 s                                                                                    | `make eqy`                                |

The coverage, mutant and formal figures come from the `.ci/run` of this RTL
in Section 6.5, the coverage figures from its report run again with the
mended exclusion. `make eqy` is outside CI and was run on this RTL.
`make model` and `make formal-deep` were not run again after release 1.0. The mutant rows are listed in the test plan, section 9, and the
conditions of the 10 % load rows in its section 4.

The figure of each throughput and congestion seed of `make measure PRESET=mid`
(`dv/top/tests_measure_mid.txt`) is given below. The same run measured 14
cycles of zero-load latency on both its latency tests. That run used the
release 1.0 logic, before packet credits and marking, and the whole list was
not run again on this RTL (Section 4.2 gives the seeds that were).

| Test            | Seeds          | Accepted throughput in seed order |
|-----------------|----------------|-----------------------------------|
| throughput4     | 22, 61, 71, 72 | 98.17, 98.54, 98.68 and 98.69 %   |
| throughput9     | 23, 62, 71, 72 | 96.32, 95.91, 96.06 and 96.37 %   |
| congestion      | 28, 37         | 65.66 and 65.86 %                 |
| congestion cold | 38             | 66.50 %                           |

### 4.2 Packet credits and congestion marking

Packets sent under packet credits were measured on the mid preset with the
seeds below, once with the flit-by-flit rule kept and once with a rule that
sends a flit-by-flit head only while its VC holds nothing in that row buffer.
The congestion rows are those of `make test` and the throughput rows those of
`make measure PRESET=mid`. The rule of before gave the higher figures and is
kept. Without packet credits the same seeds gave 65.18 %, 67.22 %, 96.32 %
and 98.17 %.

| Test                   | Seed | Rule kept | Other rule |
|------------------------|-----:|----------:|-----------:|
| congestion             |   30 |   65.86 % |    65.69 % |
| congestion, cold start |   36 |   66.02 % |    65.73 % |
| throughput9            |   23 |   96.44 % |    96.03 % |
| throughput4            |   22 |   98.17 % |    98.13 % |

With the rule kept, 29.97 % of the heads on the row buses of congestion seed
30 carry the packet-credit mark (17.52 % on seed 36), and row-buffer heads of
open packets still take 9.88 points of the offered output slots (10.60
before). Most heads leave flit by flit because the credits of their whole
packet are not free.

The marking tests of `make test` give the figures below.

| Figure                                               | Bound                          | Measured                               | Run                          |
|------------------------------------------------------|--------------------------------|----------------------------------------|------------------------------|
| Marked ect headers on a RED ramp                     | within 4 sigma of the expected | 685 against 666.9 (sigma 23.3), 6,437 headers | `make test` (top mark_ramp)  |
| Mark decision against its rule, every port and cycle | exact                          | met in every top-level test            | `make test` (top, all)       |
| Joint low draws of two ports, lags 0 to 4            | within 6 sigma of independence | met, 64 ports                          | `make test` (output draws)   |
| Port starved behind a hot port of its column         | no header marked, queue at most 13 | none marked, queue peak 9, committed peak 333 | `make test` (top mark_starved) |

### 4.3 Full preset

The full preset has 64 ports in 8 by 8 tiles. Every test of
`dv/top/tests_full.txt` was run by `make measure` on the release 1.0 RTL,
before packet credits and marking, and none was run again on this RTL,
with two simulation threads each and three tests side by side. A test at line
rate runs at about 60 cycles a second, and the 200,000-cycle low-load test
took 80 minutes. Cold congestion seed 39 was added to the list after that
run and was run alone on the same model. The figures are listed below.

| Test                  | Seeds              | Target                                 | Measured                                                | Result        |
|-----------------------|--------------------|----------------------------------------|---------------------------------------------------------|---------------|
| throughput4           | 22, 61             | at least 95 %                          | 98.81 and 98.83 %                                       | met           |
| throughput4_long      | 26, 63             | at least 95 %, 170-cycle cables        | 98.89 and 99.07 %                                       | met           |
| throughput9           | 23, 62             | at least 92 %                          | 97.05 and 97.27 %                                       | met           |
| throughput9_long      | 27, 64             | at least 92 %, 170-cycle cables        | 97.46 and 97.39 %                                       | met           |
| congestion            | 28, 37             | at least 80 % (bound 86.46 %)          | 48.24 and 48.07 %                                       | missed        |
| congestion, cold      | 38, 39             | at least 80 %                          | 45.80 and 47.36 %                                       | missed        |
| latency_sample        | 21, 24, 25, 29, 53 | at most 18 cycles, 20 diverted         | 14 cycles, and 14 on the 8 diverted packets of 4 seeds  | met           |
| latency_nonmin        | 54                 | at most 20 cycles                      | 14 cycles on 24 diverted and 243 minimal packets        | met           |
| wake_random           | 52                 | at most W + 64 cycles                  | worst wait 295 cycles with W = 298, 1,807 packets woken | met           |
| ecc_traffic           | 88                 | held packet within 4,000 cycles        | 6,400 cycles, behind overloaded ports                   | failed        |
| low_load, accepted    | 51                 | equal to offered                       | 100.00 % over 200,000 cycles                            | met           |
| low_load, banks       | 51                 | at least 60 % of bank-cycles shut down | 75.00 %                                                 | met           |
| low_load, row buffers | 51                 | at least 50 % of clock enables off     | 96.21 %                                                 | met           |
| low_load, global      | 51                 | at most 8 of 16 awake                  | 8.00 of 15 on average, max 8                            | met           |
| low_load, idle sleep  | 51                 | every port idle 4,000 cycles sleeps    | 64 of 64 ports slept                                    | met           |

The testbench wires 15 global ports on the full preset, so the global row
counts 15. The loss breakdown of the congestion seeds is given in Section 5.

## 5. Known issues

Each line names a missing part, a missed target or a known weakness, with its
reason. Failing tests are also listed in `dv/known_issues.txt`.

- On the full preset ecc_traffic seed 88 fails (`make measure`), because the held packet of round 4 is delivered 6,400 cycles after its output is released, against the test's wait of 4,000. The test moves one remote group to another port of the same role in every round. On the full preset one group's traffic is an eighth of a port's line rate, so after a few rounds ports 13 and 27 are offered about 25 % and port 17 about 12 % more than they can send. Their packets then fill the row-buffer entries of their input VCs in their tile columns, and packets of the same input VC toward other ports of those columns wait behind them (the row-buffer item below). The ten fillers and the held packet of input port 60 for port 57 waited behind packets for port 17. A copy of the test with a wait of 60,000 cycles passed on this RTL: every packet arrived exactly once, the errors were corrected, poisoned and counted, and the longest wait of any packet was 16,008 cycles, to port 13. No queue stalled. On the mid preset one group is 3 % of a port's line rate and the test passes (`make test`, top ecc_traffic seed 82).
- Use case 2 misses its 80 % after two attempts. The full preset (`make measure`) accepts 48.24 and 48.07 % of offered warm and 45.80 and 47.36 % from a cold start (bound 86.46 %), and the mid preset 65.86 % and 66.02 % from a cold start on this RTL (`make test`, top congestion seeds 30 and 36, bound 83.58 %). The seeds of `make measure PRESET=mid` gave 65.66, 65.86 and 66.50 % on the release 1.0 logic (Section 4.1). Most of the loss goes to row-buffer heads of packets whose tail is not yet in the row buffer while another packet of their input VC is there (10.6 points of the offered output slots on mid-preset seed 30, 19.0 to 29.1 on the full preset), and the rest mainly to the column transit (8.6 and 9.6 to 10.7 points), held output VCs at the column (4.3) and row-buffer allocation (3.8), as the test plan, section 3.2, breaks it down. Proposing first the heads of a VC that holds such a packet was measured and not kept (66.57 % and 66.00 % on mid-preset seeds 30 and 36). Packet credits toward the row buffers (Section 4.2) are the first attempt of a third round and gave 65.86 % and 66.02 % on mid-preset seeds 30 and 36, because most heads find the credits of their whole packet taken and leave flit by flit. The second attempt of that round, a limit rule that also reads the input port's own row room toward each column, was measured on a prototype and not kept (66.46 % and 65.71 %, open-packet loss 10.84 and 12.44 points), because the row credits of a VC are held mostly by diverted flits for saturated candidates, not by flits for the slow port (1.49 per row buffer of its column on seed 30). A share of a VC's row credits per output port would aim at that and was not designed. The full preset was not measured with packet credits.
- A packet passes older packets of its input VC in the input buffer or a row buffer only once all of its flits are in that buffer, to keep deadlock freedom (specification, sections 6.5.2, 6.7 and 6.8). In a row buffer the lists of one input VC share the VC's 9 entries, so a 9-flit packet passes no waiting flit of its VC, and no cap limits the flits of one output port in a row buffer.
- Marking sees only the flits held in an output port's own column buffers and egress FIFO. An overload whose sources all sit in one tile row raises that measure to at most one column buffer and the FIFO (20 flits on the full and mid presets), so thresholds meant to catch it must lie below 20 (specification, Section 7.6).
- The unit budgets of Section 6.1 are checked out of context in every unit. The assembled top is not timed from the unit netlists, so a boundary is only as good as the shares that `syn/elh.sdc` gives its two sides. The top's own 64-input OR of the input ports' sweep flags into `elh_pwr` is in no share and has only the 50 ps that the connection leaves (Section 6.1).
- Subswitch matching seed 1 reaches 199 % of one flit per cycle in the last CI run (200 % in the one before; the cause of the change was not looked into) against the bench bound of 204 % (`make test`, sub matching), because the row buffer takes its output ports in round-robin order and proposes a contended port more often. Seeds 1 to 8 give 199 to 243 %, the same mean as before.
- The scan pointer of an input port stays on a stuck queue until it moves, so a second stuck queue of the same port is reported only after the first moves (specification, section 9.2).
- `.ci/run` takes far longer than its aims of 30 minutes on 8 cores and 90 minutes on 2 cores (43 min 49 s and 205 min 35 s on this RTL, Section 6.5). On 2 cores it also exceeds the 120-minute limit of CI, and its mutant step fails, because two baseline top-level tests of the mutant table pass the 900 s limit of `dv/mutants/run.sh` at the lower priority beside the formal tasks.
- In cost_saturated one packet to the saturated minimal port, which also sleeps, waits 376 cycles beyond zero load against the testbench's wake bound of W + 64 = 329 (`make test`, top cost_saturated), because that port's far buffer is full and its drain is stopped, so the wait includes credits as well as the wake. The choice under test passes, and every probe diverts onto a sleeping port.
- The hold rule is checked per packet only in the adaptive unit bench. At the top level the scoreboard checks that every route is legal, not which legal candidate was taken.
- The hold slack at BC of the other laid-out units ends within a few picoseconds (+0.1 ps in `elh_row`, +1.0 ps in `elh_pwr`, +2.9 ps in `elh_sub`), because the repair on global-route parasitics aims at a margin of 10 to 20 ps and detailed routing takes up to 13 ps of it (Section 6.4). `elh_in_port`, `elh_sub`, `elh_col` and `elh_row` are laid out only at the formal preset, so none of them has a mid-preset layout.
- The commit limit bounds the sum of the flits committed to a port, not the share of one input, so one input can still fill its own row credit toward the port's column with flits for a slow port below the limit, and with two interleaved VCs per input the bound at a burst start exceeds the row buffers of one column (specification, section 8.9). Flits queued behind another port's head count for their own port, so an idle port can show a count (specification, section 7.5).
- The congestion test sets its ordered share from the port count (1.0 % of packets on the mid preset, 0.3 % on the full preset), because ordered hot packets must take the slow port and above its drain rate no route choice can hold the target (specification, section 8.9).
- The shed count of consolidation is not recomputed when PORT_CFG, PORT_FAR or OWN change, so a change of the wiring can leave fewer global ports unshed than the minimum until a busy window restores a class (specification, section 11.3). A boot that writes the port roles while shedding is allowed can do this.
- A router with one congested port at a load below `shed_below` can shed and restore the same class on demand, at most once every three windows (specification, section 11.3).
- The proof of the link credit mirror closes only with four VCs instead of eight (test plan, section 7).
- Exactly-once delivery is proved by a chain of induction proofs from the row bus input through the subswitch, the column and the egress FIFO to the link credit loop, with the VC buffers as per-VC FIFOs that the vc_buf proofs justify (test plan, section 7.4). The input port joins the chain only by a bounded proof (chain_in, 15 cycles, `make formal`) on a smaller model: a 12-entry buffer, traffic on VCs 0 and 1, a route model without misses, level errors or ECC errors, and bank power and the adaptive choice off. k-induction on it did not close. A delivery behind a full queue after a credit stall, first reached at step 21, is checked only by `make formal-deep` (outside CI), which runs chain_in to 22 cycles on a further reduced model with one link VC, single-flit packets and a zero payload. No proof reaches that trace with two link VCs, multi-flit packets or a free payload, because each further cycle doubled the solver time. The egress proof runs with a far buffer of 10 entries instead of 24.
- Coverage counts Verilator's coverage points, not source lines, so a continuous assignment without a conditional operator is not in the figures (test plan, section 8).
- `make lint` fails on a 24 GB machine, because its `lint-full-top` step, the Verilator lint of the whole full-preset top, ran out of memory on this release's RTL alone on the machine (killed at 24.4 GB after 10 minutes). It passed on the RTL before the committed count and the input queues per column with 10.2 GB. CI therefore leaves it out and lints every unit of the full preset with Verilator and the whole full-preset top with slang, which pass.
- `dv/top/tb_loss.svh` is formatted by hand, because Verible cannot parse its generate loops at file scope (`syn/format_waivers.txt`).
- The counter read path takes up to about 260 core cycles on the full preset, within the 400 the specification allows, and the counter sweeper reads or writes its RAM in every cycle.
- On the formal preset, whose table sweep lasts four core cycles, an APB access that starts after the sweep has ended but within five `pclk` cycles of the core's internal reset release completes with PSLVERR when the `pclk` period is longer than 2400 ps, because the bridge learns of the end of a core reset only through its synchronizers (specification, Section 3.4). The csr bench's core_reset_short_sweep accepts either outcome in that window and checks that a PSLVERR answer has no effect. The full and mid presets sweep for 512 cycles and are not affected.
- The numbering of a core reset that falls within 100 ps of a `pclk` edge (specification, Table 2a) is not tested, because RTL simulation has no delays and the csr benches keep every fall at least 20 ps from an edge.
- The Murphi model leaves out several VCs, the other ports, a core reset during the handshake and wake times above five cycles (specification, section 10.4).
- STATUS bit 0 (sweep busy) can never be read as 1, because every APB access during the table sweep completes with PSLVERR (specification, Table 2). Software learns that the sweep has ended from the first access that completes normally.
- Age stamps are 10 bits, so the oldest-first preference is only defined while the waiting packets arrived within 512 cycles of each other, and a queue head of the input port that has waited longer ranks as young. The read scheduler therefore gives no bound in grants on the wait of an eligible head. It affects fairness, never correctness.
- Mutants m013 and m015 survive and are waived as equivalent (`dv/mutants/waivers.txt`). eqy proves m013 (`make eqy`), and proves `elh_col` with m015 equivalent only at the formal preset, in 18 minutes (`dv/mutants/eqy.sh --timeout 1800 m015`), with no result within 15 minutes at the mid preset. The occupancy count of the mid and formal presets is too narrow to reach the limit of 255, so only the reasoning covers the full preset.

## 6. Synthesis and layout

Every unit is synthesized and laid out by the OpenROAD flow scripts on the
ASAP7 PDK with one configuration (`syn/config.mk`) and one SDC
(`syn/elh.sdc`), read by the slang front end (`SYNTH_ARGS = -noabc`) and timed
at WC (slow) and BC (fast) on the RVT cells. `UNIT` names the module and
`PRESET` the configuration.

### 6.1 Constraints

The core clock `clk` has a period of 3000 ps (333 MHz). The APB clock `pclk`
of `elh_csr` has a period of 750 ps, its fastest rating of four times `clk`,
and is asynchronous to it. Both clocks have 50 ps of uncertainty.
`syn/elh.sdc` serves every unit and creates `pclk` only where the unit has
that port. The APB request and response and `presetn`, which the top
synchronizes to `pclk`, are timed on `pclk`, and every other port on `clk`.

A path between flops of two units has one period less the uncertainty, P,
which is 2950 ps on `clk` and 700 ps on `pclk`. Each unit has its own sender
share S (flop to output) and receiver share R (input to flop), so its output
maximum delay is P - S and its input maximum delay P - R. Every connection
of `elh_top` from a unit u to a unit v keeps S(u) + R(v) within P. A path
straight through a unit is bounded apart to its share Th by a
`set_max_delay` between its ports, and a unit with a Th of 0 has no such
path. The shares were chosen from the worst paths of the full-preset
netlists with margin, and are listed below in ps. The measured paths of
`elh_csr` come from its netlist under these shares, and those of every other
unit from its netlist under the constraints before them, as a path delay
does not depend on them.

| Unit                | S    | R    | Th  | Worst S, R and Th measured |
|---------------------|-----:|-----:|----:|----------------------------|
| `elh_in_port`       | 1600 | 1900 |   0 | 431, 1793, none            |
| `elh_sub`           | 1700 | 1500 | 300 | 185, 747, 192              |
| `elh_col`           | 1400 | 1200 | 700 | 1134, 809, 534             |
| `elh_out_port`      |  800 |  950 | 400 | 449, 620, 342              |
| `elh_row`           |  700 |  600 |   0 | 328, 178, none             |
| `elh_csr`           | 1000 |  800 |   0 | 632, 442, none             |
| `elh_csr`, on pclk  |  310 |  360 |   0 | 124, 274, none             |
| `elh_pwr`           |  350 | 1300 |   0 | 198, 1209, none            |
| `elh_err`           |  600 |  800 |   0 | 188, 478, none             |
| `elh_status`        | 1000 | 1350 |   0 | 773, 1258, none            |
| any other design    | 1475 | 1475 |   0 | (`make gate-top`)          |

The tightest connection is `elh_in_port` into `elh_status` (1600 + 1350 =
2950 ps). Five connections sum to 2900 ps: `elh_in_port` into `elh_pwr`,
`elh_csr` and `elh_status` into `elh_in_port`, and `elh_sub` and `elh_col`
into each other. The sweep flags of the input ports pass through the top's
own 64-input OR on their way into `elh_pwr`, which no share covers and which
has the 50 ps left of that connection. The through paths chain as follows,
and every chain fits P.

| Chain                                                                  | Total (ps) |
|------------------------------------------------------------------------|-----------:|
| `elh_out_port`, through `elh_col` (`vc_credit_ok`), into `elh_out_port` |      2,450 |
| The same chain into `elh_status` (`flit_granted`)                      |      2,850 |
| `elh_pwr`, through `elh_out_port` and `elh_col`, into `elh_out_port`   |      2,400 |
| The same chain into `elh_status`                                       |      2,800 |
| Top `out_ready`, through `elh_out_port`, into `elh_pwr`                 |  1,250 left for the link layer |

The outputs `queue_o` of `elh_out_port` and `rowbuf_clk_on_o` of `elh_sub`
feed no unit. On `pclk` the APB master has 340 ps to drive its inputs and 390
ps to take PREADY, PSLVERR and PRDATA, which are registers.

Input delays are at least 100 ps and output delays at least -50 ps.
OpenSTA adds the 50 ps hold uncertainty to an output hold check, so a sender
holds its outputs for 100 ps, the time that a receiver assumes, and the
receiver's own uncertainty covers the skew between the two units.

Between the clocks, the request payload and level and the core-lost flag
into `clk`, and the response and the acknowledge, busy and alive levels into
`pclk`, are bounded
to one period of the receiving clock by `set_max_delay
-ignore_clock_latency`, which times the data path from the launching clock
pin to the capturing pin and its setup. A false path or an asynchronous clock
group would override that bound, so only hold is false between the clocks.
The core reset reaches `pclk` at the asynchronous pins of the bridge's reset
synchronizer and, through its output, at that of the core-lost flag. Only
the assertion takes that path, because the release
leaves the synchronizer's second flop on `pclk` and is timed there, so the
paths from `rst_n` to `pclk` are false.

Inputs are driven by `BUFx2_ASAP7_75t_R`. The delays are counted from a flop
of the unit on its clock (`-reference_pin`), which adds nothing before clock
tree synthesis. After it, a through bound counts that flop's clock latency in
the input arrival but not in the output's required time, although the
neighbour that captures the output is clocked as late as the one that
launched the input, so `syn/pnr_check.tcl` gives a through path that latency
back at each corner and prints it. `make synth` and `syn/pnr_check.tcl` fail on an unconstrained endpoint
or an unclocked flop, and the layout check gives the worst setup and hold of
each clock at WC and BC. Recovery and removal checks are off in
`syn/sta.tcl`, because reset nets are unbuffered until placement, and
`SYNTH_MEMORY_MAX_BITS` is 4608, because the row and column buffers (16 by
281 bits) are flops by design.

### 6.2 Memories and clock gates

Under `SYNTHESIS`, `elh_ram_1p` maps an array of more than 4,096 bits onto the
one-port ASAP7 macro tiling of least area, with a 2 um halo per macro, and
holds the last word read in flops, because the macros are not specified to
hold their output after a cycle without `ce_in`. The route RAM beside a bank
is padded to take one macro instead of 3,840 flops. Smaller arrays stay flops,
and RTL simulation always uses flops. `elh_clk_gate` becomes
`ICGx1_ASAP7_75t_R`. `make elab` and gate-level simulation read the models in
`syn/asap7_macros.sv` and `syn/asap7_icg.sv`. The arrays map as follows.

| Array                      | Size             | Implementation                      |
|----------------------------|------------------|-------------------------------------|
| Input buffer bank          | 96 by 267        | five `fakeram7_128x64` side by side |
| Route RAM beside a bank    | 96 by 40         | one `fakeram7_128x64`, padded       |
| Group table copy           | 512 by 8         | one `fakeram_512x8`                 |
| Router and endpoint tables | up to 4,096 bits | flops                               |

### 6.3 Synthesis of the full preset

The full 64-port build needs about 17 GB to elaborate flat, so `make synth`
synthesizes each distinct unit of the full preset out of context and times it
at the slow corner in OpenSTA (`UNIT=<unit>` for one unit, `PRESET=mid` for
the mid preset), writing its results to `build/synth/full/`.

Every row below was measured on this RTL with `make synth UNIT=<unit>
PRESET=full`. The eight units other than `elh_csr` were synthesized side by
side, and their netlists, which do not depend on the SDC, were timed again
by the timing step of `make synth` (`syn/sta.tcl`) after the last change of
`syn/elh.sdc` that reaches them, as the later one sets only the `pclk`
through share of `elh_csr`. A unit's cells include its macros. The totals multiply each
row by its instances in the full top and leave out the top's own counter
increments and reset synchronizers.

| Unit           |   Cells | Macros |  Area (um2) | Setup WNS (ps) | Failing ends | Instances | Total cells |
|----------------|--------:|-------:|------------:|---------------:|-------------:|----------:|------------:|
| `elh_in_port`  | 195,759 |     26 |    33,727.0 |         +106.7 |            0 |        64 |  12,528,576 |
| `elh_sub`      | 417,308 |      0 |    52,675.2 |         +107.8 |            0 |        64 |  26,707,712 |
| `elh_col`      | 253,341 |      0 |    34,798.4 |         +166.3 |            0 |        64 |  16,213,824 |
| `elh_out_port` |   6,897 |      0 |       996.9 |          +58.4 |            0 |        64 |     441,408 |
| `elh_row`      |  70,257 |      0 |    12,096.9 |         +372.5 |            0 |         8 |     562,056 |
| `elh_csr`      |  81,928 |      8 |    13,996.1 |          +85.6 |            0 |         1 |      81,928 |
| `elh_pwr`      |  51,996 |      0 |     6,771.6 |          +91.0 |            0 |         1 |      51,996 |
| `elh_err`      |  41,475 |      0 |     6,005.6 |         +322.0 |            0 |         1 |      41,475 |
| `elh_status`   |  90,904 |      0 |    11,579.2 |          +92.3 |            0 |         1 |      90,904 |
| Total          |         |  1,672 | 7,955,767.7 |                |              |           |  56,719,879 |

Every unit meets 333 MHz within the shares of Section 6.1, with no
unconstrained endpoint. The worst setup path of each unit, read from its
`build/synth/full/<unit>.timing.rpt`, is listed below.

| Unit           | Worst setup path                                                                 |
|----------------|----------------------------------------------------------------------------------|
| `elh_in_port`  | `row_crd_i` through the freed counts into the registered room of the row credits |
| `elh_sub`      | `in_valid_i` straight through to `rowbuf_clk_on_o`                                |
| `elh_col`      | `vc_credit_ok_i` straight through to `grant_valid_o`                              |
| `elh_out_port` | `col_flits_i` straight through to `queue_o`                                       |
| `elh_row`      | Row bus flit register through the tile decode to `tile_early_o`                  |
| `elh_csr`      | PSEL into the bridge's read-data register, on `pclk`                             |
| `elh_pwr`      | `pwr_cfg_i` into the idle counters of the sleep logic                            |
| `elh_err`      | `event_i` through the lowest-port pick into the registered corrected-error pick  |
| `elh_status`   | `commit_i` through the port decode and the population count into the add registers |

The read pick of `elh_in_port` over 64 queues keeps +1016.0 ps from the
queue head registers to the bank RAMs, and the worst path from those
registers keeps +812.3 ps into the row credits (`report_checks -from
u_queue.head_q*` in OpenSTA on the netlist of `make synth`), because each
queue holds the next pointer and front of its head in flops. That path lies inside the unit, so the boundary shares do not touch
it. At the mid preset, `make synth UNIT=<unit> PRESET=mid` on this RTL under
the constraints before the shares of Section 6.1 gave 124,322 cells, 17,219.7 um2 and +627.2 ps for `elh_col`, and 122,172
cells with 26 macros, 25,017.3 um2 and +668.6 ps for `elh_in_port`.

The 26 macros of `elh_in_port` are 24 `fakeram7_128x64` for the data and route
RAMs of its four banks and two `fakeram_512x8` for the group tables. Its link
array is declared per bank (2,208 bits each) to stay within the memory limit.
The counters of `elh_csr` sit in eight `fakeram7_128x64`, two words of 512
bits for each port.

The eight units other than `elh_csr` ran five at a time on an 8-core machine
and were done after 43 minutes, `elh_in_port` and `elh_sub` last, nearly all
of it in the Yosys step.

### 6.4 Layout

The whole mid-preset top cannot be laid out in one run on a 24 GB machine, so
`make pnr` lays out the units one by one with the stock flow and the
configuration and SDC of `make synth`. It checks that every net is routed,
that no DRC violation is left and that no setup or hold slack is negative at
WC or BC (`syn/pnr_check.tcl`). It also runs the reset test of the test plan,
section 10, on the synthesized and the routed netlist. Units listed in
`PNR_REDUCED` are laid out at the formal preset, for the reasons below.

| Unit          | Reason                                                                                                                                          |
|---------------|-------------------------------------------------------------------------------------------------------------------------------------------------|
| `elh_in_port` | Past 40,000 cells at the mid preset, chosen from its full-preset size (Section 6.3)                                                             |
| `elh_sub`     | Past 40,000 cells at the mid preset, chosen from its full-preset size (Section 6.3)                                                             |
| `elh_col`     | 124,322 cells at the mid preset (`make synth UNIT=elh_col PRESET=mid`)                                                                          |
| `elh_row`     | 19,021 cells at the mid preset, 29,394 with the hold buffers of its 5,786 pins, and its detailed routing held 14.0 GB at half of its first pass |

`make gate-top`, run last, synthesizes the whole formal-preset top with
256-bit flits (`syn/elh_gate_top.sv`) and runs the top-level test `pairs`
with seed 1 on its netlist in Verilator, where it passes. Synthesis keeps the
hierarchy, because Verilator's inlining of a flat netlist of this size did not
finish. Units with identical gates are merged (`syn/gate_dedup.py`) and Yosys
inlines the PDK's combinational cells and plain flops into each unit, which
the model keeps out of line (`syn/gate_top.vlt`). Flops with asynchronous set
or reset and the clock gates stay cells. The testbench's row credit checker,
which reads RTL internals, is left out of this model. A copy of the netlist
with the D input of one output flit flop tied low failed the test when that
check was made on an earlier release. The figures below were measured on
this RTL with 2 jobs under an 8 GB address-space limit, beside the layout of
`elh_csr` and testbench runs on an 8-core machine. The largest process held
6.1 GB.

| Step                                 | Time     |
|--------------------------------------|---------:|
| Synthesis, 766,719 cells             |   1597 s |
| Merge and cell inlining              |    191 s |
| Model build                          |    829 s |
| Test `pairs`, seed 1, PASS           |     58 s |
| Whole target                         |   45 min |

Hold is repaired to zero slack at clock tree synthesis and to a margin on
global-route parasitics (`ELH_GRT_HOLD_MARGIN`, `syn/grt_hold.tcl`) of 10
ps, or more where detailed routing took more than that off the fast corner
(15 ps in `elh_err` and `elh_out_port`, 20 ps in `elh_col`, `elh_in_port`
and `elh_status`, 25 ps in `elh_csr`). The worst hold paths are short flop-to-flop and
input-to-flop paths at BC, where the 50 ps clock uncertainty also applies.

Every row below was measured by `make pnr UNIT=<unit>` on this RTL under the
constraints of Section 6.1, with one to four units side by side on an
8-core machine with 24 GB and `NUM_CORES` of 2 to 8. Run time is the sum of
the flow's stage times of the run that gave the layout, and peak memory is
that of its largest stage. Setup slacks include the reference latency that
the layout check gives back to a path straight through the unit (Section
6.1). The reset test column gives the verdict on the synthesized and on the
routed netlist. Cells leave out fill and tap cells.

| Unit           | Preset |  Cells | Area (um2) | Setup WC and BC (ps) | Hold WC and BC (ps)  | Reset test    | Run time | Peak memory |
|----------------|--------|-------:|-----------:|----------------------|----------------------|---------------|---------:|------------:|
| `elh_in_port`  | formal | 59,398 |    7,366.1 | +83.9 and +1071.7    | +23.9 and +7.4       | PASS, PASS    |  120 min |     16.9 GB |
| `elh_sub`      | formal | 26,776 |    3,362.9 | +126.6 and +219.4    | +55.1 and +2.9       | PASS, PASS    |   71 min |      8.2 GB |
| `elh_col`      | formal | 27,765 |    3,392.3 | +237.3 and +524.0    | +25.5 and +10.0      | PASS, PASS    |  100 min |      7.7 GB |
| `elh_row`      | formal |  4,454 |      526.8 | +226.4 and +430.2    | +43.0 and +0.1       | PASS, PASS    |   12 min |      2.7 GB |
| `elh_out_port` | mid    |  9,816 |    1,245.5 | +32.6 and +226.9     | +40.9 and +5.1       | PASS, PASS    |   26 min |      3.1 GB |
| `elh_csr`      | mid    | 41,744 |    6,378.2 | +7.9 and +172.6      | +29.8 and +6.4       | PASS, PASS    |   87 min |     13.1 GB |
| `elh_pwr`      | mid    | 11,055 |    1,369.6 | +9.0 and +189.5      | +39.2 and +1.0       | PASS, PASS    |   27 min |      3.8 GB |
| `elh_err`      | mid    | 14,783 |    1,867.6 | +262.3 and +460.9    | +31.6 and +4.3       | PASS, PASS    |   34 min |      4.5 GB |
| `elh_status`   | mid    | 22,390 |    2,492.0 | +40.7 and +559.9     | +29.6 and +6.8       | PASS, PASS    |   57 min |      5.8 GB |

Every unit passes every check. The worst setup path of `elh_csr` at WC is
on `pclk`, from PSEL into the bridge's read-data register (+7.9 ps), and the
next is that register to PRDATA (+8.7 ps), through the buffers that hold the
output for 100 ps. PREADY, PSLVERR and PRDATA are registers, so no path runs
from an APB input to an APB output. Its worst hold path at BC runs from a
counter flop into the write data of a counter RAM, whose hold time is 50 ps
(+6.4 ps). No layout
of this design has used an ECO or metal-change script, so the tree holds
none.

`elh_in_port` reached its row with a 20 ps margin and a 35 % hold-buffer
limit, after a 15 ps margin ended at -0.3 ps, and `elh_csr` with a 25 ps
margin and a 35 % limit, after a 15 ps margin ended at -4.3 ps. The input
port ran with `NUM_CORES` of 2 or 3 up to global routing and 7 or 8 in
detailed routing, which then held 16.9 GB, beside one other layout or the
netlist test. `elh_csr` ran with `NUM_CORES` of 8 beside `make gate-top`
and testbench runs, and its hold repair on global-route parasitics took 45
of its 87 minutes. The status network, the error block and the output port reached their
rows in a second run with a larger margin, and the output port in a third,
after a 20 ps margin ran out of hold buffers.

### 6.5 Continuous integration time

`.ci/run` installs its tools, runs `make -k -j N lint-units elab` and then
`make -k -j N mutants test coverage formal` with N the number of cores,
building the main top-level model on half of them, giving the formal tasks
half of them and running the mutants and formal tasks at a lower priority,
and ends with its wall time, CPU time and test totals. The testbench's largest
generated file is compiled alone at -O0 instead of inside a group at -Og, and
the longest formal tasks start first.

Every model is compiled through ccache, which `.ci/run` installs. The cache is
placed in `build/ccache` and is shared by `make test` and `make mutants`, so
it lasts one clean run. The mutants are built with the coverage flags of
`make test` and its flags for generated files past 8 MB, which makes the
clean build of each unit testbench the same compiles as its unit model, and
those files are compiled once for both targets. The Verilator runtime is compiled once for all models of the same flags. The
slow precompiled header of a unit model waits for the fast one and is then
taken from the cache, because gcc writes a different image on every run and
the objects built on it would otherwise miss.

The run was timed in a fresh clone with an empty `HOME` on the revisions and
cores below.

| Revision                                   | Cores                     | Wall time    | CPU time   | Result                               |
|--------------------------------------------|---------------------------|--------------|------------|--------------------------------------|
| this RTL                                   | 8, nothing else running   | 43 min 49 s  | 4 h 35 min | 293 passed, 0 failed, 4 known issues |
| this RTL                                   | 2 (`taskset -c 0,1`)      | 205 min 35 s | 6 h 48 min | 293 passed, 0 failed, 4 known issues |
| the bridge before its registered outputs   | 8, see below              | 82 min 52 s  | 7 h 27 min | 293 passed, 0 failed, 4 known issues |
| release 1.0                                | 8, nothing else running   | 23 min 23 s  | 2 h 48 min | 231 passed, 0 failed, 4 known issues |
| the release before                         | 8, beside one full test   | 30 min 43 s  | 3 h 45 min | 231 passed, 0 failed, 4 known issues |
| an earlier release                         | 8, nothing else running   | 26 min 34 s  | 3 h 27 min | 218 passed, 0 failed, 3 known issues |
| an earlier release, first run              | 6, beside a layout        | 44 min 54 s  | 3 h 13 min | 218 passed, 0 failed, 3 known issues |
| before the cost broadcast and the priority | 2 (`taskset -c 0,1`)      | 79 min 55 s  | 2 h 39 min | 195 passed, 0 failed, 3 known issues |

The run of this RTL passed every test, mutant and formal task. Its coverage
step failed on one exclusion pattern that no longer matched the renamed
state step of the bridge. With the pattern mended, the coverage report run
again on the data of that run passes (2,669/2,701 lines, 777/788 branches,
22/22 cover points). Its run on two cores, after that mend, passed every
test, coverage and every formal task, but its mutant step failed: the top
tests mark_ramp seed 105 and mark_zero seed 102, which take 204 s and 91 s
in its own `make test`, ran past the 900 s limit of `dv/mutants/run.sh`
without a mutant at the lower priority beside the formal tasks, so m081 and
m082 were not run. The other 71 rows were killed and the 2 waived rows
survived. The run of the bridge before its registered outputs
ran alone for 51 minutes and then beside the detailed routing of `elh_csr`.
