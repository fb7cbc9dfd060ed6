// tb_tsync_pkg: settings of the timestamp synchronizer bench, the model's DPI-C imports, the
// register master and the environment with its tests.
package tb_tsync_pkg;
  import cedar_pkg::*;
  import cedar_tb_pkg::*;
  import cedar_tsync_pkg::*;

  // The bench's block: short ring and interrupt, a narrow filter, and F = 12 fraction bits
  // below the shown fraction, so that a period of 10,000 cycles is legal (shortest 8192).
  localparam int unsigned TB_SUB_BITS = 12;
  localparam tsync_cfg_t TB_CFG = '{
      ctrl_base: 24'h00_0070,
      ring_base: 24'h01_0000,
      ring_blocks: 9'd4,
      poll_interval: 16'd40,
      irq_pulse_cycles: 8'd3,
      flush_timeout: 32'd0,
      filter_width: 16'd8,
      expected_period: 32'd10_000,
      tolerance: 32'd400,
      lock_count: 8'd3,
      loss_count: 8'd3,
      fraction_sub_bits: 5'(TB_SUB_BITS)
  };
  localparam logic [31:0] TB_EXPECTED_MIN = expected_min(5'(TB_SUB_BITS));
  localparam logic [31:0] TB_TOLERANCE_LIMIT = tolerance_limit(5'(TB_SUB_BITS));

  `include "tsync_dpi.svh"
  `include "tsync_reg_master.svh"
  `include "tsync_env.svh"

endpackage
