/* cedar_coinc_selftest: worked examples of the coincidence trigger model, worked by hand from
 * the specification. Built stand-alone (main) or into a bench with -DCCM_NO_MAIN. */
#include <stdio.h>
#include <string.h>

#include "../cedar_coinc_model.h"

static int failures;
static int checks;
static int verbose_out;

static void expect(int condition, const char *what) {
  checks++;
  if (!condition) {
    failures++;
    printf("ccm_selftest: FAIL %s\n", what);
  } else if (verbose_out) {
    printf("ccm_selftest: ok   %s\n", what);
  }
}

/* One period with channel ch at value and every other channel at 0 (never above a level). */
static ccm_period_t one(ccm_model_t *model, uint32_t ch, uint32_t value) {
  uint32_t samples[CCM_CHANNELS];
  memset(samples, 0, sizeof(samples));
  samples[ch] = value;
  return ccm_period(model, samples);
}

static void drain(ccm_model_t *model) {
  while (ccm_pending_periods(model) != 0) ccm_stage5(model);
}

static uint32_t rd(ccm_model_t *model, uint32_t addr) {
  uint32_t data = 0;
  ccm_reg_read(model, addr, &data);
  return data;
}

int ccm_selftest(int verbose) {
  ccm_model_t *model = ccm_new(16, 8, 0x8000, 0x40);
  uint32_t samples[CCM_CHANNELS];
  ccm_period_t res;
  failures = 0;
  checks = 0;
  verbose_out = verbose;
  if (model == 0) {
    printf("ccm_selftest: no model\n");
    return 1;
  }

  /* Registers: identity, reset values, slave errors. */
  expect(rd(model, CCM_REG_ID) == 0xCEDA0410u, "ID reads 0xCEDA0410");
  expect(rd(model, CCM_REG_RATE_GATE) == 100000000u, "RATE_GATE resets to 1 s");
  expect(rd(model, CCM_REG_CH_LEVEL + 3) == (0x3FFFu | (16u << 16)), "CH_LEVEL reset V 3FFF H 16");
  expect(rd(model, CCM_REG_CH_GATE + 15) == 4u, "CH_GATE resets to 4");
  expect(rd(model, CCM_REG_TERM_BASE + 2) == 0x100u, "TERM_CTRL reset: M 1, disabled");
  expect(rd(model, CCM_REG_TERM_BASE + 3) == 1u, "TERM_PRESCALE resets to 1");
  expect(ccm_reg_write(model, CCM_REG_ID, 0) == CCM_REG_SLVERR, "write to ID: slverr");
  expect(ccm_reg_write(model, CCM_REG_GATE_SEQ, 0) == CCM_REG_SLVERR, "write to GATE_SEQ: slverr");
  expect(ccm_reg_write(model, 0x09, 0) == CCM_REG_SLVERR, "write to 0x09: slverr");
  {
    uint32_t data = 0;
    expect(ccm_reg_read(model, 0x30, &data) == CCM_REG_SLVERR, "read of 0x30: slverr");
  }
  expect(ccm_reg_write(model, CCM_REG_RATE_GATE, 0) == CCM_REG_SLVERR, "RATE_GATE 0: slverr");
  expect(ccm_reg_write(model, CCM_REG_CH_GATE, 65) == CCM_REG_SLVERR, "CH_GATE 65: slverr");
  expect(ccm_reg_write(model, CCM_REG_CH_GATE, 0) == CCM_REG_SLVERR, "CH_GATE 0: slverr");
  expect(ccm_reg_write(model, CCM_REG_TERM_BASE + 2, 17u << 8) == CCM_REG_SLVERR,
         "TERM_CTRL M 17: slverr");
  expect(ccm_reg_write(model, CCM_REG_TERM_BASE + 3, 0x10000u) == CCM_REG_SLVERR,
         "TERM_PRESCALE 0 in 15:0: slverr");
  expect(rd(model, CCM_REG_TERM_BASE + 3) == 1u, "refused write changed nothing");
  expect(ccm_reg_write(model, CCM_REG_CMD, 0) == CCM_REG_OK && rd(model, CCM_REG_CMD) == 0,
         "CMD writes without error and reads 0");
  ccm_free(model);

  /* Discriminator, positive: V 1000, H 16 (re-arm below 984); armed is 0 after reset. */
  model = ccm_new(16, 8, 0x8000, 0x40);
  ccm_reg_write(model, CCM_REG_CH_LEVEL + 2, 1000u | (16u << 16));
  ccm_reg_write(model, CCM_REG_CH_GATE + 2, 1);
  {
    const uint32_t codes[] = {1500, 983, 1000, 1000, 990, 984, 983, 16383, 0, 999, 1000};
    const uint32_t want[] = {0, 0, 1, 0, 0, 0, 0, 1, 0, 0, 1};
    int ok = 1;
    for (uint32_t idx = 0; idx < sizeof(codes) / sizeof(codes[0]); idx++) {
      res = one(model, 2, codes[idx]);
      if (((res.hits >> 2) & 1u) != want[idx] || res.gated != res.hits) ok = 0;
    }
    expect(ok, "positive discriminator: no hit before the first re-arm, re-arm strictly below "
               "V - H, hit at x >= V, G 1 gates the hit period only");
  }
  ccm_free(model);

  /* Negative polarity V 500, H 10 (re-arm above 510); clamps at both rails. */
  model = ccm_new(16, 8, 0x8000, 0x40);
  ccm_reg_write(model, CCM_REG_CH_LEVEL + 0, 500u | (10u << 16) | (1u << 31));
  ccm_reg_write(model, CCM_REG_CH_LEVEL + 1, 5u | (16u << 16));           /* V - H < 0 */
  ccm_reg_write(model, CCM_REG_CH_LEVEL + 4, 16380u | (16u << 16) | (1u << 31)); /* > max */
  {
    const uint32_t codes[] = {511, 500, 505, 510, 511, 0, 16383, 501};
    const uint32_t want[] = {0, 1, 0, 0, 0, 1, 0, 0};
    int ok = 1;
    for (uint32_t idx = 0; idx < sizeof(codes) / sizeof(codes[0]); idx++) {
      memset(samples, 0, sizeof(samples));
      samples[0] = codes[idx];
      samples[1] = idx & 1u ? 16383u : 0u;
      samples[4] = idx & 1u ? 0u : 16383u;
      res = ccm_period(model, samples);
      if ((res.hits & 1u) != want[idx]) ok = 0;
      if (res.hits & 0x12u) ok = 0;
    }
    expect(ok, "negative discriminator: hit at x <= V, re-arm strictly above V + H; a re-arm "
               "level clamped at a rail never re-arms");
  }
  ccm_free(model);

  /* Gate G 3: a hit in period p gates p .. p+2; a hit while open restarts it. */
  model = ccm_new(16, 8, 0x8000, 0x40);
  ccm_reg_write(model, CCM_REG_CH_LEVEL + 5, 8000u | (100u << 16));
  ccm_reg_write(model, CCM_REG_CH_GATE + 5, 3);
  {
    /* 0 arms; hits in periods 1, 3 (armed again by period 2's 0) and 8. */
    const uint32_t codes[] = {0, 9000, 0, 9000, 0, 0, 0, 0, 9000, 0, 0, 0};
    const uint32_t want[] = {0, 1, 1, 1, 1, 1, 0, 0, 1, 1, 1, 0};
    int ok = 1;
    for (uint32_t idx = 0; idx < sizeof(codes) / sizeof(codes[0]); idx++) {
      res = one(model, 5, codes[idx]);
      if (((res.gated >> 5) & 1u) != want[idx]) ok = 0;
    }
    expect(ok, "hit gate G 3: gated in the hit period and the two after, restarted by a hit");
  }
  ccm_free(model);

  /* Terms: multiplicity, veto, rising edge, lowest term, prescale, record words. */
  model = ccm_new(16, 8, 0x8000, 0x40);
  for (uint32_t ch = 0; ch < 16; ch++) {
    ccm_reg_write(model, CCM_REG_CH_LEVEL + ch, 8000u | (100u << 16));
    ccm_reg_write(model, CCM_REG_CH_GATE + ch, 2);
  }
  ccm_reg_write(model, CCM_REG_TERM_BASE + 0, 0x000Fu); /* term 0: 2 of ch 0..3 */
  ccm_reg_write(model, CCM_REG_TERM_BASE + 1, 0x8000u); /* veto ch 15 */
  ccm_reg_write(model, CCM_REG_TERM_BASE + 2, (2u << 8) | 1u);
  ccm_reg_write(model, CCM_REG_TERM_BASE + 4, 0x0003u); /* term 1: 1 of ch 0..1, N 3 */
  ccm_reg_write(model, CCM_REG_TERM_BASE + 6, (1u << 8) | 1u);
  ccm_reg_write(model, CCM_REG_TERM_BASE + 7, 3);
  ccm_reg_write(model, CCM_REG_TERM_BASE + 8, 0xFFFFu); /* term 2: all 16, never met here */
  ccm_reg_write(model, CCM_REG_TERM_BASE + 10, (16u << 8) | 1u);
  memset(samples, 0, sizeof(samples));
  res = ccm_period(model, samples); /* period 0 arms every channel */
  expect(res.hits == 0 && res.triggered == 0, "period 0: all channels arm, nothing fires");
  samples[0] = 9000;
  res = ccm_period(model, samples); /* period 1: ch 0 hits */
  expect(res.hits == 1 && res.fired == 0x2 && res.triggered == 0x2 && res.term == 1,
         "period 1: one hit fires term 1 (M 1, first firing passes), not term 0 (M 2)");
  samples[0] = 0;
  samples[3] = 9000;
  res = ccm_period(model, samples); /* period 2: ch 0 still gated, ch 3 hits */
  expect(res.gated == 0x9 && res.fired == 0x1 && res.triggered == 0x1 && res.term == 0,
         "period 2: ch 0 gated and ch 3 hits: term 0 fires; term 1 still true, no refire");
  {
    uint32_t words[3];
    ccm_record_words(&res, words);
    expect(words[0] == 0x11000000u && words[1] == 2u && words[2] == 0x00080009u,
           "record of period 2: triggered 0x1, fired 0x1, ts 2, hits 0x0008, gated 0x0009");
  }
  samples[3] = 0;
  samples[15] = 9000;
  res = ccm_period(model, samples); /* period 3: ch 3 gated, ch 15 hits: veto */
  expect(res.fired == 0 && res.triggered == 0, "period 3: veto channel gated blocks term 0");
  samples[15] = 0;
  res = ccm_period(model, samples); /* period 4: ch 15 gated still */
  expect(res.gated == 0x8000 && res.fired == 0, "period 4: only the veto channel gated");
  /* Term 1 firings at periods 6, 9, 12, ... (ch 1 pulses every third period): N 3 passes
   * the 1st (period 1), then firings 4, 7: count firings after period 1. */
  {
    int fired = 0, passed = 0, ok = 1;
    for (uint32_t period = 5; period < 5 + 3 * 9; period++) {
      memset(samples, 0, sizeof(samples));
      if (period % 3 == 0) samples[1] = 9000;
      res = ccm_period(model, samples);
      if (res.fired & 0x2) {
        fired++;
        if (res.triggered & 0x2) {
          passed++;
          if (fired % 3 != 0) ok = 0; /* firing 1 passed at period 1: next are 4, 7, ... */
        }
      } else if (res.triggered & 0x2) {
        ok = 0;
      }
    }
    expect(ok && fired == 9 && passed == 3,
           "prescale N 3: firings 1, 4, 7, ... pass (3 of the next 9)");
  }
  ccm_free(model);

  /* Rate gate R 5, settings at the gate boundary, latched set at stage 5 of the next gate's
   * first period, CMD bit 0 ends a gate early. */
  model = ccm_new(16, 8, 0x8000, 0x40);
  ccm_reg_write(model, CCM_REG_RATE_GATE, 5);
  ccm_reg_write(model, CCM_REG_CH_LEVEL + 7, 100u | (10u << 16));
  ccm_reg_write(model, CCM_REG_TERM_BASE + 12, 0x0080u); /* term 3: ch 7 */
  ccm_reg_write(model, CCM_REG_TERM_BASE + 14, (1u << 8) | 1u);
  {
    /* Alternating 0 / 200: hits in periods 1 and 3; with G 4 channel 7 stays gated from
     * period 1 to 6, so term 3 fires once, at period 1. */
    int ok = 1;
    for (uint32_t period = 0; period < 5; period++) {
      res = one(model, 7, period & 1u ? 200u : 0u);
      if (((res.hits >> 7) & 1u) != (period & 1u)) ok = 0;
      if (res.gate_start != (period == 0)) ok = 0;
      ccm_stage5(model);
    }
    /* Mid-gate writes: the level moves above 200 from the next gate (period 5 on); written
     * during period 4 they are not in the first gate. */
    expect(ok, "gate 1: hits at periods 1 and 3, gate start only at period 0");
    ccm_reg_write(model, CCM_REG_CH_LEVEL + 7, 300u | (10u << 16));
    expect(rd(model, CCM_REG_CH_LEVEL + 7) == (300u | (10u << 16)),
           "a setting reads back at once from the shadow");
    expect(rd(model, CCM_REG_GATE_SEQ) == 0, "no gate latched before the second starts");
    res = one(model, 7, 0);
    expect(res.gate_start, "period 5 starts gate 2");
    ccm_stage5(model);
    expect(rd(model, CCM_REG_GATE_SEQ) == 1 && rd(model, CCM_REG_GATE_PERIODS) == 5 &&
               rd(model, CCM_REG_CH_HITS + 7) == 2 && rd(model, CCM_REG_TERM_COUNT + 3) == 1,
           "gate 1 latched at stage 5 of period 5: seq 1, 5 periods, 2 hits, 1 trigger");
    res = one(model, 7, 200);
    expect(res.hits == 0, "period 6: the new level 300 applies (200 no longer hits)");
    ccm_stage5(model);
    ccm_reg_write(model, CCM_REG_CMD, 1);
    res = one(model, 7, 400);
    expect(res.gate_start && res.hits == 0x80, "CMD bit 0: the next period starts gate 3");
    ccm_stage5(model);
    expect(rd(model, CCM_REG_GATE_SEQ) == 2 && rd(model, CCM_REG_GATE_PERIODS) == 2 &&
               rd(model, CCM_REG_CH_HITS + 7) == 0,
           "gate 2 ended early after 2 periods, no hit");
    expect(rd(model, CCM_REG_TRIGGERS) == 1,
           "TRIGGERS: one triggering period (term 3's condition held from period 1 to 7)");
  }
  drain(model);
  ccm_free(model);

  /* Records into a block: a flush closes it padded; header and CRC from the packer. */
  model = ccm_new(16, 8, 0x8000, 0x40);
  ccm_reg_write(model, CCM_REG_CH_LEVEL + 0, 100u | (10u << 16));
  ccm_reg_write(model, CCM_REG_CH_GATE + 0, 1u);
  ccm_reg_write(model, CCM_REG_TERM_BASE + 0, 1u);
  ccm_reg_write(model, CCM_REG_TERM_BASE + 2, (1u << 8) | 1u);
  for (uint32_t period = 0; period < 6; period++) {
    one(model, 0, period & 1u ? 200u : 0u);
    ccm_stage5(model);
  }
  ccm_flush(model);
  {
    uint32_t block[CBM_BLOCK_WORDS];
    uint32_t crc = cbm_crc32_init();
    memset(block, 0, sizeof(block));
    block[0] = 0xCEDA0804u;
    block[1] = 0;
    block[2] = 3;
    block[3] = CBM_FLAG_PADDED;
    block[4] = 0;
    block[5] = 1;
    block[6] = 0;
    for (uint32_t rec = 0; rec < 3; rec++) {
      block[8 + 3 * rec] = 0x11000000u;
      block[9 + 3 * rec] = 1u + 2u * rec;
      block[10 + 3 * rec] = 0x00010001u;
    }
    for (uint32_t word = 8; word < CBM_BLOCK_WORDS; word++) crc = cbm_crc32_word(crc, block[word]);
    block[7] = cbm_crc32_final(crc);
    for (uint32_t word = 0; word < CBM_BLOCK_WORDS; word++) ccm_check_word(model, word, block[word]);
    expect(ccm_check_block(model, 0, 0x8000, 0) == 0,
           "three records (ts 1, 3, 5) and a flush: one padded block, header by hand");
    if (model->message[0] != 0) printf("ccm_selftest:      %s\n", model->message);
  }
  ccm_free(model);

  printf("ccm_selftest: %d checks, %d failure(s)\n", checks, failures);
  return failures;
}

#ifndef CCM_NO_MAIN
int main(void) {
  int result = ccm_selftest(1);
  printf("%s\n", result == 0 ? "PASS" : "FAIL");
  return result == 0 ? 0 : 1;
}
#endif
