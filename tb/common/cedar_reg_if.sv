// cedar_reg_if: one register port of the companion blocks (APB style) as a testbench sees it.
// The master (cedar_daq, or the register decoder towards one slave) drives sel, enable, write,
// addr and wdata; cedar_reg_slave_model drives ready, rdata and slverr at the rising edge.
interface cedar_reg_if (
    input logic clk_i
);
  logic                                 sel;
  logic                                 enable;
  logic                                 write;
  logic [cedar_pkg::REG_BUS_ADDR_W-1:0] addr;
  logic [    cedar_pkg::REG_DATA_W-1:0] wdata;
  logic                                 ready;
  logic [    cedar_pkg::REG_DATA_W-1:0] rdata;
  logic                                 slverr;
endinterface
