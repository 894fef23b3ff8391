..
   ===========================================================================
   test_plan.rst : testbenches, tests and planned cases
   ===========================================================================

######################################
Elpasolite-HRR Test Plan
######################################

1. Approach
===========

Every testbench is self-checking SystemVerilog run in Verilator with
assertions on, from random initial state, on fixed seeds. Expected values
come from models written from the interface specification, never from the
design. A test prints one verdict line (PASS or FAIL) and a cycle watchdog
ends a hung run with FAIL. ``make test`` builds every testbench on the mid
preset and runs every test listed beside it; ``make measure`` runs the
performance tests on the full preset.

The top-level testbench holds one link model per port (credit loop against a
384-flit far buffer, cable delay up to 170 cycles each way, line-rate pacing,
programmable drain rate, the sleep handshake), a traffic generator, an APB4
driver that takes its register offsets from the C register header, the
transaction-level reference model and the scoreboard. At the end of every
top-level test each packet has arrived exactly once, whole and uninterleaved
on its VC, or has been dropped or poisoned as the model says, and every
credit loop is back at its reset value.

The adaptive choice depends on backlogs and hints that the pins do not show,
so the model checks legality rather than the port taken. For each head flit
it checks the following against one table version that may apply at the
time the header was taken.

* An ineligible packet leaves on exactly its minimal port and VC, with only
  the nonmin bit rewritten where its intermediate group is the own group.
* A packet that leaves with nonmin newly set must be eligible. Its
  inter_group must differ from the own and destination groups, and the port
  must be the group-table entry of that group or a global port whose far
  group it is. Its level is the input level plus one on a global port, plus
  one more from a local port onto a local port.
* The class is kept and the level never falls.
* Two ordered packets that enter on the same port and VC and leave on the
  same port leave in order. The same is checked for every packet, as the
  specification owes it to every packet. The plusarg
  ``+order_ordered_only`` limits the check to ordered packets, for diagnosis
  only; no listed test uses it.

A build without non-minimal routing, a BUILD register without bit 0, or the
plusarg ``+expect_minimal`` makes every packet take exactly its minimal port.
The testbench can override the neighbour hint of any port, which the
adaptive tests use to steer the choice.

2. Testbenches
==============

The testbenches below are run by ``make test``.

.. table:: Table 1. Testbenches

   ===========  =================================  =====================================================
   Testbench    Design under test                  Tests
   ===========  =================================  =====================================================
   ram_1p       elh_ram_1p                         read after write, hold, hooks, shutdown, wake, random
   secded       elh_secded_enc, elh_secded_dec     every single-bit error, sampled double-bit errors,
                                                   triple errors never silent
   arb          elh_arb_rr, elh_arb_age            round-robin fairness, age order with wrap-around, ties
   sync         elh_sync, elh_rst_sync,            synchronizer delay, reset release, gated clock
                elh_clk_gate
   vc_buf       elh_vc_buf, elh_credit_mirror      lists against a queue model and the credit rule,
                                                   fill, single VC, clock gating
   in_port      elh_in_port, elh_route             random traffic, every error case, one bank awake,
                                                   buffer one entry from full, ECC, swap, sweep, reset,
                                                   latency
   sub          elh_row, elh_sub                   random traffic, hot VC, stream, the four-packet
                                                   deadlock case, latency
   output       elh_col, elh_out_port              random traffic, stream, one VC, backpressure,
                                                   sleep gating, queued VCs, latency
   csr          elh_csr, elh_apb_bridge            reset values, access errors, waits on copy busy,
                                                   table read, core reset in an access, APB reset in an
                                                   access, abandoned write after an APB reset
   err          elh_err                            see Table 5
   top          elh_top                            see Table 2
   ===========  =================================  =====================================================

3. Top-Level Tests
==================

The top-level tests run on the mid preset in ``make test``, and the
measurements on the full preset in ``make measure``.

.. table:: Table 2. Top-level tests

   ================  =========================================================================
   Test              Checks
   ================  =========================================================================
   regs              register map against the C header, reset values, access errors
   pairs             one packet between every pair of port roles
   random            uniform traffic on every VC with backpressure and long cables, then
                     every counter of every port against the scoreboard
   route_miss        packets to invalid entries are dropped, credits come home
   malformed         each malformed header kind is dropped
   overlong          a ten-flit packet leaves as nine flits with a poisoned tail
   swap_flow         a table swap between two packets of one flow
   swap_traffic      two single-entry updates, each followed by a swap, under traffic
   core_reset        core reset in mid-traffic, a packet in the first cycle after the sweep
   apb_reset         APB reset in mid-access, an access in the first cycle after it
   apb_reset_copy    APB reset while a table write waits for the background copy
   deadlock          the four-packet case of two input levels meeting on one output VC
   ecc               single-bit and double-bit errors on a header, a middle flit, a last flit,
                     and a last flit followed by the next packet on the same VC
   err_regs          error registers and counters: reset values, fields, refused writes,
                     reserved space, a high word read before any low word
   ecc_traffic       use case 6: a group entry rewritten and swapped in each of six rounds
                     under line-rate traffic, with a single-bit or double-bit error placed
                     in a held packet each round. Packets arrive intact or end in a
                     poisoned tail, cause bits, captures and ECC counters match the faults
   ecc_header        a double-bit error on a header gives the rebuilt one-flit packet,
                     DBE_CAPTURE and the counter; irq follows the enable and the clear,
                     and the next event is captured again
   route_capture     route misses and level errors among traffic on every VC: the first
                     is captured with its port and destination, counters match, other
                     packets are delivered, and a level error is captured after a clear
   watchdog          a VC left without credits fires once within the bound, with
                     WD_CAPTURE; a limit of 0 fires nothing
   watchdog_sleep    review case DR10: VCs waiting for wakes of 300 cycles with a bound
                     of 96 raise nothing, and the same settings fire on an awake stall
   err_resets        core reset and APB reset alone in mid-traffic, each followed at once
                     by accesses to IRQ_STATUS and a counter. The core reset clears status,
                     captures, enable and counters, the APB reset leaves them
   latency           zero-load latency of every port pair, at most 18 cycles
   latency_sample    zero-load latency on the full preset (make measure)
   latency_nonmin    zero-load latency of diverted packets, at most 20 cycles, for every pair
                     of an endpoint or local input and a local or global output (``+pairs``
                     takes a random sample, 24 pairs in make measure). ADAPT and the hints
                     make each flow divert exactly when its target port is offered
   latency_paced     case C3 of the design review: trains of eight 9-flit packets at line
                     rate from each endpoint and local port, each train started with one
                     input-buffer bank awake. Minimal at most 18, diverted at most 20 cycles
   throughput4       accepted throughput with 4-flit packets at line rate (make measure)
   throughput9       accepted throughput with 9-flit packets at line rate (make measure)
   throughput4_long  as throughput4 with 170-cycle cables (make measure)
   throughput9_long  as throughput9 with 170-cycle cables (make measure)
   congestion        use case 2: two thirds of the packets of every endpoint, local and spare
                     port go to one remote group, whose global port drains at a quarter of
                     line rate, and global ports send to the own group, so half of all
                     packets are hot. 4-flit packets, 2 % of them ordered, 170-cycle cables.
                     Accepted throughput at least 80 % of offered over 4,000 cycles after
                     3,000 cycles of warm-up
   nonmin_full       every VC that a diverted packet could take is filled exactly to its
                     credit limit while the minimal port drains at a quarter of line rate.
                     Eligible packets leave on the minimal port or wait. After the drains
                     are restored every packet is delivered
   swap_nonmin       a table swap between two packets of one eligible flow, and a stream
                     across a swap back, with the minimal ports' hints high so that the flow
                     takes its candidates. Every packet matches one table version
   hint_move         an eligible flow with every hint at 0 takes its minimal port, leaves it
                     for other legal ports when that idle port's hint is 7 (at most half stay),
                     and returns to it when the hint falls back to 0
   group_ends        own group 0 with destination group 512, own group 512 with destinations
                     0 and 511 (the first and last group-table entries), sent from every port
                     of the last tile row on VC 4 and VC 0, each delivered within 500 cycles
   ================  =========================================================================

The counters are compared with counts kept by the testbench: the flits and
head flits at the ingress and egress pins, the entries into and cycles of
the asleep state from the power state signals, the drops and non-minimal
routes of the reference model and the faults placed by the test. Every
counter is read low word first. A snapshot may be taken in any cycle of the
low-word access, so the read must lie between the counts before and after
that access.

The watchdog event must reach ``irq`` between limit times 2^shift and
(limit + 1) times 2^shift cycles after the last flit of the stalled VC at
the egress pins, with 8 cycles of slack on each side for the egress FIFO and
the flops between the event and the pin. The tests use limit 3 with shift
6, and limit 2 with shift 5.

The random test draws each cable delay from 1 to 170 cycles, with at least
one cable at 170 cycles in each direction. The congestion test writes every
group-table entry on the mid preset. On the full preset it uses ``+fill=96``,
the entries of the normal table plan, because the table writes would
otherwise exceed the time limit of a run. The tests nonmin_full,
swap_nonmin, hint_move, group_ends and latency_paced run on the mid preset
only.

3.1 Reduced builds
------------------

Each reduced build runs its own list from ``dv/top``. The lists are run with
``dv/run_tests.sh --define ELH_NO_NONMIN --list tests_no_nonmin.txt dv/top``
and likewise for the others.

.. table:: Table 3. Reduced-build lists

   ======================  ==================  =============================================
   Build                   List                Tests
   ======================  ==================  =============================================
   ``ELH_NO_NONMIN``       tests_no_nonmin     regs, pairs and random, with every packet on
                                               exactly its minimal port (``+expect_minimal``)
   ``ELH_NO_SLEEP``        tests_no_sleep      regs, pairs, random, no_sleep
   ``ELH_NO_COUNTERS``     tests_no_counters   no_counters (BUILD bit 2 reads 0 and every
                                               counter access completes with PSLVERR)
                                               and random
   ======================  ==================  =============================================

4. Power Tests
==============

The power tests below run on the mid preset in ``make test``. The link model
of every port answers sleep requests after an entry time E and wakes after a
wake time W, both drawn per port, and checks the handshake rules of the
specification at the pins. A test may set a new W while a lane sleeps. The
wake then uses the W in force when the request falls, and the wait bound is
checked against that W. Bank and clock-enable figures are read through the
power state signals of the specification's test hooks. The power tests wire
the router as a dragonfly (Section 11.3 of the specification), with the
global ports in classes 15 down, and print the role plan on MEASURE lines.

.. table:: Table 4. Top-level power tests

   ==============  ===========================================================================
   Test            Checks
   ==============  ===========================================================================
   power_regs      PWR reset values from the register map, a PWR_IDLE write and read-back
   idle_sleep      every used port asks to sleep between the idle time and the idle time plus
                   64 cycles after its last flit, and wakes within W plus 64 cycles
   sleep_race      a header in the cycle the request rises and one cycle later, E of 200:
                   the wait stays within W plus 64
   wake_in_entry   headers 1, 100 and 196 cycles into an entry of 200 cycles: the wait stays
                   within W plus 64
   column_wake     two sleeping ports of one tile column, three ordered nine-flit packets on
                   one input VC: the last packet waits at most W plus 64
   load_step       a step from 10 % load to line rate: shed ports are awake within the
                   windows of the classes shed plus W plus 64
   wake_random     bursty traffic with random E and W and cables of 20 to 170 cycles: the
                   wait bound, no loss, no flit while a lane sleeps
   low_load        use case 3 with transit packets on global ports: bank-cycles in shutdown at
                   least 60 %, row-buffer clock enables off at least 50 %, on average at most
                   half of the global ports awake, delivered equals offered. A second run
                   turns local ports into global ones until eight are global
                   (``+global_ports=8``)
   shed_classes    global ports in classes 15, 14, 14 and 13: shedding stops after class 15
                   with three ports unshed, and goes on to the minimum once the class is split
   no_sleep        a build without port sleep never raises a sleep request
   ==============  ===========================================================================

The in_port bench holds the bank power cases: bank_margin (review case R1),
bank_return (R5), bank_power (bank-cycles in shutdown at 10 % load) and
read_rate. The pwr bench checks elh_pwr against a cycle model of its
slices and consolidation.

5. Error Block Tests
====================

The err bench checks ``elh_err`` on the mid preset against a cycle model of
Section 9 of the specification. Every cycle the cause bits, the four
captures and ``irq`` are compared with the model. The phase of the watchdog
tick cannot be seen at the pins, so the model keeps every phase as a
hypothesis and drops those that the status contradicts. A test fails when
none is left. The first tick of a stall arms the count without raising it,
which gives the time window of Section 9.2. A tick while the port sleeps may
or may not arm it, and the model keeps both readings.

The block takes its events one cycle late and its VC and sleep inputs two
cycles late, and the model applies the same stages. The explicit window
checks allow these 2 cycles beyond (limit + 1) times 2^shift. New watchdog
settings are written with every VC idle for 4 cycles before and after the
write, except in the test of a settings change, which checks only the window
from the write.

.. table:: Table 5. Error block tests

   ========  ===========================================================================
   Test      Checks
   ========  ===========================================================================
   watchdog  single stalls on random ports and VCs with limits 1 to 7 and shifts 0 to 8
             inside the time window, one event a stall, a new event after a move. VCs
             that move or leave the head never fire. A stall held in each sleep state
             does not count, and short awake spells add up. Simultaneous stalls capture
             the lowest port. Limit 0 never fires, a change of limit or shift restarts
             the count and an enable write does not. Random stalls and sleeps follow
   captures  dense and sparse events from every port, many ports in one cycle, random
             clears. Every cause bit and capture, the lowest port, clear over set
   irq       enable masks and clears changing every few cycles with sparse events and
             watchdog stalls: ``irq`` follows the status and the enable one cycle later
   random    events, clears, enables, stalls, sleeps and watchdog settings mixed, with a
             core reset in mid-test under traffic (two seeds)
   ========  ===========================================================================

Mutants m041 and m042 of ``dv/mutants/mutants.tsv`` are run by the watchdog
test of this bench, which builds in about a minute.


6. Coverage
===========

``make test`` builds every model with Verilator line coverage
(``--coverage-line``) and the cover properties of the testbench
(``--coverage-user``), and every passed test writes its own data file beside
its log. ``make coverage`` depends on ``make test`` and only merges these files
with ``verilator_coverage`` and checks them (``dv/coverage/report.py``), so no
simulation runs twice. Testbench code carries no line points
(``dv/coverage/scope.vlt``).

The figures cover the files under ``rtl/`` and are taken over every model of
``make test``: the unit testbenches, the mid-preset top level and the three
reduced builds. A line or branch counts as hit when any test of any model hits
it, so code that only a reduced build contains is measured by that build's own
list. Code that no model of ``make test`` contains, such as the macro mapping
under ``SYNTHESIS`` or branches that only the full preset takes, carries no
points and is not in the figures.

* A line is a source line named by a line or branch point of Verilator. It is
  hit when one of those points is hit.
* A branch is a branch point of Verilator: each arm of an ``if``, the implicit
  ``else`` included, and each side of a conditional operator. Case items are
  counted as lines only.

``make coverage`` prints the lines and branches of every RTL file and the
totals, then every cover point as HIT or MISS with its count. It fails when the
total of lines or of branches is under 90 %, when a cover point is missed or
absent from the data, when a passed test left no data file, when a list and
its results differ in length, and on an unparsed line of a data file or of
the exclusions. A failed test ends at ``$fatal`` and writes no data, so it is
named in the report and adds nothing to the figures. Annotated sources are
written to ``build/coverage/annotated`` and the missed points to
``build/coverage/missed.txt``.

6.1 Exclusions
--------------

Exclusions are listed in ``dv/coverage/exclusions.txt``, one a line, each with
its reason. A line names a file, or a pattern of files, and a source line or a
block from a first to a last line, and every point on those lines is left out.
An exclusion that matches no source line or no point fails ``make coverage``.
Only two kinds of code are left out:

* assertion code, which is the section under the ruled ``Assertions`` title
  at the end of every module. Its logic only feeds the concurrent assertions,
  and its failure arms run only when an assertion fires.
* code that cannot be reached in simulation, each line with the reason why.
  These are two defaults of state machines whose unused encodings are never
  assigned, a clamp and a tree leaf that no preset can reach, and the
  constant functions that run at elaboration to set a parameter and are never
  called while a model runs.

Code of a reduced build is never excluded, because that build's own model
measures it.

6.2 Cover points
----------------

The cover properties sit in ``dv/top/tb_cover.svh``. Each is written at the
top-level pins, read through the reference model where a packet's output
port, table version or fault is needed. The first six cover the five corner
cases of the requirements, the sleep race at two offsets, and each point names
the test that aims at it.

.. table:: Table 6. Cover points

   =================  ================================================================  ==============
   Cover point        Event                                                             Aimed at by
   =================  ================================================================  ==============
   c_sleep_race_same  a header is taken in the cycle that ``out_sleep_req`` of the      sleep_race
                      port it leaves on rises
   c_sleep_race_next  as above, one cycle after the rise                                sleep_race
   c_swap_flow        two consecutive packets of one flow (input port, input VC and     swap_flow
                      destination) leave on different ports, and a table swap ended
                      between the times their headers were taken
   c_nonmin_full      an eligible packet waits while its minimal VC has no credit and   nonmin_full
                      every VC that a diverted route of it could take has none either,
                      by the credit rule over the flits sent and credits returned at
                      the pins
   c_wake_in_entry    a header is taken while the request of the port it leaves on is   wake_in_entry
                      high and its acknowledge has not risen, two or more cycles after
                      the request rose
   c_ecc_header       a header with a double-bit error leaves as a one-flit packet      ecc_header
                      with a poisoned tail
   c_ecc_single       a packet with a single-bit error leaves                           ecc
   c_ecc_data         a packet with a double-bit error on a data flit leaves            ecc
   c_overlong         a packet of more than nine flits leaves                           overlong
   c_malformed        a malformed header is taken                                       malformed
   c_route_miss       a header is taken whose destination misses in the tables          route_miss
   c_diverted         a packet leaves on a non-minimal route                            latency_nonmin
   c_level_raise      a packet leaves on a higher VC level than it arrived on           pairs
   c_withdraw         ``out_sleep_req`` falls before ``out_sleep_ack`` rose             sleep_race
   c_ack_at_fall      ``out_sleep_ack`` rises in the cycle ``out_sleep_req`` falls      wake_random
   c_wake_asleep      ``out_sleep_req`` falls while ``out_sleep_ack`` is high           idle_sleep
   c_core_reset       core reset while a header is taken and not yet delivered          core_reset
   c_apb_reset        APB reset while ``PSEL`` is high                                  apb_reset
   c_irq              ``irq`` rises                                                     err_regs
   =================  ================================================================  ==============

6.3 Results
-----------

The figures below were measured on this release by the two steps of
``make coverage``, run as separate invocations on three cores:
``dv/run_tests.sh --coverage`` over the mid-preset top level and every unit
testbench, the same over each reduced build with its own list, and then
``dv/coverage/report.py``. They take 174 data files from 174 passed tests.
The three tests listed as known issues (congestion, latency_paced and the
in_port test bank_return) fail and add no data. Eleven exclusions apply, and
every cover point of Table 6 is hit. The table gives the totals and every file
under 90 %.

.. table:: Table 7. Coverage over ``rtl/``

   ====================  ==================  ==================
   Scope                 Lines               Branches
   ====================  ==================  ==================
   Total, target 90 %    1,927 of 1,928,     534 of 540,
                         99.9 %              98.9 %
   ``elh_adapt.sv``      12 of 13, 92.3 %    7 of 8, 87.5 %
   ====================  ==================  ==================

The branch missed in ``elh_adapt.sv`` is the wake-time cost of a sleeping or
shed port (``return wake`` in ``port_cost``). The adapt bench takes it, as its
sleeping-candidate case shows, and the function's block count exceeds the
count of the other arm by 392,882, but Verilator counts no hit on that arm,
whose only statement returns from the function. It is reported, not
excluded. The other five missed branches are the
else arm of ``access_phase`` in the respond state of ``elh_apb_bridge``, the
early return of the counter preload hook of ``elh_cnt``, a consolidation
window below the minimum and an idle count at its ceiling in ``elh_pwr``, and
a bank margin below its floor in ``elh_pwr_bank``. Continuous assignments
without a conditional operator carry no point, so they are not in the
figures.
