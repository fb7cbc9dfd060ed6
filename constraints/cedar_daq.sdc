# cedar_daq timing constraints: one 400 MHz clock, delays on every port (units: ps).
# Port budgets assume the board's deserializers, SRAM controller and pads use 40 % of the cycle.
set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

set io_delay [expr {0.4 * $clk_period}]
# The register port's responses come from the companions' register decoder on the same clock,
# so they are synchronous inputs like the memory port's.
set sync_inputs [list sample_i* mem_gnt_i mem_rvalid_i mem_rdata_i* \
  reg_ready_i reg_rdata_i* reg_slverr_i]
set_input_delay $io_delay -clock clk [get_ports $sync_inputs]
set_output_delay $io_delay -clock clk [all_outputs]

# Asynchronous inputs: each enters only the first flop of its synchronizer wrapper, so the
# path has no timing relation to clk; a delay is still set so the port is constrained.
set async_inputs [list rst_ni doorbell_i spi_sdio_i]
set_input_delay $io_delay -clock clk [get_ports $async_inputs]
set_false_path -from [get_ports $async_inputs]
