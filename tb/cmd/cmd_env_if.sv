// cmd_env_if: the signals between cedar_cmd_ctrl and the rest of the chip in the command
// controller's unit bench (doorbell pin, SPI master handshake, banks, capture, block writer,
// record merge and counter events). The bench's models drive the inputs.
interface cmd_env_if #(
    parameter int unsigned NDP = cedar_pkg::MAX_DATAPATHS
) (
    input logic clk_i
);
  import cedar_pkg::*;

  logic                                           rst_n;
  logic                                           doorbell;
  logic                                           reply_irq;
  logic                                           spi_start;
  logic       [SPI_FRAME_W-1:0]                   spi_frame;
  logic                                           spi_busy;
  logic                                           spi_done;
  logic       [            7:0]                   spi_rdata;
  logic       [        NDP-1:0]                   bank_wr_valid;
  bank_wr_t                                       bank_wr;
  logic       [        NDP-1:0][SLOTS_PER_DP-1:0] bank_busy;
  logic       [        NDP-1:0]                   bank_applied;
  timestamp_t [        NDP-1:0]                   bank_applied_ts;
  logic                                           run;
  logic                                           capture;
  timestamp_t                                     capture_ts;
  logic                                           capture_run;
  logic                                           stream_start;
  logic       [           31:0]                   stream_blocks;
  logic                                           streaming;
  logic                                           flush_req;
  logic                                           flush_done;
  logic                                           ring_full;
  logic                                           merge_empty;
  logic       [        NDP-1:0]                   sample_done;
  logic       [        NDP-1:0]                   rec_emitted;
  logic       [            2:0]                   drop_inc;
  logic                                           block_exposed;
  logic                                           proto_err;
endinterface
