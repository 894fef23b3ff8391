-f rtl/common/common.f
dv/unit/vc_buf/vc_buf_bench.sv
dv/unit/vc_buf/tb_vc_buf.sv
