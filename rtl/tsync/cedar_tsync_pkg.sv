// cedar_tsync_pkg: definitions of the timestamp synchronizer: configuration struct and default,
// local and mission time types, pulse classes, lock states, record layout, flag bits and
// register addresses. The specification's timestamp synchronizer chapter explains each field.
package cedar_tsync_pkg;

  localparam int unsigned MEM_ADDR_W = cedar_pkg::MEM_ADDR_W;

  // One configuration struct for the block; the top takes it as its only value parameter.
  typedef struct packed {
    logic [MEM_ADDR_W-1:0] ctrl_base;          // +0 producer index, +1 consumer index
    logic [MEM_ADDR_W-1:0] ring_base;          // multiple of 1024
    logic [8:0]            ring_blocks;        // power of two, 1..256
    logic [15:0]           poll_interval;      // cycles between consumer-index reads, >= 1
    logic [7:0]            irq_pulse_cycles;   // interrupt pulse length, 1..255
    logic [31:0]           flush_timeout;      // sample periods; 0 disables
    logic [15:0]           filter_width;       // reset value of FILTER_WIDTH, 1..65535 cycles
    logic [31:0]           expected_period;    // reset value of EXPECTED, cycles
    logic [31:0]           tolerance;          // reset value of TOLERANCE, cycles
    logic [7:0]            lock_count;         // reset value of LOCK.N, 1..255
    logic [7:0]            loss_count;         // reset value of LOCK.M, 1..255
    logic [4:0]            fraction_sub_bits;  // accumulator bits below the fraction, 8..26
  } tsync_cfg_t;

  localparam tsync_cfg_t TSYNC_CFG_DEFAULT = '{
      ctrl_base: 24'h00_0070,
      ring_base: 24'h01_0000,
      ring_blocks: 9'd4,
      poll_interval: 16'd256,
      irq_pulse_cycles: 8'd16,
      flush_timeout: 32'd0,
      filter_width: 16'd40,
      expected_period: 32'd400_000_000,
      tolerance: 32'd400_000,
      lock_count: 8'd4,
      loss_count: 8'd8,
      fraction_sub_bits: 5'd26
  };

  // ---------------------------------------------------------------------------------------
  // Local time: {n, p} read as one count of cycles since reset release
  // ---------------------------------------------------------------------------------------
  localparam int unsigned PHASE_W = cedar_pkg::SLOT_W;
  localparam int unsigned LT_W = cedar_pkg::TS_W + PHASE_W;
  localparam int unsigned LT_LOW_W = 32;
  localparam int unsigned LT_HIGH_W = LT_W - LT_LOW_W;
  typedef logic [LT_W-1:0] local_time_t;

  // Legal window settings, for F = fraction_sub_bits: the step 2^(32+F) / period fits 32 bits
  // for any period above 2^F, which every period of the window exceeds, and expected +
  // tolerance stays below 2^32.
  localparam int unsigned TOLERANCE_W = 24;
  localparam int unsigned SUB_BITS_MIN = 8;
  localparam int unsigned SUB_BITS_MAX = 26;
  localparam logic [31:0] EXPECTED_MAX = 32'hFF00_0000;

  function automatic logic [31:0] expected_min(input logic [4:0] sub_bits);
    return 32'd1 << (sub_bits + 5'd1);
  endfunction

  // Tolerance limit: below 2^24 and below 2^(F-1), so that lo stays above 2^F.
  function automatic logic [31:0] tolerance_limit(input logic [4:0] sub_bits);
    return (sub_bits >= 5'(TOLERANCE_W + 1)) ? (32'd1 << TOLERANCE_W) : (32'd1 << (sub_bits - 5'd1));
  endfunction
  localparam int unsigned WIDTH_W = 16;
  localparam int unsigned RUN_W = 8;

  // ---------------------------------------------------------------------------------------
  // Mission time and the fraction accumulator (units of 2^-58 s)
  // ---------------------------------------------------------------------------------------
  typedef struct packed {
    logic [31:0] seconds;
    logic [31:0] fraction;
  } mission_time_t;

  // The accumulator counts units of 2^-(32+F) s: a 32-bit low half and a high half of F - 32
  // + 32 + 2 bits (the rest of the fraction and 2 integer bits).
  localparam int unsigned ACC_LOW_W = 32;
  localparam int unsigned DIV_ITERATIONS = 32;
  localparam logic [31:0] FRACTION_MAX = 32'hFFFF_FFFF;

  // The step for a period: floor(2^(32+F) / period).
  function automatic logic [31:0] step_of(input logic [31:0] period, input logic [4:0] sub_bits);
    return 32'((64'd1 << (32 + int'(sub_bits))) / 64'(period));
  endfunction

  // ---------------------------------------------------------------------------------------
  // Pulse classes and lock states
  // ---------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    CLASS_FIRST   = 2'd0,
    CLASS_GOOD    = 2'd1,
    CLASS_EARLY   = 2'd2,
    CLASS_MISSING = 2'd3
  } pulse_class_e;

  typedef enum logic [1:0] {
    LOCK_SEARCH   = 2'd0,
    LOCK_TRACK    = 2'd1,
    LOCK_LOCKED   = 2'd2,
    LOCK_HOLDOVER = 2'd3
  } lock_state_e;

  // One pulse event, from the lock unit to the mission time and the record source.
  typedef struct packed {
    pulse_class_e class_id;
    local_time_t  run_time;  // R: run start (real) or expected time (generated)
    logic [31:0]  period;
    lock_state_e  state;     // after the pulse
    logic         holdover;  // after the pulse
  } pulse_event_t;

  // ---------------------------------------------------------------------------------------
  // Time-correlation record
  // ---------------------------------------------------------------------------------------
  localparam int unsigned RECORD_WORDS = 4;
  localparam int unsigned FLAG_GOOD = 0;
  localparam int unsigned FLAG_EARLY = 1;
  localparam int unsigned FLAG_GENERATED = 2;
  localparam int unsigned FLAG_FIRST = 3;
  localparam int unsigned FLAG_LOADED = 4;
  localparam int unsigned FLAG_LOCKED = 5;
  localparam int unsigned FLAG_HOLDOVER = 6;
  localparam int unsigned FLAG_GAP = 7;
  localparam int unsigned DROP_COUNT_W = cedar_pkg::GAP_COUNT_W;

  // Word 2 of a record.
  typedef struct packed {
    logic [7:0]         flags;
    logic [1:0]         zero_high;
    lock_state_e        state;
    logic [1:0]         zero_low;
    logic [PHASE_W-1:0] phase;
    logic [15:0]        ts_high;
  } rec_word2_t;

  // Everything the registers show of the last pulse, and the record's four words.
  typedef struct packed {
    logic [31:0] seconds;
    logic [31:0] ts_low;
    rec_word2_t  word2;
    logic [31:0] period;
  } pulse_info_t;

  // ---------------------------------------------------------------------------------------
  // Registers (word addresses of the register port)
  // ---------------------------------------------------------------------------------------
  localparam logic [7:0] REG_CTRL = 8'h01;
  localparam logic [7:0] REG_CMD = 8'h02;
  localparam logic [7:0] REG_FILTER_WIDTH = 8'h03;
  localparam logic [7:0] REG_EXPECTED = 8'h04;
  localparam logic [7:0] REG_TOLERANCE = 8'h05;
  localparam logic [7:0] REG_LOCK = 8'h06;
  localparam logic [7:0] REG_SECONDS_NEXT = 8'h07;
  localparam logic [7:0] REG_STATUS = 8'h08;
  localparam logic [7:0] REG_PULSE_LT_LO = 8'h09;
  localparam logic [7:0] REG_PULSE_LT_HI = 8'h0A;
  localparam logic [7:0] REG_PULSE_PERIOD = 8'h0B;
  localparam logic [7:0] REG_PULSE_SECONDS = 8'h0C;
  localparam logic [7:0] REG_MT_SECONDS = 8'h0D;
  localparam logic [7:0] REG_MT_FRACTION = 8'h0E;
  localparam logic [7:0] REG_STEP = 8'h0F;
  localparam logic [7:0] REG_CNT_GOOD = 8'h10;
  localparam logic [7:0] REG_CNT_EARLY = 8'h11;
  localparam logic [7:0] REG_CNT_MISSING = 8'h12;
  localparam logic [7:0] REG_CNT_GLITCH = 8'h13;
  localparam logic [7:0] REG_CNT_DROPPED = 8'h14;
  localparam logic [7:0] REG_CNT_BLOCKS = 8'h15;
  localparam int unsigned CTRL_FALLING = 0;
  localparam int unsigned CTRL_PULSE_IRQ = 1;
  localparam int unsigned CMD_FLUSH = 0;
  localparam int unsigned CMD_RESYNC = 1;

  // The window in use: expected, lo = expected - tolerance, hi = expected + tolerance.
  typedef struct packed {
    logic [31:0] expected;
    logic [31:0] lo;
    logic [31:0] hi;
  } window_t;

  // Block-writer settings of this block.
  // verilator lint_off UNUSEDSIGNAL  // the filter, window and lock fields are not the writer's
  function automatic cedar_pkg::writer_cfg_t tsync_writer_cfg(input tsync_cfg_t cfg);
    // verilator lint_on UNUSEDSIGNAL
    cedar_pkg::writer_cfg_t writer_cfg;
    writer_cfg.ctrl_base        = cfg.ctrl_base;
    writer_cfg.ring_base        = cfg.ring_base;
    writer_cfg.ring_blocks      = cfg.ring_blocks;
    writer_cfg.poll_interval    = cfg.poll_interval;
    writer_cfg.irq_pulse_cycles = cfg.irq_pulse_cycles;
    writer_cfg.flush_timeout    = cfg.flush_timeout;
    writer_cfg.block_type       = cedar_pkg::BLOCK_TYPE_TSYNC;
    writer_cfg.max_record_words = cedar_pkg::REC_LEN_W'(RECORD_WORDS);
    writer_cfg.stream_source    = 1'b0;
    return writer_cfg;
  endfunction

endpackage
