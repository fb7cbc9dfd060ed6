rtl/cedar_pkg.sv
rtl/tsync/cedar_tsync_pkg.sv
rtl/cedar_sync.sv
rtl/cedar_reset_sync.sv
rtl/cedar_block_writer.sv
rtl/tsync/cedar_tsync_filter.sv
rtl/tsync/cedar_tsync_timebase.sv
rtl/tsync/cedar_tsync_edge_timing.sv
rtl/tsync/cedar_tsync_lock.sv
rtl/tsync/cedar_tsync_divider.sv
rtl/tsync/cedar_tsync_mission_time.sv
rtl/tsync/cedar_tsync_record.sv
rtl/cedar_reg_slave_rsp.sv
rtl/tsync/cedar_tsync_regs.sv
rtl/tsync/cedar_tsync.sv
