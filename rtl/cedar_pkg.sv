// cedar_pkg: shared definitions of cedar-daq. Configuration struct and its default, memory
// request/response types, record and block layouts, command opcodes, status codes and the
// fixed-point formats of the channel datapath. The specification (doc/) explains each field.
package cedar_pkg;

  // ---------------------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------------------
  localparam int unsigned MAX_CHANNELS = 16;
  localparam int unsigned SLOTS_PER_DP = 4;
  localparam int unsigned MAX_DATAPATHS = MAX_CHANNELS / SLOTS_PER_DP;
  localparam int unsigned CHANNEL_W = 4;
  localparam int unsigned SLOT_W = 2;
  localparam int unsigned MEM_ADDR_W = 24;
  localparam int unsigned MEM_DATA_W = 32;

  // One configuration struct for the whole block; the top takes it as its only parameter.
  typedef struct packed {
    logic [4:0]            channels;          // 1..16
    logic [15:0]           sclk_div;          // even, 8..65534; SCLK = clk / sclk_div
    logic [MEM_ADDR_W-1:0] mailbox_base;      // 16 words written by flight software
    logic [MEM_ADDR_W-1:0] reply_base;        // 16 words written by the chip
    logic [MEM_ADDR_W-1:0] ctrl_base;         // +0 producer index, +1 consumer index
    logic [MEM_ADDR_W-1:0] ring_base;         // multiple of 1024
    logic [8:0]            ring_blocks;       // power of two, 1..256
    logic [10:0]           staging_depth;     // records: 128, 256, 512 or 1024
    logic [3:0]            merge_fifo_depth;  // records per datapath: 4 or 8
    logic [7:0]            presel_adc;        // preselection byte of the ADCs
    logic [7:0]            presel_clk;        // preselection byte of the clock manager
    logic [7:0]            presel_dac;        // preselection byte of the offset DAC
    logic [15:0]           poll_interval;     // cycles between consumer-index reads, >= 1
    logic [7:0]            irq_pulse_cycles;  // interrupt pulse length, 1..255
    logic [31:0]           flush_timeout;     // sample periods; 0 disables
    logic [15:0]           long_pulse_limit;  // samples above threshold, 2..65535
    logic [2:0]            max_reads;         // outstanding reads on the port, 1..4
  } cfg_t;

  localparam cfg_t CFG_DEFAULT = '{
      channels: 5'd16,
      sclk_div: 16'd100,
      mailbox_base: 24'h00_0000,
      reply_base: 24'h00_0010,
      ctrl_base: 24'h00_0020,
      ring_base: 24'h00_0400,
      ring_blocks: 9'd8,
      staging_depth: 11'd256,
      merge_fifo_depth: 4'd8,
      presel_adc: 8'h80,
      presel_clk: 8'h84,
      presel_dac: 8'h85,
      poll_interval: 16'd256,
      irq_pulse_cycles: 8'd16,
      flush_timeout: 32'd0,
      long_pulse_limit: 16'd4096,
      max_reads: 3'd4
  };

  // ---------------------------------------------------------------------------------------
  // Memory port
  // ---------------------------------------------------------------------------------------
  typedef struct packed {
    logic                  req;
    logic                  we;
    logic [MEM_ADDR_W-1:0] addr;
    logic [MEM_DATA_W-1:0] wdata;
  } mem_req_t;

  typedef struct packed {
    logic                  gnt;
    logic                  rvalid;
    logic [MEM_DATA_W-1:0] rdata;
  } mem_rsp_t;

  // cedar_daq's own masters on its arbiter; the arbiter takes any count as a parameter.
  localparam int unsigned ARB_MASTERS = 2;
  localparam int unsigned ARB_CMD = 0;  // command controller
  localparam int unsigned ARB_WRITER = 1;  // block writer
  localparam int unsigned MAX_READS_LIMIT = 4;

  // Control area offsets from ctrl_base.
  localparam logic [MEM_ADDR_W-1:0] PRODUCER_OFFSET = 24'd0;
  localparam logic [MEM_ADDR_W-1:0] CONSUMER_OFFSET = 24'd1;

  // ---------------------------------------------------------------------------------------
  // Samples, timestamps and datapath formats
  // ---------------------------------------------------------------------------------------
  localparam int unsigned SAMPLE_W = 14;
  localparam logic [SAMPLE_W-1:0] SAMPLE_FULL_SCALE = 14'h3FFF;
  localparam int unsigned TS_W = 48;
  localparam int unsigned FRAC_W = 12;  // fractional bits of baseline and filter states
  localparam int unsigned BASELINE_W = SAMPLE_W + FRAC_W;  // unsigned Q14.12
  localparam int unsigned DIFF_W = SAMPLE_W + 1;  // signed baseline-corrected difference
  localparam int unsigned FILT_W = DIFF_W + FRAC_W;  // signed Q15.12 filter value
  localparam int unsigned COEF_W = 16;  // k, unsigned Q0.16
  localparam int unsigned PEAK_FRAC_W = 10;
  localparam int unsigned PEAK_W = SAMPLE_W + PEAK_FRAC_W;  // unsigned Q14.10, rounded
  localparam int unsigned SHIFT_W = 4;
  localparam int unsigned HOLDOFF_W = 8;

  typedef logic [SAMPLE_W-1:0] sample_t;
  typedef logic [TS_W-1:0] timestamp_t;

  // Coefficient set of one channel: opcode 0x04.
  typedef struct packed {
    logic [COEF_W-1:0]   k1;
    logic [COEF_W-1:0]   k2;
    logic [SAMPLE_W-1:0] threshold;
  } coef_set_t;

  // Channel configuration: opcode 0x08, packed as in its argument word.
  typedef struct packed {
    logic [HOLDOFF_W-1:0] holdoff;   // word bits 31:24, samples
    logic [1:0]           rsvd_hi;   // word bits 23:22, ignored
    logic [SAMPLE_W-1:0]  guard;     // word bits 21:8, codes
    logic [SHIFT_W-1:0]   shift;     // word bits 7:4
    logic [1:0]           rsvd_lo;   // word bits 3:2, ignored
    logic                 negative;  // word bit 1: pulses go below the baseline
    logic                 enable;    // word bit 0: channel emits records
  } chan_cfg_t;

  // Active set of every channel after reset.
  localparam coef_set_t COEF_RESET = '{k1: 16'h4000, k2: 16'h4000, threshold: 14'd100};
  localparam chan_cfg_t CHAN_CFG_RESET = '{
      holdoff: 8'd32,
      rsvd_hi: 2'b00,
      guard: 14'd64,
      shift: 4'd6,
      rsvd_lo: 2'b00,
      negative: 1'b0,
      enable: 1'b1
  };

  // Write from the command controller into one channel's shadow bank.
  typedef enum logic {
    BANK_COEF = 1'b0,
    BANK_CHAN = 1'b1
  } bank_sel_e;

  typedef struct packed {
    logic [CHANNEL_W-1:0] channel;
    bank_sel_e            bank;
    coef_set_t            coef;     // used when bank is BANK_COEF
    chan_cfg_t            cfg;      // used when bank is BANK_CHAN
  } bank_wr_t;

  // What every sample carries through the baseline tracker and the IIR sections besides its
  // value (the peak detector keeps a subset).
  typedef struct packed {
    logic              tick;
    logic              valid;
    logic [SLOT_W-1:0] slot;
    logic              run;
    logic              over_range;
    logic              apply;
  } stage_sideband_t;

  // ---------------------------------------------------------------------------------------
  // Event records
  // ---------------------------------------------------------------------------------------
  localparam int unsigned FLAG_OVER_RANGE = 0;
  localparam int unsigned FLAG_LONG_PULSE = 1;
  localparam int unsigned FLAG_GAP = 2;

  // Record as emitted by a datapath and stored in staging: word 0 in bits 31:0, word 1
  // (timestamp of the maximum, low 32 bits) in bits 63:32.
  typedef struct packed {
    logic [31:0]          ts_low;
    logic [CHANNEL_W-1:0] channel;
    logic [3:0]           flags;
    logic [PEAK_W-1:0]    peak;
  } record_t;

  localparam int unsigned RECORD_W = $bits(record_t);
  localparam int unsigned GAP_COUNT_W = 16;

  // ---------------------------------------------------------------------------------------
  // Blocks
  // ---------------------------------------------------------------------------------------
  localparam int unsigned BLOCK_WORDS = 1024;
  localparam int unsigned HEADER_WORDS = 8;
  localparam int unsigned PAYLOAD_WORDS = BLOCK_WORDS - HEADER_WORDS;
  localparam int unsigned RECORDS_PER_BLOCK = PAYLOAD_WORDS / 2;
  localparam logic [15:0] BLOCK_MAGIC = 16'hCEDA;
  localparam logic [7:0] BLOCK_TYPE_EVENT = 8'h01;
  localparam logic [7:0] BLOCK_TYPE_STREAM = 8'h02;
  localparam int unsigned HDR_MAGIC = 0;
  localparam int unsigned HDR_SEQUENCE = 1;
  localparam int unsigned HDR_COUNT = 2;
  localparam int unsigned HDR_FLAGS = 3;
  localparam int unsigned HDR_DROPS = 4;
  localparam int unsigned HDR_TS_LOW = 5;
  localparam int unsigned HDR_TS_HIGH = 6;
  localparam int unsigned HDR_CRC = 7;
  localparam int unsigned BLK_FLAG_DROP = 0;
  localparam int unsigned BLK_FLAG_PADDED = 1;
  localparam int unsigned BLK_FLAG_STREAM = 2;
  localparam logic [31:0] PAD_WORD = 32'h0000_0000;
  // A block is closed once the current time is this many sample periods past its first
  // record, so every record timestamp lies within half the 32-bit range of the header's.
  localparam logic [TS_W-1:0] BLOCK_SPAN_LIMIT = 48'h0000_4000_0000;
  // A record older than this (current timestamp minus its ts_low, in sample periods) when it
  // reaches the head of staging is dropped and counted, so a block's first-record timestamp
  // is always rebuilt exactly from the record's low 32 bits.
  localparam logic [31:0] RECORD_AGE_LIMIT = 32'h4000_0000;
  localparam logic [31:0] CRC_POLY_REFLECTED = 32'hEDB8_8320;
  localparam logic [31:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam logic [31:0] CRC_XOR_OUT = 32'hFFFF_FFFF;

  // ---------------------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------------------
  localparam int unsigned MAILBOX_WORDS = 16;
  localparam int unsigned REPLY_WORDS = 16;
  localparam int unsigned MAX_ARGS = MAILBOX_WORDS - 1;
  localparam logic [7:0] CMD_SYNC = 8'hA5;

  typedef struct packed {
    logic [7:0] sync;
    logic [7:0] tag;
    logic [7:0] length;
    logic [7:0] opcode;
  } cmd_word_t;

  typedef struct packed {
    logic [7:0] status;
    logic [7:0] tag;
    logic [7:0] length;
    logic [7:0] opcode;
  } reply_word_t;

  typedef enum logic [7:0] {
    OP_ECHO = 8'h01,
    OP_STREAM = 8'h02,
    OP_SPI = 8'h03,
    OP_COEF = 8'h04,
    OP_RUN = 8'h05,
    OP_STOP = 8'h06,
    OP_STATUS = 8'h07,
    OP_CHAN_CFG = 8'h08,
    OP_REG = 8'h09
  } opcode_e;

  // Argument words each opcode takes (echo takes 0..MAX_ARGS).
  localparam logic [7:0] ARGS_STREAM = 8'd1;
  localparam logic [7:0] ARGS_SPI = 8'd1;
  localparam logic [7:0] ARGS_COEF = 8'd4;
  localparam logic [7:0] ARGS_RUN = 8'd0;
  localparam logic [7:0] ARGS_STOP = 8'd0;
  localparam logic [7:0] ARGS_STATUS = 8'd0;
  localparam logic [7:0] ARGS_CHAN_CFG = 8'd2;
  localparam logic [7:0] ARGS_REG = 8'd2;
  // Register-access argument word 1: bit 31 write, bits 11:8 block number, bits 7:0 register.
  localparam int unsigned REG_ARG_WRITE_BIT = 31;
  localparam int unsigned STATUS_REPLY_WORDS = 9;

  typedef enum logic [7:0] {
    ST_OK = 8'h00,
    ST_ERR_OPCODE = 8'h01,
    ST_ERR_SYNC = 8'h02,
    ST_ERR_LENGTH = 8'h03,
    ST_ERR_ARGS = 8'h04,
    ST_REFUSED_DEVICE = 8'h05,
    ST_REFUSED_CHANNEL = 8'h06,
    ST_REFUSED_BUSY = 8'h07,
    ST_REG_SLVERR = 8'h08,
    ST_REG_TIMEOUT = 8'h09
  } status_e;

  // Bits of the status reply's state word.
  localparam int unsigned STATE_RUNNING = 0;
  localparam int unsigned STATE_STREAMING = 1;
  localparam int unsigned STATE_PROTOCOL_ERROR = 2;
  localparam int unsigned STATE_RING_FULL = 3;

  // ---------------------------------------------------------------------------------------
  // SPI
  // ---------------------------------------------------------------------------------------
  localparam int unsigned SPI_FRAME_W = 24;
  localparam int unsigned SPI_READ_BIT = 15;  // bit 7 of the instruction byte
  localparam int unsigned SYNC_STAGES = 2;

  // ---------------------------------------------------------------------------------------
  // Register port of the companion blocks (APB-style) and cedar_daq's register master
  // ---------------------------------------------------------------------------------------
  localparam int unsigned REG_ADDR_W = 8;  // register word address inside one block
  localparam int unsigned REG_BLOCK_W = 4;  // block number, decoded by cedar_reg_decoder
  localparam int unsigned REG_BUS_ADDR_W = REG_BLOCK_W + REG_ADDR_W;
  localparam int unsigned REG_DATA_W = 32;
  // Cycles cedar_daq waits for ready after the access phase starts before it gives up.
  localparam int unsigned REG_TIMEOUT_CYCLES = 64;

  // Setup phase: sel high, enable low; access phase: sel and enable high until ready. A slave
  // decodes addr[REG_ADDR_W-1:0]; the decoder routes by the block number above it.
  typedef struct packed {
    logic                      sel;
    logic                      enable;
    logic                      write;
    logic [REG_BUS_ADDR_W-1:0] addr;
    logic [REG_DATA_W-1:0]     wdata;
  } reg_req_t;

  typedef struct packed {
    logic                  ready;
    logic [REG_DATA_W-1:0] rdata;
    logic                  slverr;
  } reg_rsp_t;

  // Register 0 of every companion: identity and version, read-only.
  localparam logic [REG_ADDR_W-1:0] REG_ID_ADDR = 8'h00;
  localparam logic [15:0] BLOCK_ID_MAGIC = 16'hCEDA;
  localparam logic [7:0] BLOCK_VERSION_1_0 = 8'h10;  // major in 7:4, minor in 3:0

  // Block types: the low byte of block-header word 0, and byte 1 of a companion's identity.
  localparam logic [7:0] BLOCK_TYPE_WAVE = 8'h03;
  localparam logic [7:0] BLOCK_TYPE_COINC = 8'h04;
  localparam logic [7:0] BLOCK_TYPE_PSD = 8'h05;
  localparam logic [7:0] BLOCK_TYPE_TSYNC = 8'h06;
  localparam logic [7:0] BLOCK_TYPE_TMR = 8'h07;  // identity only: the store writes no blocks

  // ---------------------------------------------------------------------------------------
  // Shared block writer: the settings of one instance (cedar_daq's come from its cfg_t)
  // ---------------------------------------------------------------------------------------
  localparam int unsigned REC_LEN_W = $clog2(PAYLOAD_WORDS + 1);

  typedef struct packed {
    logic [MEM_ADDR_W-1:0] ctrl_base;         // +0 producer index, +1 consumer index
    logic [MEM_ADDR_W-1:0] ring_base;         // multiple of 1024
    logic [8:0]            ring_blocks;       // power of two, 1..256
    logic [15:0]           poll_interval;     // cycles between consumer-index reads, >= 1
    logic [7:0]            irq_pulse_cycles;  // interrupt pulse length, 1..255
    logic [31:0]           flush_timeout;     // sample periods; 0 disables
    logic [7:0]            block_type;        // header word 0, bits 7:0, of record blocks
    logic [REC_LEN_W-1:0]  max_record_words;  // longest record the source sends, 1..1016
    logic                  stream_source;     // the counter source of stream mode is built
  } writer_cfg_t;

  // The writer needs only the ring and timing fields of cedar_daq's configuration.
  // verilator lint_off UNUSEDSIGNAL
  function automatic writer_cfg_t daq_writer_cfg(input cfg_t cfg);
    // verilator lint_on UNUSEDSIGNAL
    writer_cfg_t writer_cfg;
    writer_cfg.ctrl_base        = cfg.ctrl_base;
    writer_cfg.ring_base        = cfg.ring_base;
    writer_cfg.ring_blocks      = cfg.ring_blocks;
    writer_cfg.poll_interval    = cfg.poll_interval;
    writer_cfg.irq_pulse_cycles = cfg.irq_pulse_cycles;
    writer_cfg.flush_timeout    = cfg.flush_timeout;
    writer_cfg.block_type       = BLOCK_TYPE_EVENT;
    writer_cfg.max_record_words = REC_LEN_W'(RECORD_W / MEM_DATA_W);
    writer_cfg.stream_source    = 1'b1;
    return writer_cfg;
  endfunction

  // Upper bound, in cycles, from a sample on a datapath input to its record on the output.
  localparam int unsigned STAGE_CYCLES = 4;
  localparam int unsigned DP_LATENCY = 24;

endpackage
