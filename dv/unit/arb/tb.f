-f rtl/common/common.f
dv/unit/arb/tb_arb.sv
