# Memory arbiter, three masters, read limit two: requests stable until granted, no switch
# while waiting, in-order read routing, the read limit, stray responses flagged; the unit's
# own one-expression assertions too (FORMAL). Unbounded (ABC PDR).
[tasks]
prove

[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
read_slang -D FORMAL cedar_pkg.sv cedar_mem_arbiter.sv fv_mem_arbiter.sv --top fv_mem_arbiter
prep -top fv_mem_arbiter

[files]
rtl/cedar_pkg.sv
rtl/cedar_mem_arbiter.sv
formal/mem_arbiter/fv_mem_arbiter.sv
