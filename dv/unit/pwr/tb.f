-f rtl/common/common.f
rtl/elh_pwr.sv
dv/unit/pwr/tb_pwr.sv
