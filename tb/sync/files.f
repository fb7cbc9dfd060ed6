rtl/cedar_pkg.sv
rtl/cedar_sync.sv
rtl/cedar_reset_sync.sv
tb/sync/sync_if.sv
tb/sync/reset_sync_if.sv
tb/sync/tb_sync.sv
