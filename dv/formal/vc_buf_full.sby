# Shared flit buffer at the row size of the formal preset: ten entries, eight
# VCs and a list per VC for each of the two channels. vc_buf_col runs the
# column size. Both tasks run on bitwuzla. Yices took twelve times the CPU
# time of bitwuzla on the cover task.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS elh_pkg.sv elh_formal_clk_gate.sv elh_vc_buf.sv elh_formal_vc_buf.sv --top elh_formal_vc_buf -G Depth=10 -G NumVcs=8 -G ListsPerVc=2
prep -top elh_formal_vc_buf
memory_map
opt -fast

[files]
rtl/elh_pkg.sv
rtl/common/elh_vc_buf.sv
dv/formal/elh_formal_clk_gate.sv
dv/formal/elh_formal_vc_buf.sv
