// cedar_spi_if: the SPI pins of cedar-daq as the testbench sees them. sdio_s is the resolved
// line at the master's input pin (parts, master and pull-up), driven by cedar_spi_bus.
interface cedar_spi_if (
    input logic clk_i
);
  logic sclk;
  logic cs_n;
  logic sdio_m;
  logic sdio_oe;
  logic sdio_s;
endinterface
