/* cedar_cmd_model: reference model of the cedar-daq command decoder (see the header). The
 * validation order, reply layouts and refusals follow the specification's command chapter. */
#include "cedar_cmd_model.h"

#include <string.h>

#define COUNTER32_MAX 0xFFFFFFFFull
#define COUNTER48_MAX 0xFFFFFFFFFFFFull
#define K_MASK 0xFFFFu
#define THRESHOLD_MASK 0x3FFFu
#define CHANNEL_MASK 0xFu

void cedar_cmd_state_reset(cedar_cmd_state_t *state) {
  memset(state, 0, sizeof(*state));
}

void cedar_cmd_count(cedar_cmd_state_t *state, cedar_cmd_counter_t counter, uint64_t amount) {
  uint64_t limit = counter == CEDAR_CNT_SAMPLES ? COUNTER48_MAX : COUNTER32_MAX;
  uint64_t value = state->counters[counter];
  if (counter == CEDAR_CNT_PROTO_ERRORS && amount > 0) state->proto_seen = 1;
  value = amount > limit - value ? limit : value + amount;
  state->counters[counter] = value;
}

int cedar_cmd_args(uint8_t opcode) {
  switch (opcode) {
    case CEDAR_OP_ECHO: return -1;
    case CEDAR_OP_STREAM: return 1;
    case CEDAR_OP_SPI: return 1;
    case CEDAR_OP_COEF: return 4;
    case CEDAR_OP_RUN: return 0;
    case CEDAR_OP_STOP: return 0;
    case CEDAR_OP_STATUS: return 0;
    case CEDAR_OP_CHAN_CFG: return 2;
    case CEDAR_OP_REG: return 2;
    default: return -2;
  }
}

uint32_t cedar_cmd_word(uint8_t tag, uint8_t args, uint8_t opcode) {
  return (CEDAR_CMD_SYNC << 24) | ((uint32_t)tag << 16) | ((uint32_t)args << 8) | opcode;
}

static void put_ts(cedar_cmd_result_t *result, uint64_t ts) {
  result->reply[1] = (uint32_t)(ts & 0xFFFFFFFFull);
  result->reply[2] = (uint32_t)((ts >> 32) & 0xFFFFu);
  result->payload_words = 2;
}

void cedar_cmd_status_words(const cedar_cmd_state_t *state,
                            uint32_t words[CEDAR_STATUS_REPLY_WORDS]) {
  const uint64_t *counters = state->counters;
  uint32_t flags = 0;
  if (state->running) flags |= CEDAR_STATE_RUNNING;
  if (state->streaming) flags |= CEDAR_STATE_STREAMING;
  if (state->proto_seen) flags |= CEDAR_STATE_PROTOCOL_ERROR;
  if (state->ring_full) flags |= CEDAR_STATE_RING_FULL;
  words[0] = (uint32_t)(counters[CEDAR_CNT_SAMPLES] & 0xFFFFFFFFull);
  words[1] = (uint32_t)((counters[CEDAR_CNT_SAMPLES] >> 32) & 0xFFFFu);
  words[2] = (uint32_t)counters[CEDAR_CNT_RECORDS];
  words[3] = (uint32_t)counters[CEDAR_CNT_DROPS];
  words[4] = (uint32_t)counters[CEDAR_CNT_BLOCKS];
  words[5] = (uint32_t)counters[CEDAR_CNT_CMD_ERRORS];
  words[6] = (uint32_t)counters[CEDAR_CNT_OVERRUNS];
  words[7] = (uint32_t)counters[CEDAR_CNT_PROTO_ERRORS];
  words[8] = flags;
}

void cedar_cmd_decode(const cedar_cmd_cfg_t *cfg, const cedar_cmd_state_t *state,
                      const cedar_cmd_env_t *env, const uint32_t mailbox[CEDAR_MAILBOX_WORDS],
                      cedar_cmd_result_t *result) {
  uint32_t word = mailbox[0];
  uint8_t sync = (uint8_t)(word >> 24);
  uint8_t tag = (uint8_t)(word >> 16);
  uint8_t args = (uint8_t)(word >> 8);
  uint8_t opcode = (uint8_t)word;
  int takes = cedar_cmd_args(opcode);
  unsigned index;

  memset(result, 0, sizeof(*result));
  result->effect = CEDAR_FX_NONE;
  result->status = CEDAR_ST_OK;

  /* Validation in the specification's order; the first failure gives the error reply. */
  if (sync != CEDAR_CMD_SYNC) {
    result->status = CEDAR_ST_ERR_SYNC;
  } else if (args > CEDAR_MAX_ARGS) {
    result->status = CEDAR_ST_ERR_LENGTH;
  } else if (takes == -2) {
    result->status = CEDAR_ST_ERR_OPCODE;
  } else if (takes >= 0 && args != (unsigned)takes) {
    result->status = CEDAR_ST_ERR_ARGS;
  }
  if (result->status != CEDAR_ST_OK) {
    result->payload_words = 1;
    result->reply[1] = word;
  } else {
    switch (opcode) {
      case CEDAR_OP_ECHO:
        for (index = 1; index <= args; index++) result->reply[index] = mailbox[index];
        result->payload_words = args;
        break;
      case CEDAR_OP_STREAM:
        if (state->running || state->streaming) {
          result->status = CEDAR_ST_REFUSED_BUSY;
        } else {
          result->effect = CEDAR_FX_STREAM;
          result->stream_blocks = mailbox[1];
        }
        break;
      case CEDAR_OP_SPI: {
        uint32_t frame = mailbox[1] & CEDAR_SPI_FRAME_MASK;
        uint8_t presel = (uint8_t)(frame >> 16);
        if (presel != cfg->presel_adc && presel != cfg->presel_clk &&
            presel != cfg->presel_dac) {
          result->status = CEDAR_ST_REFUSED_DEVICE;
        } else {
          result->effect = CEDAR_FX_SPI;
          result->spi_frame = frame;
          if ((frame >> CEDAR_SPI_READ_BIT) & 1u) {
            result->reply[1] = env->spi_rdata;
            result->payload_words = 1;
          }
        }
        break;
      }
      case CEDAR_OP_COEF:
      case CEDAR_OP_CHAN_CFG:
        if (mailbox[1] >= cfg->channels) {
          result->status = CEDAR_ST_REFUSED_CHANNEL;
        } else {
          result->channel = mailbox[1] & CHANNEL_MASK;
          if (opcode == CEDAR_OP_COEF) {
            result->effect = CEDAR_FX_BANK_COEF;
            result->k1 = (uint16_t)(mailbox[2] & K_MASK);
            result->k2 = (uint16_t)(mailbox[3] & K_MASK);
            result->threshold = (uint16_t)(mailbox[4] & THRESHOLD_MASK);
          } else {
            result->effect = CEDAR_FX_BANK_CHAN;
            result->chan_cfg = mailbox[2] & CEDAR_CHAN_CFG_FIELDS;
          }
          put_ts(result, env->ts_apply);
        }
        break;
      case CEDAR_OP_RUN:
        if (state->streaming) {
          result->status = CEDAR_ST_REFUSED_BUSY;
        } else {
          result->effect = CEDAR_FX_RUN;
          put_ts(result, env->ts_run);
        }
        break;
      case CEDAR_OP_STOP:
        result->effect = CEDAR_FX_STOP;
        put_ts(result, env->ts_stop);
        break;
      case CEDAR_OP_STATUS:
        cedar_cmd_status_words(state, &result->reply[1]);
        result->payload_words = CEDAR_STATUS_REPLY_WORDS;
        break;
      case CEDAR_OP_REG:
        /* One transfer whatever its outcome; the outcome gives the status. */
        result->effect = CEDAR_FX_REG;
        result->reg_write = (int)((mailbox[1] >> CEDAR_REG_WRITE_BIT) & 1u);
        result->reg_addr = mailbox[1] & CEDAR_REG_ADDR_MASK;
        result->reg_wdata = mailbox[2];
        if (env->reg_outcome == CEDAR_REG_SLVERR) {
          result->status = CEDAR_ST_REG_SLVERR;
        } else if (env->reg_outcome == CEDAR_REG_TIMEOUT) {
          result->status = CEDAR_ST_REG_TIMEOUT;
        } else if (!result->reg_write) {
          result->reply[1] = env->reg_rdata;
          result->payload_words = 1;
        }
        break;
      default:
        break;
    }
    /* A refusal has no payload and no effect; a failed register access has no payload,
     * but its transfer took place. */
    if (result->status != CEDAR_ST_OK) {
      memset(result->reply, 0, sizeof(result->reply));
      result->payload_words = 0;
      if (result->effect != CEDAR_FX_REG) result->effect = CEDAR_FX_NONE;
    }
  }
  result->reply[0] = ((uint32_t)result->status << 24) | ((uint32_t)tag << 16) |
                     ((uint32_t)result->payload_words << 8) | opcode;
}

void cedar_cmd_commit(cedar_cmd_state_t *state, const cedar_cmd_result_t *result) {
  if (result->status != CEDAR_ST_OK) cedar_cmd_count(state, CEDAR_CNT_CMD_ERRORS, 1);
  if (result->effect == CEDAR_FX_RUN) state->running = 1;
  if (result->effect == CEDAR_FX_STOP) state->running = 0;
  if (result->effect == CEDAR_FX_STREAM) state->streaming = 1;
}
