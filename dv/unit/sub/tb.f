-f rtl/common/common.f
-f rtl/fabric.f
dv/unit/sub/sub_track.sv
dv/unit/sub/tb_sub.sv
