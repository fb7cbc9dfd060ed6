// cedar_tb_pkg: shared testbench classes (cedar_sram_model, cedar_block_consumer,
// cedar_mem_master) and the block packer's DPI-C imports. A bench's files.f lists
// rtl/cedar_pkg.sv, +incdir+tb/common, tb/common/cedar_mem_if.sv, tb/common/cedar_tb_pkg.sv,
// model/cedar_block_model.c and model/dpi/cedar_block_dpi.c, and the bench imports
// cedar_tb_pkg::*. The class files are compiled only through this package.
package cedar_tb_pkg;

  `include "cedar_block_dpi.svh"
  `include "cedar_sram_model.sv"
  `include "cedar_block_consumer.sv"
  `include "cedar_mem_master.sv"

endpackage
