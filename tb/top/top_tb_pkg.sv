// top_tb_pkg: the classes of the cedar-daq top-level bench and the DPI-C imports of the
// channel-datapath and command-decoder models.
package top_tb_pkg;
  import cedar_tb_pkg::*;
  import cedar_spi_pkg::*;
  import cedar_reg_pkg::*;

  // Bench-side presets of status counters and the record merge's gap count: a test queues a
  // request, tb_top applies it to the selected chip between clock edges and leaves the value
  // the register held just before in preset_before.
  typedef enum int {
    PRESET_SAMPLES,
    PRESET_RECORDS,
    PRESET_DROPS,
    PRESET_BLOCKS,
    PRESET_CMD_ERRORS,
    PRESET_OVERRUNS,
    PRESET_PROTO_ERRORS,
    PRESET_GAP
  } preset_target_e;

  typedef struct {
    preset_target_e  target;
    longint unsigned value;
  } preset_t;

  preset_t preset_queue[$];
  longint unsigned preset_before;
  // Rising edges with the design's assertions off after the last gap preset.
  int unsigned assert_off_cycles;
  // Counted by the bank monitor in cedar_daq_checks: the controller's entries into its bank
  // wait, those that found the datapath's bank of the channel busy, and the cycles it waited
  // with the bank busy.
  int unsigned bank_waits;
  int unsigned bank_waits_busy;
  int unsigned bank_wait_busy_cycles;

  `include "top_dpi.svh"
  `include "top_rng.svh"
  `include "top_channel_model.svh"
  `include "top_block.svh"
  `include "top_scoreboard.svh"
  `include "top_block_checker.svh"
  `include "top_pulse_source.svh"
  `include "top_reply.svh"
  `include "top_payload.svh"
  `include "top_env.svh"
  `include "top_tests.svh"
endpackage
