/* cedar_cmd_model: reference model of the cedar-daq command decoder, written from the
 * specification's command chapter. From a mailbox image, the configuration and the chip state
 * as the environment sees it, it gives the reply words, the status code and the side effect. */
#ifndef CEDAR_CMD_MODEL_H
#define CEDAR_CMD_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define CEDAR_MAILBOX_WORDS 16u
#define CEDAR_REPLY_WORDS 16u
#define CEDAR_MAX_ARGS (CEDAR_MAILBOX_WORDS - 1u)
#define CEDAR_CMD_SYNC 0xA5u
#define CEDAR_STATUS_REPLY_WORDS 9u
#define CEDAR_TS_MASK 0xFFFFFFFFFFFFull
#define CEDAR_SPI_FRAME_MASK 0xFFFFFFu
#define CEDAR_SPI_READ_BIT 15u

/* Opcodes. */
#define CEDAR_OP_ECHO 0x01u
#define CEDAR_OP_STREAM 0x02u
#define CEDAR_OP_SPI 0x03u
#define CEDAR_OP_COEF 0x04u
#define CEDAR_OP_RUN 0x05u
#define CEDAR_OP_STOP 0x06u
#define CEDAR_OP_STATUS 0x07u
#define CEDAR_OP_CHAN_CFG 0x08u
#define CEDAR_OP_REG 0x09u

/* Status codes. */
#define CEDAR_ST_OK 0x00u
#define CEDAR_ST_ERR_OPCODE 0x01u
#define CEDAR_ST_ERR_SYNC 0x02u
#define CEDAR_ST_ERR_LENGTH 0x03u
#define CEDAR_ST_ERR_ARGS 0x04u
#define CEDAR_ST_REFUSED_DEVICE 0x05u
#define CEDAR_ST_REFUSED_CHANNEL 0x06u
#define CEDAR_ST_REFUSED_BUSY 0x07u
#define CEDAR_ST_REG_SLVERR 0x08u
#define CEDAR_ST_REG_TIMEOUT 0x09u

/* Register access (opcode 0x09), argument word 1: write bit, block number and register. */
#define CEDAR_REG_WRITE_BIT 31u
#define CEDAR_REG_ADDR_MASK 0xFFFu

/* Bits of the status reply's state word. */
#define CEDAR_STATE_RUNNING 0x1u
#define CEDAR_STATE_STREAMING 0x2u
#define CEDAR_STATE_PROTOCOL_ERROR 0x4u
#define CEDAR_STATE_RING_FULL 0x8u

/* Fields of the channel-configuration word (chan_cfg_t) that the bank takes. */
#define CEDAR_CHAN_CFG_FIELDS 0xFF3FFFF3u

/* Status counters. */
typedef enum {
  CEDAR_CNT_SAMPLES = 0,
  CEDAR_CNT_RECORDS = 1,
  CEDAR_CNT_DROPS = 2,
  CEDAR_CNT_BLOCKS = 3,
  CEDAR_CNT_CMD_ERRORS = 4,
  CEDAR_CNT_OVERRUNS = 5,
  CEDAR_CNT_PROTO_ERRORS = 6,
  CEDAR_CNT_COUNT = 7
} cedar_cmd_counter_t;

/* Side effect of a command on the rest of the chip. */
typedef enum {
  CEDAR_FX_NONE = 0,
  CEDAR_FX_BANK_COEF = 1, /* coefficient bank write: channel, k1, k2, threshold */
  CEDAR_FX_BANK_CHAN = 2, /* channel-configuration bank write: channel, chan_cfg */
  CEDAR_FX_SPI = 3,       /* one SPI frame: spi_frame */
  CEDAR_FX_RUN = 4,       /* run raised */
  CEDAR_FX_STOP = 5,      /* run lowered, drain, flush */
  CEDAR_FX_STREAM = 6,    /* stream start with stream_blocks */
  CEDAR_FX_REG = 7        /* one register-port transfer: reg_write, reg_addr, reg_wdata */
} cedar_cmd_effect_t;

/* How the register port answered a transfer. */
typedef enum {
  CEDAR_REG_OK = 0,      /* ready with slverr low */
  CEDAR_REG_SLVERR = 1,  /* ready with slverr high */
  CEDAR_REG_TIMEOUT = 2  /* no ready within REG_TIMEOUT_CYCLES access cycles */
} cedar_reg_outcome_t;

typedef struct {
  unsigned channels; /* CFG.channels, 1..16 */
  uint8_t presel_adc;
  uint8_t presel_clk;
  uint8_t presel_dac;
} cedar_cmd_cfg_t;

/* Chip state as the command controller sees it when it executes a command. */
typedef struct {
  int running;        /* run flag driven by the controller */
  int streaming;      /* block writer in stream mode */
  int ring_full;      /* block writer waiting for a slot */
  int proto_seen;     /* sticky: a memory protocol error happened */
  uint64_t counters[CEDAR_CNT_COUNT]; /* samples 48 bit, the others 32 bit, saturating */
} cedar_cmd_state_t;

/* Values the environment reports while the command executes. */
typedef struct {
  uint64_t ts_run;   /* timestamp of the first running period after run */
  uint64_t ts_stop;  /* timestamp of the first stopped period after stop */
  uint64_t ts_apply; /* timestamp of the switching sample of a bank write */
  uint8_t spi_rdata; /* byte the addressed part returns on a read */
  cedar_reg_outcome_t reg_outcome; /* how the register port answered */
  uint32_t reg_rdata;              /* read data with ready, on a read */
} cedar_cmd_env_t;

typedef struct {
  uint8_t status;
  unsigned payload_words;               /* reply payload words */
  uint32_t reply[CEDAR_REPLY_WORDS];    /* [0] header, [1..payload_words] payload */
  cedar_cmd_effect_t effect;
  unsigned channel;                     /* bank writes: channel 0..15 */
  uint16_t k1;
  uint16_t k2;
  uint16_t threshold;                   /* 14 bits */
  uint32_t chan_cfg;                    /* chan_cfg_t word, reserved bits cleared */
  uint32_t spi_frame;                   /* 24-bit frame */
  uint32_t stream_blocks;               /* 0: until stop */
  int reg_write;                        /* register transfer: 1 write, 0 read */
  uint32_t reg_addr;                    /* 12 bits: block number 11:8, register 7:0 */
  uint32_t reg_wdata;
} cedar_cmd_result_t;

/* State after reset: not running, not streaming, every counter zero. */
void cedar_cmd_state_reset(cedar_cmd_state_t *state);

/* Saturating add of amount events to a status counter. */
void cedar_cmd_count(cedar_cmd_state_t *state, cedar_cmd_counter_t counter, uint64_t amount);

/* Argument words an opcode takes: 0..15; -1 for echo (any 0..15); -2 not assigned. */
int cedar_cmd_args(uint8_t opcode);

/* Command word from its fields, with the sync marker. */
uint32_t cedar_cmd_word(uint8_t tag, uint8_t args, uint8_t opcode);

/* The status reply's nine payload words for a state (the counter table's words 1 .. 9). */
void cedar_cmd_status_words(const cedar_cmd_state_t *state,
                            uint32_t words[CEDAR_STATUS_REPLY_WORDS]);

/* Decode and execute one command. Does not change the state. */
void cedar_cmd_decode(const cedar_cmd_cfg_t *cfg, const cedar_cmd_state_t *state,
                      const cedar_cmd_env_t *env, const uint32_t mailbox[CEDAR_MAILBOX_WORDS],
                      cedar_cmd_result_t *result);

/* The state after the command's reply: run flag, stream flag, command-error counter. */
void cedar_cmd_commit(cedar_cmd_state_t *state, const cedar_cmd_result_t *result);

#ifdef __cplusplus
}
#endif

#endif
