rtl/elh_col_oldest.sv
rtl/elh_col_arb.sv
rtl/elh_col.sv
rtl/elh_mark.sv
rtl/elh_out_port.sv
