# Channel datapath: a busy shadow bank never changes; each stage's active copies change only
# with their slot's apply marker; as the marker leaves, every stage holds the shadow set.
# Unbounded (ABC PDR), one check of one slot per task (<check>_<slot>).
[tasks]
switch_0
switch_1
switch_2
switch_3
mix_0
mix_1
mix_2
mix_3

[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
read_slang --ignore-assertions -f fv_dp.f --top fv_channel_dp_dut
--pycode-begin--
if task is not None:
    check, slot = task.split("_")
    check_index = ["switch", "mix"].index(check)
    output(f"read_slang cedar_pkg.sv fv_channel_dp.sv --top fv_channel_dp "
           f"-G CHECK={check_index} -G SLOT={slot}")
--pycode-end--
prep -top fv_channel_dp

[files]
rtl/cedar_pkg.sv
rtl/cedar_dp_sideband.sv
rtl/cedar_baseline.sv
rtl/cedar_iir_section.sv
rtl/cedar_peak_detect.sv
rtl/cedar_channel_dp.sv
formal/channel_dp/fv_channel_dp_dut.sv
formal/channel_dp/fv_channel_dp.sv

[file fv_dp.f]
cedar_pkg.sv
cedar_dp_sideband.sv
cedar_baseline.sv
cedar_iir_section.sv
cedar_peak_detect.sv
cedar_channel_dp.sv
fv_channel_dp_dut.sv
