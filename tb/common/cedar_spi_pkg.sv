// cedar_spi_pkg: testbench classes for the SPI front-end parts of cedar-daq: the register-file
// model of one part and the bus of the three parts that resolves the SDIO line.
package cedar_spi_pkg;

  `include "cedar_spi_part_model.sv"

endpackage
