// words_if: the block writer's word stream with record boundaries, its time base and
// control, as driven and watched by the word-stream writer bench.
interface words_if (
    input logic clk_i
);

  logic                                             rst_n;
  // Word stream.
  logic                                             rec_valid;
  logic                  [                    31:0] rec_word;
  logic                                             rec_first;
  logic                  [cedar_pkg::REC_LEN_W-1:0] rec_len;
  cedar_pkg::timestamp_t                            rec_ts;
  logic                  [                    15:0] rec_drops;
  logic                                             rec_ready;
  // Time base.
  cedar_pkg::timestamp_t                            timestamp;
  logic                                             strobe;
  // Control.
  logic                                             flush_req;
  logic                                             flush_done;
  logic                                             streaming;
  logic                                             ring_full;
  logic                                             block_exposed;
  logic                                             block_irq;
  // The writer's memory-master request, watched.
  cedar_pkg::mem_req_t                              wr_request;
  logic                                             wr_gnt;

endinterface
