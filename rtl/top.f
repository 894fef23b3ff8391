rtl/elh_apb_bridge.sv
rtl/elh_cnt.sv
rtl/elh_csr_err.sv
rtl/elh_csr_table.sv
rtl/elh_csr.sv
rtl/elh_pwr.sv
rtl/elh_err.sv
rtl/elh_status.sv
rtl/elh_top.sv
