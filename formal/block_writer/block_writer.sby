# Block writer as cedar_daq uses it, two-block ring: ring slot, payload-header-producer order,
# open on a free slot, exposure and interrupt after the producer write. Unbounded: k-induction
# with helper invariants over the 1024-word block.
[tasks]
prove

[options]
mode prove
depth 3
timeout 900

[engines]
smtbmc boolector

[script]
read_slang --ignore-assertions cedar_pkg.sv cedar_block_writer.sv fv_block_writer_dut.sv --top fv_block_writer_dut
read_slang cedar_pkg.sv fv_block_writer.sv --top fv_block_writer
prep -top fv_block_writer

[files]
rtl/cedar_pkg.sv
rtl/cedar_block_writer.sv
formal/block_writer/fv_block_writer_dut.sv
formal/block_writer/fv_block_writer.sv
