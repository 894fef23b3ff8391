# Elpasolite-HRR

Elpasolite-HRR is a 64-port, 3.2 Tb/s high-radix router for dragonfly fabrics,
written in SystemVerilog for the ASAP7 PDK at 333 MHz. Every port carries a
256-bit flit interface with valid, ready and credit return on eight virtual
channels. Arriving flits are checked, routed through group, router and
endpoint tables and stored in a shared four-bank input buffer with SECDED.
They then cross a tiled switch of 8 by 8 subswitches, one row bus per tile
row and one set of column channels per output. Configuration and route table
updates go through an APB4 port.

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

The features below are in the RTL.

- One configuration struct with three presets: full (64 ports, 8 by 8 tiles),
  mid (16 ports, 4 by 4 tiles) and formal (4 ports, 2 by 2 tiles).
- Reduced builds without non-minimal routing, port sleep or counters, selected
  by the defines `ELH_NO_NONMIN`, `ELH_NO_SLEEP` and `ELH_NO_COUNTERS`.

## 3. Running

The preset is chosen at compile time by a define. The mid preset is the
default, and `ELH_PRESET_FULL` or `ELH_PRESET_FORMAL` selects the others.
The following targets are provided.

| Command        | Action                                                                              |
|----------------|-------------------------------------------------------------------------------------|
| `make lint`    | Verilator `-Wall` and slang on every preset and reduced build, Verible format check |
| `make elab`    | Yosys `read_slang` on every preset, checking latches, loops and drivers             |
| `make test`    | Unit testbenches and the mid-preset top-level testbench in Verilator                |
| `make measure` | Top-level measurements on the full preset                                           |
| `make clean`   | Removes `build/`                                                                    |

Continuous integration runs `.ci/run`, which calls `make -k lint elab test`
and ends with the test totals.

Every test prints one verdict line, `PASS <test>` or `FAIL <test>: <reason>`.
A test without one counts as failed, as does a test that runs past the time
limit of `dv/run_tests.sh` (600 s by default). Tests start from random initial
state with a fixed Verilator seed, so a run can be repeated exactly. A failing
test can be listed in `dv/known_issues.txt` with its reason, and is then
reported as KNOWN without failing `make test`. Measured figures are printed
by the top-level testbench on lines that start with `MEASURE`.

## 4. Results

The targets of the full preset are listed below with their current state.

| Figure                              | Target                  | Measured     | Run            |
|-------------------------------------|-------------------------|--------------|----------------|
| Zero-load latency, header in to out | at most 18 cycles       | not measured | `make measure` |
| Throughput, uniform, 4-flit packets | at least 95% of offered | not measured | `make measure` |
| Throughput, uniform, 9-flit packets | at least 92% of offered | not measured | `make measure` |

## 5. Known issues

The following parts are not built yet.

- Adaptive routing (elh_adapt) is absent, so every packet takes its minimal route.
- The power controller (elh_pwr) is absent, so ports never sleep and every buffer bank stays awake.
- The error block (elh_err) and the per-port counters are absent, and their register ranges answer with PSLVERR.
- No formal proofs have been written.
- Coverage is not collected.
- Layout has not been run.
