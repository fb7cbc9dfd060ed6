rtl/cedar_pkg.sv
rtl/cedar_sync.sv
rtl/cedar_reset_sync.sv
rtl/cedar_ram_1r1w.sv
rtl/cedar_strobe_gen.sv
rtl/cedar_sample_capture.sv
rtl/cedar_dp_sideband.sv
rtl/cedar_baseline.sv
rtl/cedar_iir_section.sv
rtl/cedar_peak_detect.sv
rtl/cedar_channel_dp.sv
rtl/cedar_record_merge.sv
rtl/cedar_staging_fifo.sv
rtl/cedar_record_feed.sv
rtl/cedar_block_writer.sv
rtl/cedar_mem_arbiter.sv
rtl/cedar_reg_decoder.sv
rtl/cedar_spi_master.sv
rtl/cedar_cmd_ctrl.sv
rtl/cedar_daq.sv
