# Credit mirror at the row and column buffer depth of the formal preset. The
# induction runs on bitwuzla, which is faster here than yices.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 14

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS elh_pkg.sv elh_credit_mirror.sv elh_formal_mirror.sv --top elh_formal_mirror -G Depth=10 -G NumVcs=8
prep -top elh_formal_mirror

[files]
rtl/elh_pkg.sv
rtl/common/elh_credit_mirror.sv
dv/formal/elh_formal_mirror.sv
