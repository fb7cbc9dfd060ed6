/* cedar_wave_selftest: worked examples of the waveform-window capture chapter, worked out by
 * hand, against the cedar_wave model: window placement, short pre-trigger, hand-over when both
 * rings are busy, lost triggers and dead time, external latency, self-trigger hysteresis, the
 * full ring, registers and block packing. Built with CWM_NO_MAIN the bench calls cwm_selftest. */
#include <stdio.h>
#include <string.h>

#include "../cedar_wave_model.h"

static int checks;
static int failures;
static int chatty;

static void expect(const char *what, unsigned long long got, unsigned long long want) {
  checks++;
  if (got != want) {
    failures++;
    printf("cedar_wave_selftest: %s: got 0x%llx, expected 0x%llx\n", what, got, want);
  } else if (chatty) {
    printf("cedar_wave_selftest: %s = 0x%llx ok\n", what, got);
  }
}

/* One sample period through the pipeline; returns the decision's events. */
static int run_row(cwm_model_t *model, const uint16_t *codes, int trigger) {
  int status = cwm_capture(model, codes, (uint32_t)trigger);
  status |= cwm_write_row(model);
  status |= cwm_resolve(model);
  if (status != 0) {
    return -1;
  }
  return cwm_decide(model);
}

/* Row t of channel c carries 100 c + t: every sample tells its row. */
static int run_counting(cwm_model_t *model, int trigger) {
  uint16_t codes[CWM_MAX_CHANNELS];
  uint32_t channel;
  for (channel = 0; channel < CWM_MAX_CHANNELS; channel++) {
    codes[channel] = (uint16_t)((100u * channel + model->next_ts) & 0x3FFFu);
  }
  return run_row(model, codes, trigger);
}

static uint32_t pair(uint32_t low, uint32_t high) { return low | (high << 16); }

static void example_windows(void) {
  cwm_model_t *model = cwm_new(4, 8, 0x4000, 0x30);
  const cwm_trace_t *trace;
  int events = 0;
  int row;
  expect("write CTRL sw", (unsigned)cwm_reg_write(model, CWM_REG_CTRL, CWM_CTRL_SW), 0);
  expect("write WINDOW P=3 W=8", (unsigned)cwm_reg_write(model, CWM_REG_WINDOW, 3u | (8u << 16)), 0);
  for (row = 0; row < 10; row++) {
    run_counting(model, 0);
  }
  /* Software trigger before row 10's cycle 2: trigger row 10, S = 7, rows 7..14. */
  cwm_reg_write(model, CWM_REG_CMD, CWM_CMD_SW_TRIGGER);
  events = run_counting(model, 0);
  expect("row 10 accepted and armed", (unsigned)events, CWM_EV_ACCEPTED | CWM_EV_ARMED);
  for (row = 11; row <= 13; row++) {
    expect("rows 11..13 dead (armed)", (unsigned)run_counting(model, 0), CWM_EV_DEAD);
  }
  expect("row 14 freezes", (unsigned)run_counting(model, 0), CWM_EV_DEAD | CWM_EV_FROZE);
  expect("ring 0 read after the freeze", cwm_ring_state(model, 0), CWM_RING_READ);
  expect("ring 1 live after the freeze", cwm_ring_state(model, 1), CWM_RING_LIVE);
  expect("traces of window 0", cwm_trace_pending(model), 4);
  trace = cwm_trace_at(model, 2);
  expect("window 0 ch 2 length", trace->length, 9);
  expect("window 0 ch 2 word 0", trace->words[0], (2u << 28) | (CWM_SRC_SW << 16));
  expect("window 0 ch 2 word 1 (T)", trace->words[1], 10);
  expect("window 0 ch 2 word 2", trace->words[2], 0);
  expect("window 0 ch 2 word 3 (number)", trace->words[3], 0);
  expect("window 0 ch 2 word 4 (P_a, W_a)", trace->words[4], 3u | (8u << 16));
  expect("window 0 ch 2 rows 7, 8", trace->words[5], pair(207, 208));
  expect("window 0 ch 2 rows 13, 14", trace->words[8], pair(213, 214));
  while (cwm_trace_pending(model) != 0) {
    cwm_trace_pop(model);
  }
  /* Ring 1 went live at row 14's decision: row 15 is its first. A trigger at row 16 finds
   * two rows: P_a = 1, W_a = 6, short. */
  run_counting(model, 0);
  cwm_reg_write(model, CWM_REG_CMD, CWM_CMD_SW_TRIGGER);
  events = run_counting(model, 0);
  expect("row 16 accepted short", (unsigned)events,
         CWM_EV_ACCEPTED | CWM_EV_ARMED | CWM_EV_SHORT);
  run_counting(model, 0);
  cwm_reg_write(model, CWM_REG_CMD, CWM_CMD_SW_TRIGGER);
  expect("row 18 lost: window armed", (unsigned)run_counting(model, 0),
         CWM_EV_DEAD | CWM_EV_LOST);
  run_counting(model, 0);
  expect("row 20 freezes ring 1", (unsigned)run_counting(model, 0),
         CWM_EV_DEAD | CWM_EV_FROZE);
  expect("no live ring: ring 1 frozen", cwm_ring_state(model, 1), CWM_RING_FROZEN);
  trace = cwm_trace_at(model, 0);
  expect("window 1 word 0", trace->words[0], CWM_FLAG_SHORT | (CWM_SRC_SW << 16));
  expect("window 1 word 3 (number)", trace->words[3], 1);
  expect("window 1 word 4", trace->words[4], 1u | (6u << 16));
  expect("window 1 rows 15, 16", trace->words[5], pair(15, 16));
  expect("window 1 rows 19, 20", trace->words[7], pair(19, 20));
  while (cwm_trace_pending(model) != 0) {
    cwm_trace_pop(model);
  }
  expect("row 21 dead (no live ring)", (unsigned)run_counting(model, 0), CWM_EV_DEAD);
  cwm_reg_write(model, CWM_REG_CMD, CWM_CMD_SW_TRIGGER);
  expect("row 22 lost (no live ring)", (unsigned)run_counting(model, 0),
         CWM_EV_DEAD | CWM_EV_LOST);
  /* Ring 0's readout ends: it becomes live at once, ring 1 is read. */
  expect("release ring 0", (unsigned)cwm_release(model), 0);
  expect("ring 0 live again", cwm_ring_state(model, 0), CWM_RING_LIVE);
  expect("ring 1 read", cwm_ring_state(model, 1), CWM_RING_READ);
  cwm_reg_write(model, CWM_REG_CMD, CWM_CMD_SW_TRIGGER);
  events = run_counting(model, 0);
  expect("row 23 accepted with P_a = 0", (unsigned)events,
         CWM_EV_ACCEPTED | CWM_EV_ARMED | CWM_EV_SHORT);
  for (row = 24; row <= 27; row++) {
    run_counting(model, 0);
  }
  trace = cwm_trace_at(model, 1);
  expect("window 2 ch 1 word 0", trace->words[0],
         (1u << 28) | CWM_FLAG_LOST | CWM_FLAG_SHORT | (CWM_SRC_SW << 16));
  expect("window 2 word 2 (two lost)", trace->words[2], 2u << 16);
  expect("window 2 word 4", trace->words[4], 0u | (5u << 16));
  expect("window 2 ch 1 rows 123, 124 at ring address 0", trace->words[5], pair(123, 124));
  expect("window 2 ch 1 row 127 alone", trace->words[7], 127);
  expect("ACCEPTED", model->cnt_accepted, 3);
  expect("LOST", model->cnt_lost, 2);
  expect("SHORT", model->cnt_short, 2);
  expect("DEAD: rows 11-14, 17-22, 24-27", model->cnt_dead, 14);
  cwm_free(model);
}

static void example_latency(void) {
  cwm_model_t *model = cwm_new(16, 8, 0x4000, 0x30);
  const cwm_trace_t *trace;
  int row;
  cwm_reg_write(model, CWM_REG_CTRL, CWM_CTRL_EXT | CWM_CTRL_SW);
  cwm_reg_write(model, CWM_REG_WINDOW, 1u | (4u << 16));
  cwm_reg_write(model, CWM_REG_EXT_LATENCY, 2);
  cwm_reg_write(model, CWM_REG_CHAN_MASK, 0x8001u);
  for (row = 0; row < 20; row++) {
    run_counting(model, 0);
  }
  /* trigger_i at row 20's capture with L = 2: T = 18, rows 17..20, R = 0: frozen at once.
   * The software trigger of the same row is lost. */
  cwm_reg_write(model, CWM_REG_CMD, CWM_CMD_SW_TRIGGER);
  expect("row 20: external accepted, frozen, internal lost", (unsigned)run_counting(model, 1),
         CWM_EV_ACCEPTED | CWM_EV_FROZE | CWM_EV_LOST);
  expect("two traces (channels 0, 15)", cwm_trace_pending(model), 2);
  trace = cwm_trace_at(model, 1);
  expect("latency window word 0", trace->words[0], (15u << 28) | (CWM_SRC_EXT << 16));
  expect("latency window T", trace->words[1], 18);
  expect("latency window rows 17, 18", trace->words[5], pair(1517, 1518));
  expect("latency window rows 19, 20", trace->words[6], pair(1519, 1520));
  /* Row 21: ring 1 holds one row, L = 2 needs row 19: lost, not dead. */
  expect("row 21: trigger row not in the ring", (unsigned)run_counting(model, 1), CWM_EV_LOST);
  for (row = 22; row < 30; row++) {
    run_counting(model, 0);
  }
  /* L = 5 > W - P - 1: the window ended before the decision (R < 0). */
  cwm_reg_write(model, CWM_REG_EXT_LATENCY, 5);
  expect("row 30: R < 0, frozen at once", (unsigned)run_counting(model, 1),
         CWM_EV_ACCEPTED | CWM_EV_FROZE);
  trace = cwm_trace_at(model, 2);
  expect("R < 0 window word 0 (lost flag)", trace->words[0], CWM_FLAG_LOST | (CWM_SRC_EXT << 16));
  expect("R < 0 window T", trace->words[1], 25);
  expect("R < 0 window lost count", trace->words[2], 2u << 16);
  expect("R < 0 window number", trace->words[3], 1);
  expect("R < 0 window rows 24, 25", trace->words[5], pair(24, 25));
  expect("no live ring", (unsigned)(model->live + 1), 0);
  cwm_free(model);
}

static void example_self_trigger(void) {
  /* Channel 0 positive, level 100, hysteresis 10; channel 1 negative, level 200, hysteresis
   * 20. W = 1, P = 0: each accepted trigger freezes at once and is released at once. */
  static const uint16_t codes[][2] = {{0, 300},   {150, 150}, {150, 150}, {95, 250},
                                      {85, 210},  {120, 200}, {100, 100}, {0, 16383},
                                      {16383, 0}};
  static const int fires[] = {0, 1, 0, 0, 0, 1, 0, 0, 1};
  cwm_model_t *model = cwm_new(2, 8, 0x4000, 0x30);
  const cwm_trace_t *trace;
  uint32_t row;
  cwm_reg_write(model, CWM_REG_CTRL, CWM_CTRL_SELF);
  cwm_reg_write(model, CWM_REG_WINDOW, 0u | (1u << 16));
  cwm_reg_write(model, CWM_REG_SELF_MASK, 0x3u);
  cwm_reg_write(model, CWM_REG_SELF_LEVEL + 0, 100u | (10u << 16));
  cwm_reg_write(model, CWM_REG_SELF_LEVEL + 1, 200u | (20u << 16) | 0x80000000u);
  for (row = 0; row < sizeof(fires) / sizeof(fires[0]); row++) {
    uint16_t all[CWM_MAX_CHANNELS] = {0};
    int events;
    all[0] = codes[row][0];
    all[1] = codes[row][1];
    if (row == 8) {
      cwm_reg_write(model, CWM_REG_SELF_MASK, 0x2u);
    }
    events = run_row(model, all, 0);
    expect("self-trigger fire per row", (unsigned)((events & CWM_EV_ACCEPTED) != 0),
           (unsigned)fires[row]);
    cwm_release(model);
  }
  expect("three windows, six traces", cwm_trace_pending(model), 6);
  trace = cwm_trace_at(model, 0);
  expect("row 1 window: both channels fired", trace->words[0], (CWM_SRC_SELF << 16) | 0x3u);
  expect("row 1 window ch 0 sample", trace->words[5], 150);
  expect("row 1 window length", trace->length, 6);
  trace = cwm_trace_at(model, 3);
  expect("row 5 window ch 1 sample", trace->words[5], 200);
  trace = cwm_trace_at(model, 4);
  expect("row 8 window: channel 1 only counted", trace->words[0], (CWM_SRC_SELF << 16) | 0x2u);
  expect("row 8 window ch 0 sample", trace->words[5], 16383);
  cwm_free(model);
}

static void example_full_ring(void) {
  cwm_model_t *model = cwm_new(1, 8, 0x4000, 0x30);
  const cwm_trace_t *trace;
  int row;
  cwm_reg_write(model, CWM_REG_CTRL, CWM_CTRL_SW);
  expect("WINDOW P=255 W=256", (unsigned)cwm_reg_write(model, CWM_REG_WINDOW, 255u | (256u << 16)),
         0);
  for (row = 0; row < 299; row++) {
    run_counting(model, 0);
  }
  cwm_reg_write(model, CWM_REG_CMD, CWM_CMD_SW_TRIGGER);
  expect("row 299: P = 255 accepted whole, frozen", (unsigned)run_counting(model, 0),
         CWM_EV_ACCEPTED | CWM_EV_FROZE);
  trace = cwm_trace_at(model, 0);
  expect("full window length", trace->length, 133);
  expect("full window word 4", trace->words[4], 255u | (256u << 16));
  expect("full window rows 44, 45", trace->words[5], pair(44, 45));
  expect("full window rows 298, 299", trace->words[132], pair(298, 299));
  cwm_free(model);
}

static void example_registers(void) {
  cwm_model_t *model = cwm_new(3, 8, 0x4000, 0x30);
  uint32_t data = 0;
  expect("ID", (unsigned)(cwm_reg_read(model, CWM_REG_ID, &data) == 0 && data == 0xCEDA0310u), 1);
  expect("ID write refused", (unsigned)cwm_reg_write(model, CWM_REG_ID, 0), 1);
  expect("WINDOW W = 0 refused", (unsigned)cwm_reg_write(model, CWM_REG_WINDOW, 0), 1);
  expect("WINDOW W = 257 refused", (unsigned)cwm_reg_write(model, CWM_REG_WINDOW, 257u << 16), 1);
  expect("WINDOW P = W refused", (unsigned)cwm_reg_write(model, CWM_REG_WINDOW, 5u | (5u << 16)),
         1);
  cwm_reg_read(model, CWM_REG_WINDOW, &data);
  expect("WINDOW unchanged after refusals", data, 64u | (256u << 16));
  expect("WINDOW P=0 W=1", (unsigned)cwm_reg_write(model, CWM_REG_WINDOW, 1u << 16), 0);
  expect("EXT_LATENCY 64 refused", (unsigned)cwm_reg_write(model, CWM_REG_EXT_LATENCY, 64), 1);
  expect("EXT_LATENCY 63", (unsigned)cwm_reg_write(model, CWM_REG_EXT_LATENCY, 63), 0);
  cwm_reg_read(model, CWM_REG_CHAN_MASK, &data);
  expect("CHAN_MASK reset: three channels", data, 0x7);
  cwm_reg_write(model, CWM_REG_CHAN_MASK, 0xFFFFu);
  cwm_reg_read(model, CWM_REG_CHAN_MASK, &data);
  expect("CHAN_MASK bits at or above C read 0", data, 0x7);
  expect("CMD reads 0", (unsigned)(cwm_reg_read(model, CWM_REG_CMD, &data) == 0 && data == 0), 1);
  expect("SELF_LEVEL of channel 2", (unsigned)cwm_reg_write(model, CWM_REG_SELF_LEVEL + 2, 5), 0);
  expect("SELF_LEVEL of channel 3 unmapped", (unsigned)cwm_reg_write(model, CWM_REG_SELF_LEVEL + 3, 5),
         1);
  cwm_reg_read(model, CWM_REG_SELF_LEVEL + 1, &data);
  expect("SELF_LEVEL reset", data, 0x00103FFFu);
  expect("STATUS write refused", (unsigned)cwm_reg_write(model, CWM_REG_STATUS, 0), 1);
  expect("DEAD write refused", (unsigned)cwm_reg_write(model, CWM_REG_DEAD, 0), 1);
  expect("0x0F unmapped", (unsigned)cwm_reg_read(model, 0x0F, &data), 1);
  expect("0x1F unmapped", (unsigned)cwm_reg_write(model, 0x1F, 0), 1);
  expect("0x30 unmapped", (unsigned)cwm_reg_read(model, 0x30, &data), 1);
  cwm_reg_read(model, CWM_REG_STATUS, &data);
  expect("STATUS after reset: ring 0 live", data, 0x1);
  cwm_free(model);
}

static void example_packing(void) {
  cwm_model_t *model = cwm_new(16, 4, 0x4000, 0x30);
  uint32_t words[CWM_TRACE_MAX_WORDS];
  const cbm_block_t *block;
  uint32_t record;
  uint32_t index;
  for (record = 0; record < 8; record++) {
    for (index = 0; index < CWM_TRACE_MAX_WORDS; index++) {
      words[index] = (record << 24) | (index * 3u + 1u);
    }
    cwm_pack_record(model, words, CWM_TRACE_MAX_WORDS, 0x123400000000ull + 1000u + record,
                    record == 2 ? 3u : 0u);
  }
  expect("eighth 133-word record closes the first block", cwm_block_pending(model), 1);
  block = cwm_block_head(model);
  expect("block 0 magic", block->words[0], 0xCEDA0803u);
  expect("block 0 sequence", block->words[1], 0);
  expect("block 0 count", block->words[2], 7);
  expect("block 0 flags padded and drop", block->words[3], 3);
  expect("block 0 drops", block->words[4], 3);
  expect("block 0 T_H low", block->words[5], 1000);
  expect("block 0 T_H high", block->words[6], 0x1234);
  expect("block 0 first record word", block->words[8], 1);
  expect("block 0 last record word", block->words[8 + 930], (6u << 24) | (132u * 3u + 1u));
  expect("block 0 pad", block->words[8 + 931], 0);
  /* CRC of the payload computed independently with zlib.crc32. */
  expect("block 0 crc (zlib)", block->words[7], 0xEF014C28u);
  cwm_block_pop(model);
  expect("flush closes the open block", (unsigned)cwm_pack_close(model), 1);
  block = cwm_block_head(model);
  expect("block 1 address", block->address, 0x4400);
  expect("block 1 count", block->words[2], 1);
  expect("block 1 flags padded", block->words[3], 2);
  expect("block 1 T_H low", block->words[5], 1007);
  expect("block 1 crc (zlib)", block->words[7], 0xBEAC66FBu);
  cwm_block_pop(model);
  expect("flush with nothing open", (unsigned)cwm_pack_close(model), 0);
  /* 127 records of 8 words fill the payload exactly: closed unpadded. */
  for (record = 0; record < 127; record++) {
    cwm_pack_record(model, words, 8, 5000u + record, 0);
  }
  block = cwm_block_head(model);
  expect("exactly full block", cwm_block_pending(model), 1);
  expect("exactly full block count", block->words[2], 127);
  expect("exactly full block not padded", block->words[3], 0);
  expect("exactly full block sequence", block->words[1], 2);
  cwm_free(model);
}

int cwm_selftest(int verbose) {
  checks = 0;
  failures = 0;
  chatty = verbose;
  example_windows();
  example_latency();
  example_self_trigger();
  example_full_ring();
  example_registers();
  example_packing();
  printf("cedar_wave_selftest: %d checks, %d failed\n", checks, failures);
  return failures;
}

#ifndef CWM_NO_MAIN
int main(void) { return cwm_selftest(0) == 0 ? 0 : 1; }
#endif
