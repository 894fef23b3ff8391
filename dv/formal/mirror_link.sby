# Credit mirror at the input and far buffer depth of the formal preset,
# with four VCs because eight do not close by induction at this width. The
# full-buffer covers are left to mirror_row, because each step past 22 takes
# the solver minutes here. Bitwuzla is faster than yices for both tasks.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS elh_pkg.sv elh_credit_mirror.sv elh_formal_mirror.sv --top elh_formal_mirror -G Depth=24 -G NumVcs=4 -G CoverFull=0
prep -top elh_formal_mirror

[files]
rtl/elh_pkg.sv
rtl/common/elh_credit_mirror.sv
dv/formal/elh_formal_mirror.sv
