# One tagged flit from the row buffers of subswitch (0, 0) to the column
# output of port 0, on the formal preset. The prove task is bounded at ten
# cycles, the depth that fits the time limit. The cover task writes its traces
# as Yosys witness files only, because writing the VCD files took longer than
# the search. The cover task runs on yices, which is faster there than
# bitwuzla. Yices, boolector and abc bmc3 were slower on the prove task.

[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 10
cover: mode cover
cover: depth 10
cover: vcd off

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS elh_pkg.sv elh_formal_clk_gate.sv elh_arb_age.sv elh_credit_mirror.sv elh_vc_buf.sv elh_sub_alloc.sv elh_sub.sv elh_col_oldest.sv elh_col_arb.sv elh_col.sv elh_formal_path.sv --top elh_formal_path
prep -top elh_formal_path
memory_map
opt -fast

[files]
rtl/elh_pkg.sv
rtl/common/elh_arb_age.sv
rtl/common/elh_credit_mirror.sv
rtl/common/elh_vc_buf.sv
rtl/elh_sub_alloc.sv
rtl/elh_sub.sv
rtl/elh_col_oldest.sv
rtl/elh_col_arb.sv
rtl/elh_col.sv
dv/formal/elh_formal_clk_gate.sv
dv/formal/elh_formal_path.sv
