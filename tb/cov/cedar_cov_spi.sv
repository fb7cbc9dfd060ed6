// cedar_cov_spi: cover points of the SPI master (test plan, cover points), bound into every
// cedar_spi_master: a read and a write frame started to each of the three parts.
module cedar_cov_spi #(
    parameter cedar_pkg::cfg_t CFG = cedar_pkg::CFG_DEFAULT
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic                              frame_start_i,
    input logic [cedar_pkg::SPI_FRAME_W-1:0] frame_i
);
  logic [7:0] presel;
  logic       read;

  assign presel = frame_i[cedar_pkg::SPI_FRAME_W-1-:8];
  assign read   = frame_i[cedar_pkg::SPI_READ_BIT];

  cov_spi_read_adc :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      frame_start_i && read && presel == CFG.presel_adc);
  cov_spi_write_adc :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      frame_start_i && !read && presel == CFG.presel_adc);
  cov_spi_read_clk :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      frame_start_i && read && presel == CFG.presel_clk);
  cov_spi_write_clk :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      frame_start_i && !read && presel == CFG.presel_clk);
  cov_spi_read_dac :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      frame_start_i && read && presel == CFG.presel_dac);
  cov_spi_write_dac :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      frame_start_i && !read && presel == CFG.presel_dac);
endmodule

bind cedar_spi_master cedar_cov_spi #(
    .CFG(CFG)
) u_cov_spi (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .frame_start_i(start_i && state_q == SPI_IDLE),
    .frame_i      (frame_i)
);
