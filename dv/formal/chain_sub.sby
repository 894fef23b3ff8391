# Subswitch link of the delivery chain: elh_sub of tile (0, 0) on the formal
# preset, its row buffers replaced by the FIFO model with one list per VC
# and channel, with inputs that follow the credit rule of the row buffers.
# A head under packet credits takes up to three credits here (L - 1 <= S = 2),
# two while its VC already holds an entry.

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
read_slang -DSYNTHESIS elh_pkg.sv elh_formal_vc_fifo.sv elh_arb_age.sv elh_credit_mirror.sv elh_sub_alloc.sv elh_sub.sv elh_formal_chain_sub.sv --top elh_formal_chain_sub
prep -top elh_formal_chain_sub
memory_map
opt -fast

[files]
rtl/elh_pkg.sv
rtl/common/elh_arb_age.sv
rtl/common/elh_credit_mirror.sv
rtl/elh_sub_alloc.sv
rtl/elh_sub.sv
dv/formal/elh_formal_vc_fifo.sv
dv/formal/elh_formal_chain_sub.sv
