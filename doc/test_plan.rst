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
                                                   sleep gating, latency
   csr          elh_csr, elh_apb_bridge            reset values, access errors, waits on copy busy,
                                                   table read, core reset in an access, APB reset in an
                                                   access, abandoned write after an APB reset
   top          elh_top                            see Table 2
   ===========  =================================  =====================================================

3. Top-Level Tests
==================

The top-level tests run on the mid preset in ``make test``, and the
measurements on the full preset in ``make measure``.

.. table:: Table 2. Top-level tests

   ===============  =========================================================================
   Test             Checks
   ===============  =========================================================================
   regs             register map against the C header, reset values, access errors
   pairs            one packet between every pair of port roles
   random           uniform traffic on every VC with backpressure and long cables
   route_miss       packets to invalid entries are dropped, credits come home
   malformed        each malformed header kind is dropped
   overlong         a ten-flit packet leaves as nine flits with a poisoned tail
   swap_flow        a table swap between two packets of one flow
   swap_traffic     two single-entry updates, each followed by a swap, under traffic
   core_reset       core reset in mid-traffic, a packet in the first cycle after the sweep
   apb_reset        APB reset in mid-access, an access in the first cycle after it
   apb_reset_copy   APB reset while a table write waits for the background copy
   deadlock         the four-packet case of two input levels meeting on one output VC
   ecc              single-bit and double-bit errors on a header, a middle flit, a last flit,
                    and a last flit followed by the next packet on the same VC
   latency          zero-load latency of every port pair, at most 18 cycles
   latency_sample   zero-load latency on the full preset (make measure)
   throughput4      accepted throughput with 4-flit packets at line rate (make measure)
   throughput9      accepted throughput with 9-flit packets at line rate (make measure)
   ===============  =========================================================================

4. Planned Cases
================

The cases below belong to units that are not built yet. Each becomes a
directed test when its unit lands.

.. table:: Table 3. Planned cases

   ======  ====================================================================================
   Case    Test
   ======  ====================================================================================
   R1      one bank awake and backed up, a second bank woken, traffic pauses, then a burst at
           line rate: the empty bank is not shut down while the awake banks hold less than the
           wake margin, and no credited flit is refused
   R3      two sleeping ports of one tile column, three ordered nine-flit packets on one input
           VC (two to the first port, one to the second): the last packet waits at most one
           wake time plus 64 cycles
   R4      10 % load with half the global ports shed, including transit packets that arrive on
           global ports at level 1: at most 8 of 16 global ports stay awake
   R5      one bank awake after a quiet period, then line-rate traffic with every output free:
           the queue stays below one packet and the latency at the zero-load figure
   UC2     hot-group congestion case with its throughput figure
   UC3     10 % load power case with its bank and clock-enable figures
   UC4     wake of a sleeping port, with a header racing the sleep request and a wake during
           sleep entry
   ======  ====================================================================================
