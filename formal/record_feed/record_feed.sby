# Record feed: staging popped only while valid, the gap FIFO exactly for a popped gap-flagged
# record, one drop counted per record dropped here, every popped record counted once.
# Unbounded (ABC PDR).
[tasks]
prove
count

[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
read_slang --ignore-assertions cedar_pkg.sv cedar_record_feed.sv fv_record_feed_dut.sv --top fv_record_feed_dut
prove: read_slang cedar_pkg.sv fv_record_feed.sv --top fv_record_feed -G CHECK=0
count: read_slang cedar_pkg.sv fv_record_feed.sv --top fv_record_feed -G CHECK=1
prep -top fv_record_feed

[files]
rtl/cedar_pkg.sv
rtl/cedar_record_feed.sv
formal/record_feed/fv_record_feed_dut.sv
formal/record_feed/fv_record_feed.sv
