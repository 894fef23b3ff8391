# Shared flit buffer with one list per VC at five entries and four VCs.
# vc_buf_full and vc_buf_col run the row and column size. Bitwuzla closes
# the induction step in seconds, where yices took minutes.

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
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS elh_pkg.sv elh_formal_clk_gate.sv elh_vc_buf.sv elh_formal_vc_buf.sv --top elh_formal_vc_buf -G Depth=5 -G NumVcs=4
prep -top elh_formal_vc_buf
memory_map
opt -fast

[files]
rtl/elh_pkg.sv
rtl/common/elh_vc_buf.sv
dv/formal/elh_formal_clk_gate.sv
dv/formal/elh_formal_vc_buf.sv
