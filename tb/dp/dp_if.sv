// dp_if: the pins of one cedar_channel_dp, as the channel datapath specification lists them,
// shared by the bench's driver and monitor.
interface dp_if (
    input logic clk_i
);
  import cedar_pkg::*;

  logic                     rst_ni;
  logic                     in_valid;
  logic                     in_tick;
  logic        [SLOT_W-1:0] in_slot;
  sample_t                  in_sample;
  timestamp_t               in_ts;
  logic                     in_run;
  logic                     bank_wr_valid;
  bank_wr_t                 bank_wr;
  logic        [       3:0] bank_busy;
  logic                     bank_applied;
  logic        [SLOT_W-1:0] bank_applied_slot;
  timestamp_t               bank_applied_ts;
  logic                     out_tick;
  logic        [SLOT_W-1:0] out_slot;
  logic                     out_valid;
  logic                     rec_valid;
  record_t                  rec;
  // Stage outputs, tapped inside the datapath: the slot leaving the baseline tracker with
  // its corrected value d, and leaving IIR sections 1 and 2 with y1 and y2.
  logic                     tap_base_tick;
  logic                     tap_base_valid;
  logic        [SLOT_W-1:0] tap_base_slot;
  logic signed [DIFF_W-1:0] tap_base_d;
  logic                     tap_sec1_tick;
  logic                     tap_sec1_valid;
  logic        [SLOT_W-1:0] tap_sec1_slot;
  logic signed [FILT_W-1:0] tap_sec1_y;
  logic                     tap_sec2_tick;
  logic                     tap_sec2_valid;
  logic        [SLOT_W-1:0] tap_sec2_slot;
  logic signed [FILT_W-1:0] tap_sec2_y;
endinterface
