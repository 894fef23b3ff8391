# Egress link of the delivery chain: elh_out_port of the formal preset with a
# far buffer of ten entries, between column grants and link credits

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
read_slang -DSYNTHESIS elh_pkg.sv elh_credit_mirror.sv elh_formal_mirror_check.sv elh_mark.sv elh_out_port.sv elh_formal_chain_egress.sv --top elh_formal_chain_egress
prep -top elh_formal_chain_egress
memory_map
opt -fast

[files]
rtl/elh_pkg.sv
rtl/common/elh_credit_mirror.sv
rtl/elh_mark.sv
rtl/elh_out_port.sv
dv/formal/elh_formal_mirror_check.sv
dv/formal/elh_formal_chain_egress.sv
