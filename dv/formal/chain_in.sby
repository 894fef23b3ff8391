# Input buffer link of the delivery chain: elh_in_port of port 0 on the
# formal preset with banks of three entries and the route model, between the
# link credit rule and the row credit mirror that chain_row assumes. The prove
# task is bounded at 15 cycles, the depth that fits the time limit. The cover
# task reaches the delivery behind a full queue at step 21 and writes witness
# files only. Yices was slower on both tasks. The deep tasks run the reduced
# model (one link VC, single-flit packets, zero payload, no sweep, local role)
# to 22 cycles, past that delivery, and only under make formal-deep.

[tasks]
prove full
cover full
deep reduced
deep_cover reduced

[options]
prove: mode bmc
prove: depth 15
cover: mode cover
cover: depth 24
cover: vcd off
deep: mode bmc
deep: depth 22
deep_cover: mode cover
deep_cover: depth 22
deep_cover: vcd off

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla
deep: smtbmc bitwuzla
deep_cover: smtbmc bitwuzla

[script]
full: read_slang -DSYNTHESIS elh_pkg.sv elh_arb_rr.sv elh_arb_age.sv elh_secded_enc.sv elh_secded_dec.sv elh_ram_1p.sv elh_credit_mirror.sv elh_formal_route_free.sv elh_in_check.sv elh_in_free.sv elh_in_credit.sv elh_in_row_credit.sv elh_in_sched.sv elh_in_queue.sv elh_in_read.sv elh_in_link.sv elh_in_port.sv elh_formal_chain_in.sv --top elh_formal_chain_in
reduced: read_slang -DSYNTHESIS elh_pkg.sv elh_arb_rr.sv elh_arb_age.sv elh_secded_enc.sv elh_secded_dec.sv elh_ram_1p.sv elh_credit_mirror.sv elh_formal_route_free.sv elh_in_check.sv elh_in_free.sv elh_in_credit.sv elh_in_row_credit.sv elh_in_sched.sv elh_in_queue.sv elh_in_read.sv elh_in_link.sv elh_in_port.sv elh_formal_chain_in.sv --top elh_formal_chain_in -G Reduced=1 -G Vcs=1
prep -top elh_formal_chain_in
memory_map
opt -fast

[files]
rtl/elh_pkg.sv
rtl/common/elh_arb_rr.sv
rtl/common/elh_arb_age.sv
rtl/common/elh_secded_enc.sv
rtl/common/elh_secded_dec.sv
rtl/common/elh_ram_1p.sv
rtl/common/elh_credit_mirror.sv
rtl/elh_in_check.sv
rtl/elh_in_free.sv
rtl/elh_in_credit.sv
rtl/elh_in_row_credit.sv
rtl/elh_in_sched.sv
rtl/elh_in_queue.sv
rtl/elh_in_read.sv
rtl/elh_in_link.sv
rtl/elh_in_port.sv
dv/formal/elh_formal_route_free.sv
dv/formal/elh_formal_chain_in.sv
