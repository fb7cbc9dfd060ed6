// fv_spi_master_dut: cedar_spi_master at the shortest legal SCLK division, read without its
// assertions so that the formal harness can instantiate it.
`default_nettype none

module fv_spi_master_dut (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              start_i,
    input  logic [cedar_pkg::SPI_FRAME_W-1:0] frame_i,
    output logic                              busy_o,
    output logic                              done_o,
    output logic [                       7:0] rdata_o,
    output logic                              sclk_o,
    output logic                              cs_no,
    output logic                              sdio_o,
    output logic                              sdio_oe_o,
    input  logic                              sdio_sync_i
);

  // The frame structure does not depend on the division: the half period only stretches
  // every SCLK level. 8 is the shortest division the SDIO synchronizer allows.
  function automatic cedar_pkg::cfg_t formal_cfg();
    cedar_pkg::cfg_t cfg = cedar_pkg::CFG_DEFAULT;
    cfg.sclk_div = 16'd8;
    return cfg;
  endfunction
  localparam cedar_pkg::cfg_t CFG = formal_cfg();

  cedar_spi_master #(
      .CFG(CFG)
  ) u_spi_master (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (start_i),
      .frame_i    (frame_i),
      .busy_o     (busy_o),
      .done_o     (done_o),
      .rdata_o    (rdata_o),
      .sclk_o     (sclk_o),
      .cs_no      (cs_no),
      .sdio_o     (sdio_o),
      .sdio_oe_o  (sdio_oe_o),
      .sdio_sync_i(sdio_sync_i)
  );

endmodule

`default_nettype wire
