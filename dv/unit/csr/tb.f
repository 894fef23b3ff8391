-f rtl/common/common.f
rtl/elh_apb_bridge.sv
rtl/elh_cnt.sv
rtl/elh_csr_err.sv
rtl/elh_csr_table.sv
rtl/elh_csr.sv
dv/unit/csr/tb_csr.sv
dv/unit/csr/csr_regs_dpi.c
