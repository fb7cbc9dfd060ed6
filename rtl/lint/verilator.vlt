`verilator_config
// Project-wide Verilator waivers, each with its reason; local waivers stay on the line.
// The shared package holds constants for every unit; each unit uses only some of them.
lint_off -rule UNUSEDPARAM -file "*/cedar_pkg.sv"
// Concurrent assertions sample rst_ni in disable iff; the design's flops use it only as
// an asynchronous reset.
lint_off -rule SYNCASYNCNET -file "*" -match "*'rst_ni'*"
// The reset synchronizer's last flop is clocked by clk_i and drives every other flop's
// asynchronous reset: that is what a reset synchronizer is for.
lint_off -rule SYNCASYNCNET -file "*/cedar_sync.sv" -match "*u_reset_sync.u_release_sync.stage_q*"
