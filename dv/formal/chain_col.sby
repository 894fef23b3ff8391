# Column link of the delivery chain: elh_col on the formal preset, its lists
# replaced by the per-VC FIFO model, fed by two senders that follow the
# credit rule of the column buffers

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS elh_pkg.sv elh_formal_vc_fifo.sv elh_credit_mirror.sv elh_formal_mirror_check.sv elh_col_oldest.sv elh_col_arb.sv elh_col.sv elh_formal_chain_col.sv --top elh_formal_chain_col
prep -top elh_formal_chain_col
memory_map
opt -fast

[files]
rtl/elh_pkg.sv
rtl/common/elh_credit_mirror.sv
rtl/elh_col_oldest.sv
rtl/elh_col_arb.sv
rtl/elh_col.sv
dv/formal/elh_formal_vc_fifo.sv
dv/formal/elh_formal_mirror_check.sv
dv/formal/elh_formal_chain_col.sv
