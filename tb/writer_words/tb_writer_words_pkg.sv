// tb_writer_words_pkg: settings of the word-stream writer bench (a companion-style instance:
// another block type, records up to 133 words, no stream source; with WORDS_MAX_CFG the
// extremes of writer_cfg_t) and its environment.
package tb_writer_words_pkg;
  import cedar_pkg::*;
  import cedar_tb_pkg::*;

`ifdef WORDS_MAX_CFG
  // The extremes: records up to a whole payload, a one-block ring (the consumer index is read
  // before every block), the flush timeout disabled, the shortest poll interval.
  localparam writer_cfg_t WORDS_CFG = '{
      ctrl_base: 24'h7F_F800,
      ring_base: 24'h7F_FC00,
      ring_blocks: 9'd1,
      poll_interval: 16'd1,
      irq_pulse_cycles: 8'd255,
      flush_timeout: 32'd0,
      block_type: BLOCK_TYPE_PSD,
      max_record_words: REC_LEN_W'(PAYLOAD_WORDS),
      stream_source: 1'b0
  };
`else
  localparam writer_cfg_t WORDS_CFG = '{
      ctrl_base: 24'h00_0040,
      ring_base: 24'h00_2000,
      ring_blocks: 9'd4,
      poll_interval: 16'd40,
      irq_pulse_cycles: 8'd3,
      flush_timeout: 32'd900,
      block_type: BLOCK_TYPE_WAVE,
      max_record_words: REC_LEN_W'(133),
      stream_source: 1'b0
  };
`endif

  `include "words_env.svh"

endpackage
