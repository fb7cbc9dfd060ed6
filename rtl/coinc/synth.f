rtl/cedar_pkg.sv
rtl/coinc/cedar_coinc_pkg.sv
rtl/cedar_sync.sv
rtl/cedar_reset_sync.sv
rtl/cedar_ram_1r1w.sv
rtl/cedar_block_writer.sv
rtl/coinc/cedar_coinc_capture.sv
rtl/cedar_reg_slave_rsp.sv
rtl/coinc/cedar_coinc_regs.sv
rtl/coinc/cedar_coinc_disc.sv
rtl/coinc/cedar_coinc_gates.sv
rtl/coinc/cedar_coinc_popcount.sv
rtl/coinc/cedar_coinc_prescale.sv
rtl/coinc/cedar_coinc_terms.sv
rtl/coinc/cedar_coinc_record.sv
rtl/coinc/cedar_coinc_rate.sv
rtl/coinc/cedar_coinc.sv
