rtl/elh_row.sv
rtl/elh_sub_alloc.sv
rtl/elh_sub.sv
