# Sleep entry of port 0 on the formal preset, with its output port

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS -DELH_PRESET_FORMAL elh_pkg.sv elh_credit_mirror.sv elh_pwr.sv elh_mark.sv elh_out_port.sv elh_formal_pwr.sv --top elh_formal_pwr
prep -top elh_formal_pwr
memory_map
opt -fast

[files]
rtl/elh_pkg.sv
rtl/common/elh_credit_mirror.sv
rtl/elh_pwr.sv
rtl/elh_mark.sv
rtl/elh_out_port.sv
dv/formal/elh_formal_pwr.sv
