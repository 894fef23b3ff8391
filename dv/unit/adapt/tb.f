-f rtl/common/common.f
rtl/elh_route_cand.sv
rtl/elh_route.sv
rtl/elh_adapt.sv
rtl/elh_status.sv
dv/unit/adapt/tb_adapt.sv
