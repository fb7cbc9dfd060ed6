// fv_cmd_ctrl: formal harness of the command controller's reply order. Free doorbell, grants,
// register and unit responses; read data only for a read in flight; reset at any time.
`default_nettype none

module fv_cmd_ctrl
  import cedar_pkg::*;
#(
    // The check this run proves: 0 reply payload in order, 1 header after its payload, 2 reply
    // interrupt after the header's grant, 3 no mailbox fetch while a command is open, 4 every
    // doorbell edge started, held or counted as an overrun.
    parameter int unsigned CHECK = 0
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input mem_rsp_t                      mem_rsp_i,
    input reg_rsp_t                      reg_rsp_i,
    input logic                          doorbell_i,
    input logic                          spi_busy_i,
    input logic                          spi_done_i,
    input logic       [             7:0] spi_rdata_i,
    input logic       [SLOTS_PER_DP-1:0] bank_busy_i,
    input logic                          bank_applied_i,
    input timestamp_t                    bank_applied_ts_i,
    input logic                          capture_i,
    input timestamp_t                    capture_ts_i,
    input logic                          capture_run_i,
    input logic                          streaming_i,
    input logic                          flush_done_i,
    input logic                          ring_full_i,
    input logic                          merge_empty_i,
    input logic                          sample_done_i,
    input logic                          rec_emitted_i,
    input logic       [             2:0] drop_inc_i,
    input logic                          block_exposed_i,
    input logic                          proto_err_i
);

  localparam logic [MEM_ADDR_W-1:0] MAILBOX_BASE = CFG_DEFAULT.mailbox_base;
  localparam logic [MEM_ADDR_W-1:0] REPLY_BASE = CFG_DEFAULT.reply_base;

  mem_req_t                   mem_req;
  reg_req_t                   reg_req;
  logic                       reply_irq;
  logic                       spi_start;
  logic     [SPI_FRAME_W-1:0] spi_frame;
  logic                       bank_wr_valid;
  bank_wr_t                   bank_wr;
  logic                       run;
  logic                       stream_start;
  logic     [           31:0] stream_blocks;
  logic                       flush_req;
  logic                       doorbell_held;
  logic                       overrun;

  fv_cmd_ctrl_dut u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .mem_req_o         (mem_req),
      .mem_rsp_i         (mem_rsp_i),
      .reg_req_o         (reg_req),
      .reg_rsp_i         (reg_rsp_i),
      .doorbell_i        (doorbell_i),
      .reply_irq_o       (reply_irq),
      .spi_start_o       (spi_start),
      .spi_frame_o       (spi_frame),
      .spi_busy_i        (spi_busy_i),
      .spi_done_i        (spi_done_i),
      .spi_rdata_i       (spi_rdata_i),
      .bank_wr_valid_o   (bank_wr_valid),
      .bank_wr_o         (bank_wr),
      .bank_busy_i       (bank_busy_i),
      .bank_applied_i    (bank_applied_i),
      .bank_applied_ts_i (bank_applied_ts_i),
      .run_o             (run),
      .capture_i         (capture_i),
      .capture_ts_i      (capture_ts_i),
      .capture_run_i     (capture_run_i),
      .stream_start_o    (stream_start),
      .stream_blocks_o   (stream_blocks),
      .streaming_i       (streaming_i),
      .flush_req_o       (flush_req),
      .flush_done_i      (flush_done_i),
      .ring_full_i       (ring_full_i),
      .merge_empty_i     (merge_empty_i),
      .sample_done_i     (sample_done_i),
      .rec_emitted_i     (rec_emitted_i),
      .drop_inc_i        (drop_inc_i),
      .block_exposed_i   (block_exposed_i),
      .proto_err_i       (proto_err_i),
      .doorbell_held_o   (doorbell_held),
      .doorbell_overrun_o(overrun)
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

  // Port events.
  reply_word_t header;
  logic        waiting_q;
  logic        fetch_start;
  logic        payload_write;
  logic        header_write;
  logic        granted;

  assign header        = reply_word_t'(mem_req.wdata);
  assign granted       = mem_req.req && mem_rsp_i.gnt;
  // A command starts when the read of the mailbox's first word is presented.
  assign fetch_start   = mem_req.req && !mem_req.we && mem_req.addr == MAILBOX_BASE && !waiting_q;
  assign header_write  = mem_req.req && mem_req.we && mem_req.addr == REPLY_BASE;
  assign payload_write = mem_req.req && mem_req.we && mem_req.addr != REPLY_BASE;

  // Bookkeeping: reads in flight, the command open from its fetch to its header grant, the
  // payload words granted for it, last cycle's header grant and interrupt.
  logic [           2:0] reads_q;
  logic                  open_q;
  logic [           4:0] payload_q;
  logic                  header_granted_q;
  logic                  irq_q;

  // Address of the next reply payload word.
  logic [MEM_ADDR_W-1:0] payload_addr;
  assign payload_addr = REPLY_BASE + MEM_ADDR_W'(payload_q) + MEM_ADDR_W'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q        <= 1'b0;
      reads_q          <= '0;
      open_q           <= 1'b0;
      payload_q        <= '0;
      header_granted_q <= 1'b0;
      irq_q            <= 1'b0;
    end else begin
      waiting_q        <= mem_req.req && !mem_rsp_i.gnt;
      reads_q          <= reads_q + 3'(granted && !mem_req.we) - 3'(mem_rsp_i.rvalid);
      header_granted_q <= granted && header_write;
      irq_q            <= reply_irq;
      if (fetch_start) begin
        open_q <= 1'b1;
      end else if (granted && header_write) begin
        open_q <= 1'b0;
      end
      if (granted && header_write) begin
        payload_q <= '0;
      end else if (granted && payload_write) begin
        payload_q <= payload_q + 5'd1;
      end
    end
  end

  // Doorbell edges not yet accounted for: each edge adds one, each mailbox fetch and each
  // overrun event of the controller takes one away. Two bits, so one too many shows.
  logic       doorbell_q;
  logic       doorbell_rise;
  logic [1:0] edges_left_q;
  logic [1:0] edges_left;

  assign doorbell_rise = doorbell_i && !doorbell_q;
  assign edges_left = edges_left_q - 2'(fetch_start);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      doorbell_q   <= 1'b0;
      edges_left_q <= '0;
    end else begin
      doorbell_q   <= doorbell_i;
      edges_left_q <= edges_left + 2'(doorbell_rise) - 2'(overrun);
    end
  end

  // Environment: read data comes only for a read in flight.
  always_comb begin
    if (rst_ni && reads_q == '0) begin
      assume (!mem_rsp_i.rvalid);
    end
  end

  always_comb begin
    if (rst_ni) begin
      case (CHECK)
        // Reply payload words in order, while the command is open.
        0:
        assert (!payload_write ||
                (open_q && mem_req.addr == payload_addr && payload_q < 5'(REPLY_WORDS - 1)));
        // The header after every payload word was granted, saying how many there were.
        1: assert (!header_write || (open_q && header.length == 8'(payload_q)));
        // The reply interrupt rises only after the header write was granted.
        2: assert (!(reply_irq && !irq_q) || header_granted_q);
        // One command at a time: no mailbox fetch between a fetch and its reply header.
        3: assert (!fetch_start || !open_q);
        // Every edge started a command, is the one edge held, or was counted as an overrun.
        default: assert (edges_left == 2'(doorbell_held));
      endcase
    end
  end

endmodule

`default_nettype wire
