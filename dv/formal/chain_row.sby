# Row bus link of the delivery chain: elh_row of tile row 0 on the formal
# preset, between the row credit mirror of the input ports and the row
# buffers of the subswitches. Both ends of the loop are modelled in the
# wrapper, where a head under packet credits takes the credits of its whole
# packet (up to three on this preset).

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
read_slang -DSYNTHESIS elh_pkg.sv elh_row.sv elh_formal_chain_row.sv --top elh_formal_chain_row
prep -top elh_formal_chain_row
memory_map
opt -fast

[files]
rtl/elh_pkg.sv
rtl/elh_row.sv
dv/formal/elh_formal_chain_row.sv
