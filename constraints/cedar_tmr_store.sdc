# cedar_tmr_store timing constraints: one 400 MHz clock, delays, driving cell and load on every port
# (units: ps, fF). The specification's chapter of the block lists the figures per port group.
set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# Maximum delays, as for cedar_daq:
# the register master and the logic that takes image_o use 40 % of the cycle.
# Minimum delays: the driving parts' minimum clock-to-output and the receivers' hold time are
# not known, so an input may change at the clock edge and an output must hold until it (0 ps).
set io_max_delay [expr {0.4 * $clk_period}]
set input_min_delay 0
set output_min_delay 0
set sync_inputs [list reg_req_i*]
set_input_delay -max $io_max_delay -clock clk [get_ports $sync_inputs]
set_input_delay -min $input_min_delay -clock clk [get_ports $sync_inputs]
set_output_delay -max $io_max_delay -clock clk [all_outputs]
set_output_delay -min $output_min_delay -clock clk [all_outputs]

# The pad reset enters only the reset synchronizer wrapper's flops, as an asynchronous clear:
# the path has no timing relation to clk; delays are still set so the port is constrained.
set async_inputs [list rst_ni]
set_input_delay -max $io_max_delay -clock clk [get_ports $async_inputs]
set_input_delay -min $input_min_delay -clock clk [get_ports $async_inputs]
set_false_path -from [get_ports $async_inputs]

# Pads: every input but the clock is driven by a two-fold buffer, every output drives 10 fF
# (a pad cell's input and its wire).
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 10 [all_outputs]
