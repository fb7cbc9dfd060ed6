// tb_writer_pkg: configuration and classes of the writer bench (record sources, drop
// attribution, block checks against the C block packer model, and the tests).
package tb_writer_pkg;
  import cedar_pkg::*;
  import cedar_tb_pkg::*;

  function automatic cfg_t writer_cfg();
    cfg_t cfg = CFG_DEFAULT;
`ifdef WRITER_SMALL_CFG
    // Smallest sizes: a partly used last datapath, a two-block ring, the shortest legal merge
    // FIFOs and staging buffer, one read outstanding, short poll interval and interrupt.
    cfg.channels = 5'd10;
    cfg.ring_blocks = 9'd2;
    cfg.staging_depth = 11'd128;
    cfg.merge_fifo_depth = 4'd4;
    cfg.poll_interval = 16'd16;
    cfg.irq_pulse_cycles = 8'd1;
    cfg.max_reads = 3'd1;
    cfg.flush_timeout = 32'd300;
`elsif WRITER_RING256_CFG
    // The largest ring, high in the address space, with the largest staging buffer.
    cfg.ring_blocks = 9'd256;
    cfg.ring_base = 24'h80_0000;
    cfg.staging_depth = 11'd1024;
    cfg.poll_interval = 16'd64;
    cfg.flush_timeout = 32'd1500;
`elsif WRITER_RING32_CFG
    // A ring of 32 blocks with 512 records of staging, two reads outstanding.
    cfg.ring_blocks = 9'd32;
    cfg.ring_base = 24'h01_0000;
    cfg.staging_depth = 11'd512;
    cfg.max_reads = 3'd2;
    cfg.poll_interval = 16'd100;
    cfg.flush_timeout = 32'd1500;
`else
    // A flush timeout long enough that the other tests fill or flush their blocks first.
    cfg.flush_timeout = 32'd1500;
`endif
    return cfg;
  endfunction

  localparam cfg_t WRITER_CFG = writer_cfg();
  localparam int unsigned WRITER_NDP = (int'(WRITER_CFG.channels) + SLOTS_PER_DP - 1) /
      SLOTS_PER_DP;

  `include "writer_env.svh"

endpackage
