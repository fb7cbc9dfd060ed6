rtl/cedar_pkg.sv
rtl/tmr/cedar_tmr_pkg.sv
rtl/cedar_sync.sv
rtl/cedar_reset_sync.sv
rtl/tmr/cedar_tmr_vote.sv
rtl/tmr/cedar_tmr_state.sv
rtl/tmr/cedar_tmr_crc32.sv
rtl/tmr/cedar_tmr_copies.sv
rtl/tmr/cedar_tmr_scrubber.sv
rtl/tmr/cedar_tmr_regs.sv
rtl/tmr/cedar_tmr_store.sv
