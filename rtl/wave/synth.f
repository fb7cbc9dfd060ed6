rtl/cedar_pkg.sv
rtl/wave/cedar_wave_pkg.sv
rtl/cedar_sync.sv
rtl/cedar_reset_sync.sv
rtl/cedar_ram_1r1w.sv
rtl/cedar_ram_1rw.sv
rtl/cedar_block_writer.sv
rtl/wave/cedar_wave_capture.sv
rtl/wave/cedar_wave_self_trig.sv
rtl/wave/cedar_wave_ctrl.sv
rtl/wave/cedar_wave_rings.sv
rtl/wave/cedar_wave_readout.sv
rtl/wave/cedar_wave_fifo.sv
rtl/cedar_reg_slave_rsp.sv
rtl/wave/cedar_wave_regs.sv
rtl/wave/cedar_wave.sv
