rtl/elh_pkg.sv
rtl/common/elh_clk_gate.sv
rtl/common/elh_sync.sv
rtl/common/elh_rst_sync.sv
rtl/common/elh_ram_1p.sv
rtl/common/elh_arb_rr.sv
rtl/common/elh_arb_age.sv
rtl/common/elh_secded_enc.sv
rtl/common/elh_secded_dec.sv
rtl/common/elh_credit_mirror.sv
rtl/common/elh_vc_buf.sv
