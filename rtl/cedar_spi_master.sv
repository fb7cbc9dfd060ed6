// cedar_spi_master: one 24-bit SPI frame (preselection, instruction, data byte, MSB first) on
// a 3-wire bus, mode 0, with the SDIO turnaround after the instruction byte on a read.
// SCLK, chip select, SDIO and its output enable all come straight from registers.
module cedar_spi_master
  import cedar_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   start_i,
    input  logic [SPI_FRAME_W-1:0] frame_i,
    output logic                   busy_o,
    output logic                   done_o,
    output logic [            7:0] rdata_o,
    output logic                   sclk_o,
    output logic                   cs_no,
    output logic                   sdio_o,
    output logic                   sdio_oe_o,
    input  logic                   sdio_sync_i
);

  localparam int unsigned HALF_CYCLES = int'(CFG.sclk_div) / 2;
  localparam int unsigned CYCLE_W = 16;
  localparam int unsigned DATA_BITS = 8;
  // On a read the master drives the preselection and instruction bytes only.
  localparam int unsigned READ_DRIVEN_BITS = SPI_FRAME_W - DATA_BITS;
  // Half periods counted from the chip-select fall: rising edge k at 2k+1, falling edge k
  // at 2k+2.
  localparam int unsigned HALF_W = 6;
  localparam logic [HALF_W-1:0] RELEASE_HALF = HALF_W'(2 * READ_DRIVEN_BITS);
  localparam logic [HALF_W-1:0] FIRST_READ_RISE_HALF = HALF_W'(2 * READ_DRIVEN_BITS + 1);
  localparam logic [HALF_W-1:0] LAST_FALL_HALF = HALF_W'(2 * SPI_FRAME_W);
  localparam logic [HALF_W-1:0] CS_RISE_HALF = HALF_W'(2 * SPI_FRAME_W + 1);
  localparam logic [CYCLE_W-1:0] HALF_LAST_CYCLE = CYCLE_W'(HALF_CYCLES - 1);
  // The pin value at a rising edge is what the first synchronizer flop takes at that clock
  // edge; it leaves the last flop SYNC_STAGES - 1 cycles into the high half period, and the
  // receive register takes it at the clock edge that ends that cycle, SYNC_STAGES cycles
  // after the rising edge.
  localparam logic [CYCLE_W-1:0] SAMPLE_CYCLE = CYCLE_W'(SYNC_STAGES - 1);

  // The receive register takes the synchronizer output SYNC_STAGES cycles into the high
  // half period; that must stay inside it with a cycle to spare.
  if (CFG.sclk_div < 16'd8 || CFG.sclk_div > 16'd65534 || CFG.sclk_div[0]) begin : gen_div_check
    $error("cedar_spi_master: sclk_div must be even and in 8 .. 65534");
  end
  if (HALF_CYCLES <= SYNC_STAGES + 1) begin : gen_sample_check
    $error("cedar_spi_master: half period too short for the SDIO synchronizer");
  end

  typedef enum logic [1:0] {
    SPI_IDLE,
    SPI_FRAME,   // chip select low, 24 SCLK periods
    SPI_CS_HOLD  // chip select high for one half period before the next frame
  } spi_state_e;

  spi_state_e                   state_q;
  logic       [    CYCLE_W-1:0] cycle_q;
  logic       [     HALF_W-1:0] half_q;
  logic       [SPI_FRAME_W-2:0] shift_q;  // frame bits still to drive, next one on top
  logic                         read_q;
  logic       [  DATA_BITS-1:0] rx_q;
  logic       [  DATA_BITS-1:0] rdata_q;
  logic                         done_q;
  logic                         sclk_q;
  logic                         cs_n_q;
  logic                         sdio_q;
  logic                         oe_q;

  logic                         half_end;
  logic       [     HALF_W-1:0] half_next;
  logic                         sample_now;

  assign half_end = (cycle_q == HALF_LAST_CYCLE);
  assign half_next = half_q + HALF_W'(1);
  // Data bit 23-k, the pin value at rising edge k, is on the synchronizer output in the
  // cycle that ends SYNC_STAGES cycles after that edge.
  assign sample_now = (state_q == SPI_FRAME) && read_q && half_q[0] &&
      (half_q >= FIRST_READ_RISE_HALF) && (cycle_q == SAMPLE_CYCLE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= SPI_IDLE;
      cycle_q <= '0;
      half_q  <= '0;
      shift_q <= '0;
      read_q  <= 1'b0;
      rx_q    <= '0;
      rdata_q <= '0;
      done_q  <= 1'b0;
      sclk_q  <= 1'b0;
      cs_n_q  <= 1'b1;
      sdio_q  <= 1'b0;
      oe_q    <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (sample_now) begin
        rx_q <= {rx_q[DATA_BITS-2:0], sdio_sync_i};
      end
      case (state_q)
        SPI_IDLE: begin
          if (start_i) begin
            state_q <= SPI_FRAME;
            cycle_q <= '0;
            half_q  <= '0;
            shift_q <= frame_i[SPI_FRAME_W-2:0];
            read_q  <= frame_i[SPI_READ_BIT];
            rx_q    <= '0;
            cs_n_q  <= 1'b0;
            sdio_q  <= frame_i[SPI_FRAME_W-1];
            oe_q    <= 1'b1;
          end
        end
        SPI_FRAME: begin
          if (!half_end) begin
            cycle_q <= cycle_q + CYCLE_W'(1);
          end else begin
            cycle_q <= '0;
            half_q  <= half_next;
            if (half_next == CS_RISE_HALF) begin
              state_q <= SPI_CS_HOLD;
              cs_n_q  <= 1'b1;
            end else if (half_next[0]) begin
              sclk_q <= 1'b1;
            end else begin
              // Falling edge: the part has sampled the bit, the master moves on.
              sclk_q <= 1'b0;
              if (half_next == LAST_FALL_HALF || (read_q && half_next == RELEASE_HALF)) begin
                oe_q   <= 1'b0;
                sdio_q <= 1'b0;
              end else if (oe_q) begin
                sdio_q  <= shift_q[SPI_FRAME_W-2];
                shift_q <= {shift_q[SPI_FRAME_W-3:0], 1'b0};
              end
            end
          end
        end
        SPI_CS_HOLD: begin
          if (!half_end) begin
            cycle_q <= cycle_q + CYCLE_W'(1);
          end else begin
            cycle_q <= '0;
            state_q <= SPI_IDLE;
            done_q  <= 1'b1;
            rdata_q <= read_q ? rx_q : '0;
          end
        end
        default: begin
          state_q <= SPI_IDLE;
        end
      endcase
    end
  end

  assign busy_o    = (state_q != SPI_IDLE);
  assign done_o    = done_q;
  assign rdata_o   = rdata_q;
  assign sclk_o    = sclk_q;
  assign cs_no     = cs_n_q;
  assign sdio_o    = sdio_q;
  assign sdio_oe_o = oe_q;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------

  // Pin-level bookkeeping: the previous pin levels, SCLK edges inside the current
  // chip-select window, and how long each level has lasted.
  localparam int unsigned EDGE_COUNT_W = 6;
  localparam logic [EDGE_COUNT_W-1:0] READ_DRIVEN_FALLS = EDGE_COUNT_W'(READ_DRIVEN_BITS);
  logic                    check_sclk_q;
  logic                    check_cs_n_q;
  logic [EDGE_COUNT_W-1:0] check_rises_q;
  logic [EDGE_COUNT_W-1:0] check_falls_q;
  logic [     CYCLE_W-1:0] check_level_q;
  logic [     CYCLE_W-1:0] check_cs_high_q;
  logic                    check_sclk_rise;
  logic                    check_sclk_fall;
  logic                    check_sclk_change;
  logic                    check_cs_rise;
  logic                    check_cs_fall;

  assign check_sclk_rise   = sclk_o && !check_sclk_q;
  assign check_sclk_fall   = !sclk_o && check_sclk_q;
  assign check_sclk_change = check_sclk_rise || check_sclk_fall;
  assign check_cs_rise     = cs_no && !check_cs_n_q;
  assign check_cs_fall     = !cs_no && check_cs_n_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_sclk_q    <= 1'b0;
      check_cs_n_q    <= 1'b1;
      check_rises_q   <= '0;
      check_falls_q   <= '0;
      check_level_q   <= '0;
      // The bus has been idle for long before the first frame after reset.
      check_cs_high_q <= HALF_LAST_CYCLE + CYCLE_W'(1);
    end else begin
      check_sclk_q <= sclk_o;
      check_cs_n_q <= cs_no;
      if (cs_no) begin
        check_rises_q <= '0;
        check_falls_q <= '0;
        check_level_q <= '0;
      end else begin
        check_rises_q <= check_rises_q + EDGE_COUNT_W'(check_sclk_rise);
        check_falls_q <= check_falls_q + EDGE_COUNT_W'(check_sclk_fall);
        check_level_q <= check_sclk_change ? CYCLE_W'(1) : check_level_q + CYCLE_W'(1);
      end
      if (!cs_no) begin
        check_cs_high_q <= '0;
      end else if (check_cs_high_q <= HALF_LAST_CYCLE) begin
        check_cs_high_q <= check_cs_high_q + CYCLE_W'(1);
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {state_q, sclk_o, cs_no, sdio_oe_o, done_o}
  ))
  else $error("cedar_spi_master: unknown state or pin");

  // A new frame starts only from idle.
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_o)
  else $error("cedar_spi_master: start while busy");

  // SCLK idles low outside frames and moves only while chip select is low.
  assert property (@(posedge clk_i) disable iff (!rst_ni) cs_no |-> !sclk_o)
  else $error("cedar_spi_master: SCLK high outside a frame");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      check_sclk_change |-> !cs_no && !check_cs_n_q)
  else $error("cedar_spi_master: SCLK toggled with chip select high");

  // Chip select stays low across the whole frame and rises only after 24 SCLK periods.
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == SPI_FRAME |-> !cs_no)
  else $error("cedar_spi_master: chip select high inside a frame");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      check_cs_rise |-> check_rises_q == EDGE_COUNT_W'(SPI_FRAME_W) &&
      check_falls_q == EDGE_COUNT_W'(SPI_FRAME_W))
  else $error("cedar_spi_master: frame without exactly 24 SCLK periods");

  // Every SCLK level, the chip-select setup and hold, and the gap between frames last one
  // half period.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      check_sclk_change || check_cs_rise |-> check_level_q == HALF_LAST_CYCLE + CYCLE_W'(1))
  else $error("cedar_spi_master: SCLK half period not sclk_div / 2 cycles");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      check_cs_fall |-> check_cs_high_q > HALF_LAST_CYCLE)
  else $error("cedar_spi_master: chip select high for less than a half period");

  // SDIO is driven only inside a frame and never in the read data phase.
  assert property (@(posedge clk_i) disable iff (!rst_ni) sdio_oe_o |-> !cs_no)
  else $error("cedar_spi_master: SDIO driven outside a frame");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == SPI_FRAME && read_q && half_q >= RELEASE_HALF |-> !sdio_oe_o)
  else $error("cedar_spi_master: SDIO driven in the read data phase");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !cs_no && read_q && check_falls_q + EDGE_COUNT_W'(check_sclk_fall) >= READ_DRIVEN_FALLS
      |-> !sdio_oe_o)
  else $error("cedar_spi_master: SDIO driven after the instruction byte of a read");

  // done is a single-cycle pulse once chip select is high again.
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |-> cs_no && !busy_o)
  else $error("cedar_spi_master: done before chip select rose");
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |=> !done_o)
  else $error("cedar_spi_master: done longer than one cycle");

  // No more than 24 SCLK periods inside one chip-select window.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      check_rises_q <= EDGE_COUNT_W'(SPI_FRAME_W))
  else $error("cedar_spi_master: more than 24 SCLK periods in one frame");

endmodule
