-f rtl/common/common.f
-f rtl/in_port.f
dv/unit/in_port/tb_in_port_pkg.sv
dv/unit/in_port/in_track.sv
dv/unit/in_port/tb_in_port.sv
