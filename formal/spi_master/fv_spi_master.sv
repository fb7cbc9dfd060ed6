// fv_spi_master: formal harness of the SPI master. Free start, frame and SDIO inputs, reset
// at any time; pin-level monitors count SCLK edges inside each chip-select window.
`default_nettype none

module fv_spi_master (
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic                              start_i,
    input logic [cedar_pkg::SPI_FRAME_W-1:0] frame_i,
    input logic                              sdio_sync_i
);

  localparam int unsigned EDGE_W = 6;
  localparam int unsigned FRAME_W = cedar_pkg::SPI_FRAME_W;
  // On a read the master drives preselection and instruction byte: it releases SDIO at the
  // falling edge that ends the 16th bit.
  localparam logic [EDGE_W-1:0] READ_DRIVEN_FALLS = EDGE_W'(FRAME_W - 8);

  logic       busy;
  logic       done;
  logic [7:0] rdata;
  logic       sclk;
  logic       cs_n;
  logic       sdio;
  logic       sdio_oe;

  fv_spi_master_dut u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (start_i),
      .frame_i    (frame_i),
      .busy_o     (busy),
      .done_o     (done),
      .rdata_o    (rdata),
      .sclk_o     (sclk),
      .cs_no      (cs_n),
      .sdio_o     (sdio),
      .sdio_oe_o  (sdio_oe),
      .sdio_sync_i(sdio_sync_i)
  );

  // Reset in the first cycle; later resets may come at any time.
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end
  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  // The controller starts a frame only while the master is idle.
  always_comb begin
    if (rst_ni && busy) begin
      assume (!start_i);
    end
  end

  logic              sclk_q;
  logic              cs_n_q;
  logic              read_q;
  logic [EDGE_W-1:0] rises_q;
  logic [EDGE_W-1:0] falls_q;
  logic              sclk_rise;
  logic              sclk_fall;
  logic              cs_rise;
  logic [EDGE_W-1:0] falls_now;

  assign sclk_rise = sclk && !sclk_q;
  assign sclk_fall = !sclk && sclk_q;
  assign cs_rise   = cs_n && !cs_n_q;
  // Falling edges up to and including one in this cycle.
  assign falls_now = falls_q + EDGE_W'(sclk_fall);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sclk_q  <= 1'b0;
      cs_n_q  <= 1'b1;
      read_q  <= 1'b0;
      rises_q <= '0;
      falls_q <= '0;
    end else begin
      sclk_q <= sclk;
      cs_n_q <= cs_n;
      if (start_i && !busy) begin
        read_q <= frame_i[cedar_pkg::SPI_READ_BIT];
      end
      if (cs_n) begin
        rises_q <= '0;
        falls_q <= '0;
      end else begin
        rises_q <= rises_q + EDGE_W'(sclk_rise);
        falls_q <= falls_now;
      end
    end
  end

  // Read data phase: from the falling edge that ends the instruction byte until chip select
  // rises, the part drives SDIO; the master's output enable stays low, and it is low outside
  // frames too.
  always_comb begin
    if (rst_ni) begin
      assert (!(read_q && !cs_n && falls_now >= READ_DRIVEN_FALLS && sdio_oe));
      assert (!(cs_n && sdio_oe));
    end
  end

  // A frame is exactly 24 SCLK periods inside one chip-select assertion: SCLK idles low
  // and moves only while chip select is low, no more than 24 rising edges per window, and
  // chip select rises after exactly 24 rising and 24 falling edges.
  always_comb begin
    if (rst_ni) begin
      assert (!(cs_n && sclk));
      assert (!((sclk_rise || sclk_fall) && (cs_n || cs_n_q)));
      assert (rises_q <= EDGE_W'(FRAME_W));
      assert (!(cs_rise && (rises_q != EDGE_W'(FRAME_W) || falls_q != EDGE_W'(FRAME_W))));
    end
  end

endmodule

`default_nettype wire
