-f rtl/common/common.f
dv/unit/sync/tb_sync.sv
