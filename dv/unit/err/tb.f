-f rtl/common/common.f
rtl/elh_err.sv
dv/unit/err/tb_err.sv
