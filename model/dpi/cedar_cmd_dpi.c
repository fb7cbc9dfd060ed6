/* cedar_cmd_dpi: DPI-C glue of the command-decoder reference model for the testbenches.
 *
 * One model instance per simulation: configuration, the chip state as the testbench sees
 * it, a mailbox image and the last decoded result. SystemVerilog import declarations:
 *
 *   import "DPI-C" function void cedar_cmd_dpi_init(input int unsigned channels,
 *       input byte unsigned presel_adc, input byte unsigned presel_clk,
 *       input byte unsigned presel_dac);
 *     Configuration, and the state after reset.
 *   import "DPI-C" function void cedar_cmd_dpi_reset();
 *     State after a reset of the chip: not running, not streaming, counters zero.
 *   import "DPI-C" function void cedar_cmd_dpi_count(input int unsigned counter,
 *       input longint unsigned amount);
 *     Saturating add to a status counter: 0 samples processed, 1 records emitted,
 *     2 records dropped, 3 blocks exposed, 4 command errors, 5 doorbell overruns,
 *     6 memory protocol errors (also sets the sticky state bit).
 *   import "DPI-C" function longint unsigned cedar_cmd_dpi_counter(input int unsigned counter);
 *   import "DPI-C" function void cedar_cmd_dpi_set_counter(input int unsigned counter,
 *       input longint unsigned value);
 *     Sets a status counter to a value (a testbench's preset of the chip's counter), held to
 *     the counter's width; the sticky protocol-error bit is left as it was.
 *   import "DPI-C" function void cedar_cmd_dpi_set_flags(input int unsigned streaming,
 *       input int unsigned ring_full);
 *     Block-writer state as it is while the next command executes.
 *   import "DPI-C" function int unsigned cedar_cmd_dpi_running();
 *   import "DPI-C" function int unsigned cedar_cmd_dpi_streaming();
 *   import "DPI-C" function void cedar_cmd_dpi_set_mailbox(input int unsigned index,
 *       input int unsigned word);
 *     Mailbox image word 0..15 (word 0 the command word).
 *   import "DPI-C" function void cedar_cmd_dpi_set_reg(input int unsigned outcome,
 *       input int unsigned rdata);
 *     How the register port answers the next register access: 0 ready, 1 ready with slave
 *     error, 2 no ready in time; rdata the read data with ready. Kept until set again.
 *   import "DPI-C" function int unsigned cedar_cmd_dpi_decode(input longint unsigned ts_run,
 *       input longint unsigned ts_stop, input longint unsigned ts_apply,
 *       input byte unsigned spi_rdata);
 *     Decodes the mailbox against the current state and the values the environment reported
 *     (run, stop and bank-apply timestamps, the byte the SPI part returns); returns the status
 *     code. The state is unchanged until cedar_cmd_dpi_commit().
 *   import "DPI-C" function int unsigned cedar_cmd_dpi_reply_words();
 *     Words of the last reply: header plus payload.
 *   import "DPI-C" function int unsigned cedar_cmd_dpi_reply(input int unsigned index);
 *     Reply word index (0 the header, 1.. the payload).
 *   import "DPI-C" function int unsigned cedar_cmd_dpi_effect();
 *     0 none, 1 coefficient bank write, 2 channel-configuration bank write, 3 SPI frame,
 *     4 run, 5 stop, 6 stream start, 7 register transfer.
 *   import "DPI-C" function int unsigned cedar_cmd_dpi_field(input int unsigned field);
 *     Effect arguments: 0 channel, 1 k1, 2 k2, 3 threshold, 4 chan_cfg word (reserved bits
 *     cleared), 5 SPI frame (24 bits), 6 stream block count, 7 register write (1) or read
 *     (0), 8 register address (12 bits), 9 register write data.
 *   import "DPI-C" function int unsigned cedar_cmd_dpi_status_word(input int unsigned index);
 *     Status reply payload word index (1 .. 9) of the current state, as a status command
 *     would reply now; the streaming and ring-full bits as last set. 0 for other indexes.
 *   import "DPI-C" function void cedar_cmd_dpi_commit();
 *     Applies the last result to the state: command-error counter, run and stream flags.
 */
#include "../cedar_cmd_model.h"

#ifdef __cplusplus
extern "C" {
#endif

static cedar_cmd_cfg_t model_cfg = {16u, 0x80u, 0x84u, 0x85u};
static cedar_cmd_state_t model_state;
static uint32_t model_mailbox[CEDAR_MAILBOX_WORDS];
static cedar_cmd_result_t model_result;
static cedar_reg_outcome_t model_reg_outcome = CEDAR_REG_OK;
static uint32_t model_reg_rdata;

void cedar_cmd_dpi_init(uint32_t channels, uint8_t presel_adc, uint8_t presel_clk,
                        uint8_t presel_dac) {
  unsigned index;
  model_cfg.channels = channels;
  model_cfg.presel_adc = presel_adc;
  model_cfg.presel_clk = presel_clk;
  model_cfg.presel_dac = presel_dac;
  cedar_cmd_state_reset(&model_state);
  for (index = 0; index < CEDAR_MAILBOX_WORDS; index++) model_mailbox[index] = 0;
}

void cedar_cmd_dpi_reset(void) { cedar_cmd_state_reset(&model_state); }

void cedar_cmd_dpi_count(uint32_t counter, uint64_t amount) {
  if (counter < CEDAR_CNT_COUNT) cedar_cmd_count(&model_state, (cedar_cmd_counter_t)counter, amount);
}

uint64_t cedar_cmd_dpi_counter(uint32_t counter) {
  return counter < CEDAR_CNT_COUNT ? model_state.counters[counter] : 0;
}

void cedar_cmd_dpi_set_counter(uint32_t counter, uint64_t value) {
  /* A preset moves the count only: the sticky protocol-error bit stays as it was. */
  int proto_seen = model_state.proto_seen;
  if (counter < CEDAR_CNT_COUNT) {
    model_state.counters[counter] = 0;
    cedar_cmd_count(&model_state, (cedar_cmd_counter_t)counter, value);
  }
  model_state.proto_seen = proto_seen;
}

void cedar_cmd_dpi_set_flags(uint32_t streaming, uint32_t ring_full) {
  model_state.streaming = streaming != 0;
  model_state.ring_full = ring_full != 0;
}

uint32_t cedar_cmd_dpi_running(void) { return (uint32_t)model_state.running; }

uint32_t cedar_cmd_dpi_streaming(void) { return (uint32_t)model_state.streaming; }

void cedar_cmd_dpi_set_mailbox(uint32_t index, uint32_t word) {
  if (index < CEDAR_MAILBOX_WORDS) model_mailbox[index] = word;
}

void cedar_cmd_dpi_set_reg(uint32_t outcome, uint32_t rdata) {
  model_reg_outcome = outcome == 1u   ? CEDAR_REG_SLVERR
                      : outcome == 2u ? CEDAR_REG_TIMEOUT
                                      : CEDAR_REG_OK;
  model_reg_rdata = rdata;
}

uint32_t cedar_cmd_dpi_decode(uint64_t ts_run, uint64_t ts_stop, uint64_t ts_apply,
                              uint8_t spi_rdata) {
  cedar_cmd_env_t env;
  env.ts_run = ts_run & CEDAR_TS_MASK;
  env.ts_stop = ts_stop & CEDAR_TS_MASK;
  env.ts_apply = ts_apply & CEDAR_TS_MASK;
  env.spi_rdata = spi_rdata;
  env.reg_outcome = model_reg_outcome;
  env.reg_rdata = model_reg_rdata;
  cedar_cmd_decode(&model_cfg, &model_state, &env, model_mailbox, &model_result);
  return model_result.status;
}

uint32_t cedar_cmd_dpi_reply_words(void) { return model_result.payload_words + 1u; }

uint32_t cedar_cmd_dpi_reply(uint32_t index) {
  return index < CEDAR_REPLY_WORDS ? model_result.reply[index] : 0u;
}

uint32_t cedar_cmd_dpi_effect(void) { return (uint32_t)model_result.effect; }

uint32_t cedar_cmd_dpi_field(uint32_t field) {
  switch (field) {
    case 0: return model_result.channel;
    case 1: return model_result.k1;
    case 2: return model_result.k2;
    case 3: return model_result.threshold;
    case 4: return model_result.chan_cfg;
    case 5: return model_result.spi_frame;
    case 6: return model_result.stream_blocks;
    case 7: return (uint32_t)model_result.reg_write;
    case 8: return model_result.reg_addr;
    case 9: return model_result.reg_wdata;
    default: return 0u;
  }
}

uint32_t cedar_cmd_dpi_status_word(uint32_t index) {
  uint32_t words[CEDAR_STATUS_REPLY_WORDS];
  if (index < 1u || index > CEDAR_STATUS_REPLY_WORDS) return 0u;
  cedar_cmd_status_words(&model_state, words);
  return words[index - 1u];
}

void cedar_cmd_dpi_commit(void) { cedar_cmd_commit(&model_state, &model_result); }

#ifdef __cplusplus
}
#endif
