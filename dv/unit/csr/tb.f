-f rtl/common/common.f
-f rtl/top.f
dv/unit/csr/tb_csr.sv
