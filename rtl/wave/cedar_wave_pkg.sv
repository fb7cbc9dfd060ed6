// cedar_wave_pkg: definitions of the waveform-window capture block: its configuration struct
// and default, register addresses, trace-record layout, flag and source bits, ring states.
// The specification's waveform-window capture chapter explains each field.
package cedar_wave_pkg;

  localparam int unsigned MEM_ADDR_W = cedar_pkg::MEM_ADDR_W;

  // One configuration struct for the block; the top takes it as its only value parameter.
  typedef struct packed {
    logic [4:0]            channels;          // 1..16
    logic [MEM_ADDR_W-1:0] ctrl_base;         // +0 producer index, +1 consumer index
    logic [MEM_ADDR_W-1:0] ring_base;         // multiple of 1024
    logic [8:0]            ring_blocks;       // power of two, 1..256
    logic [15:0]           poll_interval;     // cycles between consumer-index reads, >= 1
    logic [7:0]            irq_pulse_cycles;  // interrupt pulse length, 1..255
    logic [31:0]           flush_timeout;     // sample periods; 0 disables
    logic [9:0]            fifo_words;        // word FIFO depth: 256 or 512
  } wave_cfg_t;

  localparam wave_cfg_t WAVE_CFG_DEFAULT = '{
      channels: 5'd16,
      ctrl_base: 24'h00_0030,
      ring_base: 24'h00_4000,
      ring_blocks: 9'd8,
      poll_interval: 16'd256,
      irq_pulse_cycles: 8'd16,
      flush_timeout: 32'd0,
      fifo_words: 10'd256
  };

  // ---------------------------------------------------------------------------------------
  // History rings and windows
  // ---------------------------------------------------------------------------------------
  localparam int unsigned RING_ROWS = 256;
  localparam int unsigned ROW_ADDR_W = 8;
  localparam int unsigned WIN_W = 9;  // W: 1..256
  localparam int unsigned PRE_W = 8;  // P: 0..255
  localparam int unsigned LIVE_CNT_W = 9;  // rows written since a ring went live, 0..256
  localparam int unsigned LATENCY_W = 6;  // external trigger latency L: 0..63 periods
  localparam logic [WIN_W-1:0] WIN_MAX = 9'd256;

  // States of one ring, as reported in STATUS.
  typedef enum logic [1:0] {
    RING_FREE   = 2'd0,
    RING_LIVE   = 2'd1,
    RING_FROZEN = 2'd2,
    RING_READ   = 2'd3
  } ring_state_e;

  // Trigger sources: bit positions of the source field and of a source set.
  localparam int unsigned SRC_EXT = 0;
  localparam int unsigned SRC_SW = 1;
  localparam int unsigned SRC_SELF = 2;
  localparam int unsigned SRC_W = 3;

  // ---------------------------------------------------------------------------------------
  // Trace record
  // ---------------------------------------------------------------------------------------
  localparam int unsigned TRACE_HEADER_WORDS = 5;
  localparam int unsigned TRACE_MAX_WORDS = TRACE_HEADER_WORDS + RING_ROWS / 2;
  localparam int unsigned HDR_WORD_W = 3;  // index of a header word, 0..4
  // Flag bits of header word 0 (bits 27:24).
  localparam int unsigned TFLAG_LOST = 0;
  localparam int unsigned TFLAG_SHORT = 1;
  localparam int unsigned TFLAG_GAP = 2;
  localparam int unsigned LOST_COUNT_W = 16;
  // Cycles the block writer must have reported its ring full before a trace that does not fit
  // in the word FIFO is dropped: longer than the consumer-index read the writer makes when its
  // cached index merely looks full.
  localparam int unsigned RING_FULL_HOLD = 64;
  localparam int unsigned RING_FULL_CNT_W = 7;
  localparam int unsigned DROP_COUNT_W = 16;

  // Everything the readout needs of one window, fixed at its trigger decision.
  typedef struct packed {
    logic [ROW_ADDR_W-1:0]              start_addr;  // ring address of the first row S
    logic [PRE_W-1:0]                   pre_rows;    // P_a
    logic [WIN_W-1:0]                   rows;        // W_a
    cedar_pkg::timestamp_t              trig_ts;     // timestamp of the trigger row T
    logic [31:0]                        trig_num;    // accepted triggers before this one
    logic [SRC_W-1:0]                   sources;
    logic [cedar_pkg::MAX_CHANNELS-1:0] self_hits;
    logic [LOST_COUNT_W-1:0]            lost_count;  // triggers lost since the previous one
    logic                               short_pre;
    logic [cedar_pkg::MAX_CHANNELS-1:0] chan_mask;
  } window_t;

  // Header words 0, 2 and 4 of a trace record (words 1 and 3 are the timestamp's low half and
  // the trigger number).
  typedef struct packed {
    logic [cedar_pkg::CHANNEL_W-1:0]    channel;
    logic [3:0]                         flags;      // TFLAG_* bits
    logic [4:0]                         zero;
    logic [SRC_W-1:0]                   sources;
    logic [cedar_pkg::MAX_CHANNELS-1:0] self_hits;
  } hdr_word0_t;

  typedef struct packed {
    logic [LOST_COUNT_W-1:0] lost_count;
    logic [15:0]             ts_high;
  } hdr_word2_t;

  typedef struct packed {
    logic [6:0]       zero_high;
    logic [WIN_W-1:0] rows;
    logic [7:0]       zero_low;
    logic [PRE_W-1:0] pre_rows;
  } hdr_word4_t;

  localparam logic [HDR_WORD_W-1:0] HDR_WORD0 = 3'd0;
  localparam logic [HDR_WORD_W-1:0] HDR_WORD1 = 3'd1;
  localparam logic [HDR_WORD_W-1:0] HDR_WORD2 = 3'd2;
  localparam logic [HDR_WORD_W-1:0] HDR_WORD3 = 3'd3;
  localparam logic [HDR_WORD_W-1:0] HDR_WORD4 = 3'd4;

  // Side information of one record for the block writer's word stream, with its first word.
  typedef struct packed {
    logic [cedar_pkg::REC_LEN_W-1:0] len;
    cedar_pkg::timestamp_t           ts;
    logic [DROP_COUNT_W-1:0]         drops;
  } rec_info_t;

  // ---------------------------------------------------------------------------------------
  // Registers (word addresses of the register port)
  // ---------------------------------------------------------------------------------------
  localparam logic [7:0] REG_CTRL = 8'h01;
  localparam logic [7:0] REG_CMD = 8'h02;
  localparam logic [7:0] REG_WINDOW = 8'h03;
  localparam logic [7:0] REG_CHAN_MASK = 8'h04;
  localparam logic [7:0] REG_EXT_LATENCY = 8'h05;
  localparam logic [7:0] REG_SELF_MASK = 8'h06;
  localparam logic [7:0] REG_STATUS = 8'h07;
  localparam logic [7:0] REG_ACCEPTED = 8'h08;
  localparam logic [7:0] REG_LOST = 8'h09;
  localparam logic [7:0] REG_SHORT = 8'h0A;
  localparam logic [7:0] REG_TRACES = 8'h0B;
  localparam logic [7:0] REG_DROPPED = 8'h0C;
  localparam logic [7:0] REG_DEAD = 8'h0D;
  localparam logic [7:0] REG_BLOCKS = 8'h0E;
  localparam logic [7:0] REG_SELF_LEVEL = 8'h20;  // + channel
  // Layouts of the WINDOW and SELF_LEVEL registers (WINDOW is also header word 4's layout).
  typedef hdr_word4_t window_reg_t;

  typedef struct packed {
    logic                           negative;
    logic                           zero_high;
    logic [cedar_pkg::SAMPLE_W-1:0] hyst;
    logic [1:0]                     zero_low;
    logic [cedar_pkg::SAMPLE_W-1:0] level;
  } self_level_reg_t;

  // CTRL and CMD bits.
  localparam int unsigned CTRL_EXT_EN = 0;
  localparam int unsigned CTRL_SW_EN = 1;
  localparam int unsigned CTRL_SELF_EN = 2;
  localparam int unsigned CMD_SW_TRIGGER = 0;
  localparam int unsigned CMD_FLUSH = 1;
  // Reset values.
  localparam logic [PRE_W-1:0] PRE_RESET = 8'd64;
  localparam logic [WIN_W-1:0] WIN_RESET = 9'd256;
  localparam logic [cedar_pkg::SAMPLE_W-1:0] LEVEL_RESET = 14'h3FFF;
  localparam logic [cedar_pkg::SAMPLE_W-1:0] HYST_RESET = 14'd16;

  // Settings of one channel's self-trigger; the re-arm level is derived at the write so that
  // level, hysteresis, polarity and re-arm level change together.
  typedef struct packed {
    logic                           negative;
    logic [cedar_pkg::SAMPLE_W-1:0] level;
    logic [cedar_pkg::SAMPLE_W-1:0] hyst;
    logic [cedar_pkg::SAMPLE_W-1:0] rearm;     // V - H (positive) or V + H (negative), clamped
  } self_level_t;

  // The window and trigger settings that the row latch takes at each capture edge.
  typedef struct packed {
    logic [SRC_W-1:0]                   enables;
    logic [PRE_W-1:0]                   pre;
    logic [WIN_W-1:0]                   win;
    logic [WIN_W-1:0]                   post;       // W - P, derived at the write
    logic [LATENCY_W-1:0]               latency;
    logic [cedar_pkg::MAX_CHANNELS-1:0] chan_mask;
    logic [cedar_pkg::MAX_CHANNELS-1:0] self_mask;
  } settings_t;

  // Block-writer settings of this block.
  // verilator lint_off UNUSEDSIGNAL  // channels and fifo_words are not the writer's
  function automatic cedar_pkg::writer_cfg_t wave_writer_cfg(input wave_cfg_t cfg);
    // verilator lint_on UNUSEDSIGNAL
    cedar_pkg::writer_cfg_t writer_cfg;
    writer_cfg.ctrl_base        = cfg.ctrl_base;
    writer_cfg.ring_base        = cfg.ring_base;
    writer_cfg.ring_blocks      = cfg.ring_blocks;
    writer_cfg.poll_interval    = cfg.poll_interval;
    writer_cfg.irq_pulse_cycles = cfg.irq_pulse_cycles;
    writer_cfg.flush_timeout    = cfg.flush_timeout;
    writer_cfg.block_type       = cedar_pkg::BLOCK_TYPE_WAVE;
    writer_cfg.max_record_words = cedar_pkg::REC_LEN_W'(TRACE_MAX_WORDS);
    writer_cfg.stream_source    = 1'b0;
    return writer_cfg;
  endfunction

endpackage
