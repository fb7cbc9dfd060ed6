// writer_if: the record-path and block-writer signals of the writer bench. The bench drives
// the datapath outputs, the time base and the control pulses; it also watches the merge's
// staging write side, which is where drops are decided, and the writer's memory-master
// request.
interface writer_if #(
    parameter int unsigned NDP = 4
) (
    input logic clk_i
);

  logic                                          rst_n;
  // Datapath outputs into the record merge.
  logic                                          dp_rec_valid                                 [NDP];
  cedar_pkg::record_t                            dp_rec                                       [NDP];
  logic                                          tick;
  logic                  [cedar_pkg::SLOT_W-1:0] slot;
  // Time base of the block writer.
  cedar_pkg::timestamp_t                         timestamp;
  logic                                          strobe;
  // Control of the block writer.
  logic                                          stream_start;
  logic                  [                 31:0] stream_blocks;
  logic                                          flush_req;
  logic                                          flush_done;
  logic                                          streaming;
  logic                                          ring_full;
  logic                                          block_exposed;
  logic                                          block_irq;
  // Merge to staging, watched.
  logic                                          stg_wr_valid;
  cedar_pkg::record_t                            stg_wr_data;
  logic                  [                  2:0] drop_inc;  // records dropped (feed's output)
  logic                  [                  2:0] merge_drop_inc;  // the merge's own drops
  logic                                          stg_pop;  // the feed takes the staging head
  logic                                          merge_empty;
  logic                                          proto_err;
  // The block writer's own memory-master request, watched: the arbiter may present a request
  // to the memory port later than the writer issues it.
  cedar_pkg::mem_req_t                           wr_request;
  logic                                          wr_gnt;

endinterface
