-f rtl/common/common.f
dv/unit/ram_1p/tb_ram_1p.sv
