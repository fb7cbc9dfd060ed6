# Command controller, one datapath: reply payload words in order, the reply header after all
# of them, the reply interrupt after the header's grant, one command at a time, every doorbell
# edge started, held or counted as an overrun. Unbounded (ABC PDR), one check per task.
[tasks]
payload
header
irq
single
doorbell

[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
read_slang --ignore-assertions cedar_pkg.sv cedar_cmd_ctrl.sv fv_cmd_ctrl_dut.sv --top fv_cmd_ctrl_dut
payload: read_slang cedar_pkg.sv fv_cmd_ctrl.sv --top fv_cmd_ctrl -G CHECK=0
header: read_slang cedar_pkg.sv fv_cmd_ctrl.sv --top fv_cmd_ctrl -G CHECK=1
irq: read_slang cedar_pkg.sv fv_cmd_ctrl.sv --top fv_cmd_ctrl -G CHECK=2
single: read_slang cedar_pkg.sv fv_cmd_ctrl.sv --top fv_cmd_ctrl -G CHECK=3
doorbell: read_slang cedar_pkg.sv fv_cmd_ctrl.sv --top fv_cmd_ctrl -G CHECK=4
prep -top fv_cmd_ctrl

[files]
rtl/cedar_pkg.sv
rtl/cedar_cmd_ctrl.sv
formal/cmd_ctrl/fv_cmd_ctrl_dut.sv
formal/cmd_ctrl/fv_cmd_ctrl.sv
