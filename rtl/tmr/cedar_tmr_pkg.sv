// cedar_tmr_pkg: definitions of the triple-redundant configuration store: its configuration
// struct and default, register addresses, the injection key and the layouts of the block's
// triplicated state. The specification's configuration store chapter explains each field.
package cedar_tmr_pkg;

  localparam int unsigned MAX_WORDS = 128;
  localparam int unsigned WORD_W = 32;
  localparam int unsigned WORD_ADDR_W = 7;  // store word address, 0..MAX_WORDS-1
  localparam int unsigned INTERVAL_W = 24;
  localparam int unsigned COPIES = 3;
  localparam int unsigned COUNT_W = 32;

  // One configuration struct for the block; the top takes it as its only value parameter.
  typedef struct packed {
    logic [7:0]                       words;                 // 1..128
    logic [INTERVAL_W-1:0]            scrub_interval_reset;  // cycles per step; 0: off
    logic [MAX_WORDS-1:0][WORD_W-1:0] reset_image;           // word w after reset
  } tmr_cfg_t;

  localparam tmr_cfg_t TMR_CFG_DEFAULT = '{
      words: 8'd64,
      scrub_interval_reset: 24'd256,
      reset_image: '0
  };

  // ---------------------------------------------------------------------------------------
  // Register map (word addresses inside the block)
  // ---------------------------------------------------------------------------------------
  localparam logic [7:0] REG_PARAMS = 8'h01;
  localparam logic [7:0] REG_SCRUB_INTERVAL = 8'h02;
  localparam logic [7:0] REG_IRQ_MASK = 8'h03;
  localparam logic [7:0] REG_IRQ_STATUS = 8'h04;
  localparam logic [7:0] REG_STATUS = 8'h05;
  localparam logic [7:0] REG_CORRECTIONS_0 = 8'h06;
  localparam logic [7:0] REG_CORRECTIONS_1 = 8'h07;
  localparam logic [7:0] REG_CORRECTIONS_2 = 8'h08;
  localparam logic [7:0] REG_LAST_CORRECTION = 8'h09;
  localparam logic [7:0] REG_PASS_COUNT = 8'h0A;
  localparam logic [7:0] REG_PASS_CRC = 8'h0B;
  localparam logic [7:0] REG_INJ_KEY = 8'h0C;
  localparam logic [7:0] REG_INJ_MASK = 8'h0D;
  localparam logic [7:0] REG_INJ_FIRE = 8'h0E;
  // WORD[w] at REG_WORD_BASE + w: address bit 7 set, the low seven bits are the word address.
  localparam logic [7:0] REG_WORD_BASE = 8'h80;

  // Writing this to INJ_KEY arms the fault injector.
  localparam logic [31:0] TMR_INJECT_KEY = 32'hFA17_1EC7;

  typedef enum logic [1:0] {
    INJ_IDLE   = 2'd0,
    INJ_ARMED  = 2'd1,
    INJ_LOADED = 2'd2
  } inj_state_e;

  // INJ_FIRE write data.
  typedef struct packed {
    logic [21:0]            zero_high;
    logic [1:0]             copy;
    logic                   zero_mid;
    logic [WORD_ADDR_W-1:0] addr;
  } inj_fire_reg_t;

  // LAST_CORRECTION: bit 31 valid, 10:8 copies rewritten, 6:0 word address.
  typedef struct packed {
    logic                   valid;
    logic [COPIES-1:0]      copies;
    logic [WORD_ADDR_W-1:0] addr;
  } last_corr_t;

  // ---------------------------------------------------------------------------------------
  // Triplicated state: each struct is the contents of one cedar_tmr_state register
  // ---------------------------------------------------------------------------------------
  // Register port: the request taken in the setup cycle, executed in the next one.
  typedef struct packed {
    logic        captured;
    logic        write;
    logic [7:0]  addr;
    logic [31:0] wdata;
  } xfer_t;

  // Control registers, interrupt and injector.
  typedef struct packed {
    logic [INTERVAL_W-1:0] interval;
    logic                  irq_mask;
    logic                  irq_pending;
    inj_state_e            inj_state;
    logic [WORD_W-1:0]     inj_mask;
  } ctrl_t;

  // Scrubber walk: timer to the next step and the next word.
  typedef struct packed {
    logic [INTERVAL_W-1:0]  timer;
    logic [WORD_ADDR_W-1:0] addr;
  } walk_t;

  // The step of the previous cycle, for the counters and the CRC.
  typedef struct packed {
    logic                   valid;
    logic [WORD_ADDR_W-1:0] addr;
    logic [COPIES-1:0]      disagree;
    logic [WORD_W-1:0]      word;
  } stage_t;

  // The running pass.
  typedef struct packed {
    logic [31:0] crc;
    logic        dirty;
  } pass_t;

  // Status read by the register map.
  typedef struct packed {
    logic [COPIES-1:0][COUNT_W-1:0] corrections;
    last_corr_t                     last_corr;
    logic [COUNT_W-1:0]             pass_count;
    logic [31:0]                    pass_crc;
    logic                           pass_dirty;
  } status_t;

endpackage
