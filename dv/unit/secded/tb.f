-f rtl/common/common.f
dv/unit/secded/tb_secded.sv
