# Slow-corner setup check of the synthesized netlist before placement (no wire parasitics).
# Environment: TIMING_LIBS (Liberty files), TIMING_NETLIST, TIMING_TOP, SDC_FILE; optional
# TIMING_UNITS (instance paths, such as u_cmd_ctrl) for a worst-slack line per unit.
foreach lib $::env(TIMING_LIBS) {
  read_liberty $lib
}
read_verilog $::env(TIMING_NETLIST)
link_design $::env(TIMING_TOP)
read_sdc $::env(SDC_FILE)

# The reset tree is buffered only at placement, so its recovery checks wait until then.
set sta_recovery_removal_checks_enabled 0

# Path groups by kind, so that port budgets and register-to-register logic are read apart.
group_path -name reg2reg -from [all_registers] -to [all_registers]
group_path -name in2reg -from [all_inputs] -to [all_registers]
group_path -name reg2out -from [all_registers] -to [all_outputs]
group_path -name in2out -from [all_inputs] -to [all_outputs]

puts "cells: [llength [get_cells *]]"
report_wns -digits 1
report_tns -digits 1
foreach group {reg2reg in2reg reg2out in2out} {
  puts "== $group: worst endpoints"
  report_checks -path_delay max -path_group $group -group_path_count 25 -endpoint_path_count 1 \
    -format end -digits 1
}
foreach group {reg2reg in2reg reg2out} {
  report_checks -path_delay max -path_group $group -group_path_count 3 -endpoint_path_count 1 \
    -fields {fanout} -digits 1
}

# Registers keep their instance path through flattening, so a unit is the set of its flops.
if {[info exists ::env(TIMING_UNITS)]} {
  foreach unit $::env(TIMING_UNITS) {
    set regs [get_cells -quiet "${unit}.*"]
    foreach path [find_timing_paths -to $regs -path_delay max -group_path_count 1] {
      puts [format "unit %-30s %5d flops  worst slack %7.1f  from %s" $unit [llength $regs] \
        [get_property $path slack] [get_full_name [get_property $path startpoint]]]
    }
  }
}

set worst [worst_slack -max]
puts [format "worst setup slack %.1f ps" $worst]
if {$worst < 0} {
  puts "synth-timing: negative setup slack"
  exit 1
}
