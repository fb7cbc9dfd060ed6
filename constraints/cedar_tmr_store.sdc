# cedar_tmr_store timing constraints: one 400 MHz clock, delays on every port (units: ps).
# Port budgets as for cedar_daq: the register master and the logic that takes image_o use
# 40 % of the cycle.
set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

set io_delay [expr {0.4 * $clk_period}]
set sync_inputs [list reg_req_i*]
set_input_delay $io_delay -clock clk [get_ports $sync_inputs]
set_output_delay $io_delay -clock clk [all_outputs]

# The pad reset enters only the reset synchronizer wrapper's flops, as an asynchronous clear:
# the path has no timing relation to clk; a delay is still set so the port is constrained.
set async_inputs [list rst_ni]
set_input_delay $io_delay -clock clk [get_ports $async_inputs]
set_false_path -from [get_ports $async_inputs]
