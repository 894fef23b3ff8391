-f rtl/elh.f
dv/top/elh_tb_pkg.sv
dv/top/elh_tb_link.sv
dv/top/elh_tb_apb.sv
dv/top/elh_tb_row_credit_check.sv
dv/top/tb_top.sv
dv/top/elh_regs_dpi.c
