..
   ===========================================================================
   interface.rst : ports, flit format, routing and registers
   ===========================================================================

################################################
Elpasolite-HRR Interface Specification
################################################

1. Design
=========

Elpasolite-HRR is an input-queued router for dragonfly fabrics built as a
hierarchical crossbar of T by T tiles. Every port has an ingress side and an
egress side with a 256-bit flit, valid/ready handshakes, credit-based flow
control over eight virtual channels, a 3-bit congestion hint and a sleep
handshake toward the link layer. Configuration and the route tables are
reached through one AMBA APB4 slave.

A packet is one header flit followed by up to eight data flits. It is stored
in the 384-flit input buffer of its ingress port, routed from its header by
the port's own copy of the route tables, and forwarded through the row bus,
one subswitch and one column channel to the output port's arbiter. Port p is
placed in tile row p / T and tile column p mod T.

Every port has a programmable role: endpoint, local, global or unused. A full
router of the fabric uses 16 endpoint, 31 local and 16 global ports and one
spare, in 513 groups of 32 routers.

2. Configurations
=================

One configuration structure (``elh_pkg::cfg_t``) sets every size. The presets
below are shipped. The preset is chosen at build time by the defines
``ELH_PRESET_FULL`` and ``ELH_PRESET_FORMAL``; without either, the mid preset
is built.

.. table:: Table 1. Presets

   ======================  ======  ======  ========
   Parameter               full    mid     formal
   ======================  ======  ======  ========
   Ports                   64      16      4
   Tiles per side (T)      8       4       2
   Groups                  513     513     5
   Routers per group       32      32      4
   Endpoints per router    16      16      4
   Input buffer (flits)    384     384     24
   Input buffer banks      4       4       4
   Row buffer (flits)      16      16      10
   Column buffer (flits)   16      16      10
   Egress FIFO (flits)     4       4       2
   Far buffer (flits)      384     384     24
   Flit data bits          256     256     64
   ======================  ======  ======  ========

Three build switches remove features: ``ELH_NO_NONMIN`` (non-minimal
routing), ``ELH_NO_SLEEP`` (port sleep) and ``ELH_NO_COUNTERS`` (per-port
counters). The BUILD register reports them.

3. Clocks and Resets
====================

3.1 Clock domains
-----------------

The core runs on ``clk`` (333 MHz). The APB4 slave runs on ``pclk``, which is
asynchronous to ``clk``. It must not run faster than four times ``clk``,
because the bridge waits a fixed 16 ``pclk`` cycles for its synchronizers to
settle, and not slower than 5 MHz (a period of 200 ns), so that the bridge
learns of the end of a core reset before the table sweep of the full and mid
presets ends (Section 3.4). Every port signal except the APB pins is
synchronous to ``clk``.

3.2 Core reset
--------------

``rst_n`` is asserted asynchronously and released synchronously to ``clk``
after two clock edges. While it is asserted, and until the table sweep ends,
the ports behave as follows.

.. table:: Table 2. Port behaviour during and after core reset

   ====================  ==========================================  ============================
   Signal                During reset and sweep                      After the sweep
   ====================  ==========================================  ============================
   in_ready              low                                         high
   in_crd_valid          low                                         credit returns
   in_hint               0                                           router backlog
   out_valid             low                                         flits as credits allow
   out_sleep_req         low                                         Section 10
   PREADY / PSLVERR      PSLVERR, except as Table 2a gives           normal accesses
   irq                   low                                         enabled causes (Section 9.1)
   ====================  ==========================================  ============================

A core reset empties every buffer, clears every register of the core domain
to its reset value (Table 10), returns every credit counter to its reset
value (the downstream buffer is assumed empty) and clears the route tables.
The group tables are cleared by a sweep of ``groups - 1`` cycles (512 on the
full and mid presets) that starts when the reset is released. The link
partners must be reset together with the core, so both sides of every credit
loop start empty.

A core reset in the middle of a train ends every flit inside the router,
including a flit that has cut through the input buffer and is between the
link stage and the row bus (Section 6.6). A credit owed to the link partner
for such a flit, or for any flit taken before the reset, is never returned,
because the partner is reset too and restarts its credit counts full. Flits
that the partner had placed on the cable are its own to discard. A flit
presented while ``in_ready`` is low is not taken.

``in_ready`` is registered, so it rises in the cycle after the sweep ends,
at the (``groups`` + 2)th rising edge of ``clk`` after ``rst_n`` rises (515
on the full and mid presets, 7 on the formal preset). The
first flit presented in the cycle in which ``in_ready`` rises is accepted. On
the full and mid presets, the first APB access that starts after the sweep
ends completes normally (Section 3.4 gives the formal preset).

3.3 APB reset
-------------

``presetn`` is asserted asynchronously and released synchronously to
``pclk``. A reset of the APB domain alone abandons the access in progress
and leaves the core, its registers and its traffic untouched. The abandoned
access may still take effect in the core: a write may be applied and a swap
may happen. While ``presetn`` is asserted no access is accepted.

After ``presetn`` is released the bridge waits its settle time (Section
3.1) and starts no access until its synchronized handshake is idle and the
core reports that it has finished the abandoned access. An access presented
in the first ``pclk`` cycle after the release is therefore held with PREADY
low until then, and then performed normally. It never completes with the
result of the abandoned access. Where the core is also reset, Section 3.4
gives the outcome.

3.4 Register bridge
-------------------

An APB access crosses into the core clock domain as a request level with its
payload (address, write data, strobes and direction), and returns as an
acknowledge level with its response (read data and error). The core also
returns a busy level, high from the core cycle in which it captures a
request until it has finished the access and seen the request level fall,
and an alive level, low while the core is in reset and until it may take a
request. Each level passes a two-flop synchronizer. The bridge loads the
payload when it starts an access and holds it until it starts the next one.
The core loads the response at least one core cycle before it raises the
acknowledge and holds it until its next access. Neither the payload nor the
response is cleared by a reset, so a reset of one domain never changes a
word that the other domain may be sampling. The levels are cleared by the
reset of their own domain, and the synchronizer on the other side takes
that change like any other.

An access starts at the rising edge of ``pclk`` at which the bridge, idle,
samples PSEL high, which is the edge that ends the setup phase unless the
bridge is still finishing the previous access. The core judges its own reset
and the table sweep (Section 12.1) in the core cycle in which it captures
the request. After a core reset the core raises its alive level only once
its synchronizers have refilled and it has seen the request level low and
the bridge's core-lost flag (below) cleared, which crosses to it through a
two-flop synchronizer. A request that was high across a core reset, or that
the bridge raised on a view of the core from before the reset, is therefore
never performed.

The ``pclk`` side learns of a core reset from a two-flop reset synchronizer
on ``pclk`` whose reset input is the core's internal reset, which asserts as
soon as ``rst_n`` falls and releases two core cycles after it. While that
synchronizer is asserted, a core-lost flag is set. The flag is the only
``pclk`` register that the core reset changes, and the bridge reads it, like
the alive level, only through a two-flop synchronizer. PREADY, PSLVERR and
PRDATA are ``pclk`` registers, so they change only at a rising edge of
``pclk`` or when ``presetn`` is asserted. With a master that follows the APB
protocol, PREADY rises only at an edge at which PSEL is high and falls at
the edge at which the access completes, so it is high only in an access
phase. PSLVERR is high only with PREADY, and PRDATA is 0 from the start of
an access until the core's read data is loaded. Once the reset synchronizer
has released, the flag is cleared at every ``pclk`` edge at which the bridge
is idle, also while an access waits there for the alive level, or waits out
its settle time, which it does throughout an APB reset. ``presetn`` neither
sets nor clears the flag. The synchronizer that reads it is set by
``presetn``. The bridge raises its request level only in a cycle in which it
sees the flag clear and the alive level high.

The bridge lowers its request level at the edge at which it decides to
complete an access with PSLVERR.

The outcome of an access that is in its setup or access phase when ``rst_n``
falls depends on the rising edges of ``pclk`` after the fall, numbered from
the first. Where ``rst_n`` falls more than once during the access, the edges
are numbered from the first fall. The completing edge of an access is the
edge at which the same access completes when the core is not reset, as a
testbench measures it by repeating the access without the reset. A fall
within 100 ps of an edge can be numbered from that edge or from the next, so
both numberings are allowed for it.

.. table:: Table 2a. Access outcome after ``rst_n`` falls

   ==================================  ==============================================
   Completing edge                     Outcome
   ==================================  ==============================================
   first, second or third              the core's whole response at that edge (read
                                       data, or PSLVERR where Section 12.1 has it)
   fourth                              the core's whole response at that edge, or
                                       PSLVERR with PRDATA of 0 at the fourth or
                                       fifth edge
   fifth or later                      PSLVERR with PRDATA of 0 at the fourth or
                                       fifth edge, or in the first access phase
                                       after the fifth edge
   ==================================  ==============================================

An access that completes at one of the first three edges was acknowledged by
the core before the reset reached it, so a write has taken effect and the
reset then clears it with the other registers of Table 10. These edges are
too close to be answered with PSLVERR, because the synchronized flag and
alive level reach the bridge's decisions at the third edge at the earliest
and the response is registered one edge before it completes. The last row
also holds for an access that waits with PREADY low for the core's
acknowledge or for its alive level when ``rst_n`` falls.

After an access whose request level had been raised completed with PSLVERR
because of a core reset, the bridge waits the settle time of Section 3.1 and
for its synchronized handshake to be idle before it starts another. The next
access is therefore held with PREADY low until at least 16 ``pclk`` cycles
after that completion and then starts as below.

An access that starts while the flag is seen and the core's alive level is
low completes with PSLVERR and PRDATA of 0 in its first access phase. An
access that starts once the flag is seen clear, while the core is not yet
alive again, waits with PREADY low until it is and is then performed, and
the core answers it as Section 12.1 gives, with PSLVERR while the table sweep
runs. Counted from the core's internal release, the flag is cleared at the
third ``pclk`` edge at the earliest and seen clear two edges later. An access
that starts at one of the first five edges after the release therefore
completes with PSLVERR, and one that starts at the seventh edge or later is
performed, unless the core is reset again. At the sixth edge either can
happen. On the full and mid presets the table sweep lasts 1536 ns, longer
than seven ``pclk`` periods. On the formal preset, whose sweep lasts four
core cycles, an access that starts after the sweep has ended can still
complete with PSLVERR when the ``pclk`` period is longer than 2400 ps.

4. Ports
========

4.1 Per-port signals
--------------------

Every signal in Table 3 is an unpacked array with one element per port,
indexed by port number. Flits are of the packed type ``flit_t`` (Section 5).

.. table:: Table 3. Per-port signals

   ==============  =====  ========  ===========================================================
   Signal          Dir    Width     Function
   ==============  =====  ========  ===========================================================
   in_valid        in     1         ingress flit valid
   in_ready        out    1         ingress ready, high whenever the core is out of reset and swept
   in_flit         in     flit_t    ingress flit
   in_crd_valid    out    1         one entry of the input buffer freed on VC in_crd_vc
   in_crd_vc       out    3         VC of the returned credit
   in_hint         out    3         router backlog toward its global ports, every cycle
   out_valid       out    1         egress flit valid
   out_ready       in     1         link layer takes the flit
   out_flit        out    flit_t    egress flit
   out_crd_valid   in     1         one entry of the far input buffer freed on VC out_crd_vc
   out_crd_vc      in     3         VC of the returned credit
   out_hint        in     3         congestion hint of the neighbour, sampled every cycle
   out_sleep_req   out    1         router asks the egress lane to sleep
   out_sleep_ack   in     1         link layer has put the egress lane to sleep
   ==============  =====  ========  ===========================================================

4.2 Global signals
------------------

The global signals are listed below.

.. table:: Table 4. Global signals

   ========  =====  =====  ===================================================
   Signal    Dir    Width  Function
   ========  =====  =====  ===================================================
   clk       in     1      core clock
   rst_n     in     1      core reset, active low
   pclk      in     1      APB clock
   presetn   in     1      APB reset, active low
   PSEL      in     1      APB4 select
   PENABLE   in     1      APB4 enable
   PWRITE    in     1      APB4 write
   PADDR     in     16     APB4 byte address
   PWDATA    in     32     APB4 write data
   PSTRB     in     4      APB4 write strobes
   PPROT     in     3      APB4 protection (ignored)
   PREADY    out    1      APB4 ready
   PRDATA    out    32     APB4 read data
   PSLVERR   out    1      APB4 error
   irq       out    1      interrupt, core clock domain (Section 9.1)
   ========  =====  =====  ===================================================

4.3 Handshakes
--------------

A flit is transferred in a cycle with valid and ready both high. The router
holds ``out_valid`` and ``out_flit`` stable until the flit is taken. The
link layer may hold ``out_ready`` low for any number of cycles. The
upstream device may present a flit only against a credit (Section 6); it
never needs to look at ``in_ready`` for flow control, because ``in_ready`` is
high whenever the port can take flits. A flit presented while ``in_ready`` is
low is not taken and is not counted against the credit loop.

5. Flit Format
==============

5.1 Sideband
------------

The packed type ``flit_t`` holds, from the most significant bit, the VC, the
head and tail marks, the poison bit and the data.

.. table:: Table 5. Flit fields (full and mid presets, 262 bits)

   ========  ==========  ============================================================
   Field     Bits        Meaning
   ========  ==========  ============================================================
   vc        [261:259]   virtual channel, class times 4 plus level
   head      [258]       first flit of a packet
   tail      [257]       last flit of a packet (a one-flit packet has both marks)
   poison    [256]       the packet is damaged. Forwarded as it arrives, and set by the
                         router only on a tail
   data      [255:0]     header fields on a head flit, payload otherwise
   ========  ==========  ============================================================

The formal preset uses the same layout with 64 data bits (``flit_small_t``).

5.2 Header
----------

The head flit carries the header in the low bits of its data. Bits 35 and up
are payload and are forwarded unchanged.

.. table:: Table 6. Header fields

   ============  ========  ==========================================================
   Field         Bits      Meaning
   ============  ========  ==========================================================
   endpoint      [3:0]     destination endpoint within its router
   router        [8:4]     destination router within its group
   group         [18:9]    destination group
   reserved      [19]      ignored and forwarded unchanged
   class         [20]      traffic class, must equal vc[2]
   ordered       [21]      packet must take the minimal route
   nonmin        [22]      packet is on its way to an intermediate group
   inter_group   [32:23]   intermediate group, meaningful while nonmin is set
   ect           [33]      set by the sending endpoint when it reacts to congestion
                           marks (Section 7.6)
   ce            [34]      congestion experienced, set by a router whose output queue
                           is long. Never cleared by the router
   ============  ========  ==========================================================

6. Virtual Channels and Credits
===============================

6.1 Virtual channels
--------------------

There are two traffic classes with four levels each, and VC = class x 4 +
level. A packet keeps its class across the fabric. Its level never falls
(Section 8.4).

6.2 Credit rule
---------------

Every credit loop, inside the router and on the links, follows one rule. A
buffer of N entries shared by eight VCs reserves one entry for each VC, so
N - 8 entries are shared. The sender mirrors the occupancy occ[v] of every VC
of the receiving buffer. It may send a flit on VC v when

* occ[v] = 0 (the flit takes the reserved entry of v), or
* the shared part is not full, that is, the sum over all VCs of
  max(occ[v] - 1, 0) is below N - 8.

Sending a flit on VC v adds one to occ[v]; a credit returned on VC v
subtracts one. For the input buffer N = 384 (24 on the formal preset). Both
sides start empty after a core reset.

6.3 Credit return
-----------------

The router returns one credit per cycle at most, on ``in_crd_valid`` with its
VC on ``in_crd_vc``. A credit is returned for every flit taken at ingress,
once the flit has left the input buffer or has been dropped (Section 9). A
flit that cuts through leaves the buffer in its link stage (Section 6.6). When
two credits fall due in one cycle (a drop at ingress and a free) the second
follows in a later cycle, and none is lost. Credits on ``out_crd_valid`` and
``out_crd_vc`` are applied by the router the same way.

6.4 Hints
---------

``in_hint`` is driven every cycle with the router's backlog toward its global
ports: the largest backlog of the ports whose role is global, quantized to 3
bits (the backlog field of Section 7, divided by two). It is 0 when no port
is global. ``out_hint`` is sampled every cycle and kept in the port's status
word, so an idle link never leaves a stale value.

6.5 Input-buffer pipeline
-------------------------

Every flit taken at ingress passes the stages of Table 6b. Cycle 0 is the
cycle of the ingress handshake. The stages up to the link stage hold one
flit each and never stall, so a flit taken in cycle 0 is in the link stage
in cycle 3. The stages are listed below.

.. table:: Table 6b. Input-port stages

   ========  =============  ================================================================
   Stage     Cycle          Work
   ========  =============  ================================================================
   ingress   0              the flit is taken into the ingress register
   check     1              ingress checks and drops (Table 9), entry allocation in a usable
                            bank, SECDED encode, route lookup of a head
   write     2              the flit and its check bits are written to its entry
   link      3              route result of a head and its adaptive choice on the cost
                            broadcast of this cycle (Section 7.4), route result written
                            beside the entry, open column of a head's VC set, cut-through
                            decision (Section 6.6). A flit that does not cut through is
                            appended to the queue of its VC and column (Section 6.5.1)
   read      4 or later     the read scheduler grants one queue head, which reads its word
                            and, for a head flit, its route result. A head granted under
                            packet credits takes the row credits of its whole packet
   decode    read + 1 or    SECDED decode of a word read from a bank, header rewrite
             link + 1       (Section 8.5), squash of a flit that follows a failing flit
                            of its packet that is not a tail, credits of a cut reserved
                            packet given back
   row       decode + 1     the flit is driven on the row bus from a flop
   ========  =============  ================================================================

At zero load a buffered flit is granted in cycle 4 and is on the row bus in
cycle 6. A flit that cuts through enters the decode stage from the link
stage in cycle 4 and is on the row bus in cycle 5. The zero-load figure of
the input port, from the ingress handshake of a head to its cycle on the row
bus, is therefore 5 cycles.

6.5.1 Queues
~~~~~~~~~~~~

The buffer keeps one queue for every input VC v and tile column c, 8 x T
queues a port (64 on the full preset, 32 on the mid preset, 16 on the formal
preset). Queue (v, c) holds, in arrival order, the buffered flits of VC v
whose packet leaves through an output port in tile column c. The banks, the
entries, the free lists and the link credits do not change with the queues.
The link credits and the reserved entry stay per VC (Section 6.2), so the T
queues of one VC share the VC's credits and its reserved entry.

A packet is placed in one queue when its head is in the link stage, and all
of its flits join that queue. The column of a routable head is the tile
column of the output port chosen by the adaptive stage in that cycle
(Section 8.7). A head with a route miss or a level error joins queue (v, 0),
where it is discarded (Section 6.6.4). The port keeps, for every VC, the
open packet: the output port of the last head of that VC in the link stage,
its column (the open column, 0 for a route miss or a level error) and
whether its tail has reached the link stage. Both are set at the end of the
head's link-stage cycle. A flit that is not a head joins queue (v, open
column of v) and is committed to the open packet's output port (Section
7.5). The link delivers the flits of one VC without interleaving, so the
flit behind a head in the link stage always finds the column and port of its
own packet, and only the youngest packet of a VC in the buffer can still
wait for its tail.

For every queue the port keeps the route of the packet being read from it:
the output port, the output VC and the age of the packet. It is set when the
head of a packet is granted from that queue or cuts through into it, and the
flits that follow take their output port, output VC and age from it. The
route of a packet therefore never passes to a packet of the same VC in
another queue, also when the scheduler alternates between two queues of one
VC.

The port records the length L of every packet, the number of its flits that
reach the link stage (1 to 9, so an over-long packet cut at its ninth flit
has L = 9). The running length is kept per VC with the open packet. When the
tail is in the link stage, L is written beside the entry of the packet's
head, but only while that head is still queued, because the entry of a head
that has been granted or has cut through may already hold another flit. A
packet is closed from the cycle after its tail is in the link stage, for the
open-packet rule of Section 6.5.2 as well as for its length.

Every queue keeps, for its front and for the entry behind the front, a
length and a length-valid bit (Table 6n). The valid bit of a place is set
only by the close of the packet whose head is in that place, or when a head
whose packet has already closed moves into it, so it never stems from a
stale entry. The length of the entry behind the front is read beside the
entry when the front moves, and the front takes it from there, so no RAM is
searched. A close whose head is the front, or moves to the front in that
cycle, is passed to the front state directly. A packet whose head left
before its tail arrived has no length and is sent flit by flit.

.. table:: Table 6n. Length state of the input port

   ===========================  =================  ==================================
   State                        Instances          Set by
   ===========================  =================  ==================================
   running length, head entry,  one per VC         every link-stage flit of the VC
   head queued
   length beside the entry      one per entry      the close, while the head is queued
   front length and valid bit   one per queue      close, front move, append to an
                                                   empty queue
   next length and valid bit    one per queue      close, refill, append behind the
                                                   front
   ===========================  =================  ==================================

6.5.2 Read scheduler
~~~~~~~~~~~~~~~~~~~~

The read scheduler grants at most one queue head per cycle. A head is
eligible when it is to be discarded, or when the row credits it needs are
free and its bank is not written in that cycle (for a head flit, its route
RAM is not written either). A head flit whose packet is still open is
eligible only while every other queue of its VC is empty, and the rule also
holds for a head that is to be discarded. A packet can therefore pass older
packets of its VC that wait for other columns only once all of its flits are
in the buffer. The row credits of a flit in queue (v, c) are the credits of
input VC v toward the row buffer of the subswitch in tile column c, under the
rule of Section 6.2 with N = 16 (10 on the formal preset). S = N - 8 is the
shared part of that buffer. A discard reads nothing and takes no row credit.

A head of queue (v, c) that is routable, closed and has a valid length is
granted under packet credits when the mirror of column c lets VC v take all
L entries:

* occ[v] = 0 and shared_used + L - 1 <= S, or
* occ[v] > 0 and shared_used + L <= S.

The largest L that fits is registered for every VC and column from the
mirror's next state, so the check of a queue compares its front length with
a flop. The grant takes the L credits in one cycle. The head leaves on the
row bus with the pkt_credit mark set, which every other flit leaves clear. A
header rebuilt after a double-bit error keeps the mark of its packet.

From the cycle after such a grant of a packet with L > 1, its queue is the
locked queue of the port. Only the front of the locked queue is eligible,
and each of its flits is granted in the first cycle in which its bank is not
written, without a row credit. No other queue is granted meanwhile, not even
a discard, so the packet reaches the row bus back to back except for the
cycles in which the bank of its next flit is written. The lock ends with the
grant of the packet's tail. When a flit of the packet that is not its tail
shows a double-bit error in the decode stage in cycle d, the lock ends
earlier, and no queue is locked from cycle d + 1 (Section 6.6.4).

A head that is open, or closed but whose L credits are not free, is sent
flit by flit. Each flit of such a packet takes one credit under the rule of
Section 6.2, and its head waits in the subswitch under the rule of Section
6.7. Sending such a head only while its VC holds nothing in that row buffer
is also deadlock-free, but it gave a lower throughput under congestion and
with 9-flit packets (Section 14), so it is not used.
Discarded packets (route miss, level error) take no credits and never lock a
queue.

The mirror makes one update per cycle and column. For every VC v, occ[v]
rises by the credits taken and falls by the credit returned by the row
buffer, a pending restore and the credits given back after a double-bit
error (Section 6.6.4), all in the same cycle. shared_used is kept equal to
the sum over the VCs of max(occ[v] - 1, 0) after that update, so a grant
that meets a return never leaks shared entries.

The pick is made in two steps in one cycle. Within each VC, the T column
queues with an eligible head are taken in round-robin order: each VC keeps a
pointer that moves to the column after the granted one whenever a head of
that VC is granted. Among the eight VCs with an eligible head, the oldest of
their picked heads is then granted, and ties go round-robin over the VCs.
The age of a head flit is the cycle in which it was taken at ingress, and
the age of any other flit is that of its packet, kept per queue from the
cycle in which its head was granted or cut through. Ages are 10-bit values
and are compared modulo 1024, so a head that has waited more than 511 cycles
ranks as younger than new heads until it has waited 1024 cycles.

A head that waits for one column never holds up a complete packet of its VC
toward another column, because the two queues take different row credits.

Flits of one queue leave in order. Queue (v, c) is the only source of flits
of VC v toward the row buffer of column c, apart from cut-through, which
takes place only while that queue is empty (Section 6.6). Packets therefore
never interleave within an input VC toward one row buffer. The packets of an
ordered flow enter on one port and VC and take one minimal port, so they
share one queue and leave in order.

6.6 Cut-through
---------------

A flit in the link stage goes straight to the decode stage when its queue is
empty and the row credit it needs is free. The flit with input VC v in the
link stage in cycle t cuts through exactly when every condition of Table 6c
holds in cycle t. Column c is the column of the flit's packet (Section
6.5.1). Otherwise it is appended to queue (v, c).

.. table:: Table 6c. Cut-through conditions

   ===  ======================================================================================
   No.  Condition
   ===  ======================================================================================
   1    for a head flit, every queue of v is empty. For any other flit, queue (v, c) is empty.
        Every earlier flit of that queue has been granted or has cut through
   2    queue (v, c) is not discarding a packet. A queue discards from the cycle after a grant
        that discards a head with a route miss or a level error, and from the cycle after a
        flit of the queue shows a double-bit error in the decode stage, in both cases only
        when that flit is not a tail. It stops in the cycle after the packet's tail is
        discarded or squashed
   3    a head flit has a route result that is neither a route miss nor a level error
   4    the read scheduler grants nothing in cycle t, neither a read nor a discard
   5    the row credit of v toward column c is free in cycle t
   6    no queue of the port toward column c, of any VC, has a head that is not to be
        discarded
   ===  ======================================================================================

A flit of v in the write or check stage is younger than the flit in the link
stage, and a flit of queue (v, c) in the decode or row stage has already
left the queue in order, so neither enters the decision.

For a head, conditions 2, 5 and 6 are evaluated in cycle t for the column of
the minimal port and the column of every offered candidate at once. The
adaptive choice of cycle t then selects one of these results, and the row
credit is taken only in the selected column. The column of a candidate that
is not offered is never selected. The outcome is that of a check of the
chosen column alone, but the lookups never wait for the choice. A flit that
cuts through takes one credit and never reserves its packet, so a head that
cuts through leaves without the pkt_credit mark.

6.6.1 Entry and credits
~~~~~~~~~~~~~~~~~~~~~~~

A flit that cuts through is written to its entry in the write stage like
every other flit, because its bank and entry are fixed in the check stage,
two cycles before the route result and the row credit that decide the cut-
through are known. The write lets a flit that fails a condition be appended
without a stall or a second write. Its word is never read.

The entry is freed in cycle t, the cycle of the cut-through, and the free
takes effect in cycle t + 1 like the free of a granted flit. The flit
therefore holds its entry from its allocation in cycle 1 to cycle t, and its
bank counts it as stored for the same cycles (Section 11.2). When the flit
arrived with occ[v] = 0 it holds the reserved entry of v (Section 6.2) for
the same cycles. The link credit of the flit is owed from cycle t and is
returned under Section 6.3, at the earliest in cycle t + 2.

A cut-through happens only in a cycle without a grant, so the input buffer
still frees at most one entry and takes at most one row credit per cycle.
The row credit of a flit that cuts through is taken in cycle t and comes
back from the row buffer as for a granted flit.

6.6.2 Order
~~~~~~~~~~~

A granted flit and a flit that cuts through in cycle t both enter the decode
stage in cycle t + 1, and conditions 1 and 4 keep every earlier flit of
queue (v, c) ahead of the flit that cuts through. Table 6d gives the outcome
for the flit of queue (v, c) in the link stage in cycle t, with g the cycle
in which the last flit queued in (v, c) is granted.

.. table:: Table 6d. Queue that empties around a link-stage flit

   ===========  ===========================================================================
   Offset       Outcome
   ===========  ===========================================================================
   t < g        queue (v, c) is not empty. The flit is appended behind the queued flits
   t = g        the queue empties and refills in the same cycle. Condition 4 fails, so the
                flit is appended as the new head of (v, c) and can be granted from t + 1
   t > g        the queue is empty. The flit cuts through when conditions 2, 3, 5 and 6
                hold and nothing is granted in cycle t. It reaches the row bus one cycle or
                more after the flit granted in cycle g
   ===========  ===========================================================================

Once a flit of a queue is appended, every later flit of the same queue is
appended too until that queue has emptied. A flit of v toward another column
is decided on its own queue, so it can cut through while the queues of v
toward other columns hold flits.

6.6.3 Route result
~~~~~~~~~~~~~~~~~~

A head flit that cuts through is routed exactly as a buffered head. Its
route lookup starts in the check stage, and the route result and the
adaptive choice are made in the link stage. The route result is written
beside its entry, the select for the port wake (Section 11.1) and the route
events are raised, and the packet is committed to its output port (Section
7.5), as for a buffered head. The route result passes from the link stage to
the decode stage with the flit, where the header rewrite of Section 8.5 is
applied, and it becomes the route of the packet being read from queue (v, c)
(Section 6.5.1).

The open column of v is set in the link stage of the head, so the flit of v
one cycle behind it already joins the head's queue, whether the head was
appended or cut through. Table 6e lists the cases for the next flit of the
packet.

.. table:: Table 6e. Flit behind a head

   ==================================  =========================================================
   Head of v in cycle t                Flit of v in the link stage in cycle t + 1
   ==================================  =========================================================
   cuts through into column c          decided on queue (v, c). It can cut through with the
                                       route of the packet set at the end of cycle t
   appended to (v, c), granted in g    appended while t + 1 <= g (conditions 1 and 4). From
                                       g + 1 it can cut through with the head's route
   route miss or level error           appended to (v, 0) (conditions 1 and 2) and discarded
                                       behind the head
   ==================================  =========================================================

6.6.4 Errors
~~~~~~~~~~~~

A flit that cuts through leaves from flops without check bits. It has no
SECDED decode and raises neither ECC cause of Table 9a. It carries its
poison bit as received, with the tail and poison marks that the ingress
checks set (Table 9).

The discard state is kept per queue and applies only to flits that are not
heads. A head at the front of a discarding queue is handled by its own route
result. When a buffered flit of queue q that is not a tail shows a double-
bit error in the decode stage in cycle d, q discards from cycle d + 1 until
the packet's tail is discarded or squashed. The flit in the decode stage in
cycle d + 1 is squashed exactly when it belongs to q and is not a head: the
next flit of q granted in cycle d, or the next flit of the same packet that
cut through in cycle d, which is possible because q is empty then. A flit of
another queue in the decode stage in cycle d + 1, also one of the same VC,
is delivered. A squashed flit is not sent, its entry and link credit have
already been released, and its row credit is given back through a pending
count, free again from cycle d + 3 at the earliest, or one cycle after the
first later cycle in which its column returns no credit. From cycle d + 1
condition 2 fails for q, so the rest of the packet is appended to q and
discarded from it. A double-bit error on a tail squashes nothing, and the
next packet of q is handled as if no error had occurred.

Every flit of a packet granted under packet credits carries a reserved bit
and the number of its packet's flits behind it into the decode stage. When
such a flit at position k (1 for the head) shows a double-bit error in
cycle d and is not the tail, exactly k of the L flits reach the row buffer.
The credits of the other L - k flits are given back to the mirror in one
step in cycle d + 1, beside any row return or pending restore of that cycle,
so from cycle d + 2 the mirror again equals the row buffer's occupancy plus
the flits and credits in flight and the restores still pending. A squashed
flit with the reserved bit makes no restore of its own, and a discarded flit
never does. From cycle d + 1 no queue is locked, and the rest of the packet
is discarded by the discard state of q like any discard. A flit-by-flit packet
is handled as before, with one restore for each squashed flit.

A malformed header, a headless flit, a flit without a credit and the flits
after the ninth of an over-long packet are dropped in the check stage and
never reach the link stage. A head with a route miss or a level error never
cuts through (condition 3). It is appended to queue (v, 0) and discarded
when it reaches the front of that queue, as in Table 9, and the rest of its
packet is appended to (v, 0) and discarded behind it. A discard needs no row
credit, but it waits behind the routable flits ahead of it in queue (v, 0).
The ninth flit of an over-long packet can cut through with the tail and
poison marks set.

6.6.5 Grants and cut-through
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When the read scheduler grants a head and a flit in the link stage could
otherwise cut through in the same cycle, the grant wins and the flit is
appended (condition 4). The grants never depend on whether the flit in the
link stage cuts through. A queue head that waits for column c, whether for
its row credit or for a cycle in which its bank is not written, keeps every
flit toward c from cutting through (condition 6), so a flit that cuts
through never takes a row credit that an older buffered head needs, and cut-
through never delays a buffered head. A flit that loses is read later under
the scheduler's own order.

While the locked queue waits for its bank, nothing is granted, so a flit in
the link stage may cut through under Table 6c. It never belongs to the locked
queue, which is not empty, and never goes to the locked column, whose queue
head is not discarded (condition 6).

6.6.6 Banks and reset
~~~~~~~~~~~~~~~~~~~~~

Cut-through reads no bank, so a bank that wakes or shuts down during a train
does not change which flits cut through. The entry of a flit that cuts
through is allocated from the usable banks in the check stage as for every
flit. The bank power slice (Section 11.2) sees the allocation in cycle 1,
the write in cycle 2 and the entry as stored until the free, and sees no
read and no queued flit for it. A bank is therefore never shut down with the
flit in flight, including in the cycles between the free of one flit and the
allocation of the next. A flit of the locked queue that waits for its bank
counts as a queue head that has its row credit in the wake rule of Section
11.2.

A core reset during a train discards every flit in the input port, including
flits between the link stage and the row bus, as Section 3.2 describes.
After the reset every queue is empty, no queue is discarding or locked, no
length is valid, every open column is 0, every round-robin pointer is at
column 0 and every row credit is free, so a flit taken after the table sweep
meets conditions 1, 2 and 4 until a queue has formed.

6.7 Row buffers
---------------

The row buffer of input i in the tile of row r and column c holds the flits
of input port r x T + i toward the T output ports of column c. It keeps one
list per input VC and output port, 8 x T lists in 16 entries (10 on the
formal preset), and a flit joins the list of its input VC and output port
when it is written. The input port's credits toward the row buffer stay per
input VC under the rule of Section 6.2 with N = 16, so the T lists of one VC
share that VC's reserved entry and its use of the shared part.

The subswitch allocator runs in two stages. In the first stage each row
buffer proposes one list head. A head is eligible when the column buffer of
its output port has a credit for its output VC and the column channel's
output VC is free (for a head flit) or held by this list (for a body or tail
flit). Among the output ports with an eligible head, the row buffer takes
one in round-robin order, and within that output port it proposes the oldest
eligible head over the VCs. Each row buffer keeps one round-robin pointer
over the output ports, which moves past the proposed port with every
proposal except the replacement of a proposal that lost. A head flit must
also meet the rule of its input VC given below. In the second stage each
column channel grants one of the proposals made to it, the oldest first
with ties broken round-robin. A row buffer reads at most one flit per
cycle. A proposal that loses the second stage is replaced in the
next cycle by a proposal for another output port, when one has an eligible
head, so the row buffer does not idle behind a busy channel. While a
proposal waits in the second stage, the first stage already picks among the
heads as they will be if that proposal is granted, so one list can move a
flit every cycle while no other output port of the row buffer has an
eligible head.

A head flit with the pkt_credit mark was granted under packet credits
(Section 6.5.2). The row credits of all its flits were taken at that grant,
so every flit of the packet finds its entry. Such a head is eligible as soon
as it is written, whatever else its input VC holds in the row buffer. A head
without the mark keeps the tail rule: it is eligible once its tail has been
written, or while no flit of another packet of its input VC is in the row
buffer. The tail rule applies to every unmarked head, whichever flit-by-flit
rule the input port uses. Body and tail flits are not affected. Table 6m
lists the cases, each still subject to the column-buffer credit and the
column channel VC.

.. table:: Table 6m. Head eligibility by input VC

   ========  ============  ==========================================  ========
   Mark      Tail written  Flit of another packet of the input VC      Eligible
   ========  ============  ==========================================  ========
   set       any           any                                         yes
   clear     yes           any                                         yes
   clear     no            none in the row buffer                      yes
   clear     no            at least one in the row buffer              no
   ========  ============  ==========================================  ========

The mark is not stored per entry. A head written without the mark and
without its tail sets the open mark of its input VC, which is kept once per
VC and cleared when the tail is written or the head is read. A marked head
never sets it, so the first stage reads only the open mark and the row
buffer holds no flop for pkt_credit. The column channel carries pkt_credit
as 0.

A list head that waits for a busy output port never holds up a complete
packet for another output port of the column, because that packet heads a
list of its own. The lists of one input VC still share that VC's row
credits, so an output port whose list holds every entry that the VC may take
stops the input port's queue (v, c) for every output of column c until the
list drains. A packet passes flits of its VC that wait for another output
port only when it fits beside them in the entries that its VC may take, so a
9-flit packet passes nothing and a 4-flit packet passes at most 5 waiting
flits, fewer when the shared part is in use by other VCs. A packet under
packet credits passes them from the cycle after its head is written, and an
unmarked packet only once its tail is written.

Flits of one list leave in order. A column channel VC is held from the head
that takes it to its tail, so a column buffer never receives two interleaved
packets on one output VC. Eligibility in both stages counts every grant
still in the pipeline, so no column VC and no column credit is granted
twice.

6.8 Deadlock freedom and sizes
------------------------------

A queue of the input buffer waits only for the row credits of its own VC and
column, for a cycle in which its bank is not written and, while another
queue of the port is locked (Section 6.5.2), for the rest of the locked
packet. A row-buffer list waits only for a column-buffer credit and the
column channel VC of its own output VC, and an output arbiter only for the
downstream credits of the flit's output VC.

A packet holds a column channel VC from its head to its tail. It takes the
VC in one of the three ways below, and in each of them its remaining flits
wait for nothing that a packet of another output VC holds.

* With all of its flits in the row buffer. The remaining flits wait only
  for column-buffer credits of the packet's own output VC.
* As the only packet of its input VC in the row buffer. Its head left the
  input buffer as the only packet of its VC there too (Section 6.5.2), and
  no later packet of that VC arrives before its tail, so its remaining flits
  wait only for credits of its own input VC, as in a buffer with one queue
  per VC.
* Under packet credits. The L entries of the packet were counted in the
  mirror at the grant of its head, so every remaining flit has its entry in
  the row buffer and needs no credit. The input port grants nothing but the
  locked queue until the tail, so the remaining L - 1 flits are granted
  within L - 1 cycles after the head plus one cycle for each cycle in which
  the bank of the next flit is written. Bank writes come from the port's own
  ingress, which never waits for the subswitch.

On the column side every packet waits only for column-buffer credits of its
own output VC. A held column VC therefore never waits for a packet of
another output VC, and deadlock freedom rests on the VC levels alone
(Section 8.4).

The queue and list state kept in flops is listed below for the full
preset, before and after packet credits. The flop counts of whole units come
from ``make synth PRESET=full``, except the input port after packet credits,
which is the count before them plus the rows added here. Every bit of the
input port is present 64 times in the router. The route RAM word grows by the
two congestion marks and stays within the 64-bit macro.

.. table:: Table 6j. Queue state in flops, full preset

   ==================================  ==================  ====================
   State                               Before              After
   ==================================  ==================  ====================
   input port, queue pointers, counts  64 queues,          64 queues,
   and head fields                     2,624 bits          2,624 bits
   input port, next pointer and front  1,472 bits          1,472 bits
   of each queue head
   input port, route of the packet     64 x 19 bits        64 x 19 bits
   being read
   input port, length beside each      none                384 x 4 bits
   entry
   input port, length and valid bit    none                64 x 10 bits
   of front and next entry
   input port, running length, head    none                8 x 14 bits
   entry and head queued per VC
   input port, lock, locked queue and  none                11 bits
   flits left
   input port, room and idle bit per   none                64 x 5 bits
   VC and column
   input port, reserved bit, flits     none                17 bits
   behind and credits given back
   input port, congestion marks in     none                6 bits
   the link and decode stages
   input port, whole unit              22,634 flops        25,276 flops
   row buffer, list pointers, valid    64 lists,           64 lists,
   bits and open marks                 616 bits            616 bits
   row buffer, head fields of every    960 bits            960 bits
   list
   subswitch, whole unit               52,048 flops        52,048 flops
   ==================================  ==================  ====================

7. Congestion Status
====================

7.1 Status word
---------------

Every output port keeps a status word in a register that is loaded every
cycle. The status network turns each word into the cost fields of Section
7.3 and broadcasts them to every input port two cycles after the word is
registered (Section 7.4). The fields of the status word are listed below.

.. table:: Table 6a. Status word

   =========  =====  ==========================================================
   Field      Bits   Meaning
   =========  =====  ==========================================================
   backlog    4      min(15, (max(0, C - A) + B) / 32), the division truncated
   hint       3      last ``out_hint`` value of the port
   sleep      2      egress lane state: 0 awake, 1 entering sleep, 2 asleep,
                     3 waking
   shed       1      the port is shed by consolidation (Section 11.3)
   =========  =====  ==========================================================

C is the number of far-buffer credits in use and A the port's cable credit
allowance (PORT_CFG). C rises in the cycle after the output arbiter grants a
flit, so a flit held in the egress FIFO already counts, and the egress
handshake does not change it. B is the committed count of the port (Section
7.5), limited to 255. It holds every flit routed to the port and not yet
granted by its output arbiter, wherever the flit waits in the router, so
packets still held in the input buffers are seen long before they reach the
column buffers. With A set to the flits in flight on the cable, one backlog
step is 32 flits of real queue. One hint step is two backlog steps of the
neighbour (Section 6.4).

The backlog stops at 15 steps, and B at 255 flits, about 8 steps. A port whose
committed count reaches the commit limit (256 flits at reset on the full
preset) is handled by the limit rule of Section 8.7, which reads the exact
count and not the backlog.

7.2 Port cost
-------------

The adaptive stage costs every port in backlog steps of 32 flits. A port has
a queue term and a wake term:

    queue = backlog + hint_weight x hint

    wake  = wake_cost when the sleep field is not 0 or the shed bit is set,
            0 otherwise

The minimal port of a packet costs queue + wake. A non-minimal candidate
costs 2 x queue + wake, because a diverted packet crosses two global links
and meets a queue of about the same length at each. The wake is paid once,
at this router, so it is not doubled. Both settings are fields of ADAPT
(Section 8.8).

The wake term converts the time a packet waits for a lane to wake into the
queue that would hold it as long. At line rate a port sends one flit per 1.7
cycles, so a wake time of W cycles is worth W / 1.7 flits, or W / 54.4
backlog steps. Software sets wake_cost to that figure rounded up for the
largest wake time of its link layer. The queue term is at most
15 + 15 x 7 = 120, so the minimal cost is at most 375 and a candidate's at
most 495.

The hint of a port whose lane sleeps is still its neighbour's, because hints
cross the link whether or not the data lane sleeps (Section 10.1). A waking
port, and an awake port that is shed, pay the full wake term.

7.3 Cost broadcast
------------------

The status network costs every output port once for all input ports. In
the cycle in which a port's status word is in its first stage, it forms the
fields of Table 6f from that word, the port's committed count and the values
of ADAPT and ADAPT_LIMIT in the same cycle, and loads them into its second
stage. In the table q is the queue term and
w the wake term of Section 7.2. Every input port selects the fields of its
minimal port and of its two candidates from the second stage and compares
them. It reads neither the status word nor ADAPT.

.. table:: Table 6f. Cost fields of one output port

   ============  =====  ============================================================
   Field         Bits   Value
   ============  =====  ============================================================
   cost          10     q + w, the cost m of the port as a minimal port
   divert_limit  10     2 x q + w + divert_threshold, the cost c of the port as a
                        candidate plus the divert threshold
   hold_limit    10     q + divert_threshold when the port is awake, and 1023
                        otherwise
   hold_clear    1      set when q < return_threshold or the port is not awake
   restore       1      set when q + w > wake_cost + divert_threshold
   awake         1      set when the sleep field is 0 and the shed bit is clear
   full          1      set when the committed count of the port (Section 7.5) is at
                        or above the commit limit of ADAPT_LIMIT
   ============  =====  ============================================================

A port is awake in the table when its awake field is set. The hold fields
are keyed on this bit and not on w, because wake_cost can be written as 0
and a port that must wake then has w = 0.

Every field is formed exactly, without saturation. With q at most 120 and
every ADAPT field at most 255, cost is at most 375, divert_limit at most
750 and the hold_limit of an awake port at most 375. All of them fit in
10 bits, so none wraps. A hold_limit of 1023 is above every cost, so a port
that is not awake never qualifies under the hold rule. The bound of the
restore bit, wake_cost + divert_threshold, is at most 510 and is also formed
with 10 bits.

The rules of Section 8.7 reduce to compares between the cost field m of the
minimal port and fields of the offered candidates, as listed below. Both
forms give the same outcome in every case, because divert_threshold is added
to both sides of every compare between the two candidates and no field
wraps.

.. table:: Table 6g. Adaptive rules as compares of cost fields

   ==============================================  ==================================================
   Rule of Section 8.7                             Test at the input port
   ==============================================  ==================================================
   m > c + divert_threshold, with c of the         m > divert_limit of at least one offered candidate
   cheaper offered candidate
   cheaper candidate, candidate 1 on a tie         candidate 2 when it alone is offered, or when both
                                                   are offered and its divert_limit is below that of
                                                   candidate 1
   a candidate qualifies under the hold rule       the candidate is offered and m > its hold_limit
   lower h of two qualifying candidates,           candidate 2 when it alone qualifies, or when both
   candidate 1 on a tie                            qualify and its hold_limit is below that of
                                                   candidate 1
   minimal port awake, not shed and with a         hold_clear of the minimal port is clear
   queue term of at least return_threshold
   minimal port with a queue term below            hold_clear of the minimal port is set
   return_threshold, not awake or shed
   m > wake_cost + divert_threshold, for the       restore of the minimal port is set
   restore request
   limit rule: the minimal port at its limit and   full of the minimal port is set and full of at
   an offered candidate below its own              least one offered candidate is clear
   cheaper of the candidates below their limit,    candidate 2 when it alone is offered with full
   candidate 1 on a tie                            clear, or when both are and its divert_limit is
                                                   below that of candidate 1
   ==============================================  ==================================================

The awake test of candidate 2 in Sections 8.3 and 11.3 reads the awake bit
of the broadcast of the lookup cycle. The queue term reaches the input
ports only through these fields. It can therefore be taken from another
source by changing how the status network forms the fields, and their width
if the bounds above change, with no other change at the input ports.

The fields are not used for a head whose minimal route is a route miss or
a level error. The minimal port of a route miss can be a port number at or
above the number of ports, which has no fields. Such a head is never
diverted, raises no restore request and leaves every hold bit unchanged.

A core reset sets the fields of every port to those of a status word of 0
under the reset value of ADAPT: cost 0, divert_limit 1, hold_limit 1,
hold_clear set, restore clear, awake set and full clear. From the next
cycle full follows its rule, so a limit of 0 sets it for every port and the
limit rule then never applies. It also clears the
first stage to a status word of 0, so the broadcast of the first cycle after
the reset holds the fields of a status word of 0 as well.

7.4 Status timing
-----------------

The status network has two register stages and no other delay. A status
word that its output port holds in cycle k is in the first stage in cycle
k + 1, and the fields formed from it with the value of ADAPT in cycle k + 1
are broadcast in cycle k + 2. An adaptive choice in cycle t therefore sees
the status words of cycle t - 2, costed with ADAPT as it stood in cycle
t - 1.

The choice of a head taken at ingress in cycle 0 is made in its link stage
in cycle 3 (Table 6b). It reads the broadcast of cycle 3, which holds the
status words of cycle 1 costed with ADAPT of cycle 2. The fields of the
minimal port and of both candidates come from this one broadcast, so the
candidates are seen at the same age and with the same ADAPT value as the
minimal port. The hold bit update and the restore request of the head use
the same broadcast. The status words of cycle 1 hold the port state
(``port_sleep``, ``port_shed``) of cycle 0, so the choice sees every port as
it was in cycle t - 3. A port that stops being awake in cycle t - 2 or later
is still seen awake by the choice.

Only the awake test of candidate 2 (Section 8.3) is earlier. It reads the
awake bits of the broadcast of cycle 1, the lookup cycle, which reflect the
port state of cycle -2. A port that stops being awake in cycle -1 or 0 can
still be offered as candidate 2 and is then costed with its wake term.

Table 6h gives, for a change at output port o in cycle k, the first cycle
in which an adaptive choice sees it. A choice in an earlier cycle sees the
old value.

.. table:: Table 6h. Status latency

   ============================================================  ============
   Change in cycle k                                             First choice
   ============================================================  ============
   ``out_hint`` of o sampled with a new value                    k + 3
   ``port_sleep[o]`` or ``port_shed[o]`` shows a new value       k + 3
   the same, for the awake test of candidate 2 (lookup k + 3)    k + 5
   PORT_CFG allowance A of o holds a new value from cycle k      k + 3
   credit returned on ``out_crd_valid`` of o                     k + 4
   flit granted by the output arbiter of o (C rises, B falls)    k + 4
   the same, for the full bit                                    k + 2
   flit committed to o in the link stage of any input port       k + 6
   (B rises)
   the same, for the full bit                                    k + 4
   committed flit of o squashed in a decode stage                k + 6,
                                                                 full k + 4
   discard grant of a committed flit of o                        k + 7,
                                                                 full k + 5
   ADAPT or ADAPT_LIMIT holds a new value from cycle k           k + 1
   ============================================================  ============

Every flit committed to o counts, whether or not its packet was eligible for a
non-minimal route. The flits of a packet whose minimal route is a route miss
or a level error are never committed. A port that becomes awake in cycle k is
first offered as candidate 2 to a head looked up in cycle k + 3. A port that
stops being awake in cycle k can be offered to heads looked up up to cycle k +
2.

Every choice uses one value of ADAPT for all of its fields, so no choice
mixes the old and new values of a write. The hold bits are kept across the
write and are next updated under the new thresholds.

7.5 Committed count
-------------------

The status network counts, for every output port, the flits committed to
the port and not yet sent by it. A flit is committed in the cycle in which
it is in the link stage of its input port (Table 6b), to the output port of
its packet: a head to the port of its adaptive choice, and every later flit
of the packet to the same port, whether the flit cuts through or is
appended to its queue. A flit leaves the count when the output arbiter of
its port grants it. A committed flit that its input port drops also leaves
the count: a flit squashed in the decode stage (Section 6.6.4) in its squash
cycle, and a flit discarded from its queue behind a double-bit error in the
cycle after its discard grant. The flits of a packet whose head is a route
miss or a level error are never committed, so their discards leave every
count unchanged. A flit dropped in the check stage never reaches the link
stage and is never committed.

A head with a double-bit error leaves as a poisoned one-flit packet and is
granted like any other flit (Section 9). No other path drops a flit after its
link stage. Flits that wait in an input buffer behind the head of another
port count for their own port, so a port can show a count while its output
is idle.

An input port commits at most one flit and drops at most one committed flit
per cycle, because its link stage holds one flit and a discard grant and a
cut-through never fall in one cycle (Section 6.6.5). Every committed flit is
granted at its output or dropped exactly once, so once the traffic has
drained every count is 0. A flit is granted at its output no earlier than
three cycles after its link stage, when the count has already taken it, so
no count falls below 0. A core reset clears every count and peak and returns
ADAPT_LIMIT to its reset value. A reset of the APB domain alone changes none
of them.

The count is 16 bits wide. The full preset holds at most 24,576 flits in its
input buffers, 8,192 in its row buffers and 8,192 in its column buffers, so
no count reaches 65,535 and none saturates.

The cycle in which a count changes for each event is listed below, for an
event in cycle k. It is the first cycle in which the count holds the event.

.. table:: Table 6i. Committed-count timing

   =====================================================  ==============
   Event in cycle k                                       Count changes
   =====================================================  ==============
   flit in the link stage, committed to o                 k + 3
   committed flit of o squashed in the decode stage       k + 3
   discard grant of a committed flit of o                 k + 4
   flit granted by the output arbiter of o                k + 1
   =====================================================  ==============

A count that changes in cycle c is seen by the full bit of the broadcast of
cycle c + 1 and by B in the status word of cycle c + 1.

Register COMMIT[o] (Section 12.2) is sampled in one core cycle of its read
access, the sample cycle. It returns the count of o in that cycle and the
peak, the largest count of o from the sample cycle of the previous read of
COMMIT[o], or from the core reset, up to and including its own sample cycle.
The count of a sample cycle is therefore in the peaks of both reads.

7.6 Congestion marking
----------------------

Every output port marks congestion in the headers it sends, so that
endpoints can slow down before the buffers fill. A header carries two mark
bits (Table 6). The sending endpoint sets ect when it reacts to marks, and an
output port sets ce in a header whose ect is set while the queue of the port
is long. The router never clears either bit and never sets ce in a header
whose ect is clear.

The queue measure Q(p, t) of output port p in cycle t is the number of flits
held for p in its T column buffers plus the flits in its egress FIFO, at the
start of cycle t. Flits in the input buffers, on the row buses, in the row
buffers and on the column channels are not counted, and neither is the
committed count of Section 7.5. Q is exact and at most T column buffers plus
one egress FIFO (Table 1), which is 132 flits on the full preset, 68 on the
mid and 22 on the formal preset, so it is held in 8 bits without saturation.

The role of port p (PORT_CFG[p]) selects one of three sets of settings,
MARK_K[r] and MARK_SLOPE[r] of Section 12.2. Set r serves role r + 1 (0
endpoint, 1 local, 2 global), and a port whose role is unused never marks. A
set holds the fields below. Every set resets to 0, so marking is off after
a core reset.

.. table:: Table 6k. Mark settings of one role

   ======  =====  ============================================================
   Field   Bits   Meaning
   ======  =====  ============================================================
   enable  1      marking on for the ports of the role
   kmin    8      lower threshold in flits
   kmax    8      upper threshold in flits
   slope   16     mark probability per flit of Q above kmin, in units of 2^-24
   ======  =====  ============================================================

Each port registers one mark decision D(p, g) in every cycle. It applies to
a head that the output arbiter of the port grants in cycle g, and it is
formed from Q(p, g - 2), the role and settings of cycle g - 2 and the 24-bit
draw R(p, g - 1):

    D = enable and (Q >= kmax or (Q > kmin and R < (Q - kmin) x slope))

The product is at most 255 x 65535 and fits in 24 bits. With kmin = kmax
every header is marked at or above kmax and none below it, which is the step
of DCTCP, and kmin = kmax = 0 marks every ect header while marking is on. A
slope of 0, or kmin above kmax, also leaves the step at kmax alone. The
largest probability per flit above kmin is 65535 / 2^24, about 0.39 %, so a
ramp over 16 flits reaches at most 6.2 % below kmax.

When the output arbiter of port p grants a head flit in cycle g whose ect is
set and D(p, g) is set, ce is set in the flit that enters the egress FIFO. No
other bit of the flit changes, no cycle is added, and no packet is delayed,
dropped or reordered by marking. A header whose ce is already set keeps it.
Heads leave a port in the order of their grants, so the n-th head granted to
port p is the n-th head sent on ``out_flit[p]``.

Counter 15 (marked, Table 10a) of port p counts the headers in which the
port set ce, that is the heads granted with ect set, ce clear and D(p, g)
set. The counter takes the event one cycle after the grant. A build without
counters has no counter 15 but marks as every other build does.

The draw R(p, t) is the low 24 bits of a 32-bit Galois LFSR of the polynomial
x^32 + x^22 + x^2 + x + 1, which advances 32 steps in every cycle, so the
draws of two cycles share no state bit unchanged. A core reset loads the LFSR
of port p with the state reached after p x 2^26 steps from the state 1. The
ports therefore run through one sequence at least 2^26 - 1 steps apart, and
the draws of one port repeat those of another only after about 2^21 cycles.
The LFSR never holds 0. The sequence is not part of the interface, and tests
judge it by its statistics.

A change reaches the decision with the latencies below. The first header
grant that sees a change in cycle k is given in core cycles. An earlier grant
sees the old value.

.. table:: Table 6l. Mark latency

   ==============================================================  ===========
   Change in cycle k                                               First grant
   ==============================================================  ===========
   flit written into a column buffer of p (Q rises in k + 1)       k + 3
   flit of p sent on the egress handshake (Q falls in k + 1)       k + 3
   MARK_K, MARK_SLOPE or the PORT_CFG role of p holds a new value  k + 2
   from cycle k
   ==============================================================  ===========

A grant moves a flit from a column buffer to the egress FIFO and leaves Q
unchanged. Software must clear enable of a role in use before it changes
MARK_K and MARK_SLOPE of that role, because the two writes are not atomic.

Q counts only the queue of the port itself. An overload whose sources sit in
one tile row reaches the port through one column buffer, so it raises Q to at
most one column buffer plus the egress FIFO (20 flits on the full and mid
presets) while the input buffers of the sources fill. Thresholds meant to
catch such an overload must lie below 20. A queue that builds while the port
sleeps or wakes is a real queue, and its headers are marked after the wake
like any others.

8. Routing
==========

8.1 Tables
----------

Each input port holds an active and a shadow copy of three tables. Every
entry is 8 bits: a valid bit (bit 7), a reserved bit (bit 6) and a port
number (bits 5:0).

.. table:: Table 7. Route tables

   ========  ======================  =============================================
   Table     Entries                 Index
   ========  ======================  =============================================
   group     groups - 1 (512)        (g - own_group - 1) mod groups
   router    routers per group (32)  destination router
   endpoint  endpoints per router    destination endpoint
   ========  ======================  =============================================

Software writes an entry once through TBL_DATA, and the write reaches the
shadow copy of every port. A write to SWAP exchanges the roles of all copies
at once. After a swap, every port copies its new active tables into its new
shadow in the background, so the shadow always holds the active tables plus
the writes made since the swap. Writes and the next swap wait until every
port has finished the copy (STATUS bit 1). A read of the shadow group table
while the copy runs returns the entry as it was before or after its copy.

8.2 Minimal route
-----------------

The target group is the intermediate group while the nonmin bit is set, and
the destination group otherwise. A router whose own group equals the
intermediate group clears the nonmin bit in the forwarded header and routes
to the destination group; the inter_group field is forwarded unchanged. The
minimal port is

* the group table entry of the target group, when it differs from the own
  group,
* the router table entry of the destination router, when that differs from
  the own router,
* the endpoint table entry of the destination endpoint otherwise.

The entry is a route miss when its valid bit is clear, its port number is not
below the number of ports, or that port's role is unused.

8.3 Non-minimal candidates
--------------------------

A packet is eligible for a non-minimal route when

* non-minimal routing is built (BUILD bit 0),
* its input VC level is 0, and its nonmin and ordered bits are clear,
* its destination group differs from the own group, and
* it arrived on a port whose role is endpoint or local.

A packet that arrived on a global port is never diverted. An ineligible
packet is offered no candidate and takes its minimal port.

Each input port offers an eligible packet up to two candidates. A candidate
is an output port together with an intermediate group I.

Candidate 1 comes from the group table. The port draws a row index uniformly
among the groups - 1 rows and reads that entry of its active copy ahead of
time, in a cycle in which no other user needs the copy's read port (lookups,
table reads and the background copy go first). The entry is held in a
one-entry slot together with the copy it was read from. Its intermediate
group is (own_group + 1 + index) mod groups and its port is the entry's
port. An eligible packet takes the slot and leaves it empty. The refill read
is made in the first idle cycle of the active copy from the second cycle
after the taking packet's lookup, and the new entry is offered to packets
looked up two or more cycles after that read. A packet that finds the slot
empty is offered no candidate 1 and is not delayed. A swap empties the slot
and discards a read still in flight, so every packet is routed by one table
version. The background copy after a swap keeps the read port busy, so no
candidate 1 is offered until STATUS bit 1 clears.

Candidate 2 is one of this router's global ports, with the far-end group of
that port (PORT_FAR) as its intermediate group. In the cycle after the
packet's lookup, every port is tested at once, and a port passes when

* its role is global and PORT_FAR is below the number of groups, as seen in
  the lookup cycle, and the awake bit of the cost broadcast of the lookup
  cycle is set (Sections 7.3 and 7.4),
* PORT_FAR differs from the destination group, and
* the onward offset class of PORT_FAR (below) is awake.

The packet is offered the first passing port at or above a round-robin
pointer, wrapping at the last port. The pointer starts at the number of the
input port after a core reset and moves to the port after the one offered
each time candidate 2 is offered. While the set of passing ports stays the
same, each of them is offered in turn. Candidate 2 is offered whenever a
port passes, unless the output checks below fail.

Both candidates must also pass the checks below, which are made in the
cycle after the packet's lookup with the offset classes of that cycle.
Candidate 1 is checked with the port roles of that cycle. Candidate 2 is
checked with the roles of the lookup cycle, so a role written between the
two cycles takes effect for candidate 2 from the next packet on.

* Candidate 1: the table entry is valid, I differs from the destination
  group, and both offset classes of I are awake.
* The port number is below the number of ports and its role is not unused.
* The output level (Section 8.4) is at most 3.

An intermediate group I has two offset classes. The first-hop class
((I - own_group - 1) mod groups) mod 16 is the class of the global link
that leaves this group toward I, and it equals the group-table row of I
modulo 16. The onward class

    k = ((d - I - 1) mod groups) mod 16

where d is the destination group, is the class of the global link that
leaves group I toward d. Every router sheds global ports in the same order
of offset class (Section 11.3), and the power controller reports which of the
16 classes are awake, so a diverted packet never crosses a global link whose
class is shed. The level check never discards an eligible packet, because
such a packet arrives at level 0 and leaves at level 2 or below.

In the following example the router is in group g, global port p leads to
group g + 1 + p for p = 4 to 15, and classes 8 to 15 are shed, so only ports
4 to 7 are awake. A packet for group g + 16 has the shed port 15 as its
minimal port. The onward classes of ports 4 to 7 toward it are 10, 9, 8 and
7, so port 7 is offered on every such packet. For group g + 9, ports 4 to 7
all pass and are offered in turn.

8.4 Output VC
-------------

The output VC keeps the class of the packet, and its level is set from the
input level as follows.

.. table:: Table 8a. Output level

   ============================================  ============  ==============
   Route                                         Output role   Output level
   ============================================  ============  ==============
   minimal or diverted                           global        input + 1
   diverted, arrived on a local port             local         input + 1
   minimal, or diverted after an endpoint port   local         input
   minimal or diverted                           endpoint      input
   ============================================  ============  ==============

A minimal route that would leave above level 3 is a level error and is
dropped (Section 9). A path is thus at level 0 in the source group, 1 after a
diverting local hop, and one level higher after each global hop. The longest
path (local, diverting local, global, local, global, local) ends at level 3.

The level allowed on arrival depends on the role of the ingress port.

.. table:: Table 8. Levels allowed on arrival

   ==========  ===============
   Role        Levels
   ==========  ===============
   endpoint    0
   local       0, 1, 2, 3
   global      1, 2, 3
   unused      none
   ==========  ===============

8.5 Header rewrite
------------------

The router rewrites only the nonmin bit, the inter_group field, the ce bit
and the VC of a head flit. The output port sets ce under the rule of Section
7.6. A diverted packet leaves with nonmin set and inter_group set to its
intermediate group. A packet on its minimal route keeps both fields, except
that the router of the intermediate group clears nonmin (Section 8.2). Every
other header and payload bit leaves as it arrived. The VC of every flit of a
packet is set to the packet's output VC.

8.6 Ordering
------------

Two packets that enter on the same port and VC and leave on the same port
and output VC leave in the order in which they entered. Packets that leave on
different output VCs of one port are not ordered, because each output VC
waits for its own credits. A diverted packet can leave on a local port one
level above a packet whose minimal port it is, so the two can be reordered.
Ordered packets always take their minimal route, whose output level depends
only on the input level and the role of the output port, so two ordered
packets that enter on one port and VC and leave on one port are always
ordered. Flits of one packet leave in order
and contiguously on their output VC: no other packet's flit is sent on that
output VC between the head and the tail of a packet. Packets on different
VCs, or from different input ports, may be interleaved in any order.

8.7 Adaptive choice
-------------------

For each packet the input port chooses between its minimal port and the
cheaper of the offered candidates. Let m be the cost of the minimal port and
c the cost of the cheaper candidate (candidate 1 when both cost the same),
both as in Section 7.2 and taken from the cost broadcast read in the choice
cycle (Section 7.4). The thresholds in the rules below are those with which
that broadcast was formed. The packet is diverted when

* at least one candidate is offered,
* the packet is not ordered,
* its minimal route is neither a route miss nor a level error, and
* m > c + divert_threshold (the first rule), or the hold rule or the limit
  rule applies (below).

Under the first rule it goes to the cheaper candidate. The hold rule and
the limit rule each name their own candidate, and when more than one rule
holds, the first rule goes before the hold rule and the hold rule before
the limit rule.

The hold rule applies when the hold bit of the minimal port is set, that
port is awake and not shed, its queue term is at least return_threshold,
and an offered candidate that is awake and not shed has a
queue term h with m > h + divert_threshold. The packet then goes to that
candidate, or to the one with the lower h when both qualify (candidate 1 on
a tie), which need not be the cheaper candidate by c.

Otherwise the packet takes its minimal port. Each input port keeps one hold
bit per output port, cleared by a core reset. After every packet whose minimal
route is neither a route miss nor a level error, the bit of its minimal port
is set when the packet is diverted, and otherwise cleared when the port's
queue term is below return_threshold or the port is not awake or shed. Ordered
packets and packets without a candidate clear the bit in the same way. An
input port therefore keeps diverting away from a congested port until that
port's queue falls below the return threshold, but only to an awake candidate
whose first hop is shorter by more than the divert threshold. A port that is
not awake is judged by the first rule and the limit rule only, so a stale hold
bit never keeps packets away from a minimal port that was asleep, waking,
entering sleep or shed in cycle t - 3, where t is the choice cycle (Section
7.4).

The hold rule compares with the first hop because B stops at 255 flits, or
7 backlog steps. In a burst toward one port, that port shows 7 steps until
its far buffer fills past the cable allowance, while candidates that already
carry diverted packets show 4 steps and cost 8. Compared with the doubled
cost, the congested port would win back the burst and its packets would
block the input buffers behind them. The strict
margin keeps two held ports of equal queue from sending their traffic to
each other, and since a candidate's h is below m, its c is below 2m. The
hold never moves a packet onto a port that was not awake or was shed in
cycle t - 3. A candidate that stops being awake later can still take the
packet, which then waits for its wake like any packet routed to it.

With the reset values of Section 8.8 the rule gives the three cases below.

* A minimal port whose backlog is saturated (m of 12 or more) diverts onto a
  sleeping candidate with an empty queue (c = 6), and the packet's select
  wakes that candidate (Section 11.1).
* An idle minimal port (m of 0 or 1) never diverts onto a sleeping
  candidate.
* A packet whose minimal port sleeps (m = 6 plus its queue term) goes
  minimal unless a candidate costs less than m - 1. An awake candidate with
  a queue term of 3 costs 6, so such a packet waits for the wake rather than
  take two queues of 3 steps.

The limit rule applies when the full bit of the minimal port is set and at
least one offered candidate has its full bit clear. The packet then goes to
the cheaper by c of the candidates whose full bit is clear (candidate 1 on a
tie), whatever it costs, also when it sleeps or is shed, and the packet's
select then wakes it. The minimal port need not be awake. A candidate at
its own limit is never taken by
this rule, so a router whose ports are all loaded past the limit does not
trade packets between them. Section 8.9 gives the bound that the rule keeps.

A packet that is eligible for a non-minimal route (Section 8.3), whose
minimal route is neither a route miss nor a level error, that takes its
minimal port or is diverted by the limit rule alone, and for which m >
wake_cost + divert_threshold raises a restore
request to the power controller in its choice cycle, whether or not a
candidate was offered. Such a packet would have been diverted onto a
sleeping candidate with an empty queue, had one been offered. The request is
what lets a congested router take back global ports that consolidation has
shed (Section 11.3). The choice cycle is the link stage of the head, three
cycles after it is taken at ingress (Section 6.5).

A diverted packet leaves on the candidate's port and output VC, with its
header rewritten as in Section 8.5.

8.8 Adaptive settings
---------------------

The adaptive stage is set by the ADAPT register (0x0030, Section 12). The
status network applies its fields when it forms the cost fields (Section
7.3), so a write reaches the choices of every input port at the time given
in Section 7.4. The fields and their reset values are listed below.

.. table:: Table 8b. ADAPT fields

   =================  ========  =====  =========================================
   Field              Bits      Reset  Use
   =================  ========  =====  =========================================
   hint_weight        [3:0]     2      weight of the hint in the queue term
   divert_threshold   [15:8]    1      margin of m over the candidate cost c
   return_threshold   [23:16]   2      queue term below which a hold bit clears
   wake_cost          [31:24]   6      wake term of a port not awake or shed
   =================  ========  =====  =========================================

The reset values follow from the link and the backlog scale of Section 7.1,
for cables of up to 170 cycles. An uncongested port shows backlog 0 or 1.
Above a cable allowance of about 206 flits, the far buffer of 384 flits holds
about 178 flits, or 5 backlog steps, and B adds up to 7 more, so a
saturated port shows 12 or 13.

* A hint step is worth two backlog steps of the neighbour (Section 6.4), so
  a hint weight of 2 counts the neighbour's queue at its own scale. A
  neighbour that reports its top level of 7 costs 14, a little more than a
  saturated local port at 12 or 13.
* A wake cost of 6 covers a wake time of up to 326 cycles (6 x 54.4), which
  includes the largest wake time of 300 cycles that the testbench's link
  model draws. A link layer with a longer wake needs a larger value.
* A divert threshold of 1 diverts from a port that shows 2 backlog steps
  (64 flits) against an idle awake candidate, and from a port that shows 8
  steps against an idle sleeping one. A flit committed
  to a port is seen by the adaptive choices six cycles after its link stage
  (Table 6h), so the input ports stop sending to it long before its column
  buffers fill.
* A return threshold of 2 returns traffic to a port only when it shows at
  most one backlog step and its neighbour reports none. The up to 63 flits
  that remain keep a port draining at a quarter of line rate busy for about
  400 cycles, longer than the returning packets take to reach it. With a
  threshold of 1 a port at backlog 1, which is normal for an uncongested
  port, would keep a set hold bit and send traffic on two global hops for
  no reason.

8.9 Commit limit
----------------

The commit limit is the field of ADAPT_LIMIT (Section 12.2). Its reset value
is P x R / 4 flits, with P the number of ports and R the row-buffer depth of
one input (16, or 10 on the formal preset): 256 on the full preset, 64 on
the mid preset and 10 on the formal preset. The row buffers of one tile
column hold P x R flits, and every flit committed to a port waits in its
input buffer, in a row buffer of its column or further on.

A choice in cycle t sees the counts of cycle t - 1, which hold the flits
committed up to link cycle t - 4 (Table 6i). Let L be the limit and k the
last link cycle whose flits bring the count of port o to L or above. Until
the full bit shows it, each input port can commit to o its link-stage flits
of cycles k to k + 3, which include heads that still choose o, and after
that only the remaining flits of its packets toward o that are open, at
most 8 each. For traffic in which every packet toward o is eligible and
finds a candidate below its limit, and in which an input port has at most
n packets toward o open at once, the count of o therefore never exceeds

    L - 1 + P x (4 + 8 x n)

flits, whatever the output sends. With n = 1 and the reset limit this is
1,023 on the full preset (256 + 768 - 1) and 255 on the mid preset (64 +
192 - 1), below the P x R flits of one column's row buffers (1,024 and 256).
With n = 2, which two interleaved VCs allow, it is 1,535 and 383, and on the
formal preset with n = 1 it is 57 against 40, so the rule then no longer
keeps the slow port's flits below the column's row-buffer capacity. The
bound is on the sum over the input ports. One input port can still fill its
own row credit toward the column with its packets for o (two 9-flit packets
exceed the 16 credits of one VC) while the count is far below L.

The bound is reached at a burst start. On the mid preset a count of 63 in
cycle c, followed by an eligible head for o at every input port in link
cycle c + 1, gives 63 + 16 x 9 = 207 flits once the 16 packets are in,
because their heads see the full bit clear.

Packets that are ordered, arrived on a global port or find every candidate
at its limit are not held back by the rule and add to the count at their
own rate. When those packets arrive toward o faster than o drains, the count
grows without bound whatever the rule, and they block the input VCs that
carry them. The congestion case of the requirements can therefore be met
only where the ordered and global-arrived traffic toward the slow port stays
below its drain rate, and the testbench's congestion test sets its ordered
share so that it does (test plan, Section 5.1).

On the mid preset with that mix, the hot packets arrive on endpoint and
local ports at level 0 and are eligible, and the slow port drains about 0.15
flits per cycle. At a burst start the count passes 64 and reaches at most
255. From then on every eligible hot packet goes to a candidate below its
limit while the count stays at 64 or above, each fall below 64 lets a few
packets per input port through, and the ordered hot packets add about a
third of the drain rate. The 64 flits at the limit keep the slow port busy
for more than 400 cycles, so the limit never starves it.

9. Errors
=========

Every error case ends with its packet either delivered, delivered with a
poisoned tail, or dropped. Every flit taken at ingress returns exactly one
credit, whatever its outcome. Each case is counted per port (Section 12.3)
and the first case of each kind is captured with its port by the error block
(Section 9.1).

.. table:: Table 9. Error cases

   ===============================  ===================================================================
   Case                             Outcome
   ===============================  ===================================================================
   malformed header                 the whole packet is dropped at ingress. A header is malformed
                                    when its group is not below the number of groups, its router not
                                    below routers per group, its endpoint not below endpoints per
                                    router, its class differs from vc[2], its level is not allowed
                                    for the role of the ingress port (Table 8), or its nonmin bit is
                                    set with an inter_group not below the number of groups. Its
                                    body and tail flits are dropped with it and are not counted as
                                    headless (counter 5).
   head on an open VC               a head flit that arrives on a VC whose previous packet has no tail
                                    yet is dropped as malformed. The flits that follow continue the
                                    open packet.
   body flit without a head         a body or tail flit on a VC with no open packet is dropped.
   packet longer than nine flits    the ninth flit leaves as the tail with poison set and its data
                                    unchanged. The flits that follow, up to and including the real
                                    tail, are dropped.
   flit without a credit            a flit that arrives on VC v when the credit rule allows no entry
                                    for v (Section 6.2) is dropped. A dropped head leaves the rest of
                                    its packet headless. A dropped body flit sets poison on its
                                    packet's tail. A dropped tail leaves its packet open, and the
                                    tail that later closes it carries poison.
   route miss                       the packet is dropped when its header reaches the head of its
                                    queue.
   level error                      as a route miss.
   single-bit error                 corrected. The packet is delivered intact.
   double-bit error, header         the header is rebuilt from the fields stored with the route result
                                    and leaves as a one-flit packet with head, tail and poison set.
                                    Its data holds the destination, class, ordered bit, the rewritten
                                    nonmin bit and inter_group, and zero in every other bit. The rest
                                    of the packet is dropped.
   double-bit error, middle flit    the failing flit leaves as the tail with poison set; its data is
                                    undefined. The rest of the packet is dropped, and only the
                                    uncorrected-error event is raised for it.
   double-bit error, last flit      the failing flit leaves as the tail with poison set; its data is
                                    undefined. The next packet on the VC is delivered whole.
   ===============================  ===================================================================

9.1 Error reporting
-------------------

The error block keeps one status register of five cause bits. A cause bit is
set by the event in Table 9a and stays set until software writes a 1 to it
(IRQ_STATUS, write one to clear). Each of the first four causes has a
capture register that holds the first event of its kind with the port that
raised it. A capture is taken when its valid bit is clear and the event
occurs, and clearing the cause bit also clears the valid bit, so the next
event is captured again. When a cause bit is set and cleared in the same
cycle, the clear wins and the new event is lost from the status and the
capture, but never from the counters. When several ports raise the same
event in one cycle, the lowest port number is captured. When a port raises
the watchdog event for an output VC and an input queue in one cycle, the
output VC is captured, and among its output VCs the lowest.

.. table:: Table 9a. Cause bits

   ===  =================  ==============================================  ===================
   Bit  Cause              Set by                                          Capture
   ===  =================  ==============================================  ===================
   0    ecc_corrected      a single-bit error corrected on a buffer read   ECC_CAPTURE
   1    ecc_uncorrected    a double-bit error on a buffer read             DBE_CAPTURE
   2    route_drop         a header whose lookup finds a route miss or a   ROUTE_CAPT,
                           level error (the packet is dropped later, when  ROUTE_DEST
                           its header reaches the front of its queue)
   3    ingress_drop       a malformed header, a headless flit, an         none
                           over-long packet or a flit without a credit
   4    watchdog           a stuck output VC or input queue (Section 9.2)  WD_CAPTURE
   ===  =================  ==============================================  ===================

The ECC captures hold the bank and the address of the failing word within
the bank, as seen by the fault-injection hooks (Section 15). The route
capture holds the destination of the failing header and whether the failure
was a level error (1) or a route miss (0).

The interrupt output ``irq`` is high while any cause bit is set whose bit in
IRQ_ENABLE is set. It is driven from a flop in the core clock domain and
follows a change of IRQ_STATUS or IRQ_ENABLE one core cycle after the
register changes. A core reset clears the status, the captures and the
enable, and holds ``irq`` low. A reset of the APB domain alone leaves them
untouched.

9.2 Stuck-VC watchdog
---------------------

The watchdog watches every output VC of every port and the queues of every
input port. It counts in ticks. A tick occurs once every 2^WD_CFG.shift core
cycles from a free-running counter.

The VC of output port p is waiting in a cycle when a flit for that output VC
sits at the head of one of the port's column-buffer lists, and it moves in a
cycle when the output arbiter grants one of its flits into the egress FIFO.
Each VC has a count of ticks that is cleared in any cycle in which the VC
moves or is not waiting. A tick in which the VC is waiting, has not moved
and its port is awake counts for the VC. While the port is entering sleep,
asleep or waking (Section 11.1) the count holds its value, because such a VC
waits for the wake and not for a fault.

Each input port scans its 8 x T queues (Section 6.5.1) with one pointer. The
scanned queue is waiting in a cycle when it holds a flit and is not granted,
and it moves when its head is granted. The pointer stays on a waiting queue
and steps to the next queue, in the order (v, c) = (0, 0), (0, 1) and so on
to (7, T - 1) and back, in every cycle in which the scanned queue is empty
or moves. The port has one count of ticks, cleared in every cycle in which
the pointer steps, that counts a tick in which the scanned queue is waiting.
The count holds while any output port in the queue's column is entering
sleep, asleep or waking, because such a queue may wait for row credits held
by flits for that port. A queue whose head is to be discarded is not
waiting. After a core reset the pointer is at queue (0, 0). A queue whose
head waits for the row credit of column c is therefore reported even while
the other queues of its VC move. The pointer reaches a queue within one move
of every other queue that holds flits and one cycle for every empty queue.

For both kinds of count, the first counted tick of a stall only arms the
count, because it can fall one cycle after the stall began, and every later
one raises the count by one. When the count reaches WD_CFG.limit, the
watchdog event occurs once: cause bit 4 is set and WD_CAPTURE takes the
port, the VC, the side (output VC or input queue) and, for an input queue,
its column (0 for an output VC), if its valid bit is clear. The count then
holds until the VC or queue moves, so one stall gives one event, and the
pointer of an input port stays on a stuck queue until it moves. A limit of 0
turns the watchdog off. A VC or scanned queue waiting with its port awake
therefore raises the event after between limit times 2^shift and (limit + 1)
times 2^shift cycles without a move. A write to WD_CFG that changes the
limit or the shift clears every count, so the new setting applies from the
write, and leaves the scan pointers where they are.

The watchdog only reports. It never drops or flushes a flit, because the
only wait inside the router is for downstream credits on the VC's own output
VC (Section 6.8) or for ``out_ready``, both of which the link partner must
give.

10. Sleep Handshake
===================

Sleep is controlled per egress lane by ``out_sleep_req`` and
``out_sleep_ack``. The router raises the request when the lane has been idle
and is drained, and the link layer answers with the acknowledge once the lane
is asleep. A header bound for the port lowers the request again, also before
the acknowledge has come.

10.1 Rules
----------

The rules below bind the link layer and the router.

1. The router raises ``out_sleep_req`` only when the lane is drained: its
   egress FIFO is empty, no output VC is held, no flit for the port waits in
   any column buffer or column channel, and every packet whose route result
   has selected the port has left (Section 11.1).
2. The router may lower ``out_sleep_req`` at any time, also before the
   acknowledge.
3. The link layer keeps taking flits until it raises ``out_sleep_ack``. It
   raises ``out_sleep_ack`` only in a cycle that follows a cycle with
   ``out_sleep_req`` high. It may therefore raise it in the cycle in which
   the request falls, but never later.
4. After ``out_sleep_req`` falls, the link layer lowers ``out_sleep_ack``
   within its wake time W, which includes finishing an entry already under
   way.
5. The router drives ``out_valid`` high only while ``out_sleep_req`` and
   ``out_sleep_ack`` are both low.
6. The router raises ``out_sleep_req`` only after ``out_sleep_ack`` has been
   low for a full cycle, so a lane that is still waking never sees a new
   request.
7. Credit returns and hints cross the link in both directions whether or not
   the data lane sleeps.

10.2 Router timing
------------------

``out_sleep_req`` and ``out_valid`` are driven from flops. The output
arbiter of a port grants nothing in a cycle in which any of the following
held: the request is high, the request was high in the previous cycle, or
the acknowledge was high in the previous cycle. Because the egress FIFO is
empty when the request rises and nothing is granted until the acknowledge
has been low for a cycle, the FIFO holds no flit while the request or the
acknowledge is high, which gives rule 5 without a gate on ``out_valid``.

The input port reports a selection from a flop, one cycle after the route
result. The request falls in the third cycle after that report, counted
with the cycle of the report as the first. Grants resume in the second cycle
in which the request and the acknowledge are both low. With W counted from
the first cycle with the request low to the first cycle with the
acknowledge low, a selected packet finds the arbiter blocked for at most
W plus 3 cycles from the report, or W plus 4 from the route result. The wake
therefore adds at most W plus 4 cycles to the packet's latency, within the
W plus 64 cycles of Section 14.

10.3 Sleep states
-----------------

Each port reports the state of its lane in the status word (Section 7) and
to the error block. The states are defined by the request, the request of
the previous cycle and the acknowledge of the previous cycle.

.. table:: Table 10.1. Sleep states

   ==============  =====================================================  ========
   State           Condition                                              Grants
   ==============  =====================================================  ========
   SleepAwake      request low, and both the request and the              allowed
                   acknowledge were low in the previous cycle
   SleepEntering   request high, acknowledge low in the previous cycle    blocked
   SleepAsleep     request high, acknowledge high in the previous cycle   blocked
   SleepWaking     request low, and the request or the acknowledge was    blocked
                   high in the previous cycle
   ==============  =====================================================  ========

10.4 Protocol model
-------------------

The handshake was model-checked in Murphi before the power controller was
written (``make model``, model ``dv/model/sleep.m``). It holds one egress
slice and its link layer, stepped one core cycle per rule, at the smallest
size at which requests meet: one VC, packets of a head and a tail, three
packets in a run, an egress FIFO and a column buffer of two flits each, an
idle time of two cycles, and an acknowledge that stays up at most five cycles
after the request falls. Each cycle the model chooses freely whether a route
result selects the port, whether the link takes a flit, whether the link
acknowledges, whether it ends a wake early and whether consolidation
restores the port. The select pipeline, the packet count, the arbiter gate,
the egress FIFO and ``out_valid`` are modelled stage by stage as built, with
no other stall or bypass.

The model checks that no flit is offered while the request or the
acknowledge is high, that the request rises only on a drained lane, that no
flit is lost and every packet is counted, that the link never sees a flit
while asleep or a request while waking, that a selected packet finds the
arbiter blocked for at most seven cycles, and, from every reachable state,
that every packet can still leave and the lane can sleep again. Cover
points show that a header selected in the cycle the request rises, an
acknowledge rising in the cycle the request falls, a withdrawal before the
acknowledge, a wake of a sleeping lane and a wake by a restore are all
reached. The run explores 506 states in well under a second and finds no
error.

Three choices of this design come from counterexamples that the model gave
for simpler designs. The power verification turns each into a directed test.

.. table:: Table 10.2. Counterexamples of the protocol model

   ======================================  =====================================================
   Simpler design                          Counterexample
   ======================================  =====================================================
   The request is held until the           A header is selected in the cycle the request rises
   acknowledge, with no withdrawal.        and the link delays its acknowledge. The packet
                                           waits for the whole entry and then the wake, past
                                           the bound.
   Grants are blocked only by the request  A header is selected while the request is high, the
   and the request of the previous cycle.  request falls and the link raises the acknowledge
                                           in that same cycle. Grants resume while the
                                           acknowledge is still high and a flit is offered to
                                           a lane that is asleep.
   The request waits only for empty        A packet has been selected but has not reached the
   column buffers, FIFO and output VCs.    column buffer yet. The request rises, and the head
                                           arrives in the column buffer in the same cycle.
   ======================================  =====================================================

The request of the previous cycle is kept in the arbiter gate even though
the model passes without it, because the path from the route result to the
column buffer is longer than the select count pipeline. With it, rule 5
does not depend on that margin.

The model leaves out several VCs, the other ports and their shared column,
the input ports and their banks, consolidation apart from the restore of
the port itself, a core reset during the handshake, and wake times longer
than five cycles. The full router's path from the route result to the
column buffer is at least ten cycles, while the model lets a counted packet
arrive one cycle after it is counted.

11. Power Management
====================

The power controller (``elh_pwr``) holds one sleep slice per port and the
consolidation logic of the global ports. Its settings come from the PWR
registers (Section 12). In a build without port sleep (``ELH_NO_SLEEP``)
the controller is left out: ``out_sleep_req`` stays low, every port reports
``SleepAwake`` and is never shed, every offset class is awake and the banks
of the input ports stay awake.

11.1 Port sleep
---------------

A port is quiet in a cycle when its egress FIFO is empty, it holds no output
VC, no flit for it is in a column channel or column buffer, no packet
selected for it is still on its way, and no select or restore for it is in
the controller's pipeline. A port that is awake raises ``out_sleep_req``
after ``idle_time`` consecutive quiet cycles (4,000 at reset), so the
request is high from the cycle after the last of them. The count starts
again from zero whenever the port is not quiet or not awake, and it is held
at zero until the table sweep after a core reset has ended.

Every input port reports the output port chosen for each routable head
(``sel``). The controller registers the selects of all inputs, adds up the
selects of each port in the next stage (every input may select the same port
in one cycle) and keeps per port the number of packets selected and not yet
sent. A packet leaves the count two cycles after its tail is taken at egress.
A select for a port that is entering sleep or asleep lowers the request as
described in Section 10.2, and the port cannot raise it again until its count
is zero. Because the wake starts at the route result and not at the column
buffer, ports on one path wake in parallel, and a packet never waits for the
wake of another port that blocks its column.

A flit in a column buffer of a port that is asleep also lowers the request.
It does not happen while every packet is selected before it is buffered,
and it keeps the lane safe if that ever fails.

11.2 Input-buffer banks
-----------------------

At least one bank of every input port stays awake. A further bank is woken
in two cases:

* the free space in the awake banks falls below the bank wake margin, which
  covers the bank wake time at one write per cycle (a margin below 20, the
  wake time plus four cycles of decision and allocation, acts as 20), or
* no bank is waking, and a queue head that has its row credit is held back
  only by a write to its bank in a cycle in which nothing is granted.

A bank woken by a decision in cycle w wakes over the 16 cycles from w + 1
(the bank wake time) and takes its first allocation in cycle w + 17. Every
flit taken at ingress is written to a bank, also one that later cuts through
(Section 6.6), so with one bank awake a queue that forms behind a flit that
failed to cut through is read only in cycles without a write, 7 of 17 at
line rate. The second case wakes a second bank at the first blocked read, so
the queue grows for at most the wake time. Writes are steered away from the
bank that the next read of a queue in progress uses, then from the banks
that hold a queue head, then from the bank of the flit in the link stage,
as long as another usable bank has room. A queue that drains at one read per
cycle while its VC is fed at line rate empties in about 2.4 cycles per flit
queued, after which the flits of its VC cut through again.

An entry counts against its bank from the cycle of its allocation in the
check stage until its free. An empty bank is shut down only after 32
consecutive cycles without an allocation, write or read in it, never in a
cycle with one, and only when the free space of the remaining awake banks
that can take a write stays above the margin plus a hysteresis of one
packet (9 flits). At most one bank is shut down per cycle, and none in a
cycle in which a bank is woken. The bank leaves the usable set in the cycle
after the shutdown is decided, so an allocation always finds its bank awake
for the write that follows (Table 11). A flit taken at ingress is never
lost to a bank shutdown. Only flits that wait for a row credit or behind
their own VC are read from the banks.

Every bank is awake when a core reset ends, and the idle banks are shut down
by the rules above during the table sweep. On the formal preset the four
banks together hold less than the margin plus a bank and a packet, so every
bank stays awake.

11.3 Consolidation
------------------

Consolidation counts the flits sent on ports whose role is global over a
window of ``window`` cycles (at least four). At the end of each window the
controller compares the count with two thresholds.

* Below ``shed_below`` it sheds one more offset class, unless the number of
  global ports not shed would fall below ``awake_global_min``.
* Above ``restore_above`` it restores the last class shed and wakes its
  ports, whatever their state. Their requests are low two cycles after the
  last cycle of the window.
* Otherwise nothing changes, so thresholds set apart give hysteresis.

Consolidation must never keep the adaptive stage from routing around a
congested minimal port, so a class is also restored on demand. The restore
requests of all input ports (Section 8.7) reach the controller one cycle
after their choice cycle. A request that reaches it in cycle r restores the
last class shed in cycle r + 2, as a window restore does, when

* at least one class is shed,
* no class was restored on demand in cycles r - 32 to r + 1, and
* no port of the class last restored on demand is still waking or asleep.

Other requests are dropped. The ports of the restored class see their sleep
requests low from cycle r + 3, and the class is awake for candidate 1 from
that cycle. Its ports are offered as candidate 2 to heads looked up once the
awake bits of their cost broadcast are set (Section 8.3), three cycles after
``port_sleep`` shows them awake. Requests in a burst from many inputs
therefore restore one class, and a further class comes back only when the one
before it is awake and a packet still finds its minimal port congested.

The test that no port of the last class is waking or asleep reads the port
state of cycle r. A request that reaches the controller in cycles k to
k + 5, where k is the first cycle in which every port of that class shows
awake, can come from a head looked up before the awake bits reached the
input ports, so it was not offered those ports. Such a request can restore
one more class than needed, which costs power but loses no data.

A window sheds nothing at its end when a request reached the controller
during that window or the one before it, whether or not the request was
dropped. While a congested port keeps raising requests, consolidation thus
never takes back the classes that divert its traffic, and shedding resumes
two windows after the last request. A window-end restore and an on-demand
restore in the same cycle restore one class. The window count is not
changed by an on-demand restore.

A router that has one congested port at a load below ``shed_below`` can
still cycle. Once the restored class carries its diverted traffic, the
requests stop, a class is shed two windows later, and the requests return if
that class was needed. Each turn takes at least three windows and one wake.

The offset class of a global port is ((far group - own group - 1) mod groups)
mod 16, from PORT_FAR and OWN. Every router sheds classes in the same order,
from class 15 down to class 0, so a router that sheds k classes keeps the
onward port of every intermediate group in classes 0 to 15 - k awake. Each
class shed or restored at a window end takes one window, also when no global
port of the router falls in it. A shed port is marked in its status word, so
the adaptive stage costs it at the wake cost and moves adaptive traffic off
it, and it sleeps once idle. Traffic that must use it (ordered, above level 0
or minimal only) still selects it and wakes it. The input ports receive
``class_awake``, one bit per class, and offer only candidates whose first-hop
and onward classes are awake (Section 8.3).

The number of unshed global ports reaches ``awake_global_min`` and the shed
ports stay asleep at low load only when the router is wired as in a
dragonfly, which has two properties.

* The global ports lie in distinct offset classes. Router r of a group has
  its global ports at group offsets 16r + 1 to 16r + 16, one in each class.
* The group table leads to a global port only for the group at its far end.
  Every other group is reached through a local port toward the router that
  holds its link.

With this wiring and ``awake_global_min`` at least half of the global ports,
an eligible packet whose minimal port is shed is always offered a candidate 2
with an awake onward class. Only traffic that must use a shed port then
reaches it.

Global ports that share a class are shed in the same window, and shedding
stops before a class whose ports would leave fewer than ``awake_global_min``
unshed, so more ports than the minimum stay unshed. For example, with four
global ports in classes 15, 14, 14 and 13 and a minimum of 2, only class 15
is shed and three ports stay unshed. When the group table leads to a shed
port for a group other than its far end, an eligible packet for that group
can find no candidate with awake classes. It takes its minimal port and wakes
it, so the port stays awake while such packets arrive within the idle time.

The shed count is not recomputed when PORT_CFG, PORT_FAR or OWN change. A
port whose class is already shed is shed at once, and a change can leave
fewer than ``awake_global_min`` ports unshed until a window above
``restore_above`` restores a class.

11.4 Clock gates
----------------

Each row buffer and column buffer gates its own clock. Its enable is high
while it holds flits, while a flit for it is one stage away or is written,
and while a credit return is pending.

PWR_CLOCK bit 0 overrides the gating for bring-up. While it is set, the
enable of every row and column buffer clock gate is held high, whatever the
activity. It is 0 at reset, so the enables follow the activity, and
clearing it returns them to the activity as soon as the write takes effect.
The override acts in every build, also without port sleep.

The test enable input of each clock gate (``test_en_i`` of ``elh_clk_gate``,
pin SE of ``ICGx1_ASAP7_75t_R``) is tied low in the RTL. It is ORed with the
enable ahead of the gate's latch, and it is the pin to which DFT insertion
connects scan enable, so that every gated flop is clocked while scan chains
shift. The RTL has no scan port, and scan insertion is not part of this flow.

11.5 Reset values
-----------------

The reset values of the PWR registers are chosen for the 10 % load case of
the full router. At 10 % of line rate the 16 global ports send about 960
flits in a window of 1,024 cycles. The values are listed below.

.. table:: Table 11.1. Power settings at reset

   ==================  =========  ==============================================================
   Setting             Reset      Reason
   ==================  =========  ==============================================================
   idle_time           4,000      the idle time of the requirements
   window              1,024      shedding eight classes takes about 8,200 cycles, well inside
                                  a 200,000-cycle measurement
   shed_below          1,536      about 1.6 times the 10 % figure, so random variation of the
                                  load does not stop shedding
   restore_above       2,560      about 27 % of line rate. Eight awake global ports can carry
                                  at most about 4,800 flits a window, so the threshold must lie
                                  well below that for a load step to restore ports
   awake_global_min    8          at most 8 of the 16 global ports stay awake at 10 % load
   bank_margin         24         the input ports' margin for one write per cycle during a bank
                                  wake (Section 11.2)
   ==================  =========  ==============================================================

12. Registers
=============

12.1 Access rules
-----------------

The APB4 slave has a 16-bit byte address space of 32-bit registers. One
access is performed at a time; it crosses into the core clock domain and back,
so it takes several cycles of both clocks. An access completes with PSLVERR
and has no effect when

* PADDR[1:0] is not zero,
* a write has PSTRB other than 4'hF,
* the address is not mapped, or lies in a range reserved for a later release,
* the port of a PORT_CFG, PORT_FAR, COMMIT or counter address, or the read
  port of TBL_INDEX when TBL_DATA is read, is not below the number of ports.
  A TBL_INDEX write stores any read port,
* TBL_DATA is accessed with a table select of 3 or an index beyond its table,
* a read-only register or a counter is written,
* the core is in reset or the table sweep is running, also when the core
  enters reset while the access waits, except near its completing edge
  (Table 2a).

PPROT is ignored. Bits outside the listed fields read as 0 and are ignored
on write. Writes to SWAP and TBL_DATA are held with PREADY low while
any port copies its tables. A read of TBL_DATA is held until the table read
completes; a read of an active group table waits for a cycle in which the
port looks up no header.

12.2 Register map
-----------------

All registers belong to the core clock domain, and a core reset returns each
of them to the reset value given in the table. The map below is also given as
a C header (``sw/elh_regs.h``).

.. table:: Table 10. Register map

   =============== =============  ======  ======================================================
   Offset          Name           Access  Fields (reset value 0 unless stated)
   =============== =============  ======  ======================================================
   0x0000          ID             RO      0x454C4801
   0x0004          CONFIG         RO      [6:0] ports, [11:8] tiles per side, [31:16] groups
   0x0008          BUILD          RO      [0] non-minimal routing, [1] port sleep, [2] counters
   0x0010          OWN            RW      [9:0] own group, [20:16] own router
   0x0014          STATUS         RO      [0] sweep busy, [1] copy busy, [2] active copy
   0x0018          SWAP           WO      bit 0 set: swap all copies. Reads return 0.
   0x0020          TBL_INDEX      RW      [9:0] index, [13:12] table (0 group, 1 router,
                                          2 endpoint), [16] read copy (0 shadow, 1 active),
                                          [29:24] read port
   0x0024          TBL_DATA       RW      write: entry [7] valid, [5:0] port into the shadow
                                          copy of every port. Read: the entry selected by
                                          TBL_INDEX, other bits 0.
   0x0030          ADAPT          RW      [3:0] hint weight, [15:8] divert threshold,
                                          [23:16] return threshold, [31:24] wake cost.
                                          Reset 0x06020102 (2, 1, 2 and 6).
   0x0034          ADAPT_LIMIT    RW      [15:0] commit limit in flits (Section 8.9).
                                          Reset P x R / 4: 256 full, 64 mid,
                                          10 formal.
   0x0100 + 8p     PORT_CFG[p]    RW      [1:0] role (0 unused, 1 endpoint, 2 local,
                                          3 global), [24:16] cable credit allowance in flits
   0x0104 + 8p     PORT_FAR[p]    RW      [9:0] group at the far end of the port
   0x0300 + 4p     COMMIT[p]      RO      [15:0] committed count of output port p,
                                          [31:16] its largest value since the
                                          previous read of COMMIT[p] or the core
                                          reset (Section 7.5)
   0x0800          PWR_IDLE       RW      [15:0] idle time in cycles. Reset 4000.
   0x0804          PWR_WINDOW     RW      [15:0] consolidation window in cycles.
                                          Reset 1024.
   0x0808          PWR_SHED       RW      [15:0] shed below, [31:16] restore above, both
                                          in flits sent on global ports per window.
                                          Reset 0x0A000600 (1536 and 2560).
   0x080C          PWR_AWAKE      RW      [5:0] minimum number of awake global ports,
                                          [15:8] bank wake margin in flits.
                                          Reset 0x00001808 (8 and 24).
   0x0810          PWR_CLOCK      RW      [0] every row and column buffer clock forced on
                                          (Section 11.4)
   0x0A00          IRQ_STATUS     RW1C    [4:0] cause bits (Table 9a). Writing 1 clears a bit.
   0x0A04          IRQ_ENABLE     RW      [4:0] interrupt enable of each cause bit
   0x0A08          WD_CFG         RW      [7:0] watchdog limit in ticks (0 off), [12:8] tick
                                          shift, a tick every 2^shift cycles.
                                          Reset 0x00000CFF (255 and 12).
   0x0A10          ECC_CAPTURE    RO      [0] valid, [13:8] port, [17:16] bank, [30:24] word
                                          address in the bank
   0x0A14          DBE_CAPTURE    RO      as ECC_CAPTURE, for double-bit errors
   0x0A18          ROUTE_CAPT     RO      [0] valid, [1] level error, [13:8] port
   0x0A1C          ROUTE_DEST     RO      [18:0] destination of the captured header, in the
                                          header layout of Table 6 ([3:0] endpoint, [8:4]
                                          router, [18:9] group)
   0x0A20          WD_CAPTURE     RO      [0] valid, [1] input queue, [13:8] port, [18:16] VC,
                                          [26:24] column
   0x0A24 - 0x0BFF reserved       none    later releases
   0x0C00 + 8r     MARK_K[r]      RW      [7:0] kmin, [15:8] kmax in flits, [31] enable of the
                                          marking set of role r + 1 (Section 7.6)
   0x0C04 + 8r     MARK_SLOPE[r]  RW      [15:0] slope of set r, the mark probability per
                                          flit of queue above kmin in units of 2^-24
   0x0C18 - 0x0FFF reserved       none    later releases
   0x1000 + 0x80p  CNT[p][k]      RO      64-bit counter k of port p (Table 10a), low word
   + 8k                                   at +0, high word at +4, for k from 0 to 15
   =============== =============  ======  ======================================================

The table index of a group-table entry is (g - own_group - 1) mod groups, as
in Table 7. STATUS bit 2 toggles on every swap.

12.3 Counters
-------------

Every port has the sixteen counters of Table 10a. A counter is 64 bits wide,
counts every event of its kind without loss, also when every port raises it
in the same cycle, and wraps from all ones to zero. Counters are read only
and a core reset clears them.

A 64-bit value is read as two words. A read of the low word takes a snapshot
of the whole counter and returns its low half. A read of the high word
returns the high half of the last snapshot, whichever counter it was taken
from, and 0 if no low word has been read since the core reset. Software
therefore reads the low word of a counter first and then its high word. The
snapshot includes every event up to a cycle between the start and the end of
the low-word access. An access to a counter completes within 400 core cycles.

.. table:: Table 10a. Per-port counters

   ==  ===================  ====================================================================
   k   Counter              Counts, for its port
   ==  ===================  ====================================================================
   0   packets_in           head flits taken at ingress, whatever their outcome
   1   flits_in             flits taken at ingress, whatever their outcome
   2   packets_out          head flits taken at egress
   3   flits_out            flits taken at egress
   4   drop_malformed       heads dropped as malformed, also a head on a VC with an open packet
   5   drop_headless        body and tail flits dropped because their VC has no open packet
   6   drop_overlong        packets cut at their ninth flit
   7   drop_no_credit       flits dropped because the credit rule allowed no entry
   8   route_miss           packets dropped for a route miss, when the header reaches the front
                            of its queue
   9   level_error          packets dropped for a level above 3, likewise
   10  ecc_corrected        single-bit errors corrected in flits read from the buffer and sent
   11  ecc_uncorrected      double-bit errors in flits read from the buffer
   12  nonmin               packets at this input that the adaptive stage sent to a non-minimal
                            candidate
   13  sleep_entries        entries of the egress lane into the asleep state
   14  cycles_asleep        core cycles in which the egress lane is asleep
   15  marked               headers in which this output port set ce (Section 7.6)
   ==  ===================  ====================================================================

In a build without counters (``ELH_NO_COUNTERS``) BUILD bit 2 reads 0 and
every access to the counter range completes with PSLVERR. In a build without
non-minimal routing the nonmin counter stays 0, and in a build without port
sleep the sleep_entries and cycles_asleep counters stay 0.

ADAPT and ADAPT_LIMIT set the cost comparison of the adaptive stage, PWR_IDLE,
PWR_WINDOW, PWR_SHED and PWR_AWAKE set the power controller of Section 11, and
PWR_CLOCK sets the clock-gate override of Section 11.4, and MARK_K and
MARK_SLOPE set the congestion marking of Section 7.6. Every value is
accepted and stored as written, and a written value reaches the core before
its access completes. Two floors apply to the stored values where they are
used: a window below 4 cycles acts as 4 (Section 11.3) and a bank margin below
20 acts as 20 (Section 11.2). The registers are present in every build, so
software sees one map. In a build without non-minimal routing
(``ELH_NO_NONMIN``) ADAPT and ADAPT_LIMIT are written and read back as usual
but have no effect, and COMMIT still counts. In a build without port sleep
(``ELH_NO_SLEEP``) the same holds for PWR_IDLE, PWR_WINDOW, PWR_SHED and
PWR_AWAKE. MARK_K and MARK_SLOPE act in every build, also in a build without
counters, where only counter 15 is missing.

13. Concurrent Requests
=======================

Where two requests meet on one resource, the outcome is as follows.

.. table:: Table 11. Outcomes of concurrent requests

   ====================================  ===============================================================
   Requests                              Outcome
   ====================================  ===============================================================
   two packets on one output VC          the first head granted holds the VC until its tail. The order
                                         between packets from different input ports or VCs is free; the
                                         older packet is preferred.
   table write and swap                  never meet, because the bridge performs one access at a time.
                                         Both wait while any port copies its tables.
   table write and lookup                never meet, because writes reach only the shadow copy.
   swap and lookup                       every packet is routed entirely by one copy. A header taken at
                                         ingress three or more core cycles before the SWAP access
                                         starts is routed by the old copy. A header taken after the
                                         SWAP access completes is routed by the new copy. In between
                                         either copy may apply.
   ADAPT write and adaptive choice       every choice uses one ADAPT value for all of its fields. A head
                                         taken at ingress in cycle i is costed with ADAPT of cycle
                                         i + 2 (Section 7.4). A head taken three or more core cycles
                                         before the ADAPT access starts uses the old value, and a head
                                         taken after the access completes uses the new one. In between
                                         either value may apply. The hold bits are kept.
   MARK_K or MARK_SLOPE write and grant  a header granted two or more core cycles after the access
                                         completes uses the new value, and a header granted before the
                                         access starts uses the old one. In between either value may
                                         apply (Table 6l).
   table read and lookup                 the lookup goes first. The read waits for an idle cycle.
   COMMIT read and count change          the read returns the count of its sample cycle, one cycle of the
                                         access, and a peak that covers every cycle from the sample
                                         cycle of the previous read of that port to its own (Section 7.5).
   sleep request and header              a header for the port withdraws the request (Section 10, rule
                                         2) and waits at most one wake time plus 64 cycles.
   buffered read and cut-through         the read scheduler's grant wins. The flit in the link stage is
                                         appended to its queue and read later (Section 6.6.5)
   entry allocation and bank shutdown    the allocation wins. The shutdown of that bank waits for a
                                         cycle without an allocation, write or read in it (Section 11.2).
   core reset and APB access             the access completes with PSLVERR, or with the core's whole
                                         response when ``rst_n`` falls close to its completing edge
                                         (Table 2a).
   APB reset and core access             the abandoned access may take effect. The next access waits
                                         until the core has finished it (Section 3.3).
   ====================================  ===============================================================

14. Performance
===============

The figures below are the targets. The Elpasolite-HRR datasheet (Section 4)
lists the measured values with the make target that measured each.

.. table:: Table 12. Performance targets

   =======================================================  ===========  ==================
   Figure                                                   Target       Measured by
   =======================================================  ===========  ==================
   zero-load latency, header in to header out, minimal      <= 18        make measure,
   route (cycles)                                                        make test (mid)
   zero-load latency, non-minimal route (cycles)            <= 20        make measure,
                                                                         make test (mid)
   accepted throughput, uniform load at line rate, 4-flit   >= 95 %      make measure
   packets, full preset
   accepted throughput, same with 9-flit packets            >= 92 %      make measure
   accepted throughput, half of traffic to one remote       >= 80 %      make measure,
   group drained at a quarter of line rate                               make test (mid)
   input-buffer bank-cycles in shutdown at 10 % load        >= 60 %      make measure,
                                                                         make test (mid)
   row-buffer clock enables off at 10 % load                >= 50 %      make measure,
                                                                         make test (mid)
   global ports awake at 10 % load                          <= 8 of 16   make measure,
                                                                         make test (mid)
   latency at line rate with one input-buffer bank awake,   <= 18        make test (mid)
   trains of 9-flit packets, minimal route (cycles)
   the same, non-minimal route (cycles)                     <= 20        make test (mid)
   header latency through one input port at line rate with  <= 5         make test
   one bank awake, every flit cut through (cycles)
   wait of a packet bound for a sleeping port               <= W + 64    make test
   =======================================================  ===========  ==================

Latency is counted from the cycle in which a head flit is taken at ingress to
the cycle in which it is taken at egress, with ``out_ready`` high and the
port idle. The line-rate rows are counted the same way while trains
arrive at line rate, each started with one input-buffer bank awake, and
their bounds include any wait for a second bank to wake (Section 11.2).
Through one input port, latency is counted from the ingress handshake to the
cycle in which the head is on the row bus, and 5 cycles is the zero-load
figure of Section 6.5. A head queued behind a flit that failed to cut
through waits longer, for at most the bank wake time and the reads of the
flits ahead of it. Line rate is one flit per 1.7 cycles on average. Accepted
throughput is the number of flits delivered divided by the number offered
over the measurement window.

15. Test Hooks
==============

The simulation model of the RAM wrapper offers two functions for fault
injection. They exist only in simulation.

.. table:: Table 13. RAM model functions

   ==============================  ======================================================
   Function                        Effect
   ==============================  ======================================================
   peek(addr)                      returns the stored word at addr
   poke(addr, value)               overwrites the stored word at addr
   ==============================  ======================================================

The input-buffer bank b of port p is the instance
``g_port[p].u_in_port.g_bank[b].u_ram`` below ``elh_top``. It holds
bank-depth words (96 on the full and mid presets). A stored word holds the
flit data in its low bits, the poison bit above them and the SECDED check
bits on top. The check bits cover the data and the poison bit (10 check
bits over 257 bits, 8 over 65 on the formal preset). The head and tail
marks and the VC are kept outside the word. A flit can be located by its data
bits, and flipping one or two bits of a word gives a single-bit or double-bit
error on its next read. The word of a flit that cuts through (Section 6.6)
is never read, so a test that injects an error must keep the flit in the
buffer, for example by holding back the row credits of its VC.


Power state and congestion marking are read through the signals below, all
declared in the scope of ``elh_top`` and valid in every cycle. Each one shows
the value that takes effect in the cycle it is read. The names stay the same
in every build; in a build without port sleep the sleep state reads
``SleepAwake``, the shed bits 0 and the bank bits 1.

.. table:: Table 14. Power and marking signals in ``elh_top``

   ==========================  ====================  ================================================
   Signal                      Type                  Meaning
   ==========================  ====================  ================================================
   bank_awake[p]               logic [3:0]           bit b set while bank b of input port p is
                                                     awake or waking (from the first cycle of
                                                     its wake), clear while it is shut down
   rowbuf_clk_en[r][c][i]      logic                 clock enable of the row buffer of input i
                                                     (port r x T + i) in the tile of row r, column c
   colbuf_clk_en[p][r]         logic                 clock enable of the column buffer of output
                                                     port p that is fed from tile row r
   port_sleep[p]               elh_pkg::sleep_e      sleep state of the egress lane of port p
                                                     (Section 11.1)
   port_shed[p]                logic                 port p is a global port shed by consolidation
   class_awake[k]              logic                 offset class k is not shed (Section 11.3)
   mark_queue[p]               logic [7:0]           queue measure Q(p, t) of output port p
                                                     (Section 7.6)
   mark_decision[p]            logic                 mark decision D(p, t), applied to a head
                                                     granted to port p in this cycle
   mark_grant[p]               logic                 a head flit is granted to port p in this cycle
   mark_draw[p]                logic [23:0]          draw R(p, t) of port p
   ==========================  ====================  ================================================

A clock enable shows the buffer's activity, and it is the enable input of
the buffer's clock gate while PWR_CLOCK bit 0 is clear. A cycle in which it
is low is then a cycle in which that buffer receives no clock edge. While
the bit is set, every buffer is clocked, and these signals still show the
activity.
