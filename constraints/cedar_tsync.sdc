# cedar_tsync timing constraints: one 400 MHz clock, delays on every port (units: ps).
# Port budgets as for cedar_daq: the strobe source, SRAM controller, register master and pads
# use 40 % of the cycle.
set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

set io_delay [expr {0.4 * $clk_period}]
set sync_inputs [list sample_strobe_i reg_req_i* mem_rsp_i*]
set_input_delay $io_delay -clock clk [get_ports $sync_inputs]
set_output_delay $io_delay -clock clk [all_outputs]

# Asynchronous inputs: the pad reset enters only the reset synchronizer wrapper's flops, the
# time pulse only the first flop of its synchronizer wrapper, so neither path has a timing
# relation to clk; a delay is still set so the ports are constrained.
set async_inputs [list rst_ni time_pulse_i]
set_input_delay $io_delay -clock clk [get_ports $async_inputs]
set_false_path -from [get_ports $async_inputs]
