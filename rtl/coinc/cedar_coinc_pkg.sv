// cedar_coinc_pkg: definitions of the coincidence trigger: its configuration struct and
// default, register addresses, settings types, the period token of the pipeline and the
// coincidence-record layout. The specification's coincidence trigger chapter explains each.
package cedar_coinc_pkg;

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
    logic [5:0]            fifo_depth;        // record FIFO: 8, 16 or 32 records
  } coinc_cfg_t;

  localparam coinc_cfg_t COINC_CFG_DEFAULT = '{
      channels: 5'd16,
      ctrl_base: 24'h00_0040,
      ring_base: 24'h00_8000,
      ring_blocks: 9'd8,
      poll_interval: 16'd256,
      irq_pulse_cycles: 8'd16,
      flush_timeout: 32'd0,
      fifo_depth: 6'd16
  };

  // ---------------------------------------------------------------------------------------
  // Channels, terms and settings
  // ---------------------------------------------------------------------------------------
  localparam int unsigned MAX_CHANNELS = cedar_pkg::MAX_CHANNELS;
  localparam int unsigned SAMPLE_W = cedar_pkg::SAMPLE_W;
  localparam int unsigned TERMS = 4;
  localparam int unsigned TERM_W = 2;
  localparam int unsigned MULT_W = 5;  // M: 1..16, and a count of 0..16 gated channels
  localparam int unsigned GATE_W = 7;  // G as written: 1..64
  localparam int unsigned GATE_CNT_W = 6;  // periods left in a gate: 0..63
  localparam int unsigned PRESCALE_W = 16;  // N: 1..65535
  localparam int unsigned COUNT_W = 32;  // every counter of the register map
  localparam int unsigned DROP_COUNT_W = cedar_pkg::GAP_COUNT_W;
  localparam logic [GATE_W-1:0] GATE_MAX = 7'd64;
  localparam logic [MULT_W-1:0] MULT_MAX = 5'd16;
  localparam logic [SAMPLE_W-1:0] SAMPLE_MAX = cedar_pkg::SAMPLE_FULL_SCALE;

  typedef logic [MAX_CHANNELS-1:0] chan_mask_t;
  typedef logic [TERMS-1:0] term_mask_t;

  // CH_LEVEL as written: level, hysteresis, polarity.
  typedef struct packed {
    logic                negative;
    logic [SAMPLE_W-1:0] hyst;
    logic [SAMPLE_W-1:0] level;
  } ch_level_t;

  // Active discriminator setting: the re-arm level is V - H or V + H, clamped, prepared when
  // the set is loaded so that the discriminator compares only.
  typedef struct packed {
    logic                negative;
    logic [SAMPLE_W-1:0] level;
    logic [SAMPLE_W-1:0] rearm;
  } disc_set_t;

  // One term, as written and as active.
  typedef struct packed {
    chan_mask_t            require;
    chan_mask_t            veto;
    logic [MULT_W-1:0]     mult;
    logic                  enable;
    logic [PRESCALE_W-1:0] prescale;
  } term_set_t;

  localparam ch_level_t CH_LEVEL_RESET = '{negative: 1'b0, hyst: 14'd16, level: 14'h3FFF};
  localparam logic [GATE_W-1:0] CH_GATE_RESET = 7'd4;
  localparam term_set_t TERM_RESET = '{
      require: '0,
      veto: '0,
      mult: 5'd1,
      enable: 1'b0,
      prescale: 16'd1
  };
  localparam logic [COUNT_W-1:0] RATE_GATE_RESET = 32'd100_000_000;

  // The token of one sample period as it moves down the pipeline: valid for one cycle per
  // period at each stage.
  typedef struct packed {
    logic                  valid;
    logic                  gate_start;  // first period of a rate gate
    cedar_pkg::timestamp_t ts;
  } period_t;

  // ---------------------------------------------------------------------------------------
  // Register map (word addresses)
  // ---------------------------------------------------------------------------------------
  localparam int unsigned REG_ADDR_W = cedar_pkg::REG_ADDR_W;
  localparam logic [REG_ADDR_W-1:0] REG_ID = 8'h00;
  localparam logic [REG_ADDR_W-1:0] REG_CMD = 8'h01;
  localparam logic [REG_ADDR_W-1:0] REG_RATE_GATE = 8'h02;
  localparam logic [REG_ADDR_W-1:0] REG_STATUS = 8'h03;
  localparam logic [REG_ADDR_W-1:0] REG_GATE_SEQ = 8'h04;
  localparam logic [REG_ADDR_W-1:0] REG_GATE_PERIODS = 8'h05;
  localparam logic [REG_ADDR_W-1:0] REG_TRIGGERS = 8'h06;
  localparam logic [REG_ADDR_W-1:0] REG_DROPPED = 8'h07;
  localparam logic [REG_ADDR_W-1:0] REG_BLOCKS = 8'h08;
  // Term t: 0x10 + 4t + field; latched trigger counts at 0x20 + t.
  localparam logic [REG_ADDR_W-1:0] REG_TERM_BASE = 8'h10;
  localparam logic [REG_ADDR_W-1:0] REG_TERM_COUNT_BASE = 8'h20;
  localparam logic [1:0] TERM_REQUIRE = 2'd0;
  localparam logic [1:0] TERM_VETO = 2'd1;
  localparam logic [1:0] TERM_CTRL = 2'd2;
  localparam logic [1:0] TERM_PRESCALE = 2'd3;
  // Channel c: 0x40 + c, 0x50 + c, 0x60 + c.
  localparam logic [REG_ADDR_W-1:0] REG_CH_LEVEL_BASE = 8'h40;
  localparam logic [REG_ADDR_W-1:0] REG_CH_GATE_BASE = 8'h50;
  localparam logic [REG_ADDR_W-1:0] REG_CH_HITS_BASE = 8'h60;
  localparam int unsigned CMD_RESTART_BIT = 0;
  localparam int unsigned CMD_FLUSH_BIT = 1;
  localparam int unsigned CTRL_ENABLE_BIT = 0;
  localparam int unsigned CTRL_MULT_LSB = 8;
  localparam int unsigned LEVEL_NEG_BIT = 31;
  localparam int unsigned LEVEL_HYST_LSB = 16;
  localparam int unsigned STATUS_RING_FULL_BIT = 0;
  localparam int unsigned STATUS_FLUSH_BIT = 1;
  localparam int unsigned STATUS_EMPTY_BIT = 2;

  // ---------------------------------------------------------------------------------------
  // Coincidence record
  // ---------------------------------------------------------------------------------------
  localparam int unsigned RECORD_WORDS = 3;
  localparam int unsigned WORD_IDX_W = 2;

  // What the trigger stage pushes into the record FIFO for one triggering period.
  typedef struct packed {
    logic [DROP_COUNT_W-1:0] drops;      // records dropped just before this one
    term_mask_t              triggered;
    term_mask_t              fired;
    chan_mask_t              hits;
    chan_mask_t              gated;
    cedar_pkg::timestamp_t   ts;
  } coinc_entry_t;

  localparam int unsigned ENTRY_W = $bits(coinc_entry_t);

  // Word 0 of a record; word 1 is the timestamp's low half, word 2 {hits, gated}.
  typedef struct packed {
    term_mask_t  triggered;
    term_mask_t  fired;
    logic [6:0]  zero;
    logic        gap;
    logic [15:0] ts_high;
  } rec_word0_t;

  // The block writer of this block: coincidence records of three words, no stream source.
  // verilator lint_off UNUSEDSIGNAL
  function automatic cedar_pkg::writer_cfg_t coinc_writer_cfg(input coinc_cfg_t cfg);
    // verilator lint_on UNUSEDSIGNAL
    cedar_pkg::writer_cfg_t writer_cfg;
    writer_cfg.ctrl_base        = cfg.ctrl_base;
    writer_cfg.ring_base        = cfg.ring_base;
    writer_cfg.ring_blocks      = cfg.ring_blocks;
    writer_cfg.poll_interval    = cfg.poll_interval;
    writer_cfg.irq_pulse_cycles = cfg.irq_pulse_cycles;
    writer_cfg.flush_timeout    = cfg.flush_timeout;
    writer_cfg.block_type       = cedar_pkg::BLOCK_TYPE_COINC;
    writer_cfg.max_record_words = cedar_pkg::REC_LEN_W'(RECORD_WORDS);
    writer_cfg.stream_source    = 1'b0;
    return writer_cfg;
  endfunction

  // Cycles from the capture edge of a sample set to the rise of trigger_o, and the latency
  // in sample periods seen by a consumer that samples trigger_o at capture edges.
  localparam int unsigned TRIGGER_RISE_CYCLES = 5;
  localparam int unsigned TRIGGER_LATENCY_PERIODS = 2;
  localparam int unsigned TRIGGER_HIGH_CYCLES = 4;

endpackage
