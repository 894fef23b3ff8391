-f rtl/common/common.f
-f rtl/output.f
dv/unit/output/tb_output.sv
