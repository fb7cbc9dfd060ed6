// spi_ctl_if: the command side of one cedar_spi_master in the SPI unit bench (reset, start,
// frame, busy, done, read data).
interface spi_ctl_if (
    input logic clk_i
);
  logic        rst_n;
  logic        start;
  logic [23:0] frame;
  logic        busy;
  logic        done;
  logic [ 7:0] rdata;
endinterface
