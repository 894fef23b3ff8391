rtl/elh_route_cand.sv
rtl/elh_route.sv
rtl/elh_in_check.sv
rtl/elh_in_free.sv
rtl/elh_in_credit.sv
rtl/elh_in_row_credit.sv
rtl/elh_in_sched.sv
rtl/elh_in_queue.sv
rtl/elh_in_read.sv
rtl/elh_pwr_bank.sv
rtl/elh_adapt.sv
rtl/elh_in_link.sv
rtl/elh_in_port.sv
