-f rtl/common/common.f
-f rtl/in_port.f
-f rtl/fabric.f
-f rtl/output.f
-f rtl/top.f
