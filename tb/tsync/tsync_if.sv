// tsync_if: the timestamp synchronizer's pins as the bench drives and watches them, and the
// internal signals it watches: the synchronized reset and the record source's word stream
// handshake with the writer.
interface tsync_if (
    input logic clk_i
);

  logic                           rst_n;
  logic                           time_pulse;
  logic                           sample_strobe;
  cedar_pkg::reg_req_t            reg_req;
  cedar_pkg::reg_rsp_t            reg_rsp;
  logic                           irq;
  cedar_tsync_pkg::mission_time_t mission_time;
  // Watched inside the block.
  logic                           rst_sync_n;
  logic                           rec_valid;
  logic                           rec_ready;

endinterface
