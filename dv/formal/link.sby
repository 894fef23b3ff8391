# Credit loop of a link: far credit mirror, cable, input buffer mirror and
# credit return, at ten entries. The induction runs on bitwuzla, which takes
# half the time of yices.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 20

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS elh_pkg.sv elh_credit_mirror.sv elh_arb_rr.sv elh_in_credit.sv elh_formal_link.sv --top elh_formal_link -G Depth=10 -G NumVcs=8
prep -top elh_formal_link
memory_map
opt -fast

[files]
rtl/elh_pkg.sv
rtl/common/elh_credit_mirror.sv
rtl/common/elh_arb_rr.sv
rtl/elh_in_credit.sv
dv/formal/elh_formal_link.sv
