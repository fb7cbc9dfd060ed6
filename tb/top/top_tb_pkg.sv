// top_tb_pkg: the classes of the cedar-daq top-level bench and the DPI-C imports of the
// channel-datapath and command-decoder models.
package top_tb_pkg;
  import cedar_tb_pkg::*;
  import cedar_spi_pkg::*;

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
