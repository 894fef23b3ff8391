=============
Design Review
=============

.. sectnum::

Method
======

The architecture was reviewed before design work began. Each finding is a
concrete case, worked cycle by cycle through the plan, in which the plan loses
data, deadlocks, misses a stated limit or cannot be built. A finding is
serious when it breaks one of the router's invariants or a stated target, and
minor otherwise. Every finding was fixed in the architecture or states why
it needs no change, and names the test or run that covers it where one
applies. The specification cited below is the Elpasolite-HRR Interface
Specification, and the tests are those of the Elpasolite-HRR Test Plan.

Plan Review
===========

The findings of the first review of the plan are listed in the following
table. The Test column names a testbench and its test, as listed in the test
plan, an assertion and its module, or the make target of a run.

.. list-table::
   :header-rows: 1
   :widths: 6 40 9 35 10

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test
   * - DR1
     - Two inputs of one tile row each send a level-0 packet to a global port
       and a level-1 packet to an endpoint port in the same column. All four
       map to output VC level 1, their flits interleave in one row-buffer list
       and each head waits behind the other input's packet. Across routers the
       same merge closes a ring through three groups.
     - Serious
     - Row-buffer lists and the input port's credits toward them are kept per
       input VC. Column buffers stay per output VC.
     - sub dr1; top deadlock
   * - DR2
     - With one bank awake, a body flit must be written into the bank whose
       header is read in the same cycle, and no other bank is legal while
       in_ready stays high. At full load the only free entry can sit in the
       bank being read.
     - Serious
     - Writes take priority. The write bank is fixed one cycle ahead and the
       read scheduler skips queue heads in that bank.
     - in_port onebank, edge; a_write_awake, a_read_awake and
       a_bank_one_access of elh_in_port
   * - DR3
     - A double-bit error on flit 4 of a queued packet is found after flit 5
       has been read and has taken a row-buffer credit. Sending flit 5 gives a
       body flit without a head, and dropping it loses the credit.
     - Serious
     - The check stage squashes the read-ahead flits of the failing VC,
       restores their row-buffer credits and returns each link credit once.
     - in_port ecc; top ecc
   * - DR4
     - Group 7 is updated and swapped in, then group 9. The second swap
       reactivates the copy that never received the group 7 update.
     - Serious
     - After every swap each port copies its new active tables into the
       shadow copy in idle cycles. Table writes and the next swap wait for
       the copy to end.
     - top swap_traffic; csr swap_wait, table_write_wait
   * - DR5
     - A header arrives one cycle after a sleep request, and the request is
       held until the acknowledge. The wait is the entry time plus the wake
       time, which breaks the wake bound when entry takes more than about 60
       cycles.
     - Serious
     - The router may withdraw its request before the acknowledge. The link
       layer accepts flits until it acknowledges and drops the acknowledge
       within the wake time after the request falls.
     - top wake_in_entry, sleep_race; pwr race, entry; make model
   * - DR6
     - Half of all traffic goes to one hot group. If packets arriving on
       local ports may only use the global candidate, 15.25 line units of
       global capacity must carry 15 of the 32 hot units, which caps
       throughput near 80% and below it with ordered packets.
     - Serious
     - Packets arriving on local ports may take either candidate. A packet
       diverted onto a local port rises one level, and the VC graph stays
       acyclic within four levels.
     - top congestion (mid), congestion on the full preset (make measure)
   * - DR7
     - A non-minimal candidate prefetched before a swap routes a packet by
       two table versions.
     - Minor
     - The prefetch carries its copy index and is discarded after a swap.
     - adapt route_swap; top swap_nonmin
   * - DR8
     - Tile coordinates written for 8 by 8 tiles break the mid and formal
       presets.
     - Minor
     - Coordinates are computed from the number of tiles per side.
     - lint and elab on every preset
   * - DR9
     - The group-table sweep after reset outlasts a bounded proof on the
       formal preset, which then passes without seeing traffic.
     - Minor
     - The group count is a configuration field, small in the formal preset,
       and every proof carries a cover property that a packet is delivered.
     - make formal (the delivery cover of every proof, test plan Table 8a;
       the route covers are reached after the table sweep)
   * - DR10
     - The stuck-VC watchdog fires on a VC that only waits for its port to
       wake.
     - Minor
     - The count pauses while the port is entering sleep, asleep or waking.
     - top watchdog_sleep, watchdog
   * - DR11
     - A reset of the APB domain alone leaves an access half done, or the
       first access after it completes on a stale acknowledge.
     - Minor
     - An abandoned access may still take effect, as specified. The bridge
       starts no access until its handshake is idle.
     - csr apb_reset; top apb_reset
   * - DR12
     - A congestion hint carried only with credits freezes on an idle link.
     - Minor
     - The hint is driven and sampled in every cycle.
     - output random (status word with the last hint checked every
       cycle); top hint_move
   * - DR13
     - A global port restored by consolidation while asleep stays asleep and
       is costed at its wake time.
     - Minor
     - Restoring a port starts its wake.
     - top load_step; pwr shed, restore
   * - DR14
     - Row and column buffers exceed the 4,096-bit limit for flop arrays.
     - Minor
     - Stated as an exception. They stay in flops.
     - make synth (no row or column buffer is mapped to a macro)
   * - DR15
     - Downstream credits in use include about 206 flits in flight on a
       170-cycle cable, which hides real queues in the routing cost.
     - Minor
     - A programmed allowance is subtracted before the backlog is quantized.
     - output random (backlog less the allowance checked every cycle);
       top congestion
   * - DR16
     - The credit loop from the input port to the row buffer takes about 10
       cycles, not 7.
     - Minor
     - The figure is corrected. Nine credits still give one VC 0.9 flits per
       cycle, above line rate.
     - in_port read_rate (one VC with a row loop of ten at 0.90 flits per
       cycle); sub boundary
   * - DR17
     - A header rebuilt after a double-bit error has no stored destination.
     - Minor
     - Destination, class and ordered bit are stored with the route result.
     - in_port ecc, divert (a rebuilt diverted header); top ecc,
       ecc_header
   * - DR18
     - The mid preset is far above 60,000 cells and cannot be laid out whole.
     - Minor
     - Layout runs unit by unit. A unit above 40,000 cells, or one whose
       detailed routing does not fit in the machine's memory, is laid out at
       the formal preset, named in the datasheet (Section 6.4).
     - make pnr
   * - DR19
     - A two-stage allocator working on state one cycle old grants a column
       VC or the last shared credit twice.
     - Minor
     - Eligibility counts the grants still in flight.
     - sub random, hotvc with a_credit_bound, a_credit_vc_bound and
       a_body_own_vc of elh_sub_alloc

Second Review
=============

A second review of the plan found the cases in the following table.

.. list-table::
   :header-rows: 1
   :widths: 6 40 9 35 10

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test
   * - R1
     - An empty input-buffer bank is shut down while the banks left awake
       hold less free space than the wake margin, and a burst overruns them.
     - Serious
     - A bank is shut down only while the free space of the remaining awake
       banks stays above the margin, with hysteresis.
     - in_port bank_margin
   * - R2
     - A double-bit error on a tail flit squashes the next packet on the same
       VC, or a flipped stored tail mark merges two packets.
     - Serious
     - Head and tail marks are kept in flops beside the next pointers. Squash
       and discard stop at the failing packet's own tail.
     - in_port ecc; top ecc
   * - R3
     - Two sleeping ports in one column wake one after the other, each
       waiting for the column-buffer space held by the other, so a packet
       waits two wake times.
     - Serious
     - The wake starts when the route result selects the port at the input,
       and the port is held awake until the packet has left.
     - top column_wake; pwr parallel, held
   * - R4
     - Diverted transit traffic keeps shed global ports awake.
     - Minor
     - Every router sheds the same group offsets in one fixed order, and only
       intermediate groups whose onward port stays awake are drawn. The power
       test includes transit traffic.
     - top low_load (transit traffic on global ports); top shed_classes;
       adapt route_discard
   * - R5
     - With one bank awake, traffic returning at line rate is read more
       slowly than it arrives, because writes have priority.
     - Minor
     - A second bank is also woken when writes block reads (at the first
       blocked read since X1), and writes are steered away from the bank
       being read.
     - in_port bank_return, read_rate
   * - R6
     - After a reset of the APB domain, a new access takes the acknowledge of
       an abandoned access still pending in the core.
     - Serious
     - The core returns a synchronized busy level. After presetn is released
       the bridge waits out the synchronizer delay and then for busy and
       acknowledge to be low.
     - csr abandoned_write; top apb_reset_copy

Review of the Adaptive, Power and Allocator Changes
===================================================

The adaptive stage, the power controller, the subswitch allocator that
retries on another channel and a proposed two-cycle output arbitration
changed the plan. They were reviewed from the requirements and the
specification alone, and the review found the cases in the following table.

.. list-table::
   :header-rows: 1
   :widths: 6 40 9 35 10

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test
   * - C1
     - Classes 8 to 15 are shed and far groups are consecutive. A packet
       whose minimal port is shed is offered a random global port whose
       onward class is shed seven times in eight, so it takes the shed port
       and wakes it. Up to 15 of 16 global ports stay awake at 10 % load.
     - Serious
     - Candidate 2 is chosen among the global ports that pass every check
       for the packet, including its onward class.
     - adapt route_consolidated; top low_load
   * - C2
     - Candidate 1 checks only the onward class. A packet diverted through a
       local port reaches a router whose minimal port toward the
       intermediate group is in a shed class, and wakes it.
     - Serious
     - Candidate 1 also requires that the class of its first global hop is
       awake.
     - adapt route_first_hop
   * - C3
     - With the output arbitration over two cycles, a header that slips two
       cycles behind writes to its only awake bank takes 19 cycles at zero
       load, above the 18-cycle limit.
     - Serious
     - The output arbiter picks its next flit a cycle ahead from registered
       state, with the flit written in that cycle as a candidate, so the
       grant still takes one cycle and the zero-load path stays within the
       limit (14 cycles on the mid and full presets).
     - top latency, latency_paced; make measure latency_sample
   * - C4
     - The register map and C header gave reset values of ADAPT and PWR_SHED
       that differ from the package, so a load step after a quiet period
       never restored the shed ports.
     - Serious
     - The register map and the C header give the package's values.
     - csr reset_values; top power_regs, load_step
   * - C5
     - A set hold bit diverts onto a sleeping or shed candidate while the
       minimal port is cheaper than that candidate.
     - Minor
     - The hold branch also requires the minimal cost to exceed the
       candidate's cost. The review of the hold rule later replaced this
       by m > h + divert_threshold.
     - adapt adapt_directed
   * - C6
     - A packet diverted onto a local port leaves one level above the next
       packet of its input VC to the same port, and can be overtaken by it.
       The specification promised order between them.
     - Minor
     - Order is owed only to packets that also leave on the same output VC.
     - top congestion (scoreboard order rule)
   * - C7
     - A flit proposed behind a pending proposal that then loses stage 2 is
       granted ahead of it.
     - Serious
     - No change. The proposal behind the pending one is taken only in the
       cycle in which the pending one wins stage 2. When it loses, the next
       proposal is picked from the list heads alone.
     - sub boundary, matching, random with the ownership assertions

Review of the Input-Buffer Cut-Through
======================================

Cut-through of the input buffer for a VC with an empty queue changed the
plan of the input port. It was reviewed from the requirements and the
specification text alone, and the review found the cases in the following
table.

.. list-table::
   :header-rows: 1
   :widths: 6 40 9 35 10

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test
   * - X1
     - With one bank awake every flit writes the bank, also one that cuts
       through. Once one flit fails to cut through (a discard grant, a busy
       row credit), its queue is read only in cycles without a write, 7 of 17
       at line rate with 9-flit packets, and heads wait 8, 15, 22 and 27
       cycles and more. The wake trigger needed more than two flits queued.
     - Serious
     - A second bank is woken at the first read blocked by a write while no
       bank is waking, and writes are steered away from the banks of queue
       heads. The bank wake time is stated, and the line-rate latency bounds
       include it.
     - in_port bank_return, read_rate; top latency_paced
   * - X2
     - A flit that cuts through takes the row credit that an older buffered
       head waits for, in a cycle in which that head is blocked by the write
       to its bank and nothing is granted. The head can starve.
     - Serious
     - No flit cuts through toward a column that a queued head waits for
       (condition 6). The read scheduler and watchdog text say so.
     - in_port cut_held, cut_refill
   * - X3
     - A bank whose flits all cut through looks empty between the free of one
       flit and the allocation of the next, and is shut down under the next
       write.
     - Serious
     - An entry counts against its bank from its allocation. A shutdown is
       not decided in a cycle that allocates in the bank, and the bank leaves
       the usable set in the next cycle, so the allocation wins.
     - in_port bank_power, onebank (a_write_awake)
   * - X4
     - A body flit right behind a head checks the row credit of the previous
       packet's column, because the open packet's column was set only when
       the head was granted.
     - Serious
     - The column is set at the end of the cycle in which the head cuts
       through or is granted, and a flit behind a queued head is appended
       (Table 6e of the specification).
     - in_port new_column
   * - X5
     - Table 6d blamed condition 1 at t = g, the credit text spoke of two
       entries, the squash applied behind a failing tail, and the restore
       cycle of a squashed credit, the backlog count and the reset outcome
       of a cut-through flit were not given.
     - Minor
     - The text is corrected and the missing cycles and outcomes are stated.
     - in_port dbe_cut, reset_train

Review of the Port Cost and On-Demand Restore
=============================================

The adaptive stage's port cost was rebuilt around a wake term, and the power
controller was given a restore of shed classes on demand. The changed rules
were reviewed from the requirements and the specification text alone, and
the review found the cases in the following table.

.. list-table::
   :header-rows: 1
   :widths: 6 40 9 35 10

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test
   * - A1
     - Classes 8 to 15 are shed and a hot flow saturates the class 1 port.
       One awake global port passes candidate 2 on every packet, fills to a
       queue term of 6 and so costs 12. The packets go minimal, but no
       restore request is raised because a candidate was offered, and the
       shed ports stay idle.
     - Serious
     - A request is raised by every eligible packet that takes its minimal
       port with m > wake_cost + divert_threshold, whether or not a
       candidate was offered.
     - adapt adapt_request; top restore_on_demand
   * - A2
     - A request every 33 cycles restores a class while the port of the
       previous restore is still waking, so all eight shed classes come back
       for one hot port. Later windows shed them again, and the cycle
       repeats.
     - Serious
     - A request is dropped while a port of the class last restored on
       demand is waking or asleep, and a window sheds nothing when a request
       reached the controller in it or in the window before.
     - pwr demand, demand_random; top restore_on_demand
   * - A3
     - The restore was allowed up to four cycles after the choice, so a
       request near a window end could meet the window's shed in several
       orders with different outcomes.
     - Serious
     - The request reaches the controller one cycle after the choice and
       the restore is applied two cycles later. A request in a window's last
       cycle belongs to that window.
     - pwr demand_race
   * - A4
     - A hold bit set before a port slept keeps diverting that port's
       packets after it sleeps, because a sleeping port's cost includes the
       wake term and never falls below the return threshold, so the bit
       never clears.
     - Serious
     - The hold rule applies only to an awake, unshed minimal port and
       compares its queue term with the return threshold. A wake term
       clears the bit.
     - adapt adapt_hold_sleep; top cost_wake
   * - A5
     - Packets that arrive on global ports are never diverted. If they carry
       hot traffic, eight line rates meet a port that drains a quarter of
       one, and the use case 2 figure cannot reach 80 %.
     - Serious
     - The use case 2 traffic sends hot packets only from endpoint and local
       ports, with a small ordered share that fits in the slow port. The
       test plan states the mix (Section 5.1, Table 5) and a bound from the
       port roles.
     - top congestion (bound printed beside the figure)
   * - A6
     - Sums of a candidate's cost and the threshold reach 750 and wrap in 9
       bits. A neighbour hint of 7 was said to equal a saturated port. A
       return threshold of 1 kept a hold bit on a port at backlog 1. The
       hint of a sleeping lane and the cost of a waking port were not
       stated.
     - Minor
     - The sums are formed in 10 bits, the text gives the correct figures,
       the return threshold resets to 2, and the hint and waking cases are
       stated.
     - adapt adapt_cost, adapt_random

Review of the Hold Rule
=======================

The hold rule of the adaptive choice first compared the minimal cost with
the cheaper candidate's doubled cost, so in a burst toward one port, whose
routed-packet term stops at 7 backlog steps, the held inputs sent the burst
back to it. A change that compared the minimal cost with the candidate's
first hop (m >= h) was reviewed from the requirements and the changed text
alone, and the review found the cases in the following table. The rule in
the specification is the one in the Fix column.

.. list-table::
   :header-rows: 1
   :widths: 6 40 9 35 10

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test
   * - H1
     - Two held ports that both show a queue term of 7 send each other's
       packets on two global hops for as long as both stay at 2 or more,
       because m >= h holds with equality in both directions.
     - Serious
     - The hold needs m > h + divert_threshold, so held traffic only flows
       from a longer queue to a shorter one.
     - adapt adapt_directed (held, h not short enough)
   * - H2
     - A held port at 15 diverts onto a candidate whose neighbour reports 7,
       a path 15 steps dearer, for thousands of cycles.
     - Serious
     - The strict margin bounds the candidate's c below 2m. No separate
       margin field was added.
     - adapt adapt_random
   * - H3
     - The candidate is picked by c but tested by h, so a sleeping candidate
       with a lower c is woken while an awake candidate with a short first
       hop was offered.
     - Serious
     - The hold takes the awake candidate with the lower h, and a candidate
       that is not awake or is shed never qualifies.
     - adapt adapt_directed (held, lower h of candidate 2), adapt_hold_sleep
   * - H4
     - In the use case 2 traffic the hold cannot be set again once it has
       cleared, so traffic can alternate between the slow port and its
       candidates.
     - Serious
     - No change. The first rule sets the hold again once the candidates
       drain, and the figure of the congestion test is listed.
     - top congestion
   * - H5
     - The scoreboard accepts every legal candidate, so a wrong hold choice
       passes.
     - Serious
     - The unit bench checks the choice and the pick of every packet
       against the rule. The top level checks legality only.
     - adapt adapt_random, adapt_directed
   * - H6
     - A held port could divert onto a sleeping candidate with a queue, and
       the stated reason for the change only half holds, because the
       candidates' routed-packet term stops at 7 steps as well.
     - Minor
     - Sleeping and shed candidates never qualify for the hold. The reason
       is stated for the burst as measured.
     - adapt adapt_hold_sleep

Cost broadcast and decision timing
==================================

The cost arithmetic of the adaptive choice was moved out of every input port
into the status network, which now broadcasts registered cost fields, so that
the input port meets its clock. The changed text of the specification was
reviewed from the requirements alone, and the review found the cases in the
following table. The specification holds the fixes.

.. list-table::
   :header-rows: 1
   :widths: 6 40 9 35 10

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test
   * - B1
     - With ADAPT 0x00020102 (wake cost 0) a sleeping candidate has a wake
       term of 0, so its hold limit is its queue term. A held minimal port
       with m = 6 then diverts onto the sleeping candidate (h = 3) instead
       of the awake one (h = 4), which the hold rule forbids.
     - Serious
     - The hold limit and the hold clear bit are keyed on the awake bit,
       not on the wake term. A port that is not awake has a hold limit of
       1023 and its hold bit clears.
     - adapt adapt_wake_zero, adapt_random
   * - B2
     - Two sections timed the awake test of candidate 2 differently, so a
       port that had just woken could be offered by one reading and not by
       the other.
     - Minor
     - The candidate search and the restore of shed classes read the awake
       bit of the broadcast of the lookup cycle. The table of status
       latencies gives both edges.
     - adapt route_awake
   * - B3
     - A candidate that requests sleep one cycle after the status word the
       choice sees can still take a held packet, so the statement that the
       hold never moves a packet onto a port that must wake was not exact.
     - Minor
     - The statements are made against port state up to three cycles
       before the choice. The wait stays within the wake bound.
     - in_port status_lag
   * - B4
     - The settings section said routed packets are counted within three
       cycles, while a routed head reaches the choice of another packet
       after six.
     - Minor
     - The text says six cycles.
     - None, text only. The congestion test measures the effect.
   * - B5
     - A restore on demand can fire while the class restored before it is
       awake but not yet visible to the choices, so one more class wakes
       than needed.
     - Minor
     - No change. The window is stated. It costs power, never data.
     - None, by reasoning. pwr demand_random covers the restore pacing.
   * - B6
     - The latency table left out a flit taken at egress, a flit written
       into a column buffer and a write of the cable allowance, and did not
       say whether heads without a candidate enter the routed count.
     - Minor
     - Rows and a sentence were added.
     - adapt adapt_timing
   * - B7
     - An ADAPT write during traffic had no stated outcome for the heads
       near the access.
     - Minor
     - A row of the concurrent-request table gives the heads that use the
       old value, the new value, or either. A choice never mixes two values.
     - adapt adapt_mixing
   * - B8
     - The cut-through text named three columns, but a candidate that is
       not offered has no column, and the minimal port of a route miss can
       be outside the port range.
     - Minor
     - The text names the columns of the offered candidates and states that
       the fields are not read for a route miss.
     - adapt adapt_table; in_port cut_refill

Committed count and commit limit
================================

The backlog of each output port was rebuilt on an exact count of the flits
committed to it, and the adaptive choice gained a limit rule that diverts
eligible packets away from a port whose count has reached a register limit.
The changed text of the specification was reviewed from the requirements
alone, and the review found the cases in the following table. The
specification holds the fixes.

.. list-table::
   :header-rows: 1
   :widths: 6 40 9 35 10

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test
   * - K1
     - Hot packets that must go minimal (ordered, or arrived on a global
       port) and arrive toward the slow port faster than it drains grow its
       count without bound and block the input VCs that carry them. On the
       full preset an ordered share of 1 % of hot packets is already above a
       quarter of line rate, so no route choice can meet the congestion
       target, and the worked example contradicted its own bound.
     - Serious
     - The specification states that the case can be met only where that
       traffic stays below the slow port's drain rate, and the congestion
       test sets its ordered share from the port count so that it does. The
       example was reworked.
     - top congestion, commit_burst
   * - K2
     - At a count of L - 1, an eligible head at every input port in one
       cycle sees the full bit clear, so the count reaches L - 1 + 16 x 9 on
       the mid preset, and with two interleaved VCs the bound exceeds the row
       buffers of one column. The text claimed a quarter of them.
     - Serious
     - The bound is given with the number of open packets per input, the
       presets on which it stays below the column's row buffers are named,
       and the missing per-input bound is stated.
     - top commit_burst
   * - K3
     - A minimal port that is waking and at its limit met two rules, one
       sending the packet to the candidate and one keeping it minimal. The
       opening of the rule named the cheaper candidate while the limit rule
       names the cheaper one below its limit.
     - Serious
     - Each rule names its candidate, the precedence is first rule, hold
       rule, limit rule, and a port that is not awake is judged by the first
       rule and the limit rule.
     - adapt limit_directed, limit_random
   * - K4
     - B was given once in flits and once in backlog steps.
     - Minor
     - Both units are stated.
     - None, text only.
   * - K5
     - The text gave the count's events in one timing and Table 6i in
       another.
     - Minor
     - The table is named as giving the cycle in which the count changes.
     - adapt count_directed, limit_timing
   * - K6
     - Flits waiting behind another port's head count for their own port,
       so an idle port can show a count and be passed over as a candidate.
     - Minor
     - No change. It is stated as a property of the count.
     - None, listed as a known weakness.
   * - K7
     - Packets moved by the limit rule raised no restore request, so shed
       global ports stayed shed while the limit rule diverted onto costly
       awake candidates.
     - Minor
     - A packet diverted by the limit rule alone raises the restore request
       as one that takes its minimal port.
     - adapt limit_directed
   * - K8
     - The sample cycle of a COMMIT read and the window of its peak were
       given two ways, the drop of a head with a double-bit error and other
       drop paths were not stated, and the effect of the resets on the
       counts and the limit was missing.
     - Minor
     - One sample cycle per read, peaks that share the sample cycle, a head
       with a double-bit error sent as a poisoned packet, no other drop path,
       and the reset outcomes are stated.
     - top commit_peak, regs, core_reset; csr commit_regs

Input queues per VC and tile column
===================================

The input buffer was rebuilt with one queue per input VC and tile column, and
the row buffers with one list per input VC and output port, to remove the
head-of-line blocking that held use case 2 below its target. The plan of the
change was reviewed first, and its findings are rows P1 to P5.

.. list-table::
   :header-rows: 1
   :widths: 6 40 9 35 10

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test
   * - P1
     - Two packets of one VC in two column queues, read alternately, take
       each other's output port and VC when the read side keeps the route of
       the open packet per VC. A flit of one lands in the other's row buffer
       and the first packet's column VC never frees.
     - Serious
     - The route of the packet being read is kept per queue, the open column
       per VC on the arrival side, and cut-through is checked on the packet's
       own queue.
     - in_port alternate
   * - P2
     - Squash and discard state kept per VC squash a flit of another packet
       of the same VC granted from another queue in the squash cycle, and
       discard that packet's next flits.
     - Serious
     - Discard state per queue, cleared by its tail. Only the flit of the
       same queue, or the cut-through flit of the same packet, is squashed.
       Route-miss and level-error heads go to queue (v, 0).
     - in_port dbe_other, miss_beside
   * - P3
     - An oldest-first pick over 64 queue heads is six levels of 10-bit
       compare plus eligibility and a 64-way pointer select, well past 3 ns.
     - Serious
     - Round robin among the column queues of a VC, then the oldest-first
       pick over the eight VCs.
     - make synth (elh_in_port, full)
   * - P4
     - The input change alone leaves head-of-line blocking in the row
       buffers, whose VC lists the T outputs of a column share. A flit for
       the slow port at a list head holds up flits for the other outputs of
       its column for hundreds of cycles.
     - Serious
     - Row-buffer lists per input VC and output port. A cap on one output's
       flits in a row buffer was left for a later measurement.
     - top congestion (loss breakdown), row_pass; sub blocked_head
   * - P5
     - A watchdog per input VC restarts on every read from the VC's other
       column queues, so a stuck column queue is never reported.
     - Minor
     - Each input port scans its queues with one pointer and elh_err counts
       ticks for the scanned queue.
     - in_port scan_stuck; err scan tests

The changed text of the specification was then reviewed from the
requirements alone, and the review found the cases in the following table.
The specification holds the fixes.

.. list-table::
   :header-rows: 1
   :widths: 6 40 9 35 10

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test
   * - Q1
     - A packet that passes an older packet of its input VC takes a column
       channel VC while its own later flits still wait for row-buffer or
       input-buffer space that older, blocked packets of that VC hold. A
       level-2 column VC then waits on level-1 traffic, and two routers of
       a group close a cycle.
     - Serious
     - A packet whose tail is not yet in a buffer may leave it only as the
       only packet of its input VC there. A whole packet may pass freely.
       The rule holds in the input buffer and in the row buffers, and the
       deadlock argument was restated on it.
     - top deadlock, column_block, row_pass; in_port vc_full
   * - Q2
     - The discard state that follows a double-bit error, still set in the
       cycle after the squashed tail, discards the next packet's head, and
       its body then leaves without a head.
     - Serious
     - The discard state never applies to a head flit and ends at the
       failing packet's tail.
     - in_port dbe_other, ecc, release_dbe
   * - Q3
     - The bound of 8 x T grants for an eligible head is false under
       oldest-first over VCs, and 10-bit ages compared modulo 1024 rank a
       head that has waited over 511 cycles as young.
     - Serious
     - The bound was withdrawn and the age wrap is stated. It is listed as a
       known weakness.
     - None, text only.
   * - Q4
     - No state held the output port that the commit of every later flit of
       a packet needs, so a flit behind a queued packet would be committed
       to the wrong port and a count would fall below 0.
     - Serious
     - The arrival side keeps the output port of the open packet per VC, and
       the open column is its column.
     - top COMMIT drift check in every test; in_port release_dbe
   * - Q5
     - The text claimed that discards in queue (v, 0) drain while routable
       packets of that queue wait for their column.
     - Minor
     - The text states that a discard waits behind the flits ahead of it.
     - None, text only.
   * - Q6
     - A queue that waits for row credits held by flits for a sleeping port
       of its column counts during the wake, and the scan pointer stays on a
       reported queue.
     - Minor
     - The count holds while any port of the queue's column is not awake.
       The pointer staying on a stuck queue is stated.
     - err scan tests; top watchdog_sleep

Packet credits toward the row buffer
====================================

Under the hot-spot load of use case 2, row-buffer heads of packets whose tail
was not yet written waited behind other packets of their input VC. A closed
packet now takes the row credits of all its flits at its grant and streams
from a locked queue, and its head is eligible in the subswitch as soon as it
is written. The review of the architecture change found the cases in the
following table.

.. list-table::
   :header-rows: 1
   :widths: 6 40 9 35 10

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test
   * - DR25
     - A closed 3-flit packet takes 3 credits and its header fails SECDED.
       The header leaves as the rebuilt one-flit packet, flit 2 is squashed
       and flit 3 is discarded without a return, so the mirror keeps one
       entry of the VC for ever. A 9-flit packet loses 7 and the VC's
       reserved entry with them.
     - Serious
     - A packet under packet credits that is cut short gives back at once
       the credits of every flit that will not reach the row buffer.
     - in_port pc_dbe; top reserved_dbe; elh_tb_row_credit_check in every top test
   * - DR27
     - A route-miss or level-error packet is closed too and would take L
       credits that never return.
     - Minor
     - Discarded packets take no credits and never lock a queue.
     - in_port pc_miss

The changed text of the specification was then reviewed from the
requirements alone, and the review found the cases in the following table.
The specification holds the fixes.

.. list-table::
   :header-rows: 1
   :widths: 6 40 9 35 10

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test
   * - C1
     - A grant of L credits meets the return of the last shared entry of
       the same VC. Adding L to the shared count and taking nothing off for
       the return leaves the count one above the sum of the VC's shared
       entries, and after S such cycles every VC is held to its reserved
       entry with an empty buffer.
     - Serious
     - The mirror makes one update per cycle from the take, the return and
       the restore of each VC, and the shared count is asserted equal to the
       sum of the shared entries.
     - a_shared_sum of elh_credit_mirror; make formal (mirror_packet)
   * - C2
     - A head cuts through and its entry is freed and given to a one-flit
       packet of another VC. The first packet's tail then writes its length
       of 9 beside that entry, and the one-flit packet takes 9 credits.
     - Serious
     - The running length is kept in the open-packet record of the VC and
       written beside the head's entry only while that head is queued. A
       packet whose head has left is sent flit by flit.
     - in_port pc_length, pc_marks
   * - C3
     - A head becomes the front of its queue before its tail closes the
       packet and copies a stale length of 1. The packet later takes one
       credit under packet credits and sends 8 flits without credits.
     - Serious
     - The front state holds a length-valid bit that only the close sets,
       and a close of the front, or of a head that becomes the front in
       that cycle, is bypassed into it.
     - in_port pc_length, pc_marks; elh_tb_row_credit_check
   * - C4
     - The lock was said to end at the tail's grant in one place and at its
       squash in another, so a squashed tail could be restored both per
       flit and in the one-step return, and the mirror would fall below 0.
     - Serious
     - Every flit of a reserved packet carries its reserved bit into the
       decode stage, restores follow that bit alone, and the lock has one
       end.
     - in_port pc_dbe; top reserved_dbe
   * - C5
     - Under the rule that sends a flit-by-flit head only while its VC holds
       nothing in the row buffer, a head could still cut through into a row
       buffer that holds flits of its VC, so the claim that every head there
       is eligible was false.
     - Serious
     - The subswitch keeps the tail rule for every head without the
       packet-credit mark. The other rule was measured and not kept, so
       cut-through is unchanged.
     - sub unmarked_wait, reserved_pass
   * - C6
     - The release bound of a column VC held by a reserved packet was given
       without a figure.
     - Minor
     - The bound is stated in cycles.
     - sub reserved_stream
   * - C7
     - A locked flit waits for its bank but has its credit, and was not
       counted by the wake rule of a further bank, so one awake bank could
       hold a whole port back.
     - Minor
     - A locked flit counts as a queue head with its row credit in the bank
       wake rule.
     - in_port pc_stream
   * - C8
     - The cycle from which a packet is closed was given two ways.
     - Minor
     - One definition is stated.
     - None, text only.
   * - C9
     - The mirror equality left out restores still pending.
     - Minor
     - Pending restores are part of the equality.
     - elh_tb_row_credit_check in every top test
   * - C10
     - On the formal preset only packets of up to 3 flits can be reserved,
       and the comparison of the shared count with L needs more bits than S.
     - Minor
     - Widths cover S plus 9 on every preset, and the proofs state which
       lengths they reserve.
     - make formal
   * - C11
     - Whether the rebuilt header of a reserved packet keeps the packet-
       credit mark was not stated.
     - Minor
     - It keeps the mark. The mark is internal.
     - None, text only.

Congestion marking
==================

Every output port marks the headers of ECN-capable packets from its own
queue, on a RED ramp or a step set per port role. The review of the
architecture change found the cases in the following table.

.. list-table::
   :header-rows: 1
   :widths: 6 40 9 35 10

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test
   * - DR26
     - Under use case 2 a port in the hot port's column sends little,
       because its packets wait in input queues behind flits for the hot
       port, yet they count toward its committed count, so every header it
       sends is marked while the hot port's senders are not slowed.
     - Serious
     - Marking uses the port's own queue, its column buffers and egress
       FIFO.
     - top mark_starved (test plan section 3.3)
   * - DR28
     - A 2^16 probability scale cannot express a ramp with a maximum
       probability of 1 % over the range of the queue.
     - Minor
     - A 16-bit slope over 2^24 and a 24-bit draw.
     - output mark_ramp; top mark_ramp
   * - DR29
     - A 16-bit LFSR stepped once a cycle gives draws that share 15 bits,
       and equal seeds mark every port in the same cycles.
     - Minor
     - The source advances 32 steps a cycle and every port starts from its
       own seed.
     - output draws; top mark_pairs

The changed text of the specification was then reviewed from the
requirements alone, and the review found the cases in the following table.

.. list-table::
   :header-rows: 1
   :widths: 6 40 9 35 10

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test
   * - M1
     - Two ports of one tile row overload an endpoint port 2 to 1. All of
       the excess waits in one column buffer and the input buffers, so the
       queue measure stays at or below 20 flits and a ramp above that never
       marks.
     - Serious
     - No change to the measure, because a count that includes flits in the
       input buffers marks the victims of a hot spot (DR26). The limit is
       stated in the specification and listed as a known weakness.
     - None, listed.
   * - M2
     - The pins show neither the grant cycle of a head nor the draw, so the
       rule could not be checked per header and a compare of R <= product
       instead of R < product could not be told apart.
     - Serious
     - Test hooks for the grant and the draw, and heads leave in grant
       order. The unit bench sets the product equal to a predicted draw.
     - output mark_edge; the mark checker of every top test
   * - M3
     - Seeds that differ only by a short shift of one sequence make two
       ports mark together far more often than independent draws would.
     - Serious
     - Port p starts p x 2^26 steps along one sequence, computed at
       elaboration.
     - output draws; top mark_pairs
   * - M4
     - The register map still reserved the new registers and counter 15.
     - Minor
     - The reserved ranges and the counter range were corrected.
     - csr mark_regs, counter_marked; top regs, err_regs
   * - M5
     - Two sections still said that the header passes unchanged apart from
       the routing fields.
     - Minor
     - ce is listed among the rewritten fields and the payload starts at
       bit 35.
     - None, text only.
   * - M6
     - The largest slope gives at most 0.39 % per flit above kmin, so a
       steep ramp over a short range cannot be set.
     - Minor
     - The limit is stated.
     - None, text only.
   * - M7
     - The timing of a role change and of a write under traffic was
       incomplete, and the two registers of a role are not written
       atomically.
     - Minor
     - The role and settings of cycle g - 2 apply, in core cycles, and
       software clears enable before changing a role's settings.
     - top mark_write
   * - M8
     - A queue that builds while a port wakes is marked once the port wakes.
     - Minor
     - Intended and stated, because it is a real queue.
     - None, text only.

Column room in the limit rule
=============================

A second change aimed at use case 2 let the limit rule of the adaptive stage
read the input port's own row-credit room toward each tile column: a column
was tight for a head when the registered room of its VC there fell below a
room limit R, a tight candidate was withdrawn, and a tight minimal port with
hold_clear clear counted as at its limit. A prototype with R = 8 was measured
on the mid preset while the review below ran. It gave 66.46 % on congestion
seed 30 and 65.71 % on seed 36 from a cold start, against 65.86 % and 66.02 %
without it, with the open-packet row-buffer loss up from 9.88 to 10.84 and
from 11.64 to 12.44 points. The loss breakdown showed that the row credits
of a VC are held mostly by diverted flits for saturated candidates (1.49
flits for the slow port per row buffer of its column), not by flits for the
slow port, so a term aimed at the slow port's column cannot reach them. The
change was not kept, and no row below is built.

.. list-table::
   :header-rows: 1
   :widths: 6 40 9 35 10

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test
   * - U1
     - The slow port is full and both candidates are below their limit but
       tight. No candidate counts as below its limit, so the head goes to
       the full slow port, which the present limit rule prevents.
     - Serious
     - Not built. The full-bit trigger must stay as it is.
     - None, not built
   * - U2
     - A reserved 9-flit packet of VC 4 makes VC 0 tight toward a column
       whose port is idle but has a neighbour hint of 1, so hold_clear is
       clear, and a VC 0 head is diverted to a sleeping candidate.
     - Serious
     - Not built. The trigger would need the port's own backlog and a
       flit of the head's VC in the column.
     - None, not built
   * - U3
     - The limit rule sends a packet whatever the candidate costs, so a
       minimal port with a queue term of 2 loses packets to a candidate
       with a cost of 54, and two ports trade their flows.
     - Serious
     - Not built. A candidate would also need to pass the hold rule's
       compare.
     - None, not built
   * - U4
     - One tight cycle sets the hold bit of the minimal port, and the hold
       rule then diverts every eligible head of both classes while the
       port's queue term stays at 3.
     - Serious
     - Not built. A diversion by the room term must leave the hold bit.
     - None, not built
   * - U5
     - R was not given per preset, and on the formal preset the room is at
       most 3, so every column would always be tight.
     - Serious
     - Not built. R would be given per preset.
     - None, not built
   * - U6
     - Table 6g, Section 8.7 and Section 8.9 still described the old rule.
     - Minor
     - Not built.
     - None, not built
   * - U7
     - The cost left out the selects of the two candidates' tight bits
       (about 16,700 cells in the router).
     - Minor
     - Not built. Comparing every room first and selecting one bit per
       column would cost about 150 cells per port instead of 240.
     - None, not built

Register bridge across a reset of one domain
============================================

A core reset during an APB access could complete the access with OKAY and
the reset value of the response, because the core cleared its response
registers while their acknowledge was still crossing to ``pclk``, and an APB
reset alone cleared the request payload while the core could be capturing
it. The bridge was changed so that no payload or response register is
cleared by a reset, and so that the ``pclk`` side learns of a core reset
through its own reset synchronizer (specification, Section 3.4). One
reviewer read the requirements and the changed text of Sections 3.1 to 3.4,
12.1 and 13, worked cases at ``pclk`` periods of 750 and 4500 ps, and found
the faults F3 to F9 in the first version of that text. F1 and F2 are the
faults that started the change.

A random test of both resets against register accesses, written from the
specification, then found F10 and F11 in the landed design. The core-lost
flag is now also cleared while the bridge waits out its settle time, which
it does throughout an APB reset. A second reviewer read the requirements
and the changed text of Sections 3.1 to 3.4 and found F12 to F15.

.. list-table::
   :header-rows: 1
   :widths: 6 40 9 35 10

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test
   * - F1
     - A read of ID has its response loaded and its acknowledge raised. The
       core reset falls one to three core cycles before PREADY would rise,
       while the acknowledge is still in the ``pclk`` synchronizer. The
       bridge takes the acknowledge and samples the cleared read data, so
       the access completes with PSLVERR low and PRDATA 0.
     - Serious
     - The core's response registers are not reset. A reset synchronizer on
       ``pclk`` of the core reset sets a core-lost flag and clears the
       bridge's ready for the response at once.
     - csr core_reset_sweep
   * - F2
     - presetn falls while the core captures the payload of a write. The 53
       payload bits are cleared as they are sampled, so the core can write
       wrong data to a wrong register.
     - Serious
     - The payload registers are not reset. The core samples them only
       while its synchronized request is high.
     - csr apb_reset_capture, a_payload_stable in elh_csr
   * - F3
     - The first version drove PSLVERR and the 32 PRDATA bits from the
       asynchronous flag. A core reset just before the completing edge lets
       the master take PSLVERR low with PRDATA partly cleared, an OKAY read
       of a value that never existed.
     - Serious
     - Only PREADY depends on the asynchronously cleared ready. PRDATA comes
       from a register and PSLVERR from the state, so the master sees the
       whole response or waits for PSLVERR.
     - csr core_reset_sweep (whole outcomes at every offset)
   * - F4
     - Formal preset (sweep of three cycles), ``pclk`` at 4500 ps. A write
       waits with its request high, a short core reset ends and the sweep
       ends before the bridge sees the flag. The core captures the request
       after the sweep, and the write takes effect although it was waiting
       when the core entered reset.
     - Serious
     - After a core reset the core raises its alive level only once its
       synchronizer has refilled and it has seen the request level low, and
       it captures a request only while alive.
     - csr core_reset_short_sweep
   * - F5
     - The first version did not say how the ``pclk`` side knows that the
       core has finished an abandoned access after an APB reset, and a
       later access could complete with the acknowledge of the abandoned
       one.
     - Minor
     - The design already returns a busy level, and the bridge waits the
       settle time and for acknowledge and busy low. Section 3.4 now states
       both.
     - csr apb_reset (9), abandoned_write
   * - F6
     - An access that starts just before the sweep ends is captured after
       it, so Section 12.1 could be read as asking for PSLVERR and Section
       3.2 as asking for OKAY.
     - Minor
     - The core judges its reset and the sweep in the cycle in which it
       captures the request (Section 3.4).
     - csr not_ready (4)
   * - F7
     - The time in which an access completes during a long core reset, the
       start of an access and the signal behind the ``pclk`` reset
       synchronizer were not stated.
     - Minor
     - Section 3.4 defines the start of an access, names the core's
       internal reset and gives when each case completes.
     - csr core_reset_wait (8), core_reset_sweep
   * - F8
     - Registers without reset could leave PSLVERR or PRDATA unknown after
       reset in the netlist test.
     - Minor
     - Only the registers that cross are left without reset. PRDATA,
       PSLVERR and PREADY come from ``pclk`` registers reset by presetn.
     - make pnr UNIT=elh_csr (reset test)
   * - F9
     - pclk had no clock in the SDC, so the bridge had no setup or hold
       check and the crossings no bound, and the unit budgets of the SDC
       gave a boundary about 4,100 ps of a 3,000 ps period and left a
       sender's output hold 50 ps short of its receiver's assumption.
     - Serious
     - pclk is clocked at 750 ps, the crossings are bounded to one period
       of the receiving clock, and each unit has its own sender, receiver
       and through shares that fit every connection of the top (README,
       Section 6.1). make synth and the layout check fail on an
       unconstrained endpoint.
     - make synth, make pnr
   * - F10
     - rst_n falls while presetn is asserted (as at power-up, when presetn
       falls first), and presetn is released after the core has left reset
       and swept. The flag stayed set because it was cleared only in the
       idle state, so the first access after the release completed with
       PSLVERR and no effect, against Section 3.3.
     - Serious
     - The flag is also cleared in the settle state, which the bridge holds
       throughout an APB reset.
     - csr reset_mix (41 to 46)
   * - F11
     - Formal preset, ``pclk`` at 2999 to 9000 ps. An access fails with
       PSLVERR because of a short core reset. The bridge settles for 16
       ``pclk`` cycles with the flag still set, so the next access, which
       starts 9 to 18 ``pclk`` cycles after rst_n rises and after the sweep
       has ended, also completes with PSLVERR.
     - Serious
     - As F10. The flag is cleared during the settle time once the core's
       reset synchronizer on ``pclk`` has released.
     - csr reset_mix (43 to 46)
   * - F12
     - ``pclk`` at 3000 ps. An access waits in the idle state for the alive
       level after a core reset, and a second short core reset falls. The
       changed text cleared the flag only while the bridge held no access,
       so the waiting access would keep it set, the core would never raise
       alive and the access would wait for ever.
     - Serious
     - The text was unclear, not the design, which clears the flag at every
       idle edge. Section 3.4 now says that the flag is also cleared while
       an access waits in the idle state.
     - csr reset_mix (access stream with random core resets)
   * - F13
     - Formal preset, ``pclk`` at 9000 ps. An access that starts after the
       four-cycle sweep but within five ``pclk`` cycles of the core's
       internal release sees the flag set and completes with PSLVERR. The
       changed text claimed that a core reset ending in an APB reset had
       cleared the flag before the next access.
     - Serious
     - The claim was removed. The window is inherent, because the ``pclk``
       side learns of the release only through its synchronizers, and the
       design cannot wait instead without holding every access for a whole
       core reset. It stays listed for the formal preset, whose sweep is
       shorter than the window.
     - csr core_reset_short_sweep (35 to 40), listed in the README
   * - F14
     - presetn is released while the core's release is still in the flag's
       synchronizer. If the bridge's copy of the flag reset to clear, or
       the request rose before alive was seen, the core would see the
       request high as it came out of reset, never raise alive, and the
       access would hang.
     - Minor
     - The design already set the copy on presetn and raised the request
       only on the flag seen clear and alive high. Section 3.4 now states
       both, and that presetn neither sets nor clears the flag.
     - csr reset_mix (APB reset inside a core reset)
   * - F15
     - Section 3.3 gave no settle time after presetn and promised a normal
       access after the release even while the core was in reset or
       sweeping.
     - Minor
     - Section 3.3 now names the settle time and refers to Section 3.4 when
       the core is also reset.
     - csr apb_reset (9), reset_mix

Bridge outputs on ``pclk`` edges
================================

A core reset that fell in the middle of a ``pclk`` cycle made PREADY fall at
that instant, because the bridge's ready for the response was cleared by
the output of its reset synchronizer, which asserts with the core reset. A
master that sampled PREADY near that instant could go metastable. PREADY,
PSLVERR and PRDATA are now ``pclk`` registers that the core reset reaches
only through the synchronized core-lost flag and alive level, and Table 2a
gives the outcome by the number of the completing edge after ``rst_n``
falls. G1 is the fault that started the change. One reviewer read the
requirements and the changed text of Sections 3.1 to 3.4, 12.1 and Table 11,
worked cases at ``pclk`` periods of 750 to 9000 ps and at 400 ns, and found
G2 to G11. The design was not changed for them. The text was.

.. list-table::
   :header-rows: 1
   :widths: 6 40 9 35 10

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test
   * - G1
     - A read of ID has its response taken, and PREADY is high for the
       coming ``pclk`` edge. ``rst_n`` falls in the middle of that cycle.
       PREADY falls at once, between edges, and the access completes with
       PSLVERR by the fifth edge. A master sampling PREADY near the fall can
       go metastable, and one that takes it into two flops can resolve it
       two ways.
     - Serious
     - The ready register is gone. PREADY and PSLVERR are registers formed
       with the next state, PRDATA is the response register, and the core
       reset reaches them only through two-flop synchronizers. An access
       whose response was taken completes with it (Table 2a). This replaces
       the ready cleared at once of F1 and F3.
     - csr core_reset_sweep (25 to 31), the output check of every csr test, top core_reset
   * - G2
     - ``pclk`` at 750 ps, a core reset of 40 cycles. A read of ID gets
       PSLVERR at the fourth edge, and a write set up right after it is held
       by the settle time and gets PSLVERR near the 21st edge. Table 2a, read
       as covering every access after the fall, allowed only the fourth to
       sixth edge.
     - Serious
     - Table 2a covers only an access in its setup or access phase at the
       fall. Section 3.4 now says that the next access is held until 16
       cycles after the PSLVERR and then starts by the start rules.
     - csr reset_mix (access streams)
   * - G3
     - Formal preset, ``pclk`` at 3000 ps. A read that starts at the 20th
       edge after a short core reset finds the flag clear and the core alive
       and completes normally, while Table 2a's last row had no upper end and
       asked for PSLVERR.
     - Serious
     - As G2. A later access follows the start rules of Section 3.4.
     - csr core_reset_short_sweep, reset_mix
   * - G4
     - ``pclk`` at 750 ps. A read waits for the alive level after a first
       short reset when a second reset of 40 cycles falls. Section 3.4 said
       that such an access waits and is performed, Section 12.1 and Table 11
       that it completes with PSLVERR.
     - Serious
     - Section 3.4 now says that the last row of Table 2a also holds for an
       access that waits for the acknowledge or the alive level when
       ``rst_n`` falls, and that a started access is performed unless the
       core is reset again.
     - csr core_reset_wait (8), reset_mix
   * - G5
     - Formal preset, ``pclk`` at 3000 ps. A read whose setup phase starts
       4.03 cycles after the core's internal release is performed, while the
       text asked for PSLVERR within five cycles. The text counted the start
       from the setup phase and the window from the edge that samples PSEL.
     - Serious
     - An access now starts at the edge at which the idle bridge samples
       PSEL. Section 3.4 gives the window in edges after the release:
       PSLVERR at the first five, performed from the seventh, either at the
       sixth.
     - csr reset_mix (PSLVERR before the window, normal after it)
   * - G6
     - Full preset, ``pclk`` at 400 ns. A read that starts after the 1536 ns
       sweep still sees the flag set and completes with PSLVERR, against
       Section 3.2. Any period above 307 ns does this.
     - Serious
     - Section 3.1 now asks for a ``pclk`` of at least 5 MHz, so that seven
       periods fit in the sweep.
     - None, a stated limit
   * - G7
     - A fall 20 ps before an edge could not be numbered.
     - Minor
     - A fall within 100 ps of an edge may be numbered from either edge.
     - None. The csr benches keep every fall at least 20 ps from an edge
   * - G8
     - Two falls 3 ns apart give an access two numberings.
     - Minor
     - Edges are numbered from the first fall during the access.
     - csr reset_mix (first fall an access meets)
   * - G9
     - The completing edge is not seen at the ports.
     - Minor
     - It is the edge of the same access without the reset, which the
       testbench measures.
     - csr core_reset_sweep (undisturbed run first)
   * - G10
     - At 9000 ps a write completes without error at the third edge, inside
       the core reset, and its effect is then gone. That read as a transfer
       accepted in reset.
     - Minor
     - Section 3.4 says that such an access was acknowledged before the
       reset reached the core and that the reset then clears its effect.
     - csr core_reset_sweep, core_reset_short_sweep
   * - G11
     - The text did not say when the bridge lowers a request that ends with
       PSLVERR.
     - Minor
     - Section 3.4 says that it falls at the edge of that decision.
     - csr reset_mix
