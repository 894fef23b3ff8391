# Elpasolite-HRR

Elpasolite-HRR is a 64-port, 3.2 Tb/s high-radix router for dragonfly fabrics,
written in SystemVerilog for the ASAP7 PDK at 333 MHz. Every port carries a
256-bit flit interface with valid, ready and credit return on eight virtual
channels. Arriving flits are checked, routed through group, router and
endpoint tables and stored in a shared four-bank input buffer with SECDED.
They then cross a tiled switch of 8 by 8 subswitches, one row bus per tile
row and one set of column channels per output. Configuration and route table
updates go through an APB4 port.

This release routes every packet on its minimal route. Adaptive routing, the
power controller and the error block are not built yet (Section 5).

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

      APB4 ---> elh_csr: registers, route table writes and swaps
```

## 2. Features

The features below are in the RTL and covered by `make test`.

- One configuration struct with three presets: full (64 ports, 8 by 8 tiles),
  mid (16 ports, 4 by 4 tiles) and formal (4 ports, 2 by 2 tiles).
- Header check with drops for malformed headers, headless flits, flits without
  a credit, and a poisoned ninth flit for over-long packets.
- A 384-flit input buffer per port in four one-port banks with SECDED,
  per-VC linked lists, one reserved entry per VC and write priority over reads.
- Group, router and endpoint tables with active and shadow copies, atomic swap
  and background copy-back, and a table sweep after core reset.
- Single-bit errors corrected; double-bit errors end their packet with a
  poisoned tail, a header error gives a rebuilt one-flit poisoned packet.
- Row buses, subswitches with a two-stage age-aware allocator, column
  channels, output arbitration, output VC allocation and credit loops that
  follow one credit rule, with clock gates on row and column buffers.
- APB4 register block with a clock-domain bridge that survives a reset of
  either domain alone, and a C register header (`sw/elh_regs.h`).
- Reduced builds without non-minimal routing, port sleep or counters
  (`ELH_NO_NONMIN`, `ELH_NO_SLEEP`, `ELH_NO_COUNTERS`) pass lint. Their
  features are not built yet, so they are the same design as the default.

The ports and registers are specified in `doc/interface.rst`, the tests in
`doc/test_plan.rst` and the plan review in `doc/design_review.rst`.

## 3. Running

The preset is chosen at compile time by a define. The mid preset is the
default, and `ELH_PRESET_FULL` or `ELH_PRESET_FORMAL` selects the others.
The following targets are provided.

| Command          | Action                                                                                |
|------------------|---------------------------------------------------------------------------------------|
| `make lint`      | Verilator `-Wall` and slang on every preset and reduced build, Verible format check   |
| `make elab`      | Yosys `read_slang` on every preset, checking latches, loops and drivers               |
| `make test`      | Unit testbenches and the mid-preset top-level testbench in Verilator                  |
| `make mutants`   | The 30 deliberate test bugs of `dv/mutants/mutants.tsv`, each against its test        |
| `make measure`   | Top-level measurements on the full preset (`PRESET=mid` for the mid preset)           |
| `make clean`     | Removes `build/`                                                                      |

Continuous integration runs `.ci/run`, which calls
`make -k lint elab test mutants` and ends with the test totals.

Every test prints one verdict line, `PASS <test>` or `FAIL <test>: <reason>`.
A test without one counts as failed, as does a test that runs past the time
limit of `dv/run_tests.sh` (900 s by default). Tests start from random initial
state with a fixed Verilator seed, so a run can be repeated exactly. A failing
test can be listed in `dv/known_issues.txt` with its reason, and is then
reported as KNOWN without failing `make test`. Measured figures are printed
by the top-level testbench on lines that start with `MEASURE`.

## 4. Results

The figures below were measured on this release. The targets are those of
the requirements, for the full preset.

| Figure                                   | Target                  | Measured                | Run                        |
|------------------------------------------|-------------------------|-------------------------|----------------------------|
| Zero-load latency, every port pair, mid  | at most 18 cycles       | 15 cycles (worst pair)  | `make test` (top latency)  |
| Zero-load latency, full preset, sample   | at most 18 cycles       | 15 cycles, 1 of 3 fails | `make measure`             |
| Throughput, uniform, 4-flit packets      | at least 95% of offered | 95.52%                  | `make measure`             |
| Throughput, uniform, 9-flit packets      | at least 92% of offered | 91.65%, missed          | `make measure`             |
| Throughput, 4-flit packets, mid preset   | none for mid            | 97.60%                  | `make measure PRESET=mid`  |
| Throughput, 9-flit packets, mid preset   | none for mid            | 90.73%                  | `make measure PRESET=mid`  |
| Mutants killed                           | 30, at most 2 waived    | 28 killed, 2 waived     | `make mutants`             |

The full-preset figures come from the testbench and test list of
`make measure`, built from this release's RTL. That build predates a change
to the testbench's reset check, so it was run from zero initial state instead
of random initial state. The figures without a target are given for
reference. The throughput runs
offer line rate (one flit per 1.7 cycles) on every port with uniform
destinations and 20-cycle cables, and count delivered flits over a window of
4,000 cycles after 1,500 cycles of warm-up.

## 5. Known issues

Each line names a missing part, a missed target or a known weakness, with its
reason.

- Adaptive routing (elh_adapt) is not built, so every packet takes its minimal route and use cases 2 and 5 (non-minimal latency) are not measured.
- The power controller (elh_pwr) is not built, so ports never sleep, every bank stays awake and clock gates follow buffer activity only; use cases 3 and 4 are not measured and review cases R1, R3, R4 and R5 wait for it.
- The error block (elh_err) and the per-port counters are not built: drop and ECC events stay inside the input ports, irq is tied low and their register ranges answer PSLVERR.
- No formal proofs (`make formal`) and no Murphi model of the sleep handshake (`make model`) exist yet.
- Coverage (`make coverage`) is not collected.
- `make synth` and `make pnr` have not been run, so timing at 333 MHz is only budgeted by pipeline stage, not checked; the input-port scheduler and the subswitch stage-2 grant into the row-buffer pointers are the paths most likely to be long.
- Accepted throughput with 9-flit packets on the full preset is 91.65% of offered, below the 92% target (`make measure`, test throughput9); the 4-flit figure meets its target with little margin. Head-of-line blocking in the input VC queues behind a congested row buffer is the likely limit, and it has not been worked on yet.
- On the full preset the zero-load latency test fails with seed 21 (`make measure`, test latency_sample): a packet from port 57 on VC 4 to destination group 512 is taken at ingress and never leaves within 500 cycles. Seeds 24 and 25 pass with a worst latency of 15 cycles, and every port pair passes on the mid preset. The cause is not found yet; until it is, this is a known hang or loss.
- CI takes well over the ten-minute aim (`.ci/run` took 30 minutes on an 8-core machine), mostly for Verilator lint and Yosys elaboration of the full preset (about 17 GB of memory for Yosys) and for compiling the top-level testbench, which generates about 170 MB of C++ on the mid preset.
- The full preset's simulation model is about 1.4 GB of C++ and takes about 30 minutes to build on 7 cores, so `make measure` is not part of CI.
- A row buffer loses one cycle at a packet boundary on one VC, so a stream of one-flit packets on a single VC moves at half a flit per cycle.
- With one bank awake, writes have priority and reads get at most about half of the cycles; the power controller must wake a second bank under load (review case R5).
- Age stamps are 10 bits, so the oldest-first preference is only defined while the waiting packets arrived within 512 cycles of each other; it affects fairness, never correctness.
- `out_valid` is gated combinationally by `out_sleep_ack`, a pin-to-pin path that needs an input-to-output constraint in synthesis.
- Mutants m013 and m015 survive and are waived as equivalent by reasoning, without an eqy proof (`dv/mutants/waivers.txt`).
