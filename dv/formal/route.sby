# Output VC of the route unit on the formal preset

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
read_slang -DSYNTHESIS -DELH_PRESET_FORMAL elh_pkg.sv asap7_macros.sv elh_ram_1p.sv elh_arb_rr.sv elh_route_cand.sv elh_route.sv elh_formal_route.sv --top elh_formal_route
prep -top elh_formal_route
memory_map
opt -fast

[files]
rtl/elh_pkg.sv
syn/asap7_macros.sv
rtl/common/elh_ram_1p.sv
rtl/common/elh_arb_rr.sv
rtl/elh_route_cand.sv
rtl/elh_route.sv
dv/formal/elh_formal_route.sv
