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
assertions on, from random initial state, on fixed seeds. The Verilator seed
is fixed too, so a run can be repeated exactly. Expected values come from
models written from the Elpasolite-HRR Interface Specification (the
specification below), never from the design. ``make test`` builds every
testbench on the mid preset and runs every test listed beside it, and
``make measure`` runs the performance tests on the full preset.

Every test prints one verdict line, ``PASS <test>`` or
``FAIL <test>: <reason>``, and a cycle watchdog ends a hung run with FAIL. A
test without a verdict line counts as failed, as does a test that runs past
the time limit (900 s, or six hours in ``make measure``). A failing test can
be listed in ``dv/known_issues.txt`` with its reason, and is then reported as
KNOWN without failing ``make test``. The top-level testbench prints its
measured figures on lines that start with ``MEASURE``.

The top-level testbench holds one link model per port (credit loop against a
384-flit far buffer, cable delay up to 170 cycles each way, line-rate pacing,
programmable drain rate, the sleep handshake), a traffic generator, an APB4
driver that takes its register offsets from the C register header (the
offsets inside the error block are typed into the error tests and checked
against the header by the csr unit bench), the transaction-level reference
model and the scoreboard. At the end of every
top-level test each packet has arrived exactly once, whole and uninterleaved
on its VC, or has been dropped or poisoned as the model says, and every
credit loop is back at its reset value. COMMIT of every used port must then
read a count of 0, at the end of every test and at every point where a test
waits for the router to drain, including the error tests, so a committed
count that drifts is caught where it happens.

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
adaptive tests use to steer the choice. A test can also make a link model
send one flit on a VC whose credit rule allows no entry, once the port has
settled so that the sender's credit count equals the buffer's occupancy. The
reference model then expects the drop of the specification's error table.
The link model sends a random hint every 50 cycles, or, in the congestion
test, the hint its far router would send (Section 5.1). The tests of Section 5 check the port that each probe
packet takes against the cost rule of the specification.

2. Testbenches
==============

The testbenches below are run by ``make test``. Each testbench is compiled
once for each set of defines, and every test of its list runs on that model.
The units of the switch take no instance index as a parameter, so that
``dv/common/shared_code.vlt`` can compile the code of their many identical
instances once.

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
                                                   latency, cut-through (Table 1a), status timing of
                                                   the choice (Table 1c), queues per VC and column
                                                   and the queue scan (Table 1d)
   sub          elh_row, elh_sub                   random traffic, hot VC, stream, the four-packet
                                                   deadlock case, latency, a list head held by column
                                                   credits and passed by packets of its VC
   output       elh_col, elh_out_port              random traffic, stream, one VC, backpressure,
                                                   sleep gating, queued VCs, latency
   adapt        elh_status, elh_adapt, elh_route   cost and choice cases for the reset settings and
                                                   the largest sums, hold on a sleeping port, restore
                                                   requests, random choices against a model, candidates,
                                                   cost fields and their timing (Table 1c)
   pwr          elh_pwr                            see Section 4
   csr          elh_csr, elh_csr_table,            reset values, access errors, waits on copy busy,
                elh_apb_bridge                     table read, core reset in an access, APB reset in an
                                                   access, abandoned write after an APB reset
   err          elh_err                            see Table 7
   top          elh_top                            see Table 2
   ===========  =================================  =====================================================

The cut-through cases of the in_port bench are listed in the table below.
Their expected flits come from the same order model as every in_port test,
and the timing checks come from the cut-through rules of the specification.

.. table:: Table 1a. Cut-through tests of the in_port bench

   ===========  ===========================================================================
   Test         Case and check
   ===========  ===========================================================================
   cut_refill   64 rounds in which the row credits of one VC toward one column are used
                up, a packet of 1 to 4 flits is queued behind them, the credits are
                released (and at times withheld again) and the next packet arrives after
                a gap of 0 to 7 cycles, half the rounds with three banks awake. The flits
                of the VC must reach the link stage in the cycle of a grant of their
                queue and cut through one and two cycles after it, and none may cut
                through beside a grant
   new_column   a head and a body back to back toward a column other than the previous
                packet's. With one credit left toward the new column the body must wait,
                and with the old column out of credits both must leave on consecutive
                cycles
   cut_held     a head queued for want of a row credit toward one column, then a one-flit
                packet of another VC toward that column and one toward another column.
                The first must be read from the buffer (condition 6) and the second must
                cut through in 5 cycles
   dbe_cut      a double-bit error on the last buffered flit of a packet, with the next
                flit arriving 0 to 15 cycles after the credits are released, with one and
                with three banks awake. At least one flit must be squashed after cutting
                through, and the next packet must arrive whole
   reset_train  core reset 0 to 7 cycles after a head of a line-rate train is taken, then
                random traffic. No credit or flit from before the reset may appear
   discard_cut  a double-bit error on the flit before the tail of a packet, with the tail
                read right behind it in 12 rounds and arriving 0 to 7 cycles after the
                credits are released in 16 more, with one and with three banks awake.
                Every buffered tail and at least one late tail that cut through must be
                squashed. The next packet into the emptied queue and one toward another
                column of the VC must then put every flit on the row bus 5 cycles after
                its ingress
   ===========  ===========================================================================

The order model owes the flits of each input VC and tile column in arrival
order. A packet belongs to the column of its first flit on the row bus, which
for a head that may divert is known only from that flit. A head that cut
through, or whose tail had not reached the link stage when it was granted,
fails the model when an older flit of its VC is still owed. The tests of the
queues per VC and column are listed in the table below. The bench holds the
row credits of one VC toward one column without holding the other VCs.

.. table:: Table 1d. Column-queue tests of the in_port bench

   ===========  ===========================================================================
   Test         Case and check
   ===========  ===========================================================================
   col_block    the row credits of one VC toward one column are held with 13 flits
                queued behind them, and 28 packets of 9 flits of that VC for the other
                columns are released, once each with row credits returned 1, 7 and 1
                to 7 cycles after their flits. The other columns must take at least
                0.98 flit per cycle over 150 cycles while their backlog lasts, and no
                flit may leave for the held column
   alternate    12 rounds of two whole packets of one VC in two column queues, read
                flit by flit in turn as one row credit is returned to each column in
                turn. Each flit must leave within 40 cycles of its credit with the
                output port, output VC and framing of its own packet. In every second
                round the second packet goes to a global port one level up
   dbe_other    12 rounds of a double-bit error on a body flit while the scheduler
                alternates with another queue of the VC, whose flit must be in the
                decode stage in the squash cycle of every round and be delivered. Then
                32 rounds in which the next flit of an open failing packet arrives 0 to
                7 cycles after the release, with one and three banks awake, and the next
                packets of both queues follow its tail. The flit behind the failing
                flit is a body flit in half the rounds and the tail in the others, and
                in each half at least one round must put it in the link stage in the
                decode cycle of the failing flit. Only the failing packet's later flits
                may be missing, with exact link credits, row credits, commits and
                releases
   vc_full      every queue of one VC holds flits and the VC's link credits are used up
                with an open packet. A flit of the VC without a credit is dropped once,
                and a flit of another VC leaves. The open packet's column drains up to
                the open packet, which must stay until its tail is taken and then pass
                the older packets. After a refill to the credit limit each held column
                is released alone and must drain while the others keep every flit
   bank_queues  4 rounds of three held queues under low load, a burst into two more held
                queues that wakes a bank, the burst queues drained so that their bank
                shuts down, then a second burst with the first queues released in turn.
                At most one bank may shut down in a cycle and none as a bank wakes, a
                bank must wake within 4 cycles of the free space falling below the
                margin, the free columns must drain after each quiet period, and a wake
                and a shutdown must occur while two queues hold flits
   miss_beside  8 rounds of a route-miss packet (a level error in every fourth) behind a
                packet of queue (v, 0) whose head has left and whose rest waits for row
                credits, beside such a packet in another column and ahead of a packet
                for column 0. The dropped packet must keep its link credits until the
                packet ahead of it leaves and then return them without a row credit. It
                must be counted once and take no commit, and a packet for a free column
                must leave meanwhile
   scan_stuck   after a core reset the scan must stand at queue (0, 0), and a queue of
                an idle VC must step in one cycle. One queue is held on its row credits
                while 120 packets of its VC go to the other columns. The scan must reach
                it within 8 x T cycles plus 40 for each other column, report it waiting
                without a step for 300 cycles while at least 60 flits of its VC leave,
                and step within 40 cycles of its release. A step must move the scan to
                the next queue, and without discards a queue must either wait or step
   ===========  ===========================================================================

The adapt bench places a status unit in front of ``elh_adapt`` and another
in front of the awake bits of ``elh_route``, and drives status words and
ADAPT at their inputs. Its model forms the cost fields of every port from the
status words of two cycles before and the ADAPT value of the cycle before,
and compares every field of both units in every cycle. It makes each choice
twice, by the rules on the status words and by the compares of the cost
fields, and fails when the two forms differ or when the design differs from
them. The first stage of a status unit has no specified value after a core
reset, so the broadcast of the second cycle after a reset is not compared and
carries no choice. The random tests write ADAPT in about every other cycle
of the last 200 of every 1,000, change single status words in any cycle, and
must see a held minimal port beside a candidate that pays no wake term but is
not awake. The in_port bench forms the cost fields in the same way and drives
them into the port. The cost broadcast cases of both benches are listed below.

.. table:: Table 1c. Cost broadcast tests

   ================  ===========================================================================
   Test              Case and check
   ================  ===========================================================================
   adapt_table       the rows of the compare table that pick a candidate, with the reset
                     settings: each candidate offered alone beside a cheaper one that is not
                     offered, divert limits that tie, differ by 2 either way or equal m, and
                     under the hold rule a single qualifying candidate, hold limits that tie or
                     differ, each candidate offered alone, m at the hold limit, the first rule
                     taking its own candidate where the hold rule would pick the other, and a
                     hold bit cleared by hold_clear
   adapt_wake_zero   ADAPT 0x00020102 (wake cost 0). A held minimal port with queue term 6
                     beside a sleeping candidate of 3 and an awake one of 4 must go to the
                     awake one, and stays minimal with the sleeping one alone. Entering,
                     waking and shed candidates are never held onto, a held minimal port that
                     sleeps or is shed clears its bit, and the first rule still diverts onto
                     a sleeping candidate
   adapt_fields_max  hint weight 15 and every other ADAPT field 255, backlog 15 and hint 7 in
                     every sleep state and shed. The fields must read cost 375, divert_limit
                     750 and hold_limit 1023 (120, 495 and 375 awake), and the same with a
                     divert threshold or wake cost of 0. Choices of m 375 against limits of
                     255 and 750 and restore bounds of 510 and 255, which a field one bit
                     narrower would reverse
   adapt_timing      a status word that changes in cycle s (a pin change in s - 1): the hint,
                     sleep state and shed bit of the minimal port and the sleep state and hint
                     of a candidate. Choices in every cycle from s - 2 must see the old word up
                     to s + 1 and the new one from s + 2. An ADAPT write from cycle s is first
                     seen by the choice in s + 1. A hold bit set before an ADAPT write is kept
                     and then obeys the new divert and return thresholds
   adapt_mixing      ADAPT alternates every cycle between two values for 16 cycles, then
                     changes at random for 384, with a choice in every cycle. Each value
                     diverts where the other does not, and a choice that took m from one value
                     and a limit from the other would get the opposite outcome
   route_awake       global port 13 wakes, or sleeps, in cycle s while the other global ports
                     sleep, and one eligible head is looked up in a cycle from s to s + 4. Port
                     13 must be offered as candidate 2 from the lookup in s + 2 after it wakes
                     and up to the lookup in s + 1 after it sleeps
   status_lag        in_port bench, 8 rounds of four trains of 12 eligible one-flit packets
                     toward a local minimal port, with every group-table row but the probes'
                     invalid. The minimal port's backlog rises from 0 to 15 and falls back, and
                     then with backlog 6 every global port wakes and sleeps again, each change
                     in a cycle s within a train. A head taken in cycle i must be diverted
                     exactly when the status word of cycle i + 1 diverts it, and in the wake
                     and sleep trains only when candidate 2 passed on the words of cycle i - 1
   ================  ===========================================================================

Every test of the unit lists (``dv/unit/<bench>/tests.txt``) is named in the
table below with the seeds it runs. A test without a seed runs on the
default seed 1. The cut-through tests are those of Table 1a, the column-queue
tests those of Table 1d, the err tests those of Table 7 and the pwr tests are
described in Section 4.

.. table:: Table 1b. Unit tests

   ===========  ===============================  ===========================================================
   Testbench    Test (seeds)                     Checks
   ===========  ===============================  ===========================================================
   ram_1p       read_after_write                 every word read back after its write, also back to back
                hold                             the read word stays in place through writes and idle cycles
                hooks                            peek and poke, and a fault injected through poke is read
                shutdown                         contents are lost in shutdown and the RAM is usable after
                                                 its wake
                wake, wake_from_reset            the wake time, a short shutdown pulse that restarts it, and
                                                 a shutdown held through reset
                random (1, 7, 23)                random accesses against an array model
   secded       clean (1)                        code words without an error, all-zero and all-one data
                single (2)                       every single-bit position corrected on several data words
                double (3, 11)                   double-bit errors detected, every pair in the narrow code
                triple (5)                       an odd error count is never silent
   arb          rr_directed, rr_random (1, 9),   round-robin order and pointer, each index granted once in
                rr_fair (2)                      every N grants, a waiting request served within N grants
                age_directed, age_random (3,     oldest first, ties round-robin from the pointer, age
                17), age_wrap (4), age_ties (5)  comparison across the wrap of the stamps
   sync         sync (1)                         two-stage delay and asynchronous reset in mid-run
                rst_sync (2)                     asynchronous assertion, release on the second edge
                clk_gate (3)                     enable sampled while the clock is low, no glitch from an
                                                 enable change while it is high
   vc_buf       directed                         reserved entries, the shared limit, a full buffer read and
                                                 written in one cycle. Every vc_buf test runs at 16 and at
                                                 10 entries
                random (1, 5, 42), fill (3),     random traffic against a queue model and the credit rule,
                single_vc (4)                    a full buffer, one busy VC against occasional others
                gating (6)                       the gated clock stops when empty and idle, starts on
                                                 ``early_i`` and is forced on with ``gate_en_i`` low
   in_port      latency (1)                      header latency of packets on every VC at zero load
                random (1, 2, 3)                 random traffic with varying row backpressure against the
                                                 order model
                errors (4)                       every ingress error case and route outcome, each followed
                                                 by a good packet on its VC
                nocredit (5)                     a head, a body and a tail without a credit
                onebank (6), edge (7)            a buffer held below one bank, and a buffer filled to one
                                                 shared entry (review case DR2)
                bankwake (19)                    banks woken under traffic and shut down after it
                bank_margin (20), bank_return    review cases R1 and R5, the bank-cycles in shutdown at
                (21), bank_power (22),           10 % load, and the read rate of a backed-up port with one
                read_rate (23)                   and more VCs
                divert (24)                      diverted heads and their rewrite, also a rebuilt diverted
                                                 header after a double-bit error
                ecc (8, 18)                      single-bit and double-bit errors in held packets on every
                                                 flit position
                swap (9), sweep (10), reset      a flow across a swap, table traffic during packets, the
                (11)                             sweep and a core reset with flits waiting
                cut_refill (25), new_column      Table 1a
                (26), dbe_cut (27),
                reset_train (28), cut_held
                (29), discard_cut (41)
                status_lag (30)                  Table 1c
                release_dbe (31, 32)             commits of every routable flit and releases of the flits
                                                 squashed or discarded behind double-bit errors on a header,
                                                 a second, a middle and a last flit, each at its cycle, and
                                                 commits less releases equal to the flits sent per port
                limit_divert (33)                the limit rule through the input port
                col_block (34), alternate (35),  Table 1d
                dbe_other (36), vc_full (37),
                bank_queues (38), miss_beside
                (39), scan_stuck (40)
   sub          latency                          zero-load latency from the row bus to the column channel
                dr1 (1, 2)                       review case DR1, two inputs whose packets meet on one output
                                                 VC level
                random (1, 2, 3), hotvc (4, 5),  random traffic, two contended output VCs, back-to-back
                stream (6)                       packets at full rate
                boundary (7)                     rate of back-to-back packets on one input VC, at least 95 %
                matching (1, 3)                  allocator rate against a maximal matching
                blocked_head (8)                 a list head without column credit, passed within 40 cycles
                                                 by packets of its input VC for another port of the column
   output       latency                          zero-load latency through the column and output port
                random (1, 2, 3), stream (4),    random traffic against the arbitration, credit and status
                onevc (5, 6), backpressure (7),  models, at least 90 % of full rate in stream, one VC, scarce
                sleep (8)                        credits and ready, and sleep blocking
   adapt        adapt_directed, adapt_cost,      the cost and choice cases of the reset settings and of the
                adapt_hold_sleep, adapt_request  largest sums, the hold rule and its clearing on a port that
                                                 pays a wake term, and restore requests
                adapt_table, adapt_wake_zero,    Table 1c
                adapt_fields_max, adapt_timing,
                adapt_mixing (14)
                adapt_random (1, 2, 3),          random choices, hold bits and cost fields against a model,
                adapt_reset (4)                  also with core resets
                route_eligible (5)               candidates only for eligible packets of every arrival role
                route_draw (6, 16)               candidate 1 slot, discard of invalid entries, uniform draw
                route_discard (7)                tables whose entries all break one rule, the class filter
                route_first_hop (12)             candidate 1 through a shed first-hop class
                route_global (8)                 candidate 2 only among awake unshed global ports, in turn
                route_awake (15)                 Table 1c
                route_consolidated (13, 23)      review case C1, classes 8 to 15 shed
                route_swap (9, 19)               no packet routed by an entry of the other copy
                route_busy (10)                  back-to-back heads, no lost result and no stale entry
                route_levels (11)                output levels of candidates from endpoint and local ports
                count_directed (31),             committed count, peak, queue_flits and full bit against a
                count_random (32, 33),           model with the timing of the specification: every input
                count_reset (34), count_max      committing to one port in one cycle, commits and grants in
                (35)                             one cycle, limit writes under traffic, core resets with
                                                 non-zero counts, and limits of 0 and 65535
                limit_directed (36),             the limit rule at limit - 1, limit and limit + 1, one or
                limit_timing (37),               both candidates full, ties, sleeping and shed candidates,
                limit_random (38, 39)            ordered, route-miss and ineligible packets, the precedence
                                                 of the first and hold rules, restore requests, and the
                                                 latency from a commit or grant to the choice
   pwr          idle, race (1), entry (2), held  Section 4
                (3), parallel (4), burst (5),
                shed (6), saturate (7), restore
                (8), demand (9), demand_race
                (10), demand_random (11, 12),
                random (1, 2, 3, 4)
   csr          reset_values (1)                 reset values and offsets against the C header
                read_write (2), settings (13),   every field read back, at the outputs, and reset values
                settings_reset (14)              restored by a core reset, also one that meets a write
                errors (3), not_ready (4)        every access error, and accesses during core reset, the
                                                 sweep and right after it
                swap_wait (5), table_write_wait  swaps and writes held while a copy runs, table reads
                (6), table_read (7)
                core_reset_wait (8)              a waiting access completes with PSLVERR across a core reset
                apb_reset (9), abandoned_write   APB reset at every offset of an access, and an abandoned
                (10)                             write that waits for the copy (review cases DR11 and R6)
                core_reset_sweep (25 to 31)      a core reset in every core cycle of a read of ID, a counter
                                                 read and an ADAPT write, and in sixteenths of a pclk cycle
                                                 over the last four before the completing edge, pclk of 750
                                                 to 4500 ps (Table 2a): the whole response at edges 1 to 3
                                                 after the fall, either outcome at edge 4, PSLVERR and
                                                 PRDATA 0 by edge 5 otherwise, every edge class hit,
                                                 PSLVERR in the first pclk cycle after the reset, reset
                                                 values after the sweep. Every csr test fails a change of
                                                 PREADY, PSLVERR or PRDATA away from a pclk edge while
                                                 presetn is high, and PSLVERR with PREADY low
                apb_reset_capture (32 to 34)     presetn at four offsets in every pclk cycle of an ADAPT
                                                 or OWN write and of a counter read, pclk of 750 to 4500
                                                 ps: all or nothing, every writable register read back, the
                                                 snapshot of the counter read or none, the next access
                                                 waits and completes normally
                core_reset_short_sweep (35 to    a sweep of 3 to 5 core cycles and a core reset of 1 to 4
                40)                              at every sixteenth of a core cycle from well before an
                                                 ADAPT or OWN write to its completion, pclk of 750 to 9000
                                                 ps (review case F4): PSLVERR, PRDATA 0 and no effect when
                                                 PSEL was high in reset, Table 2a by edge number when the
                                                 fall met the write, normal when it started after the
                                                 sweep, either outcome but all or nothing in the release
                                                 window and the sweep, a normal read 20 pclk cycles after
                                                 the sweep
                reset_mix (41 to 46)             150 cases of both resets during an access, an APB reset
                                                 inside a core reset, accesses at the end of the sweep, a
                                                 write held in APB reset and access streams hit by either
                                                 reset, pclk of 750 to 9000 ps (2999 and 3001 among them):
                                                 PSLVERR or a normal completion as the reset and sweep edges
                                                 decide (Table 2a from the first fall an access meets, the
                                                 whole response required where PREADY was high at the
                                                 fall), PRDATA 0 with PSLVERR, completion by the fifth pclk
                                                 edge after rst_n falls, every write read back, the
                                                 outputs changed only while an access is open, and both
                                                 strict classes judged
                random (11, 12)                  random accesses against a register model
                err_regs (15)                    error registers and their fields
                commit_regs (20, 21)             ADAPT_LIMIT reset and read back, COMMIT reads with one
                                                 sample pulse for the port read, refused writes and ports,
                                                 and both resets
                counters (16), counter_snapshot  every counter of every port, the snapshot rule, carries and
                (17), counter_live (18),         wrap, reads while counting, and core and APB resets with
                counter_reset (19)               the counters running
   err          watchdog (1), captures (2), irq  Table 7
                (3), random (4, 5), scan (6, 7)
   ===========  ===============================  ===========================================================

3. Top-Level Tests
==================

The top-level tests run on the mid preset in ``make test``, and the
measurements on the full preset in ``make measure``.

.. table:: Table 2. Top-level tests

   ================  =========================================================================
   Test              Checks
   ================  =========================================================================
   regs              register map against the C header, reset values, access errors.
                     ADAPT_LIMIT resets to P x R / 4 with P from CONFIG and reads back
                     its 16-bit field. COMMIT of every port reads 0, a write completes
                     with PSLVERR and leaves it 0, and ports from P to 63 are refused
   pairs             one packet between every pair of port roles
   random            uniform traffic on every VC with backpressure and long cables, then
                     every counter of every port against the scoreboard
   route_miss        packets to invalid entries are dropped, credits come home
   malformed         each malformed header kind is dropped
   overlong          a ten-flit packet leaves as nine flits with a poisoned tail
   swap_flow         a table swap between two packets of one flow
   swap_traffic      two single-entry updates, each followed by a swap, under traffic
   core_reset        core reset in mid-traffic, a packet in the first cycle after the sweep.
                     ADAPT_LIMIT returns to its reset value, and COMMIT of every port
                     reads a count and a peak of 0. A read of ID met by rst_n half a
                     pclk period before its completing edge completes there with ID.
                     In every top-level test the APB agent fails a change of PREADY,
                     PSLVERR or PRDATA away from a pclk edge while presetn is high, and
                     PSLVERR with PREADY low in an access phase
   apb_reset         APB reset in mid-access, an access in the first cycle after it. A
                     written ADAPT_LIMIT is kept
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
   congestion        use case 2, after a warm-up and from a cold start, with the committed
                     count of the slow port bounded (Section 5.1)
   commit_peak       COMMIT count and peak, exact, against flits held at one port
                     (Section 5.4)
   commit_burst      a burst from every endpoint and local port toward one held port stays
                     within the commit-limit bound and diverts only at the limit
                     (Section 5.4)
   ordered_share     an ordered flow shares its input VC with unordered packets for a fast
                     and a slow port, each in a tile column of its own. Every ordered packet
                     leaves in order, and the flow reaches at least 80 % of its share of
                     the link beside the slow flits
   column_block      one input VC carries packets for a slow port and for a port in every
                     other tile column. The other packets reach at least 80 % of what the
                     link carries beside the slow flits and none is lost. At a third of
                     line rate, no packet leaves before its tail is taken while slow flits
                     of its VC wait in the input buffer
   row_pass          the ports of one tile row send to a slow and a fast port of one tile
                     column, one of them keeping the slow port's column buffer full. The
                     fast port receives at least 80 % of its line rate
   reserved_pass     a held port whose row-buffer list keeps flits of one input VC of a
                     source, beside a packet of that source and VC for another port of the
                     tile column. A 4-flit packet beside 5 held flits must put its head out
                     within 19 cycles of its tail's ingress and its tail no slower than line
                     rate after that. Beside 6 held flits it must still wait after 400 cycles,
                     as must a 9-flit packet beside one held flit of its VC. A 9-flit packet
                     beside one held flit of another VC passes within the same bound
   reserved_dbe      double-bit errors on the header, a middle flit and the last flit of
                     9-flit packets and on the header of a 2-flit packet, each sent under
                     packet credits while its VC holds packets for a held port of another
                     column. Each ends in its poisoned tail or rebuilt header while the held
                     packets wait, and every other packet arrives once. Afterwards the
                     4-flit cases of reserved_pass hold again and 30 packets of 9 flits on the
                     same VC and column leave at line rate
   reserved_reset    three core resets, each 4 to 10 cycles after the tail of a 9-flit packet
                     is taken under line-rate traffic of 4 to 9 flits. Every COMMIT reads 0
                     after each reset. Then every port must take at least 90 % of line rate
                     and the router must accept at least 95 % of uniform 4-flit traffic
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
   inter_group       headers with nonmin set and an inter_group of 513 or more (513, 1023
                     and random) from local and global ports are dropped as malformed, and
                     the packet behind each on its VC is delivered. The same field with
                     nonmin clear is ignored, and group 512 as intermediate group routes by
                     the last group-table row. IRQ_STATUS holds only ingress_drop, ROUTE_CAPT
                     stays invalid and the counters match
   no_credit         an input VC filled to its credit limit while its output takes nothing,
                     then a head, a body and a tail sent without a credit. Each is dropped and
                     returns one credit, the body's packet ends in a poisoned tail, the packet
                     that lost its tail is closed with poison by the next packet's tail,
                     drop_no_credit reads 3 and IRQ_STATUS holds only ingress_drop
   backlog_hint      ``in_hint`` of every port against the backlog rule. Two far buffers that
                     stop draining hold about 216 and 324 flits, counted at the pins. The
                     allowance of the global one steps to each side of every quantization
                     boundary and past the credits in use, the endpoint one counts only once
                     made global, and no global port gives 0
   pairs, netlist    pairs with seed 1 on the synthesized netlist of the whole top at the
                     formal preset with 256-bit flits (``make gate-top``). The testbench is
                     built without its reads of design internals, which pairs does not use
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

The reserved tests hold the slow port with its ready held low, after a
second port of the source's tile row has filled the slow port's egress FIFO
and its column buffer from that row. The held flits then stay in the
source's row buffer. An input VC may take 9 of its 16 entries, so a 4-flit
packet fits beside at most 5 held flits of its VC and a 9-flit packet beside
none. The head bound of 19 cycles is the zero-load latency of 18 cycles
counted from the cycle after the tail is taken, the first cycle in which the
packet is closed. The tail may follow at line rate plus 2 cycles.

A packet held on its row credits gets them back one at a time as the row
buffer drains, and is then sent flit by flit. The targets of reserved_dbe are
therefore kept open instead. Packets of their VC wait in the input buffer for
a held port of another column, so the target neither cuts through nor is read
before its tail is taken, and it is sent under packet credits once closed.
The error on a last flit is placed 4 cycles after that flit is taken, between
its write and the grant of a 9-flit packet's last flit.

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
                                               exactly its minimal port (``+expect_minimal``),
                                               and mark_step
   ``ELH_NO_SLEEP``        tests_no_sleep      regs, pairs, random, no_sleep, mark_zero
   ``ELH_NO_COUNTERS``     tests_no_counters   no_counters (BUILD bit 2 reads 0 and every
                                               counter access completes with PSLVERR),
                                               mark_zero
                                               and random
   ======================  ==================  =============================================

3.2 Throughput loss breakdown
-----------------------------

The four throughput tests and both congestion tests (Section 5.1) also print
where output capacity was lost, as ``MEASURE loss_`` lines after the
throughput figure. The lines are informational and do not change the
verdict. The testbench reads the design through hierarchical references and
counts only inside the measurement window (4,000 cycles in the throughput
tests, 6,000 in the congestion tests), sampling on the falling clock edge.

The ready pacing of a link model banks at most two flit slots, so a slot is
lost in every cycle where its tokens would pass their cap. The cut tokens,
divided by the pacing denominator, are summed over every active port and
reported as a percentage of the offered flits
(``loss_output_slots_percent``). No flit is created or dropped in these
tests, so this sum equals 100 % minus the accepted throughput. Each lost slot
is charged to exactly one cause, found in the state of the cycle before and
taken in the order of Table 3a, nearest the output first. A flit is bound
for a port by the route result written at the link stage of its input port.
A flit that cuts through the input buffer goes from the link stage straight
to row transit. The testbench follows the packets of every input queue (input
VC and tile column) in order, and ``loss_tracking_errors`` counts every
window cycle in which its count of queued or row-buffer flits differs from
the design's.

In the congestion tests the slow port is the global port whose link model
drains at a quarter of line rate. Every other local and global port is a
non-minimal candidate of the hot traffic. A head of an input queue is stuck
when its packet goes to the slow port and it has no row credit for the slow
port's tile column. The causes below that name an input VC head are charged
per input queue head. The causes that name the slow port or the candidates are
never charged in the throughput tests, which have neither.

.. table:: Table 3a. Causes of a lost output slot (``loss_slot_<cause>_percent``)

   ========================  ===================================================================
   Cause                     State of the port in the cycle before
   ========================  ===================================================================
   downstream_credit         the column unit's pick waits for a downstream credit on its VC, or
                             there is no pick and the shared credits of the far buffer are used
                             up, at a port that is not a non-minimal candidate
   candidate_far_credit      the same wait at a non-minimal candidate
   egress_blocked            the pick waits for the egress FIFO (full, or blocked for sleep)
   column_vc_held            no pick, while the column buffers hold flits. Every list head is
                             on an output VC held by another packet, or its VC has no credit
   column_transit            the column buffers are empty and a flit is in the subswitch
                             output register or in a column channel stage
   row_buffer_allocation     a row-buffer list head bound for the port could be proposed (its
                             channel VC is free or its own, column credit is available)
   row_buffer_column_credit  a row-buffer list head bound for the port waits for column credit
   row_buffer_open_packet    a row-buffer list head bound for the port is the head flit of a
                             packet without the pkt_credit mark whose tail is not yet in the
                             row buffer, while another packet of its input VC is there
   row_buffer_vc_held        a row-buffer list head bound for the port waits for its channel
                             VC, held by another list
   row_buffer_behind         flits for the port are in row buffers, none at a list head
   row_transit               a flit for the port has been read from an input buffer or cut
                             through, and is not yet in a row buffer
   row_buffer_slow_flits     an input VC head bound for the port waits for row credit, and the
                             row buffer of its input in the port's tile column holds flits for
                             the slow port. The slow port itself is never charged
   input_row_credit          an input VC head bound for the port waits for row credit
   input_bank                an input VC head bound for the port has row credit and lost its
                             bank to that cycle's write
   input_locked              an input VC head bound for the port could be read, and its input
                             serves the locked packet of another queue
   input_read_lost           an input VC head bound for the port could be read, and another VC
                             of its input was read
   input_behind_slow         flits for the port are queued in an input VC behind a stuck head
                             of the slow port. The slow port itself is never charged
   input_behind              flits for the port are in input buffers, none at a VC head
   no_demand                 no flit for the port is in the router
   other                     none of the above (the pick was granted)
   ========================  ===================================================================

The stage counts of Table 3b say how often each stage waited, whether or
not an output lost a slot at that time. The last three lines are printed by
the congestion tests only.

.. table:: Table 3b. Stage counts

   ================================  ===========================================================
   Line                              Count per cycle, averaged over the window
   ================================  ===========================================================
   loss_in_row_credit_heads          VC heads per input that hold flits, are not being
                                     discarded and have no row credit for their tile column
   loss_in_row_credit_idle_percent   inputs that read nothing while VC heads hold flits and
                                     none of them lost its bank to a write, in % of inputs
   loss_in_bank_heads                VC heads per input that have row credit and lost their
                                     bank to that cycle's write
   loss_in_bank_idle_percent         inputs that read nothing while such a head waits, in %
   loss_sub_lost_percent             row buffers whose proposal passed the stage 2 checks and
                                     lost its channel to another proposal, in % of row buffers
   loss_sub_blocked_percent          row buffers whose proposal failed the stage 2 checks
                                     (column credit or VC ownership), in %
   loss_sub_idle_percent             row buffers that hold flits and have no proposal, in %
   loss_col_lost_percent             column buffers with a requesting list head while the
                                     output granted a flit of another column buffer, in %
   loss_col_backlog_percent          column buffers with a requesting list head while the
                                     output granted nothing, in %
   loss_out_credit_percent           outputs whose pick waits for a downstream credit, in %
   loss_out_full_percent             outputs whose pick waits for the egress FIFO, in %
   loss_in_locked_percent            inputs with a locked queue, in % of inputs
   loss_row_cut_heads_percent        head flits that cut through the input buffer, in % of
                                     the head flits on the row buses
   loss_row_reserved_heads_percent   head flits on the row buses that carry the pkt_credit
                                     mark, in % of the head flits there
   loss_in_slow_heads                stuck heads of the slow port per input
   loss_in_slow_flits                flits for the slow port per input buffer
   loss_row_slow_flits               flits for the slow port per row buffer of its tile column
   ================================  ===========================================================

The congestion tests also split the lost slots by the ports that lost them,
on the lines ``loss_slow_ports_percent``, ``loss_candidate_ports_percent``
and ``loss_endpoint_ports_percent``. Each gives the group's lost slots in
percent of the offered slots of all ports, followed by every cause charged
to the group and its share.

The testbench follows every flit by its output port. In every cycle of the
window it compares the flits it follows with the design's own counts, for
each row buffer and for the input buffers together, and it checks the tile
column of every flit read from an input buffer against its followed port.
``loss_tracking_errors`` counts the mismatches. It must read 0, or the
breakdown does not hold.

The testbench follows the locked queue of every input from the row bus. A
head with the pkt_credit mark was granted two cycles before it is seen there,
so the queue of the last head read from its input is taken as locked from
that cycle, with the flits of its packet that have not yet been read. The
flits of a locked queue need no row credit, so its head is charged to
input_bank or input_read_lost, and the first two cycles of each lock are
charged as if there were none.

3.3 Congestion marking
----------------------

Every delivered head flit is checked against the marking rules of the
specification. By default the stimulus sets ect on half of the headers and ce
on one in 16, taken from payload bits that are drawn anyway, and a test can
set either fraction. A header must leave with every bit but ce as the model
expects, a ce that arrived set must stay set, and ce may be newly set only
when ect is set. The scoreboard counts per output port the headers whose ce
the router set. At the end of every test counter 15 (marked) of every port
must equal that count, or in a build without counters every access to it
must complete with PSLVERR.

The testbench reads the hooks ``mark_queue``, ``mark_decision``,
``mark_grant`` and ``mark_draw`` on the falling clock edge. In every cycle t
it recomputes the decision of every port from ``mark_queue`` of t - 2,
``mark_draw`` of t - 1 and the MARK_K and MARK_SLOPE values that the test
wrote. From the start of a register access until two cycles after its end
either value is accepted. The decision of each grant is paired with the next
head that its port shows at the pins, and that head must leave with ce equal
to its ce in, or to ect and the decision. ``mark_queue`` must stay at or below
T x 16 + 4 flits (68 on the mid preset), must be at least 1 while
``out_valid`` is high and must read 0 once the router has drained.

The marking tests are listed below. A port drained at a quarter of line rate
is called slow.

.. table:: Table 3c. Congestion marking tests

   ============  ===========================================================================
   Test          Checks
   ============  ===========================================================================
   mark_off      MARK_K and MARK_SLOPE reset values and fields, accesses to 0x0BFC and
                 0x0C18 refused. With marking off and every header ect, a slow endpoint
                 port and a slow global port build queues of 24 flits or more and no
                 header is marked
   mark_zero     kmin = kmax = 0 on a random subset of the roles, neither empty nor all.
                 Under line-rate traffic every ect header with ce clear that leaves a port
                 of an enabled role is marked, and none on the other roles
   mark_step     a slow endpoint port with kmin = kmax = 16 on endpoints. Once its queue
                 reaches 32 flits it stays at 16 or more, and every ect header granted
                 there is marked (at least 100). The other endpoint ports mark none and
                 keep their queues below 16
   mark_starved  two local ports of one tile column, one of them slow, with kmin = kmax =
                 14 on local ports. One tile row offers the other port 25 % of its line
                 rate on VC 0, queued behind 24 flits for the slow port at each source,
                 and a second row keeps the slow port busy. The slow port marks. The
                 other port's committed count reaches the step, its packets wait at least
                 72 cycles on average, its queue stays at or below 13 (the nine entries of
                 one VC in one column buffer plus the egress FIFO) and it marks none. The
                 queue of both ports falls only by their own egress and rises by at most T
                 a cycle. An earlier stimulus offered the starved port 4.5 times its line
                 rate in its first 900 cycles, so its queue of 36 flits was its own
                 backlog and was marked as the rule requires
   mark_ramp     kmin of 0 to 4, kmax 68 and slope 32,768 to 65,535 on every role, one slow
                 port of each role, 10,000 cycles. The marked ect headers lie within 4
                 sigma of the sum of the ramp probabilities at the queue of each grant,
                 and that sum is at least 50
   mark_pairs    every port held with a fixed queue for 20,000 cycles, kmin 0, kmax 255
                 and slope 65,535. For each port, each pair of ports and lags of 0 to 4
                 cycles, the joint counts of decisions and of draws below 2^21 lie within
                 5 sigma of independent draws, and no two ports decide alike in every
                 cycle
   mark_write    MARK_K of each role switched nine times between kmin = kmax = 0 and off
                 under line-rate traffic. An ect header granted before an access follows
                 the old value, and one granted two or more cycles after it the new value
   mark_rebuild  double-bit errors on headers with (ect, ce) of (1, 0), (1, 1), (0, 1) and
                 (0, 0) with marking on for endpoints, and (1, 0) with it off. The rebuilt
                 header keeps ect and ce, and is marked exactly when ect is set and
                 marking is on
   ============  ===========================================================================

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
                   64 cycles after its last flit, wake or class restore, and wakes within W
                   plus 64 cycles
   sleep_race      a header in the cycle the request rises and one cycle later, E of 200:
                   the wait stays within W plus 64
   wake_in_entry   headers 1, 100 and 178 to 196 cycles (every second) into an entry of 200
                   cycles: the wait stays within W plus 64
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
   clock_force     PWR_CLOCK reads 0 at reset and 1 after a write of all ones under
                   half-rate traffic. While it is set, the enable input of every row and
                   column buffer clock gate stays high, under traffic and when idle. While it
                   is clear, each enable equals the buffer's activity signal of the test
                   hooks, some enables are low under traffic and every one is low when idle.
                   The scoreboard checks every packet throughout
   ==============  ===========================================================================

The low_load test runs for 50,000 cycles, or 30,000 with eight global
ports. The mid preset has three global ports by default. Transit packets
use the global ports, and the neighbour hints report the far side's own
backlog. Accepted throughput is counted against the nominal offered load, so
it can read slightly above 100 %.

The in_port bench holds the bank power cases: bank_margin (review case R1),
bank_return (R5), bank_power (bank-cycles in shutdown at 9.9 % of line rate)
and read_rate. The pwr bench checks elh_pwr against a cycle model of its
slices and consolidation. Its demand tests also drive restore requests. In
demand, a burst from every input restores one class, and requests in every
cycle restore one class at a time, at least 35 cycles apart, and stop
shedding until two windows after the last request. In demand_race, requests
fall in the last, second-last and first cycle of a window. demand_random
mixes requests and bursts into random traffic. Apart from the model, the
bench checks at the outputs that no shed follows a window in which or before
which a request arrived.

5. Adaptive Routing Tests
=========================

The tests below run on the mid preset in ``make test``. The congestion test
also runs on the full preset in ``make measure``, with two seeds in the
steady state and two from a cold start.

5.1 Use case 2
--------------

The router is booted with every group-table row valid (``+fill=96`` on the
full preset) and the spare port made global, so one port in four is global.
One global port is chosen at random as the slow port. Its far group is the
hot group, and its link model drains the far buffer at a quarter of line
rate. Every cable is 170 cycles long each way, with the allowance set to the
flits in flight at line rate, (2 x 170 + 10) x 10 / 17 = 205 flits.

Every used port offers line rate, one flit per 1.7 cycles. The traffic mix is
given below.

.. table:: Table 5. Congestion traffic

   ==================  =====================================================================
   Item                Value
   ==================  =====================================================================
   packet length       4 flits
   classes             0 and 1, drawn with equal odds, on level 0 from endpoint and local
                       ports and on level 1 from global ports
   hot packets         67 % of the packets of every endpoint and local port, to random
                       routers and endpoints of the hot group. Global ports send none
   other packets       uniform over the output ports other than the slow port. A packet
                       from a global port for a remote group is a transit packet with
                       nonmin set and the own group as its intermediate group
   ordered share       a third of the slow port's drain over the hot line rates, rounded
                       to whole permille of all packets: 1.0 % on the mid preset and
                       0.3 % on the full preset
   steady state        6,000 cycles of warm-up, then a window of 6,000 cycles
   cold start          ``+cold=1``: every used port is put to sleep with an idle time of 64,
                       the idle time returns to 4,000, and the 6,000-cycle window opens
                       with the first packet
   ==================  =====================================================================

With 12 endpoint and local ports among 16, the hot packets are 12 x 0.67 = 8
of the 16 line rates offered, half of all packets. Ordered packets always take
their minimal route, so the ordered hot traffic must fit in the slow port's
quarter of line rate: 8 x s <= 0.25, an ordered share s of at most 3.1 %.
Otherwise the slow port's queue grows whatever the route choice, and the
ordered packets block the input VCs that carry them. The test sets s to a
third of that drain: 1.0 % on the mid preset, where the ordered hot packets
take 0.08 of line rate, and 0.3 % on the full preset, whose 48 endpoint and
local ports give 32 hot line rates and 0.1 of line rate of ordered hot
packets.

The link model returns the hint that its far router would send. Its backlog
toward the congested port is the far buffer's flit count beyond the cable
allowance, in steps of 32 flits and limited to 15, and the hint is half of it
(Section 6.4 of the specification). The hint reaches the router one cable
delay later. A far buffer that drains at line rate holds no queue and gives
hint 0. The slow port's far buffer, full at about 334 flits, gives
(334 - 205) / 32 = 4 steps, or hint 2.

Accepted throughput is bounded by the outputs that can carry the traffic.
Endpoint ports carry no diverted traffic, because a diverted packet needs a
group-table entry or a global port, and those lead to local and global ports
only. In units of line rate, the mid preset gives the following.

* Other packets: 16 - 8 = 8, spread over 15 outputs, or 8 / 15 = 0.533 on
  each.
* Endpoint outputs: 4 x 0.533 = 2.13, their uniform share only.
* Local and other global outputs: 8 + 3 = 11 ports at 1.0 each, 11 x 0.533 =
  5.87 of uniform traffic and up to 5.13 of diverted hot traffic, below the 8
  offered.
* Slow port: 0.25.
* Total: 2.13 + 11 + 0.25 = 13.38 of 16, a bound of 83.6 %.

The full preset (16 endpoint, 32 local and 16 global ports) gives 32 / 63 =
0.508 per output, 16 x 0.508 + 47 + 0.25 = 55.4 of 64, a bound of 86.5 %.
The test computes the same bound from the roles and the drawn hot share (67 %
rather than two thirds, so 83.58 % on the mid preset) and prints it beside
the accepted percentage on its MEASURE line (``congestion_percent``, or
``congestion_cold_percent`` from a cold start). It passes at 80 % or more of
offered, the specification's target, whatever the bound. It also checks that
67 % +/- 5 % of the endpoint and local packets were hot and that ordered hot
packets were delivered, and the scoreboard checks order and levels as in
every test. For diagnosis it prints the flits taken and sent by every port
in the window, in percent of line rate, and how many hot packets took the
slow port and how many were diverted.

The test reads COMMIT of the slow port when the traffic starts, at 2,000
cycles, when the window opens and when it closes (the cold start opens the
window with the traffic). Between two reads a and b the peak returned by b
must stay within

    max(c_a, H) + P x (4 + 8 x n) + X

where c_a is the count returned by a, n = 2 because hot packets use the two
level-0 VCs and the links interleave VCs, and X is the flits committed between
the reads of the packets that the limit rule does not hold back. These are the
ordered packets and other ineligible packets such as those from global
ports, packets diverted onto the slow port, and eligible packets that took
the slow port while its count was surely at the limit, which were offered no
candidate below its own. The testbench knows the count only within bounds
from the pins (Section 5.4), so H is L - 1, or the largest count that an
eligible packet which took the slow port may have seen where that is
higher. The peak must also lie within the bounds from the pins. Each
interval prints its peak, its bound and the terms of X on a MEASURE line
(``congestion_commit_peak``), and the peak of the window on
``congestion_commit_window_peak``. For diagnosis the test also counts the
eligible packets that took the slow port at the limit while every other
global port was surely below its own (``congestion_commit_minimal_at_limit``).
Such a packet breaks the limit rule if it was offered one of those ports as
candidate 2, which the pins do not show.

5.2 Cost cases
--------------

Each cost case writes ADAPT with the specification's reset values (hint
weight 2, divert threshold 1, return threshold 2, wake cost 6), sets every
cable to 4 cycles with its allowance, forces every neighbour hint and sends
probe packets: unordered, level 0, from an endpoint port to a random router
of the minimal port's far group, one at a time. The expected port of each
probe comes from the cost rule, evaluated in the testbench with the backlog
that the far-buffer fill gives (Section 7.1 of the specification). Where the
queue ahead of the arbiter is not known exactly, the setup leaves a margin
that covers it.

Sleeping candidates are reached through candidate 1 only, since candidate 2
must be awake. These cases therefore boot with every group-table row valid.
A global port kept awake by a one-flit ordered packet every 100 cycles is
offered as candidate 2 on every probe. Every other local and global port
sleeps before each probe, with an idle time of 400 cycles. The costs and the
expected ports are listed below.

.. table:: Table 6. Cost cases

   ==============  ================================  ==========================  ===============
   Test            Minimal port and its cost         Candidates and their cost   Expected port
   ==============  ================================  ==========================  ===============
   cost_saturated  far buffer full, drain 0,         asleep with hint 0: 6,      a sleeping one,
                   allowance 0: 11 or more           awake with hint 2: 8        which wakes
   cost_idle       awake, hint 0: 0, then 40 to 52   asleep with hint 0: 6       minimal
                   flits beyond the allowance: 1
   cost_wake       asleep, hint 0: 6                 asleep with hint 2: 14,     minimal, which
                                                     awake with hint 2: 8        wakes
   cost_wake       asleep, hint 2: 10                as above                    the awake port
   ==============  ================================  ==========================  ===============

cost_saturated sends 10 probes and checks that none takes the minimal port
and that each lands on a port that was asleep, or on the awake port. The
candidate-1 row drawn by the router is not seen at the pins. Rows that lead to
the minimal port, to the awake port or to no port are rewritten toward local
ports, so only the rows of the destination group and of the awake port's far
group, 2 of 512, offer no sleeping candidate. The test therefore requires at
least 8 of 10 probes on sleeping ports. Every packet that met a port that was
not awake must leave within W + 64 cycles beyond its zero-load latency.

cost_idle sends 10 probes at each cost. The minimal port is held awake by an
idle time of 65,535 after the other ports have gone to sleep, and the far
buffer is filled with the drain stopped for the second cost. Every probe must
take the minimal port and every other port must stay asleep.

cost_wake waits before each probe until the minimal port sleeps again. Its 10
probes at cost 6 must take the minimal port within the wake bound, and its 10
probes at cost 10 must take exactly the awake global port, as 10 > 8 + 1.
The hold bit set by the first of them never applies, because the minimal
port is not awake.

5.3 Restore on demand
---------------------

restore_on_demand boots the dragonfly wiring of the power tests with their
consolidation settings and runs 10 % load until the shed count reaches the
one that Section 11.3 of the specification gives. On the mid preset the
three global ports sit in classes 15, 14 and 13 with an awake minimum of two,
so class 15 is shed. The load then stops and every global port is left to sleep. The
test picks an unshed global port as the minimal port such that a port of the
class to be restored first, the last one shed, passes the candidate-2 checks
for its far group once that class is awake. The minimal port's hint is forced
to 7, a cost of 14, above the wake cost plus the divert threshold. Eligible
probes for its far group are sent from endpoint and local ports every 24
cycles, 80 in all. With the dragonfly tables few group rows are valid, so most
probes find no candidate, take the minimal port and raise a restore request.

The choice is made three cycles after the head is taken at ingress, the
request reaches the controller one cycle later, and the class is awake three
cycles after that. The class must therefore show awake on ``class_awake``
(Table 14 of the specification) seven cycles after the head of the first
probe that takes the minimal port is taken, with one cycle either side for
the sampling edge. The restored port must be awake within its W + 64 cycles. Every probe that saw the restored port
awake, unshed and with its onward class awake over 8 cycles either side of
its head entering must be diverted, and at least 20 probes must see it so.

5.4 Committed count and commit limit
------------------------------------

The count of a port is known from the pins only within bounds. A flit taken
at ingress in cycle i is in the count from cycle i + 6 (link stage i + 3,
Table 6i of the specification), and a flit sent at egress in cycle e was
granted, and left the count, by cycle e. The count of cycle c therefore lies
between the flits taken up to c - 7 less those sent up to c + 1 less 8 for
granted flits still in the egress FIFO, and the flits taken up to c - 5 less
those sent up to c - 1. The extra cycle on each side covers the alignment of
the pins to the stages. A choice in cycle t = i + 3 sees the count of cycle
t - 1.

commit_peak holds VC 0 of an endpoint port without far credits: the link
model stops draining, and VC 0 receives its far-buffer share and 8 flits more.
Every later flit on VC 0 to that port is committed and never granted, so the
count is exactly the flits taken less the flits sent. In each of three rounds
2 to 4 packets of 1 to 9 flits are sent to the port, and the test reads
COMMIT four times, as listed below.

.. table:: Table 6a. Reads of commit_peak in each round

   ======================  ===============================================================
   Read                    Expected
   ======================  ===============================================================
   while flits arrive      count within the flits taken up to the first cycle of the access
                           less 7 and up to its last cycle less 5, peak equal to the count
   settled                 count and peak exactly the held flits
   after a few flits left  count exactly the held flits, peak the count of the read before
   again                   count and peak exactly the count of the read before
   ======================  ===============================================================

commit_burst boots with every group row valid, ports kept awake and shedding
off, and ADAPT with a divert threshold of 255, so that only the limit rule
diverts. One global port is held with ``out_ready`` low. Every endpoint and
local port sends 3 packets of 5 to 9 flits at one flit per cycle, unordered
at level 0 to random routers of the held port's far group, and two of them
send their second packet ordered. The links send packets whole, so n = 1, and
the peak read after the burst must stay within L - 1 + P x (4 + 8 x n) plus
the flits of the ordered packets and of any packet diverted onto the held
port (255 plus those flits on the mid preset). The peak must also reach the
limit and lie within the bounds from the pins. Every other port must stay
below the limit by its upper bound throughout, as the bound of the
specification requires a candidate below its limit, or the case fails as
unfit. An eligible packet must not be diverted while the held port's count
was surely below the limit at its choice, must be diverted while it was
surely at the limit, and at least one must be diverted.

6. Error Block Tests
=====================

The err bench checks ``elh_err`` on the mid preset against a cycle model of
Section 9 of the specification. Every cycle the cause bits, the four
captures and ``irq`` are compared with the model. The phase of the watchdog
tick cannot be seen at the pins, so the model keeps every phase as a
hypothesis and drops those that the status contradicts. A test fails when
none is left. The first tick of a stall arms the count without raising it,
which gives the time window of Section 9.2 of the specification. A tick
while the port sleeps may or may not arm it, and the model keeps both
readings.

The scanned queue of each input port has a count of its own, cleared by a
step of the pointer or a cycle without a waiting queue, and held while any
output port of the queue's column is not awake. The bench moves the pointer
only after a cycle with step set, as the input port does. When events occur
in one cycle, the model captures the lowest port, and an output VC before an
input queue of that port.

The block takes its events one cycle late and its VC, scan and sleep inputs
two cycles late, and the model applies the same stages. The explicit window
checks allow these 2 cycles beyond (limit + 1) times 2^shift. New watchdog
settings are written with every VC idle for 4 cycles before and after the
write, except in the test of a settings change, which checks only the window
from the write.

.. table:: Table 7. Error block tests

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
   scan      waiting queues on random ports, VCs and columns inside the time window,
             one event a stall, a new event after a step. Steps and heads to be
             discarded clear the count. A pause of any port of the queue's column holds
             the count, and a pause in another column does not. An output VC and a
             queue that fire in one cycle, on one port or on two. Limit 0, and a change
             of limit or shift. Random scans, stalls and sleeps follow (two seeds)
   random    events, clears, enables, stalls, scans, sleeps and watchdog settings mixed,
             with a core reset in mid-test under traffic (two seeds)
   ========  ===========================================================================

Mutants m041 and m042 of ``dv/mutants/mutants.tsv`` are run by the watchdog
test of this bench, which builds in about a minute.


7. Formal Proofs
================

``make formal`` runs SymbiYosys on the formal preset. Every proof under
``dv/formal`` has a wrapper (``elh_formal_*.sv``) that resets the design in
its first cycle and leaves every other register and input free, a prove task
and a cover task. The tasks run as parallel jobs (``FORMAL_JOBS``, the core
count by default), each with a limit of ``FORMAL_TIMEOUT`` seconds (2,400). The
target prints one line per task with its verdict, its depth or the word
induction, its engine and its time. It fails on any FAIL, ERROR, UNKNOWN or
time-out and on a missing result, so an undecided proof never passes. Every
prove task except path and chain_in closes by k-induction, so those proofs
are unbounded. The path and chain_in proofs are bounded checks (Section
7.3). Each cover task must reach all of its cover statements.

``make formal-deep`` runs two more tasks of chain_in, deep and deep_cover,
on the reduced model of Section 7.3. They take about 32 CPU minutes, so
they are left out of ``make formal`` and its time limit. They run with a limit
of ``FORMAL_DEEP_TIMEOUT`` seconds (7,200), print the same result lines into
``build/formal_deep`` and fail in the same cases.

7.1 Proofs
----------

The proofs and their properties are listed below.

.. table:: Table 8. Formal proofs

   =============  ==========================  ===================================================
   Proof          Design                      Properties
   =============  ==========================  ===================================================
   mirror_row     elh_credit_mirror, 10       Every VC count stays between 0 and the depth, the
                  entries, 8 VCs              total equals the sum of the counts, the shared
                                              count equals the sum of max(occ[v] - 1, 0) and
                                              stays within N - 8, and ``ok_o`` is exactly the
                                              credit rule of the specification
   mirror_link    elh_credit_mirror, 24       as mirror_row
                  entries, 4 VCs
   mirror_packet  elh_credit_mirror, 10       as mirror_row, with a take of up to nine credits of
                  entries, 8 VCs, takes of    one VC, a return and a give-back of several
                  up to 9                     credits of one VC in the same cycle. At this depth
                                              only packets of up to three flits can be reserved
   link           two elh_credit_mirror,      A credit loop: the sender mirror, a two-stage cable
                  elh_in_credit, 10 entries,  each way, the input buffer mirror and the credit
                  8 VCs                       return. No arriving flit is dropped for lack of a
                                              credit, no credit returns to an empty count, and
                                              per VC the sender count equals the flits in the
                                              cable, in the buffer, owed and on their way back
   vc_buf         elh_vc_buf, 10 entries,     One flit, chosen by the solver, is read exactly once,
                  8 VCs with two lists per    behind exactly the flits written before it on its
                  VC (vc_buf_full) and one    VC, with its own data. No other read returns it,
                  (vc_buf_col), 4 entries,    also after its read. The lists, the free ring and
                  2 VCs (vc_buf), and 5       the counts stay consistent
                  entries, 4 VCs
                  (vc_buf_vcs)
   pwr            elh_pwr with the            The sleep request of port 0 rises only when the
                  elh_out_port of port 0      egress FIFO is empty, no output VC is held, and no
                                              packet or column flit is counted for the port in
                                              the cycle before, and only after the acknowledge
                                              has been low for a cycle. From the request until the
                                              acknowledge has fallen the FIFO stays empty, nothing
                                              is granted and ``out_valid`` is low (rules 1, 5 and
                                              6 of the sleep handshake)
   route          elh_route with              Every routable minimal result and every offered
                  elh_route_cand              candidate keeps the class of its header and leaves
                                              at the arrival level or above
   chain_in       elh_in_port of port 0,      One flit accepted on the link, chosen by the
                  banks of 3 entries, route   solver, is held exactly once in the ingress, write
                  model, bounded depth 15,    and link stages, in its queue and in the read stage
                  and the reduced model
                  bounded depth 22 (deep)
                                              until it is on the row bus, and leaves once,
                                              unchanged but for the header bits that the read
                                              stage rewrites, behind every earlier flit of its
                                              input VC and tile column queue. Otherwise it is
                                              dropped at ingress, never for lack of a credit.
                                              Every row bus flit meets the credit rule of a
                                              mirror that takes at the bus and carries a port
                                              below the port count, every link credit returned
                                              is owed and every freed entry is held
   chain_row      elh_row of tile row 0,      Every flit reaches the tile of its output port
                  two credit mirrors per      exactly once, two cycles after it entered,
                  input and tile              unchanged, with the early flag a cycle ahead. Per
                                              input, tile and VC the mirror at the input end
                                              equals the mirror at the tile end plus the flits
                                              and credits on the bus, so every arrival meets the
                                              row buffer credit rule and every credit returned
                                              to the input is for a flit that was sent
   chain_sub      elh_sub of tile (0, 0),     One flit, chosen by the solver, is held exactly
                  row buffers as per-VC       once from its row buffer write until it is on its
                  FIFOs                       channel, and leaves once, unchanged, after every
                                              earlier flit of its input and input VC. Every
                                              read is of a valid head, every write meets the
                                              credit rule, row credits return only for held
                                              entries and every grant has a column credit
   chain_col      elh_col of port 0, column   One flit, chosen by the solver, is held exactly
                  buffers as per-VC FIFOs,    once from the channel register of its sender until
                  two senders                 its grant, and is granted once, unchanged, after
                                              every earlier flit of its channel and output VC.
                                              The credit loop of each channel closes, every read
                                              is of a valid head, every write meets the credit
                                              rule, credits return only for read flits and every
                                              grant has room and a downstream credit
   chain_egress   elh_out_port of port 0,     One granted flit, chosen by the solver, is held
                  far buffer of 10 entries    exactly once in the egress FIFO and leaves on the
                                              link once, unchanged, behind every flit granted
                                              before it. The far count covers every flit in the
                                              FIFO, every flit goes onto the link under the
                                              credit rule of the link side, and the output VC
                                              state is the one that chain_col models
   path           elh_sub of tile (0, 0) and  A stream is one input, input VC and output VC
                  elh_col of port 0           toward port 0. One flit of one stream, both
                                              chosen by the solver, leaves the column exactly
                                              once, with all its fields, after every earlier
                                              flit of its stream and before every later one.
                                              In every cycle each flit of the stream between
                                              the row buffer input and the column output is
                                              held exactly once, in a channel stage or in its
                                              row or column buffer list as found by the list's
                                              own pointers, and the tagged flit exactly once
   =============  ==========================  ===================================================

Every proof has a cover of a delivery, so that it cannot pass because its
assumptions block all traffic. The delivery covers are listed below with the
step in which their cover task reaches them.

.. table:: Table 8a. Delivery covers

   ============  ==================  ====  ==============================================
   Proof         Cover               Step  Delivery
   ============  ==================  ====  ==============================================
   mirror_row    c_round_trip        2     the credit of a flit taken and returned once
                                           the flit has left, the last of its VC
   mirror_link   c_round_trip        2     as mirror_row
   link          c_round_trip        8     the last credit of a VC back at the sender,
                                           after its flit crossed the cable and was
                                           stored and read at the receiver
   vc_buf_*      c_delivered         2     the tagged flit read from the head of its list
                                           (all four sizes)
   pwr           c_woken_sent        7     a flit leaving the egress FIFO of port 0
                                           (``out_valid`` with ``out_ready``) after the
                                           port was asleep, woken by a busy column and
                                           granted the flit
   route         none                      route has no datapath. Its covers show
                                           results (c_min_global, a minimal result with
                                           its level raised on a global port, in step 7)
   chain_in      c_delivered         7     the tagged flit on the row bus
   chain_row     c_delivered         3     the tagged flit at the row buffer input of
                                           its tile
   chain_sub     c_delivered         4     the tagged flit on its column channel
   chain_col     c_delivered         5     the tagged flit granted to the egress FIFO
   chain_egress  c_delivered         2     the tagged flit sent on the link
   path          c_delivered         8     the tagged flit leaving the column
   ============  ==================  ====  ==============================================

The other cover statements show the triggers reachable: a credit returned
for an entry of the shared part (mirror_row, mirror_link), a full buffer and a
full shared part (mirror_row, link), a full shared part and one VC holding
all of it (mirror_link), the tagged flit read from a full buffer and from
behind the deepest queue (vc_buf_*), a port asleep after sending, waking with
the acknowledge high and withdrawing its request (pwr), a level error and
both candidates offered (route), and the tagged flit leaving the column
behind an earlier flit of its stream and while the column buffer of row 1
holds flits (path). The chain proofs show a credit stall, a VC refused by its
sender's mirror while the receiver holds its flits (chain_row, chain_sub,
chain_col, chain_egress), a VC holding its reserved entry and the whole
shared part of its buffer (chain_sub, chain_col), a full egress FIFO while
the link is not ready (chain_egress), a credit of a shared entry arriving at
the input end of the row bus (chain_row), and the tagged flit delivered behind
an earlier flit of its stream (chain_sub, chain_col, chain_egress). chain_in
shows its tagged flit dropped at ingress (c_dropped), waiting in its queue
while the row credit mirror of the port refuses its VC (c_stall, step 10), and
delivered after such a stall behind an earlier flit of its queue
(c_delivered_stalled, step 14) and behind a full queue (c_delivered_full,
step 21).
A full queue there holds four flits ahead of the tagged one, so that with it
the VC holds its reserved entry and the whole shared part of the buffer.
The deep_cover task reaches the same four delivery and stall covers on the
reduced model in the same steps (7, 10, 14 and 21), so the deep task at depth
22 checks every property up to and including the cycle in which the tagged
flit leaves behind a full queue after a credit stall. c_dropped is left out of
the reduced model, which cannot drop a flit.

7.2 Assumptions
---------------

Each wrapper assumes only what a neighbouring unit guarantees, and each
assumption is checked in simulation by an assertion of that unit.

.. table:: Table 9. Assumptions of the proofs

   ============  ==========================================  ======================================
   Proof         Assumption                                  Checked by
   ============  ==========================================  ======================================
   mirror_*      a take only on ``ok_o``, a free only of a   a_grant_credit (elh_col,
                 held entry                                  elh_out_port), the link proof
   link          a send only on ``ok_o``, a buffer read      a_grant_credit, a_free_held of the
                 only of a held flit                         input buffer mirror
   vc_buf_*      a write only under the credit rule, a read  a_write_credit, a_read_valid
                 only of a valid head                        (elh_vc_buf)
   pwr           a grant only with room, a credit and a      a_grant_credit, a_grant_from_buffer,
                 busy column, heads on free VCs, bodies on   a_grant_head_free, a_grant_body_owner
                 their owner's VC, and an acknowledge that   (elh_col), the link model of the top
                 rises only after a request and is low in    testbench
                 reset
   route         a lookup only after the sweep with the      the header check of elh_in_port,
                 class of its VC, table writes and swaps     a_swap_idle, a_write_idle
                 only while idle                             (elh_route)
   chain_in      a flit accepted only under the credit rule  link, chain_row, and elh_route,
                 of a sender mirror that frees on every      which reports a port at or above
                 returned credit, a row credit only for an   the port count as a miss
                 entry that the tile holds, route results
                 as the model of Section 7.3 gives them
   chain_row     a flit only under the row credit mirror     chain_in to its bound (Section
                 taking at the bus input, an output port     7.4), a_port_range (elh_row),
                 below the port count, a credit from a       chain_sub
                 tile only for an entry it holds
   chain_sub     a row buffer write only under the credit    chain_row, chain_col
                 rule of a mirror at the tile and to this
                 column, a column credit only for a flit
                 that the column holds
   chain_col     a send only under the channel mirror, the   chain_sub, and ``elh_sub_alloc``,
                 flit leaving a cycle later from a register  which registers ``ch_valid_o``
                                                             and the flit from its grant
   chain_egress  a grant only with room and a credit, a      chain_col, link
                 link credit only for a flit that has
                 left the FIFO and is held downstream
   path          a row buffer write only under the credit    a_early_ahead (elh_sub),
                 rule and a cycle after its early flag,      a_row_framing and the row credit
                 packets that do not interleave on an input  mirror of elh_in_port,
                 VC, the same rule and framing per output    a_grant_credit, a_head_free_vc,
                 VC on the free channel of row 1, a credit   a_body_own_vc (elh_sub_alloc),
                 from port 2 only for a flit it holds        a_free_held (elh_credit_mirror)
   ============  ==========================================  ======================================

chain_in drives the link input from a sender mirror of the buffer size whose
credits come back without delay. A cable delay only holds credits back
longer, so a sender that keeps the rule behind a cable keeps it here as well.
The route unit is replaced by the model of Section 7.3, and no route or ECC
error occurs, so the discards behind a route miss or a level error and the
squash behind a double-bit error are left out. The drops of the header check
at ingress stay in (a malformed head, a flit without its head, an overlong
packet).
The deep task of chain_in also assumes single-flit packets and no sweep.
These restrict its model (Table 10) and are not guarantees of a neighbour.

The path proof also assumes that the body flits of a packet keep the port and
output VC of its head. No RTL assertion checks this, and the scoreboard of the
top-level tests does.

chain_sub and chain_col replace every ``elh_vc_buf`` with a per-VC FIFO model
(``elh_formal_vc_fifo.sv``), which is the behaviour that the vc_buf proofs
guarantee. The model asserts the two assumptions of those proofs, a write only
under the credit rule and a read only of a valid head, so each unit proof
discharges them for its own buffers. Section 7.4 lists every assumption of the
chain with the proof that discharges it. The chain proofs assume no packet
framing, so exactly-once delivery holds for any order of heads and tails.

7.3 Smaller models
------------------

Some proofs do not close at the sizes of the formal preset within the time
limit, so they run on the smaller models below. The RTL is the same, with a
smaller parameter.

.. table:: Table 10. Smaller models

   ============  ======================  =================================================
   Proof         Model                   Left out
   ============  ======================  =================================================
   mirror_link   24 entries, 4 VCs       VCs 4 to 7 of the input and far buffers. With
                                         eight VCs, k-induction on yices did not close in
                                         ten minutes. The full-buffer covers are left to
                                         mirror_row because each cover step past 22 takes
                                         the solver minutes
   link          10 entries, 8 VCs,      the 24-entry input buffer, cable delays above two
                 two-stage cables        cycles, the banks and lists behind the input
                                         buffer mirror, and the drops of the header check
   pwr           port 0 alone            the column units and input ports, whose
                                         behaviour is replaced by the assumptions above,
                                         and ports 1 to 3, whose inputs are free
   chain_in      formal preset, banks    the 24-entry buffer, bank sleep and wake, and the
                 of 3 entries, 34 data   adaptive choice. The route tables, replaced by a
                 bits, route model, VCs  model that gives every head a free port below the
                 0 and 1, bounded depth  port count and a free VC at the cycle of the real
                 15                      lookup, and a free sweep. Route misses, level
                                         errors, double-bit and single-bit errors and the
                                         discards, squashes and releases that follow them.
                                         Link traffic on VCs 2 to 7 and cable delay on
                                         the link. Every trace longer than 15 cycles
   chain_in      deep task, as chain_in  as chain_in, and link traffic on VC 1, packets
                 with VC 0 only on the   of more than one flit with the open-packet rules
                 link, single-flit       and the header check drops, payload and header
                 packets, payload and    values other than zero, roles other than local
                 header zero but for     and the sweep hold of the link input. Every trace
                 the tag bit, local      longer than 22 cycles
                 role and no sweep,
                 bounded depth 22
   chain_row     formal preset, 2 data   data bits 2 to 63, which the row bus does not
                 bits                    read
   chain_sub     formal preset, 3 data   the linked lists, free ring and clock gate of
                 bits, per-VC FIFO       ``elh_vc_buf``, which vc_buf_* prove. An empty
                 model of the row        list shows a stale entry at its head where the
                 buffers                 RTL shows any value, and the allocator reads
                                         heads only behind their valid flags
                                         (a_prop_head_valid). Data bits 3 to 63
   chain_col     formal preset, 2 data   as chain_sub, for the column buffers, whose
                 bits, per-VC FIFO       heads the arbiter reads only behind their valid
                 model of the column     flags (a_pick_head)
                 buffers
   chain_egress  formal preset, far      the 24-entry far buffer. At 24 entries and eight
                 buffer of 10 entries,   VCs the induction did not close in ten minutes on
                 2 data bits             bitwuzla, as for mirror_link
   path          formal preset, 8 data   data bits 8 to 63, which no unit on the path
                 bits, bounded depth 10  reads. The row bus, whose two register stages
                                         pass flits unchanged, and the input ports, both
                                         replaced by free traffic under the assumptions
                                         above. Tile 1, the subswitch of row 1 (a free
                                         channel) and the output port, of which only the
                                         VC holds are modelled, with free credits and
                                         room. Every trace longer than ten cycles
   ============  ======================  =================================================

The VC buffer is proved at the row and column size by vc_buf_full. On yices,
ten entries with eight or two VCs did not close in four minutes, and
bitwuzla closes ten entries with eight VCs at induction depth 1 in 99 CPU
seconds. vc_buf (4 entries, 2 VCs) and vc_buf_vcs (5 entries, 4 VCs) run the
same wrapper and stay in the target, because together they take under ten CPU
seconds and give shorter counterexamples.

The chain_in proof is bounded. Depth 15 checks cycles 0 to 14 after reset.
The link is ready from cycle 2, a flit accepted then is on the row bus in
cycle 7 at the earliest (c_delivered), and within the bound the tagged flit is
delivered behind an earlier flit of its queue after the row credit mirror has
refused its VC (c_delivered_stalled, step 14). A delivery behind a full queue
needs seven flits of the VC ahead of the tagged one, three that cut through
and use the three row credits of the VC and four that wait in its queue. The
sender mirror allows five flits of a VC, so the sixth waits for the link
credit of the first, which leaves the link idle for a cycle, and the tagged
flit leaves on the row bus at step 21 (c_delivered_full). At two VCs cycle 15 alone took the solver over three
CPU minutes and each further cycle two to four times as long as the one before,
so a bound of 22 cycles does not fit the time limit of the formal target.
With all eight VCs on the link, the solver had not passed cycle 13 after four
CPU minutes, so the link sends on VCs 0 and 1 only.

No smaller buffer brings that delivery earlier. The limit of a VC is the
buffer size less seven, and the buffer has four banks, so with banks of two
entries a VC holds one flit and no queue forms. Banks of three entries are the
smallest with a shared part. A row buffer of eight or nine entries leaves a VC
one or two row credits, so fewer flits are needed for the stall, but the queue
then drains one or two flits per credit round trip of four cycles and the
delivery comes later. The payload width and the number of link VCs do not
change the step either.

The deep task therefore checks a reduced model, whose cycles cost less and
grow more slowly, to depth 22. The reductions were chosen by their cost at
depth 14 on bitwuzla, as listed below. Holding the payload at zero keeps the
tag bit, so p_intact still checks the tag, the VC and the framing and poison
bits, but no longer tells two payloads apart.

.. table:: Table 10a. Cost of the reductions of chain_in at depth 14

   ===============================================  =======
   Model                                            CPU (s)
   ===============================================  =======
   chain_in as in the prove task                         55
   VC 0 only on the link                                 36
   payload and header zero but for the tag bit           46
   single-flit packets                                   47
   no sweep                                              52
   local role                                            54
   all five, the reduced model of the deep task          21
   ===============================================  =======

On the reduced model each cycle past 14 took about twice as long as the one
before, and cycles 19, 20 and 21 took about 3.4, 8.2 and 18 CPU minutes.
The prove model with the SECDED code replaced by a pass-through took 46 CPU
seconds at depth 14 against 55, so the code is kept. abc bmc3 and btormc grew
as fast per cycle as bitwuzla on the prove model (abc bmc3 took 62 CPU seconds
on cycle 13 alone), and abc pdr had reached frame 10 after five minutes on the
reduced model without closing. The deep task is a bounded check as well, and
traces of the reduced model longer than 22 cycles, and every trace of the
prove model longer than 15 cycles, are left to simulation (Section 7.5).

chain_in does not close by k-induction. It would need the list invariants of
the queues in the link RAM, the free rings of the banks and the contents of
every held entry, and at depth 4 the induction fails at once (p_free_held)
from a state with a freed entry that its mirror does not count. abc pdr had
not finished after six CPU minutes.

The path proof is bounded. k-induction was not tried on it, because it would
need the list invariants of vc_buf_full for four buffers of ten entries and
eight VCs, and one buffer alone takes 99 CPU seconds. The bound does not
cover the longest path. Depth 10 checks cycles 0 to 9 after reset. A flit can be
written in cycle 2 at the earliest, the first cycle after its early flag, and
can leave the column in cycle 8, so the bound checks the first deliveries and
the cycle after them, with a tagged flit behind at most one earlier flit of
its stream, and no trace fills a buffer. In every cycle of the bound the
count and the single copy are checked for all flits of the stream, not only
for the tagged one. Cycle 9 alone took 3.4 of the 4.9 CPU minutes of the
prove task, and each cycle took several times as long as the one before, so
a deeper bound does not fit the time limit of the formal target. Longer
waits are checked per buffer by vc_buf and in simulation by the checker of
Section 7.5.

The per-VC FIFO model holds at most one entry plus the shared part per VC
(three at ten entries and eight VCs), which the credit rule allows. The vc_buf
proofs tag one flit with one bit of data and one of metadata. The buffer never
reads either, so for every flit it returns the data and metadata that were
written, at the head of the flit's VC, exactly once and in order, and its
counts, valid flags and empty flag follow the writes and reads. That is the
behaviour of the model.

The clock gate of ``elh_vc_buf`` is read as a plain wire
(``elh_formal_clk_gate.sv``). The vc_buf proof shows that every write falls
in a cycle with the gate enable high, and the gated registers change only on
a write, so the ungated model reaches the same states.

7.4 Composition
---------------

The four invariants of the requirements rest on the proofs as follows.

* Every credit counter stays between zero and its buffer size. The link input
  and link output loops use the mirror of mirror_link and the loop of link,
  the row and column loops the mirror of mirror_row. The link proof removes
  the assumption that credits return only for held entries, for the link
  structure only. chain_row proves the row loop across the credit stages of
  the row bus, chain_sub at the row buffers, and chain_col proves the column
  loop with the credit stages of ``elh_col``. chain_in bounds the row loop
  from the pop in the input port to the row bus, and the link loop at the
  input buffer, to 15 cycles, and on its reduced model to 22 cycles. The
  squash restore of ``elh_in_row_credit`` is not proved and is checked by
  a_restore_held in simulation.
* Every packet is delivered exactly once. From the link input to the link
  output this rests on the chain of unit proofs described below. The input
  buffer is in the chain only to the bound of chain_in, and the link proof
  shows that no flit is dropped at an input for lack of a credit.
* No flit goes to a sleeping port or to a VC level outside its class. pwr
  proves the egress gate of one port. route proves the output VC of every
  route result. The adaptive choice and the queues that carry the result to
  the row bus are checked by a_row_level of ``elh_in_port`` in simulation.
* Drain before sleep. pwr proves it for the egress FIFO, the output VCs and
  the counts that the controller watches. That the column buffers are empty
  when ``col_busy`` is low is assumed.

The chain follows a flit through the units that it crosses: the input buffer
(chain_in), the row bus (chain_row), the row buffer and allocator of a
subswitch (chain_sub), the column channel, column buffer and arbiter
(chain_col), the egress FIFO (chain_egress) and the credit loop of the link
(link). Each unit proof but chain_in closes by k-induction and shows, for one
flit chosen by the solver, that the flit leaves the unit exactly once,
unchanged and after every earlier flit of its stream. The choice is free, so
this holds for every flit. The output of each unit is the input of the next,
so the flit is delivered exactly once from the link input to the link, for the
input buffer within the first 15 cycles after reset. On the reduced model of
the deep task the input buffer is checked for 22 cycles, which include a
delivery behind a full queue after a credit stall (Section 7.1). The flits of
one input, input VC, output port and output VC share one stream in every
unit, so their order is kept end to end. Where a unit holds an ``elh_vc_buf``, the proof uses
the FIFO model of Section 7.3, whose behaviour vc_buf_* prove.

Each assumption of a chain proof is a proved property of its neighbour, as
listed below. Those made at the input port are proved by chain_in only to its
bound, 15 cycles, and by the deep task to 22 cycles on the reduced model.

.. table:: Table 10b. Assumptions of the delivery chain

   =================  ==========================================  ============  ====================================
   Boundary           Assumption                                  Made by       Discharged by
   =================  ==========================================  ============  ====================================
   link to input      a flit accepted only under the credit rule  chain_in      link, the sender rule, for a cable
   buffer             of the sender mirror                                      of any delay (Section 7.2)
   row bus to input   a row credit only for an entry that the     chain_in      chain_row, the credit assertion
   buffer             tile holds                                                against the input-end mirror
   input buffer to    a row flit only under a row credit mirror   chain_row     chain_in, p_row_rule, to 15 cycles
   row bus            that takes at the bus input
   input buffer to    an output port below the port count         chain_row     chain_in, p_row_port, to 15 cycles,
   row bus                                                                      and a_row_port of ``elh_in_port``
                                                                                in simulation
   row bus to row     a write only under the credit rule of a     chain_sub     chain_row, the arrival credit
   buffer             mirror at the tile, and only to this                      assertion and the tile of the
                      column                                                    output port
   row buffer to      a credit only for an entry that the tile    chain_row     chain_sub, the row credit assertion
   row bus            holds
   row buffer         the lists behave as per-VC FIFOs            chain_sub     vc_buf, vc_buf_vcs, vc_buf_full
   row buffer         a write only under the credit rule, a read  vc_buf_*      chain_sub, a_write_credit and
                      only of a valid head                                      a_read_valid of the FIFO model
   subswitch to       a send only under the channel mirror, the   chain_col     chain_sub, the grant credit
   column             flit a cycle later from a register                        assertion, and ``elh_sub_alloc``
                                                                                registers its channel outputs
   column to          a credit only for a flit that the column    chain_sub     chain_col, the credit assertion
   subswitch          holds                                                     against the sender mirror
   column buffer      the lists behave as per-VC FIFOs            chain_col     vc_buf, vc_buf_vcs, vc_buf_full
   column buffer      a write only under the credit rule, a read  vc_buf_*      chain_col, a_write_credit and
                      only of a valid head                                      a_read_valid of the FIFO model
   column to egress   a grant only with room and a downstream     chain_egress  chain_col, p_grant_room
   FIFO               credit
   egress FIFO to     the output VC state follows the grants as   chain_col     chain_egress, p_held_view
   column             the wrapper models it
   egress FIFO to     a send only under the credit rule of the    link          chain_egress, p_link_rule
   link               sender mirror
   link to egress     a credit only for a flit that has left the  chain_egress  link, no credit returns to an
   FIFO               FIFO and is held downstream                               empty sender count
   link to input      a buffer read only of a held flit           link          chain_in, p_free_held, to 15
   buffer                                                                       cycles, and a_free_held of the
                                                                                input buffer mirror in simulation
   =================  ==========================================  ============  ====================================

The sender mirror of chain_col has the structure and inputs of the channel
mirror inside ``elh_sub_alloc``, the tile-end mirror of chain_row those of
the sender that chain_sub assumes, and the link-side count of chain_egress
moves as the sender mirror of the link proof. So each of these pairs holds
the same counts, and the assertion of one proof is the assumption of the
other.

The input port closes only to the bound of chain_in. ``elh_in_row_credit``
takes a row credit at the pop, two cycles before the flit reaches the row bus,
and chain_in checks every row bus flit against a mirror that takes at the bus,
as chain_row assumes. Beyond the bound, in the full buffer, with route and ECC
errors and with bank sleep, the row buffer write rule is checked in simulation
by a_write_credit of ``elh_vc_buf``, a_row_rule of ``in_track`` and the
pending count by a_restore_held, and the input buffer by a_list_total and
a_occupancy_matches of ``elh_in_port``, the tracker of Section 7.5 and the
scoreboards of the in_port testbench and the top-level tests. The cable is a
testbench model, so the link proof covers the credit loop and not the
transport of the flit. The bounded path proof stays in the target, because it
runs the real row and column buffers together with the allocator and arbiter
that the chain proofs run with the FIFO model.

7.5 Assertions in simulation
----------------------------

Each proved property is also a concurrent assertion in the RTL or in a
testbench checker, run by the unit testbenches and the top-level tests with
assertions on, except the chain properties that are marked below as only in
the wrapper. They are listed below. The unit testbenches vc_buf, pwr, output, sub and in_port pass with
them, and so do the top-level tests random (seeds 3 and 4), deadlock,
idle_sleep and sleep_race of the mid list.

.. table:: Table 11. Concurrent assertions of the proved properties

   ============  ===============================================  ========================
   Proof         Assertions                                       Module
   ============  ===============================================  ========================
   mirror_*      a_vc_bound, a_idle, a_rule, a_total_bound,        elh_credit_mirror
                 a_total_sum, a_shared_sum, a_shared_bound
   link          a_pending_bound, a_free_held                     elh_in_credit,
                                                                  elh_credit_mirror
   vc_buf_*      a_read_oldest, a_write_unheld,                   elh_vc_buf
                 a_count_written, a_lists_sound
   pwr           a_request_drained, a_request_after_ack,          elh_pwr, elh_top
                 a_block_covers_sleep, a_sleep_drained,
                 a_no_flit_in_sleep
   route         a_min_vc_kept, a_cand_class_kept,                elh_route
                 a_cand_level_kept
   chain_in      a_row_rule, a_credit_owed, a_track_ingress,      in_track in the in_port
                 a_track_held, a_track_pop, a_track_order,        testbench, elh_in_port,
                 a_track_once, a_track_intact, a_track_column,    elh_credit_mirror
                 a_arrival_placed and a_free_held. The tag count
                 of the stages and the rule against drops for
                 lack of a credit only in the wrapper
   chain_row     a_one_tile, a_hit_when_valid and a_early_ahead,  elh_row, sub_track in
                 and a_track_held, a_track_once and               the subswitch testbench
                 a_track_order over the two bus stages. The bus
                 credit loop only in the wrapper
   chain_sub     a_prop_head_valid, a_prop_meta, a_read_live,     elh_sub_alloc, elh_sub,
                 a_grant_credit, a_read_onehot, a_read_head,      elh_vc_buf, sub_track in
                 a_write_credit and a_read_valid, and a_track_*   the subswitch testbench
                 for the tagged flit. The row loop equality
                 only in the wrapper
   chain_col     a_pick_head, a_view_held, a_grant_credit,        elh_col, elh_vc_buf
                 a_grant_from_buffer, a_write_credit and
                 a_read_valid. The tagged flit and the column
                 loop equality only in the wrapper
   chain_egress  a_fifo_fill_bound, a_fifo_head_first,            elh_out_port
                 a_fifo_pointers, a_egress_hold, a_grant_room,
                 a_grant_credit, a_credit_free_held. The tagged
                 flit and the link-side rule only in the wrapper
   path          a_track_known, a_track_stream, a_track_once,     sub_track in the
                 a_track_order, a_track_not_passed,               subswitch testbench
                 a_track_intact, a_track_held,
                 a_track_one_copy, a_track_ahead
   ============  ===============================================  ========================

The chain properties marked as only in the wrapper are immediate assertions
of the formal wrappers, which no simulation runs. For them the scoreboards of
the subswitch testbench, the output testbench and the top-level tests are the
simulation check.

The chain_in properties run in simulation in ``in_track``, which the in_port
testbench instantiates over the ports and stages of ``elh_in_port`` at the
mid preset. It follows one flit at a time through the same stages as the
wrapper, the first flit accepted after 16 cycles and after each delivery,
drop, discard or squash the first flit accepted 1 to 64 cycles later. A flit
behind a double-bit error is not compared with its input, because its header
may be rebuilt. The tracker's mirrors take at the row bus and count the link
credits owed. Each test that sends a flit fails if no flit was tagged or if
the tagged flit has not left after the drain. The 36 in_port tests pass with
it and tag 9 to 399 flits each.

The path properties run in simulation in ``sub_track``, which the subswitch
testbench instantiates over its row bus and subswitches at the mid preset.
There the path ends at the subswitch channel, so the column part of path has
no simulation counterpart. The checker tags the first flit that enters after
16 cycles, and after each delivery the first flit that enters 1 to 64 cycles
later. The stream counts also cover the two row bus stages. Each test fails
if no flit was tagged or if the last tagged flit has not left after the
drain. The subswitch tests pass with it (Section 7.6). On a copy of
``elh_sub_alloc`` whose row buffer read is left out for head flits, with the
checks of the testbench model switched off, a_track_held fails in random seed
1. In dr1 seed 1 the checker misses the same fault, which only the model
catches, because the checker watches one stream at a time.

7.6 Results
-----------

Each task below was run by ``make formal`` with ``FORMAL_JOBS=2``, so through
``dv/formal/run.sh`` and at most two at a time, on a shared 8-core host whose
load average stayed between 8 and 13. The two deep tasks were run by ``make
formal-deep`` with ``FORMAL_JOBS=1``. Time is the wall time that the script
prints, and CPU is the process time that SymbiYosys reports for the task with
its solvers. The 30 tasks of ``make formal`` take 18.6 CPU minutes in all and
the target 10.9 minutes, of which the path prove task takes 8.3 CPU minutes,
the two chain_in tasks 2.9 and the other eight chain tasks 1.5. The deep task
of chain_in takes 31.8 CPU minutes, of which cycle 21 takes 17.5. Against the
previous measurement, the CPU times of the tasks moved by up to a third (link
prove 10 s against 14 s, chain_in prove 123 s against 145 s). The chain tasks
use bitwuzla for induction and yices for covers, as most other proofs do, and
were not run on the other engines, except chain_in, which runs all four tasks
on bitwuzla. On chain_in yices
took about 2.4 times as long per cycle on the prove task and about five times
as long on the cover task.

.. table:: Table 12. Formal results

   ============  ==========  ===========================  ================  ========  =======
   Proof         Task        Result                       Engine            Time (s)  CPU (s)
   ============  ==========  ===========================  ================  ========  =======
   link          prove       PASS, induction depth 3      smtbmc bitwuzla         11       10
   link          cover       PASS, 3 of 3 within 20       smtbmc yices             1        1
   mirror_link   prove       PASS, induction depth 2      smtbmc bitwuzla          6        6
   mirror_link   cover       PASS, 4 of 4 within 24       smtbmc bitwuzla         37       36
   mirror_row    prove       PASS, induction depth 2      smtbmc bitwuzla          3        2
   mirror_row    cover       PASS, 6 of 6 within 14       smtbmc yices             0        0
   pwr           prove       PASS, induction depth 4      smtbmc yices             1        0
   pwr           cover       PASS, 5 of 5 within 24       smtbmc yices             1        1
   route         prove       PASS, induction depth 4      smtbmc yices             1        0
   route         cover       PASS, 4 of 4 within 24       smtbmc yices             2        1
   vc_buf        prove       PASS, induction depth 1      smtbmc bitwuzla          3        2
   vc_buf        cover       PASS, 5 of 5 within 12       smtbmc yices             1        0
   vc_buf_vcs    prove       PASS, induction depth 1      smtbmc bitwuzla          5        4
   vc_buf_vcs    cover       PASS, 5 of 5 within 12       smtbmc yices             1        0
   vc_buf_full   prove       PASS, induction depth 1      smtbmc bitwuzla        167      166
   vc_buf_full   cover       PASS, 5 of 5 within 12       smtbmc bitwuzla         18       17
   vc_buf_col    prove       PASS, induction depth 1      smtbmc bitwuzla         85       83
   vc_buf_col    cover       PASS, 5 of 5 within 12       smtbmc bitwuzla         13       12
   chain_in      prove       PASS, bounded depth 15       smtbmc bitwuzla        125      123
   chain_in      cover       PASS, 5 of 5 within 24       smtbmc bitwuzla         54       53
   chain_in      deep        PASS, bounded depth 22       smtbmc bitwuzla       1913     1908
   chain_in      deep_cover  PASS, 4 of 4 within 22       smtbmc bitwuzla         35       38
   chain_row     prove       PASS, induction depth 2      smtbmc bitwuzla         32       31
   chain_row     cover       PASS, 3 of 3 within 12       smtbmc yices             2        1
   chain_sub     prove       PASS, induction depth 2      smtbmc bitwuzla         27       26
   chain_sub     cover       PASS, 6 of 6 within 12       smtbmc yices            15       13
   chain_col     prove       PASS, induction depth 2      smtbmc bitwuzla         11       11
   chain_col     cover       PASS, 4 of 4 within 12       smtbmc yices             6        5
   chain_egress  prove       PASS, induction depth 2      smtbmc bitwuzla          3        3
   chain_egress  cover       PASS, 4 of 4 within 12       smtbmc yices             1        0
   path          prove       PASS, bounded depth 10       smtbmc bitwuzla        502      500
   path          cover       PASS, 3 of 3 within 10       smtbmc yices            13       11
   ============  ==========  ===========================  ================  ========  =======

The engines were chosen by running the large tasks on the alternatives, with
the same model, properties and depth. Bitwuzla closes the k-induction of link,
the two mirrors and the two vc_buf proofs in about half the CPU time of yices
or less, and vc_buf_vcs in 6 CPU seconds instead of 299. The vc_buf_full
cover task took 173 CPU seconds on yices, against 14 on bitwuzla, for the
same covers at the same steps. abc pdr was slower than k-induction on link
and vc_buf_vcs. The path prove task stays on
bitwuzla, because yices, boolector and abc bmc3 fell behind it by step 7 at
the latest (abc bmc3 spent over two CPU minutes on step 7). Its cover task
runs on yices, which needs about 40 % less CPU time there than bitwuzla. On the mirror_link
cover, yices and boolector were several times slower than bitwuzla, and
``vcd off`` or the ``--stbv`` encoding saved no measurable time.

With the path checker the subswitch testbench passes twelve of its thirteen
tests (``make test``, unit sub). The thirteenth, matching seed 1, fails only
its rate bound and is listed as a known issue.

To check that the proofs can fail, each was run once on a copy of the RTL
with a one-line fault. The faults and outcomes are listed below.

.. table:: Table 13. Faults placed for the proofs

   ============  ===============================================  ==============================
   Proof         Fault                                            Outcome
   ============  ===============================================  ==============================
   mirror_row    ``shared_room_q`` set while the shared count     UNKNOWN, the rule property
                 equals N - 8                                     fails
   vc_buf        ``write_to_idle`` inverted for a VC that holds   UNKNOWN. A bounded run of 8
                 flits                                            cycles fails p_data
   pwr           ``block_i`` left out of ``egress_ready_o``       FAIL at step 2, p_no_grant
   route         the low level bit of ``min_vc_o`` cleared        UNKNOWN, p_min_level fails
   route         one level taken off every candidate              PASS. Candidates are offered
                                                                  at arrival level 0 only, so
                                                                  the lowered level stays at 0
                                                                  or wraps into a level error
   path          the column buffer read left out for head flits   FAIL at step 9, p_held. A head
                 (``read_valid`` of ``elh_col``)                  of the watched stream leaves in
                                                                  step 8 and stays in its list
   path          the row buffer read left out for head flits      FAIL at step 5, p_held and
                 (``rd_valid_o`` of ``elh_sub_alloc``)            p_one_copy. The tagged head is
                                                                  on the channel and still in
                                                                  its row buffer list
   link          ``add_free`` of ``elh_in_credit`` without its    UNKNOWN, the per-VC sum of the
                 VC match, so a free counts on every VC           loop fails
   mirror_link   as mirror_row                                    UNKNOWN, p_shared_room fails
   vc_buf_vcs    ``write_to_idle`` taken at a count of two        UNKNOWN, the head list property
                 instead of one                                   fails
   vc_buf_full   as vc_buf_vcs                                    UNKNOWN, the head list property,
                                                                  the head tag property and
                                                                  p_data fail. A bounded run of 8
                                                                  cycles fails the first two at
                                                                  step 3
   path (cover)  the column buffer fault above                    FAIL, c_behind_stream is not
                                                                  reached
   chain_row     ``tile_valid_q`` set from ``bus_valid_q``, so    FAIL at step 3, the bus credit
                 a flit goes to every tile                        loop, p_intact and p_latency
   chain_sub     the row buffer read left out for head flits      FAIL at step 4, p_one_copy
                 (``rd_valid_o`` of ``elh_sub_alloc``)
   chain_col     the column buffer read left out for head flits   FAIL at step 6, the tag in its
                 (``read_valid`` of ``elh_col``)                  list and p_one_copy
   chain_egress  ``head_valid_q`` loaded from the grant alone,    FAIL at step 4, p_one_copy
                 so a flit moving up from the spare entry is
                 lost
   chain_egress  ``spare_empty`` left out of ``load_grant``       PASS. A grant needs room, and
                                                                  with the spare entry filled
                                                                  the two-entry FIFO is full, so
                                                                  a grant never meets a waiting
                                                                  spare entry
   chain_in      the cut-through left out of the row credit       FAIL at step 10, p_row_rule. In
                 take (``cut_take`` of ``elh_in_port``), so a     simulation a_row_rule of
                 flit that cuts through takes no row credit       ``in_track`` fails in 19 of the
                                                                  35 in_port tests, and a_free_held
                                                                  of the row mirror of the port
                                                                  in the others
   ============  ===============================================  ==============================

The chain rows were run as bounded checks of ten cycles on bitwuzla, and the
chain_in row with its own task at a bound of 12. The induction of chain_sub
and chain_col with the same faults ends UNKNOWN, with p_one_copy failing.

The link, mirror_link and vc_buf_vcs rows were run after the change of engine,
on bitwuzla, and the path cover row on yices. The mirror_row fault was run again on bitwuzla, and
the vc_buf_vcs fault also on vc_buf, both with the same outcome (UNKNOWN).

The second route fault survives because route proves the bound of the
requirements (class kept, level never lower), not the exact level of the
output level table. The exact level is checked by the scoreboard of the
top-level tests.

8. Coverage
===========

``make test`` builds every model with Verilator line coverage
(``--coverage-line``) and the cover properties of the testbench
(``--coverage-user``), and every passed test writes its own data file beside
its log. ``make coverage`` depends on ``make test`` and only merges these files
with ``verilator_coverage`` and checks them (``dv/coverage/report.py``), so no
simulation runs twice. ``COVERAGE=0`` builds plain models, and
``make coverage`` then fails. Testbench code carries no line points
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

8.1 Exclusions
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

8.2 Cover points
----------------

The cover properties sit in ``dv/top/tb_cover.svh``, and those of congestion
marking in ``dv/top/tb_marking.svh``. Each is written at the top-level pins,
read through the reference model where a packet's output port, table version
or fault is needed. The marking points read the test hooks. The first six cover the five corner
cases of the requirements, the sleep race at two offsets, and each point names
the test that aims at it.

.. table:: Table 14. Cover points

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
   c_ack_at_fall      ``out_sleep_ack`` rises in the cycle ``out_sleep_req`` falls      wake_in_entry
   c_wake_asleep      ``out_sleep_req`` falls while ``out_sleep_ack`` is high           idle_sleep
   c_core_reset       core reset while a header is taken and not yet delivered          core_reset
   c_apb_reset        APB reset while ``PSEL`` is high                                  apb_reset
   c_irq              ``irq`` rises                                                     err_regs
   c_mark_below       a head is granted at a port whose role has marking on, with the   mark_ramp
                      queue of two cycles before at or below kmin
   c_mark_ramp        the same, with the queue above kmin and below kmax                mark_ramp
   c_mark_above       the same, with the queue at or above kmax                         mark_step
   =================  ================================================================  ==============

8.3 Results
-----------

The figures below were measured on this release by ``make coverage`` in
``.ci/run``. The four tests listed as known issues (congestion with seeds 30
and 36, cost_saturated and sub matching with seed 1) fail and add no data.
Eleven exclusions apply, and every cover point of Table 14 is hit.

.. table:: Table 15. Coverage over ``rtl/``

   ====================  ==================  ==================
   Scope                 Lines               Branches
   ====================  ==================  ==================
   Total, target 90 %    2,419 of 2,422,     676 of 684,
                         99.9 %              98.8 %
   ====================  ==================  ==================

The eight missed branches are reported in ``build/coverage/missed.txt``, not
excluded. Continuous assignments without a conditional operator carry no
point, so they are not in the figures.

9. Mutants
==========

``make mutants`` plants each one-line fault of ``dv/mutants/mutants.tsv`` in
a copy of the RTL under ``build/mutants`` and runs the unit test named in its
row. A mutant is killed when that test fails. Each row gives the columns
listed below.

.. table:: Table 16. Columns of the mutant table

   ==========  ================================================================
   Column      Content
   ==========  ================================================================
   id          mutant name, m001 upward
   module      module that holds the line
   file        RTL file
   line        line number at the draw. The runner finds the line by its old
               text nearest to that number
   kind        ``control`` or ``other``
   operator    fault operator of ``dv/mutants/draw.py``
   old, new    the line before and after the fault
   bench       unit testbench folder
   plusargs    the test and seed, as listed in that bench's ``tests.txt``
   ==========  ================================================================

The table holds 75 rows, 41 of them in control logic, and every test it
names is a test of Table 1b. Rows were drawn by ``dv/mutants/draw.py``: the
30 of the first draw and the rows drawn later for each changed unit (up to
m087), less seventeen whose lines are gone (m014, m024, m025, m035, m036,
m043, m045, m046, m051, m052, m053, m055, m056, m059, m075, m077 and m078).
The line of m014 went when the register bridge's next state was formed
ahead of PSEL and PENABLE. Rows
m075 to m087 were drawn on the lines changed by packet credits and marking
(seed 101 with ``--units 'elh_(mark|out_port|csr|cnt|top)'`` and seed 102
with ``--units 'elh_(sub|sub_alloc|in_link|in_read)'``, and after the
row-credit logic was reworked for timing, seed 103 with ``--units
'elh_(in_queue|in_row_credit|credit_mirror|in_port)$'``, each with
``--changed`` at release 1.0), and their bench and test were then set by
hand to the most direct test. m075 and m077 survived as equivalent mutants:
the marking base address is a multiple of 1,024, so subtracting it left the
role bits unchanged, and at a queue equal to kmin the excess is 0, so the
flag that kept the excess from wrapping was redundant. Both lines held
logic that does nothing, so it was removed (the role is read from address
bits 4:3, and the excess saturates at 0), and the rows left the table with
m078, whose line went with the flag. The room compare of m005 moved into a
new assignment of the credit mirror, where m089 now sits. A surviving mutant is waived in
``dv/mutants/waivers.txt`` with its reason, at most two. The continuous
integration run of release 1.0 killed 59 mutants, and the two survivors
(m013 and m015) are the waived ones. ``make eqy`` proves m013 equivalent to
the RTL.

10. Gate-Level Tests
====================

``make pnr`` runs a reset test of each unit in Icarus on its synthesized and
on its routed netlist (``syn/gate_<unit>.sv`` with ``syn/gate_reset.svh``).
The test starts the netlist from X, holds reset for four cycles on idle
inputs and checks every control output, in reset and in the cycles after it,
against the value that idle inputs must give:

* valid, busy and event outputs low, and no credit returned,
* buffer clock enables off, and every VC free to send,
* settings at their reset values,
* the table sweep busy for ``groups - 1`` cycles from the release, and
  ``in_ready`` high from the cycle after it,
* every input-buffer bank awake on the formal preset,
* in the ``elh_pwr`` test, the sleep request raised exactly the reset idle
  time after a sweep of 512 cycles.

Fields qualified by a valid bit are left out, because they are not reset.
The test of ``elh_csr`` also reads ID, PWR_AWAKE and PWR_CLOCK over APB. A
test that reaches no verdict within its cycle bound, or whose simulation runs
past 10 minutes, fails. For each unit a copy of the test with one expected
value changed fails on the synthesized netlist, so the test can fail.

``make gate-top``, which ``make pnr`` runs last, synthesizes the whole top at
the formal preset with 256-bit flits (``syn/elh_gate_top.sv``) and runs the
top-level test pairs with seed 1 on its netlist in Verilator (Table 2).
The netlist keeps the unit hierarchy, identical units are merged and the
combinational cells and plain flops are inlined into each unit by Yosys,
because Verilator did not finish inlining the cells of the flat netlist. The
scoreboard checks every packet as in the RTL runs, and a copy of the netlist
with the D input of one output flit flop tied low fails the test.
