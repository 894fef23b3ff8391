# Shared flit buffer at four entries, two VCs and two lists per VC, whose
# short traces make a broken list quick to read. vc_buf_full and vc_buf_col
# run the row and column size. The induction step runs on bitwuzla, which is
# faster here than yices.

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
read_slang -DSYNTHESIS elh_pkg.sv elh_formal_clk_gate.sv elh_vc_buf.sv elh_formal_vc_buf.sv --top elh_formal_vc_buf -G Depth=4 -G NumVcs=2 -G ListsPerVc=2
prep -top elh_formal_vc_buf
memory_map
opt -fast

[files]
rtl/elh_pkg.sv
rtl/common/elh_vc_buf.sv
dv/formal/elh_formal_clk_gate.sv
dv/formal/elh_formal_vc_buf.sv
