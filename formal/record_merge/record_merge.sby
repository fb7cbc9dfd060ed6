# Record merge, two datapaths, merge FIFOs of four: no staging write while full, the gap flag
# on exactly the records after drops. Unbounded (ABC PDR).
[tasks]
prove

[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
read_slang --ignore-assertions cedar_pkg.sv cedar_record_merge.sv fv_record_merge_dut.sv --top fv_record_merge_dut
read_slang cedar_pkg.sv fv_record_merge.sv --top fv_record_merge
prep -top fv_record_merge

[files]
rtl/cedar_pkg.sv
rtl/cedar_record_merge.sv
formal/record_merge/fv_record_merge_dut.sv
formal/record_merge/fv_record_merge.sv
