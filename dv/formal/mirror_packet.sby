# Credit mirror of the row credits on the formal preset, with packet takes of
# up to nine credits, a return and a bulk give-back in one cycle. Only
# packets of up to three flits can be reserved at this depth (two while the
# VC holds an entry), and the take width is that of nine.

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
cover: smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS elh_pkg.sv elh_credit_mirror.sv elh_formal_mirror.sv --top elh_formal_mirror -G Depth=10 -G NumVcs=8 -G MaxTake=9
prep -top elh_formal_mirror

[files]
rtl/elh_pkg.sv
rtl/common/elh_credit_mirror.sv
dv/formal/elh_formal_mirror.sv
