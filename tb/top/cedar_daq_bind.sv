// cedar_daq_bind: attaches the bench's pin assertions to every cedar_daq instance.
bind cedar_daq cedar_daq_checks #(
    .CFG(CFG)
) u_bench_checks (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .reply_irq_o    (reply_irq_o),
    .block_irq_o    (block_irq_o),
    .sample_strobe_o(sample_strobe_o),
    .mem_req_o      (mem_req_o),
    .mem_we_o       (mem_we_o),
    .mem_addr_o     (mem_addr_o),
    .mem_wdata_o    (mem_wdata_o),
    .mem_gnt_i      (mem_gnt_i),
    .spi_sclk_o     (spi_sclk_o),
    .spi_cs_no      (spi_cs_no),
    .spi_sdio_oe_o  (spi_sdio_oe_o)
);
