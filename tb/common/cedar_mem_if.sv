// cedar_mem_if: the memory port of cedar-daq as seen by a testbench. The design (or a
// testbench master) drives req, we, addr and wdata; cedar_sram_model drives gnt, rvalid and
// rdata at the rising edge of clk_i with nonblocking assignments.
interface cedar_mem_if (
    input logic clk_i
);

  logic                             req;
  logic                             we;
  logic [cedar_pkg::MEM_ADDR_W-1:0] addr;
  logic [cedar_pkg::MEM_DATA_W-1:0] wdata;
  logic                             gnt;
  logic                             rvalid;
  logic [cedar_pkg::MEM_DATA_W-1:0] rdata;

endinterface
