/* cedar_tmr_model: cycle model of the triple-redundant configuration store, written from the
 * specification (Triple-redundant configuration store: register map, transfer timing, the
 * store, scrubber, interrupt, fault injection; Companion blocks: register port). */
#include "cedar_tmr_model.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define CTM_CRC_POLY 0xEDB88320u
#define CTM_CRC_INIT 0xFFFFFFFFu
#define CTM_CRC_XOR_OUT 0xFFFFFFFFu
#define CTM_COUNT_MAX 0xFFFFFFFFu
#define CTM_FIRE_FIELDS 0x37Fu /* 9:8 copy, 6:0 word address; the rest reserved */

uint32_t ctm_crc32_init(void) { return CTM_CRC_INIT; }

static uint32_t crc_byte(uint32_t state, uint8_t byte) {
  int bit;
  state ^= byte;
  for (bit = 0; bit < 8; bit++) {
    state = (state & 1u) ? (state >> 1) ^ CTM_CRC_POLY : (state >> 1);
  }
  return state;
}

uint32_t ctm_crc32_word(uint32_t state, uint32_t word) {
  int byte_index;
  for (byte_index = 0; byte_index < 4; byte_index++) {
    state = crc_byte(state, (uint8_t)(word >> (8 * byte_index)));
  }
  return state;
}

uint32_t ctm_crc32_final(uint32_t state) { return state ^ CTM_CRC_XOR_OUT; }

uint32_t ctm_crc32_bytes(const uint8_t *data, uint32_t length) {
  uint32_t state = CTM_CRC_INIT;
  uint32_t index;
  for (index = 0; index < length; index++) {
    state = crc_byte(state, data[index]);
  }
  return ctm_crc32_final(state);
}

uint32_t ctm_crc32_words(const uint32_t *words, uint32_t count) {
  uint32_t state = CTM_CRC_INIT;
  uint32_t index;
  for (index = 0; index < count; index++) {
    state = ctm_crc32_word(state, words[index]);
  }
  return ctm_crc32_final(state);
}

static uint32_t majority(uint32_t a, uint32_t b, uint32_t c) {
  return (a & b) | (b & c) | (a & c);
}

static uint32_t saturating_inc(uint32_t value) {
  return value == CTM_COUNT_MAX ? value : value + 1u;
}

static void reset_state(ctm_model_t *model) {
  uint32_t word;
  uint32_t copy;
  model->sync_stages = 0;
  for (word = 0; word < CTM_MAX_WORDS; word++) {
    for (copy = 0; copy < CTM_COPIES; copy++) {
      model->copy[copy][word] = model->reset_image[word];
    }
    model->image[word] = model->reset_image[word];
  }
  model->irq_out = 0;
  model->captured = 0;
  model->cap_write = 0;
  model->cap_addr = 0;
  model->cap_wdata = 0;
  model->rsp_ready = 0;
  model->rsp_slverr = 0;
  model->rsp_rdata = 0;
  model->interval = model->interval_reset;
  model->irq_mask = 1;
  model->irq_pending = 0;
  model->inj_state = CTM_INJ_IDLE;
  model->inj_mask = 0;
  model->timer = 0;
  model->next_word = 0;
  model->stage_valid = 0;
  model->stage_addr = 0;
  model->stage_disagree = 0;
  model->stage_word = 0;
  model->stage_last = 0;
  model->stage_dirty = 0;
  model->crc_run = CTM_CRC_INIT;
  model->dirty_run = 0;
  for (copy = 0; copy < CTM_COPIES; copy++) {
    model->corrections[copy] = 0;
  }
  model->last_correction = 0;
  model->pass_count = 0;
  model->pass_crc = 0;
  model->pass_dirty = 0;
}

ctm_model_t *ctm_new(uint32_t words, uint32_t interval_reset, const uint32_t *reset_image) {
  ctm_model_t *model;
  if (words == 0 || words > CTM_MAX_WORDS || interval_reset > CTM_INTERVAL_MASK) {
    return NULL;
  }
  model = (ctm_model_t *)calloc(1, sizeof(ctm_model_t));
  if (model == NULL) {
    return NULL;
  }
  model->words = words;
  model->interval_reset = interval_reset;
  if (reset_image != NULL) {
    memcpy(model->reset_image, reset_image, words * sizeof(uint32_t));
  }
  reset_state(model);
  return model;
}

void ctm_free(ctm_model_t *model) { free(model); }

uint32_t ctm_voted(const ctm_model_t *model, uint32_t word) {
  if (word >= model->words) {
    return 0;
  }
  return majority(model->copy[0][word], model->copy[1][word], model->copy[2][word]);
}

uint32_t ctm_peek(const ctm_model_t *model, uint32_t addr, int *slverr) {
  uint32_t reg = addr & 0xFFu;
  *slverr = 0;
  if (reg >= CTM_REG_WORD_BASE) {
    if (reg - CTM_REG_WORD_BASE < model->words) {
      return ctm_voted(model, reg - CTM_REG_WORD_BASE);
    }
    *slverr = 1;
    return 0;
  }
  switch (reg) {
    case CTM_REG_ID:
      return CTM_ID_VALUE;
    case CTM_REG_PARAMS:
      return model->words;
    case CTM_REG_SCRUB_INTERVAL:
      return model->interval;
    case CTM_REG_IRQ_MASK:
      return (uint32_t)model->irq_mask;
    case CTM_REG_IRQ_STATUS:
      return (uint32_t)model->irq_pending;
    case CTM_REG_STATUS:
      return (model->interval != 0 ? 1u : 0u) | ((uint32_t)model->pass_dirty << 1) |
             (model->inj_state << 2) | (model->next_word << 8);
    case CTM_REG_CORRECTIONS_0:
    case CTM_REG_CORRECTIONS_0 + 1u:
    case CTM_REG_CORRECTIONS_0 + 2u:
      return model->corrections[reg - CTM_REG_CORRECTIONS_0];
    case CTM_REG_LAST_CORRECTION:
      return model->last_correction;
    case CTM_REG_PASS_COUNT:
      return model->pass_count;
    case CTM_REG_PASS_CRC:
      return model->pass_crc;
    case CTM_REG_INJ_KEY:
      return model->inj_state;
    case CTM_REG_INJ_MASK:
      return model->inj_mask;
    case CTM_REG_INJ_FIRE:
      return 0;
    default:
      *slverr = 1;
      return 0;
  }
}

/* The effect of one executed write, decided in A0 and applied at the edge that ends it. */
typedef struct write_effect {
  int slverr;
  int word_write;
  uint32_t word_addr;
  int interval_write;
  int mask_write;
  int status_clear;
  int disarm;
  int key_write;
  int mask_load;
  int fire;
  uint32_t fire_copy;
  uint32_t fire_addr;
} write_effect_t;

static void decode_write(const ctm_model_t *model, uint32_t addr, uint32_t wdata,
                         write_effect_t *effect) {
  uint32_t reg = addr & 0xFFu;
  memset(effect, 0, sizeof(*effect));
  if (reg >= CTM_REG_WORD_BASE) {
    if (reg - CTM_REG_WORD_BASE < model->words) {
      effect->word_write = 1;
      effect->word_addr = reg - CTM_REG_WORD_BASE;
      effect->disarm = 1;
    } else {
      effect->slverr = 1;
    }
    return;
  }
  switch (reg) {
    case CTM_REG_SCRUB_INTERVAL:
      if (wdata & ~CTM_INTERVAL_MASK) {
        effect->slverr = 1;
      } else {
        effect->interval_write = 1;
        effect->disarm = 1;
      }
      break;
    case CTM_REG_IRQ_MASK:
      if (wdata & ~1u) {
        effect->slverr = 1;
      } else {
        effect->mask_write = 1;
        effect->disarm = 1;
      }
      break;
    case CTM_REG_IRQ_STATUS:
      if (wdata & ~1u) {
        effect->slverr = 1;
      } else {
        effect->status_clear = (int)(wdata & 1u);
        effect->disarm = 1;
      }
      break;
    case CTM_REG_INJ_KEY:
      effect->key_write = 1;
      break;
    case CTM_REG_INJ_MASK:
      if (model->inj_state == CTM_INJ_IDLE) {
        effect->slverr = 1;
      } else {
        effect->mask_load = 1;
      }
      break;
    case CTM_REG_INJ_FIRE:
      effect->fire_copy = (wdata >> 8) & 3u;
      effect->fire_addr = wdata & 0x7Fu;
      if (model->inj_state != CTM_INJ_LOADED || (wdata & ~CTM_FIRE_FIELDS) != 0 ||
          effect->fire_addr >= model->words || effect->fire_copy >= CTM_COPIES) {
        effect->slverr = 1;
      } else {
        effect->fire = 1;
      }
      break;
    default:
      /* ID, PARAMS, STATUS, counters, LAST_CORRECTION, PASS_*: read only; the rest unmapped. */
      effect->slverr = 1;
      break;
  }
}

void ctm_cycle(ctm_model_t *model, int rst_n, int sel, int enable, int write, uint32_t addr,
               uint32_t wdata) {
  uint32_t voted[CTM_MAX_WORDS];
  uint32_t next_copy[CTM_COPIES][CTM_MAX_WORDS];
  write_effect_t effect;
  int execute;
  int read_slverr = 0;
  uint32_t read_value = 0;
  int step;
  uint32_t step_word = 0;
  int step_blocked = 0;
  uint32_t disagree = 0;
  uint32_t word;
  uint32_t copy;
  int next_pending;
  int pending_set = 0;

  if (!rst_n) {
    reset_state(model);
    return;
  }
  if (model->sync_stages < CTM_SYNC_STAGES) {
    /* Internal reset still held: the release passes the synchronizer. */
    model->sync_stages++;
    return;
  }

  for (word = 0; word < model->words; word++) {
    voted[word] = ctm_voted(model, word);
  }
  memcpy(next_copy, model->copy, sizeof(next_copy));

  /* Register access: executed in A0, the cycle after setup with sel and enable high. */
  memset(&effect, 0, sizeof(effect));
  execute = model->captured && sel && enable;
  if (execute) {
    if (model->cap_write) {
      decode_write(model, model->cap_addr, model->cap_wdata, &effect);
      if (effect.slverr) {
        model->slverrs++;
      }
    } else {
      read_value = ctm_peek(model, model->cap_addr, &read_slverr);
      if (read_slverr) {
        model->slverrs++;
      }
    }
  }

  /* Scrub step at the next word, unless a write or an injection to that word wins. */
  step = model->interval != 0 && model->timer == 0;
  if (step) {
    step_word = model->next_word;
    step_blocked = (effect.word_write && effect.word_addr == step_word) ||
                   (effect.fire && effect.fire_addr == step_word);
    if (!step_blocked) {
      for (copy = 0; copy < CTM_COPIES; copy++) {
        if (model->copy[copy][step_word] != voted[step_word]) {
          disagree |= 1u << copy;
        }
        next_copy[copy][step_word] = voted[step_word];
      }
    } else {
      model->blocked_steps++;
    }
    model->steps++;
  }
  if (effect.word_write) {
    for (copy = 0; copy < CTM_COPIES; copy++) {
      next_copy[copy][effect.word_addr] = model->cap_wdata;
    }
    model->word_writes++;
  }
  if (effect.fire) {
    next_copy[effect.fire_copy][effect.fire_addr] =
        model->copy[effect.fire_copy][effect.fire_addr] ^ model->inj_mask;
    model->injections++;
  }

  /* The step of the previous cycle reaches the counters, the last correction and the CRC. */
  if (model->stage_valid) {
    uint32_t crc_state = model->stage_addr == 0 ? CTM_CRC_INIT : model->crc_run;
    for (copy = 0; copy < CTM_COPIES; copy++) {
      if (model->stage_disagree & (1u << copy)) {
        model->corrections[copy] = saturating_inc(model->corrections[copy]);
        model->corrected_copies++;
      }
    }
    if (model->stage_disagree != 0) {
      model->last_correction = CTM_LAST_VALID | (model->stage_disagree << 8) | model->stage_addr;
      pending_set = 1;
    }
    model->crc_run = ctm_crc32_word(crc_state, model->stage_word);
    if (model->stage_last) {
      model->pass_crc = ctm_crc32_final(model->crc_run);
      model->pass_count = saturating_inc(model->pass_count);
      model->pass_dirty = model->stage_dirty;
      model->passes++;
    }
  }

  /* Dirty flag of the running pass: a word write from its first step to its last. */
  if (step && step_word == 0) {
    model->dirty_run = effect.word_write;
  } else {
    model->dirty_run = model->dirty_run || effect.word_write;
  }
  model->stage_valid = step;
  model->stage_addr = step_word;
  model->stage_disagree = disagree;
  model->stage_word = step ? voted[step_word] : 0;
  model->stage_last = step && step_word == model->words - 1u;
  model->stage_dirty = model->dirty_run;

  /* Walk: a step reloads the timer; an accepted interval write restarts at word 0. */
  if (step) {
    model->timer = model->interval - 1u;
    model->next_word = (step_word + 1u == model->words) ? 0u : step_word + 1u;
  } else if (model->timer != 0) {
    model->timer--;
  }
  if (effect.interval_write) {
    model->interval = model->cap_wdata;
    model->timer = 0;
    model->next_word = 0;
  }

  /* Interrupt output register from this cycle's pending and mask; then their updates. */
  model->irq_out = model->irq_pending && !model->irq_mask;
  next_pending = (model->irq_pending && !effect.status_clear) || pending_set;
  model->irq_pending = next_pending;
  if (effect.mask_write) {
    model->irq_mask = (int)(model->cap_wdata & 1u);
  }

  /* Injector sequence. */
  if (effect.key_write) {
    model->inj_state = (model->cap_wdata == CTM_INJECT_KEY) ? CTM_INJ_ARMED : CTM_INJ_IDLE;
  } else if (effect.mask_load) {
    model->inj_mask = model->cap_wdata;
    model->inj_state = CTM_INJ_LOADED;
  } else if (effect.fire || effect.disarm) {
    model->inj_state = CTM_INJ_IDLE;
  }

  /* Response register: ready in the cycle after A0. */
  model->rsp_ready = execute;
  model->rsp_slverr = execute && (model->cap_write ? effect.slverr : read_slverr);
  model->rsp_rdata = (execute && !model->cap_write) ? read_value : 0u;

  /* Request capture in a setup cycle; an unexecuted capture is dropped. */
  model->captured = sel && !enable;
  if (model->captured) {
    model->cap_write = write;
    model->cap_addr = addr & 0xFFu;
    model->cap_wdata = wdata;
  }

  memcpy(model->copy, next_copy, sizeof(next_copy));
  for (word = 0; word < model->words; word++) {
    model->image[word] = voted[word];
  }
}

void ctm_upset(ctm_model_t *model, uint32_t copy, uint32_t word, uint32_t mask) {
  if (copy < CTM_COPIES && word < model->words) {
    model->copy[copy][word] ^= mask;
  }
}

void ctm_set_corrections(ctm_model_t *model, uint32_t copy, uint32_t value) {
  if (copy < CTM_COPIES) {
    model->corrections[copy] = value;
  }
}

void ctm_set_pass_count(ctm_model_t *model, uint32_t value) { model->pass_count = value; }

int ctm_ready(const ctm_model_t *model) { return model->rsp_ready; }
int ctm_slverr(const ctm_model_t *model) { return model->rsp_slverr; }
uint32_t ctm_rdata(const ctm_model_t *model) { return model->rsp_rdata; }
int ctm_irq(const ctm_model_t *model) { return model->irq_out; }

uint32_t ctm_image(const ctm_model_t *model, uint32_t word) {
  return word < model->words ? model->image[word] : 0u;
}

int ctm_running(const ctm_model_t *model) { return model->sync_stages >= CTM_SYNC_STAGES; }

uint32_t ctm_copy(const ctm_model_t *model, uint32_t copy, uint32_t word) {
  return (copy < CTM_COPIES && word < model->words) ? model->copy[copy][word] : 0u;
}

uint32_t ctm_timer(const ctm_model_t *model) { return model->timer; }
uint32_t ctm_next_word(const ctm_model_t *model) { return model->next_word; }
uint32_t ctm_interval(const ctm_model_t *model) { return model->interval; }
uint32_t ctm_inj_state(const ctm_model_t *model) { return model->inj_state; }

/* ---------------------------------------------------------------------------------------
 * Self-test: worked examples from the specification. CRC values were computed with Python's
 * zlib.crc32 over the words packed least significant byte first.
 * --------------------------------------------------------------------------------------- */

typedef struct selftest {
  int failures;
  int checks;
  int verbose;
} selftest_t;

static void expect(selftest_t *test, const char *what, uint32_t got, uint32_t want) {
  test->checks++;
  if (got != want) {
    test->failures++;
    printf("  FAIL %s: got 0x%08x, want 0x%08x\n", what, got, want);
  } else if (test->verbose > 1) {
    printf("  ok   %s = 0x%08x\n", what, got);
  }
}

static void idle(ctm_model_t *model, int cycles) {
  int index;
  for (index = 0; index < cycles; index++) {
    ctm_cycle(model, 1, 0, 0, 0, 0, 0);
  }
}

/* One transfer (setup, A0, A1) starting in the current cycle; returns rdata, sets *slverr.
 * Its A0 is the current cycle + 1. */
static uint32_t transfer(ctm_model_t *model, int write, uint32_t addr, uint32_t wdata,
                         int *slverr) {
  uint32_t rdata;
  ctm_cycle(model, 1, 1, 0, write, addr, wdata);
  ctm_cycle(model, 1, 1, 1, write, addr, wdata);
  *slverr = ctm_slverr(model);
  rdata = ctm_rdata(model);
  if (!ctm_ready(model)) {
    *slverr = -1;
  }
  ctm_cycle(model, 1, 1, 1, write, addr, wdata);
  return rdata;
}

static uint32_t read_reg(selftest_t *test, ctm_model_t *model, uint32_t addr) {
  int slverr;
  uint32_t value = transfer(model, 0, addr, 0, &slverr);
  expect(test, "read answers without slverr", (uint32_t)slverr, 0);
  return value;
}

static void write_reg(selftest_t *test, ctm_model_t *model, uint32_t addr, uint32_t value,
                      int want_slverr) {
  int slverr;
  (void)transfer(model, 1, addr, value, &slverr);
  expect(test, "write slverr", (uint32_t)slverr, (uint32_t)want_slverr);
}

static ctm_model_t *running_model(uint32_t words, uint32_t interval, const uint32_t *image) {
  ctm_model_t *model = ctm_new(words, interval, image);
  ctm_cycle(model, 0, 0, 0, 0, 0, 0);
  /* Pad reset released: two cycles in the synchronizer, then the block runs. */
  ctm_cycle(model, 1, 0, 0, 0, 0, 0);
  ctm_cycle(model, 1, 0, 0, 0, 0, 0);
  return model;
}

static void test_crc(selftest_t *test) {
  static const uint8_t check[] = "123456789";
  uint32_t zeros[64];
  uint32_t ramp[64];
  uint32_t index;
  static const uint32_t mixed[4] = {0xDEADBEEFu, 0x00000000u, 0x00000020u, 0xFFFFFFFFu};
  for (index = 0; index < 64; index++) {
    zeros[index] = 0;
    ramp[index] = index;
  }
  expect(test, "crc32 check string", ctm_crc32_bytes(check, 9), 0xCBF43926u);
  expect(test, "crc32 of one zero word", ctm_crc32_words(zeros, 1), 0x2144DF1Cu);
  expect(test, "crc32 of 0x12345678", ctm_crc32_words((const uint32_t[]){0x12345678u}, 1),
         0xAF6D87D2u);
  expect(test, "crc32 of 64 zero words", ctm_crc32_words(zeros, 64), 0x0D968558u);
  expect(test, "crc32 of words 0..63", ctm_crc32_words(ramp, 64), 0xC98E9147u);
  expect(test, "crc32 of four mixed words", ctm_crc32_words(mixed, 4), 0xE598BE01u);
}

/* Four words, interval 3: steps at cycles 0, 3, 6, 9 at words 0..3; the pass completes in
 * cycle 10 and is visible to a read whose A0 is cycle 11. */
static void test_scrub_timing(selftest_t *test) {
  static const uint32_t image[4] = {0xDEADBEEFu, 0x00000000u, 0x00000020u, 0xFFFFFFFFu};
  ctm_model_t *model = running_model(4, 3, image);
  int slverr;
  expect(test, "ID", read_reg(test, model, CTM_REG_ID), 0xCEDA0710u);
  /* That read took cycles 0..2; cycle 3 now. */
  expect(test, "timer before the step at cycle 3", ctm_timer(model), 0);
  expect(test, "next word at cycle 3", ctm_next_word(model), 1);
  idle(model, 6); /* cycles 3..8: steps at 3 (word 1) and 6 (word 2) */
  expect(test, "next word at cycle 9", ctm_next_word(model), 3);
  expect(test, "PASS_COUNT before the last step", ctm_peek(model, CTM_REG_PASS_COUNT, &slverr),
         0);
  /* Setup in 9, A0 in 10: the step at 9 completes the pass in 10, not yet visible. */
  expect(test, "PASS_COUNT read in A0 = t+1", read_reg(test, model, CTM_REG_PASS_COUNT), 0);
  /* Cycle 12 now; setup 12, A0 13. */
  expect(test, "PASS_COUNT after the pass", read_reg(test, model, CTM_REG_PASS_COUNT), 1);
  expect(test, "PASS_CRC of the reset image", read_reg(test, model, CTM_REG_PASS_CRC),
         0xE598BE01u);
  expect(test, "STATUS: scrubber on, clean pass, next word",
         ctm_peek(model, CTM_REG_STATUS, &slverr) & 0x3u, 0x1u);
  expect(test, "no corrections", read_reg(test, model, CTM_REG_CORRECTIONS_0), 0);
  ctm_free(model);
}

/* An upset of copy 1, word 2, bit 5 before the step at word 2 (cycle 6): repaired at that
 * step and counted in cycle 7; read A0 at 8 sees it; irq_o (unmasked) high in cycle 9. */
static void test_upset(selftest_t *test) {
  ctm_model_t *model = running_model(4, 3, NULL);
  int slverr;
  write_reg(test, model, CTM_REG_IRQ_MASK, 0, 0); /* cycles 0..2, mask cleared at edge of 1 */
  idle(model, 3);                                 /* cycles 3..5 */
  ctm_upset(model, 1, 2, 1u << 5);
  expect(test, "vote unchanged by one upset", ctm_voted(model, 2), 0);
  ctm_cycle(model, 1, 0, 0, 0, 0, 0); /* cycle 6: step at word 2 */
  expect(test, "copy 1 repaired at the edge ending the step", ctm_copy(model, 1, 2), 0);
  expect(test, "count not yet visible in cycle 7",
         ctm_peek(model, CTM_REG_CORRECTIONS_0 + 1, &slverr), 0);
  ctm_cycle(model, 1, 0, 0, 0, 0, 0); /* cycle 7 */
  expect(test, "CORRECTIONS_1 in cycle 8", ctm_peek(model, CTM_REG_CORRECTIONS_0 + 1, &slverr),
         1);
  expect(test, "LAST_CORRECTION", ctm_peek(model, CTM_REG_LAST_CORRECTION, &slverr),
         0x80000202u);
  expect(test, "irq_o low in cycle 8", (uint32_t)ctm_irq(model), 0);
  ctm_cycle(model, 1, 0, 0, 0, 0, 0); /* cycle 8 */
  expect(test, "irq_o high in cycle 9", (uint32_t)ctm_irq(model), 1);
  expect(test, "IRQ_STATUS pending", read_reg(test, model, CTM_REG_IRQ_STATUS), 1);
  write_reg(test, model, CTM_REG_IRQ_STATUS, 1, 0);
  idle(model, 1);
  expect(test, "irq_o low after the clear", (uint32_t)ctm_irq(model), 0);
  /* The next step at word 2 finds nothing: the count stays 1. */
  idle(model, 12);
  expect(test, "counted once", ctm_peek(model, CTM_REG_CORRECTIONS_0 + 1, &slverr), 1);
  ctm_free(model);
}

/* Two copies of one bit upset: the vote is the upset value; the step rewrites the one good
 * copy and counts copy 2; the pass CRC then covers the wrong word. */
static void test_double_upset(selftest_t *test) {
  ctm_model_t *model = running_model(4, 3, NULL);
  int slverr;
  uint32_t words[4] = {0, 0, 0x20u, 0};
  idle(model, 4); /* cycles 0..3 */
  ctm_upset(model, 0, 2, 1u << 5);
  ctm_upset(model, 1, 2, 1u << 5);
  expect(test, "vote follows two upset copies", ctm_voted(model, 2), 0x20u);
  idle(model, 1);
  expect(test, "image_o shows the wrong vote", ctm_image(model, 2), 0x20u);
  idle(model, 10); /* cycles 5..14: steps at 6 (word 2), 9, 12 (word 0) */
  expect(test, "copy 2 rewritten with the wrong value", ctm_copy(model, 2, 2), 0x20u);
  expect(test, "CORRECTIONS_2", ctm_peek(model, CTM_REG_CORRECTIONS_0 + 2, &slverr), 1);
  expect(test, "CORRECTIONS_0", ctm_peek(model, CTM_REG_CORRECTIONS_0, &slverr), 0);
  expect(test, "LAST_CORRECTION copies", ctm_peek(model, CTM_REG_LAST_CORRECTION, &slverr),
         0x80000402u);
  idle(model, 12);
  expect(test, "PASS_CRC of the corrupted image", ctm_peek(model, CTM_REG_PASS_CRC, &slverr),
         ctm_crc32_words(words, 4));
  expect(test, "worked value", ctm_crc32_words(words, 4), 0x15CD2903u);
  ctm_free(model);
}

/* A register write of the word being scrubbed wins: nothing is rewritten or counted, and the
 * CRC takes the old vote; the pass is dirty. */
static void test_write_race(selftest_t *test) {
  ctm_model_t *model = running_model(4, 3, NULL);
  int slverr;
  idle(model, 2);                     /* cycles 0, 1 */
  ctm_upset(model, 2, 1, 0xFFu);      /* cycle 2 */
  ctm_cycle(model, 1, 1, 0, 1, CTM_REG_WORD_BASE + 1, 0x1u); /* setup in 2 */
  ctm_cycle(model, 1, 1, 1, 1, CTM_REG_WORD_BASE + 1, 0x1u); /* A0 in 3: step at word 1 */
  ctm_cycle(model, 1, 1, 1, 1, CTM_REG_WORD_BASE + 1, 0x1u); /* A1 in 4 */
  expect(test, "write wins over the scrub", ctm_copy(model, 2, 1), 0x1u);
  idle(model, 8); /* the pass ends at 9, visible at 11 */
  expect(test, "nothing counted", ctm_peek(model, CTM_REG_CORRECTIONS_0 + 2, &slverr), 0);
  expect(test, "LAST_CORRECTION untouched", ctm_peek(model, CTM_REG_LAST_CORRECTION, &slverr),
         0);
  expect(test, "pass CRC took the old vote", ctm_peek(model, CTM_REG_PASS_CRC, &slverr),
         0xECBB4B55u);
  expect(test, "dirty pass", ctm_peek(model, CTM_REG_STATUS, &slverr) & 0x2u, 0x2u);
  idle(model, 12);
  expect(test, "next pass CRC", ctm_peek(model, CTM_REG_PASS_CRC, &slverr), 0x771E073Au);
  expect(test, "next pass clean", ctm_peek(model, CTM_REG_STATUS, &slverr) & 0x2u, 0);
  ctm_free(model);
}

static void test_injection(selftest_t *test) {
  ctm_model_t *model = running_model(4, 0, NULL);
  write_reg(test, model, CTM_REG_INJ_MASK, 0xF0u, 1);  /* idle: refused */
  write_reg(test, model, CTM_REG_INJ_FIRE, 0x001u, 1); /* idle: refused */
  write_reg(test, model, CTM_REG_INJ_KEY, CTM_INJECT_KEY, 0);
  expect(test, "armed", read_reg(test, model, CTM_REG_INJ_KEY), CTM_INJ_ARMED);
  write_reg(test, model, CTM_REG_INJ_FIRE, 0x001u, 1); /* armed, no mask: refused */
  write_reg(test, model, CTM_REG_INJ_MASK, 0xF0u, 0);
  expect(test, "loaded", read_reg(test, model, CTM_REG_INJ_KEY), CTM_INJ_LOADED);
  write_reg(test, model, CTM_REG_INJ_FIRE, 0x004u, 1); /* word 4 >= N */
  write_reg(test, model, CTM_REG_INJ_FIRE, 0x301u, 1); /* copy 3 */
  write_reg(test, model, CTM_REG_INJ_FIRE, 0x081u, 1); /* reserved bit 7 */
  expect(test, "still loaded", read_reg(test, model, CTM_REG_INJ_KEY), CTM_INJ_LOADED);
  write_reg(test, model, CTM_REG_INJ_FIRE, 0x201u, 0); /* copy 2, word 1 */
  expect(test, "flipped", ctm_copy(model, 2, 1), 0xF0u);
  expect(test, "vote intact", read_reg(test, model, CTM_REG_WORD_BASE + 1), 0);
  expect(test, "idle after fire", read_reg(test, model, CTM_REG_INJ_KEY), CTM_INJ_IDLE);
  expect(test, "mask kept", read_reg(test, model, CTM_REG_INJ_MASK), 0xF0u);
  write_reg(test, model, CTM_REG_INJ_KEY, CTM_INJECT_KEY, 0);
  write_reg(test, model, CTM_REG_INJ_MASK, 0x1u, 0);
  write_reg(test, model, CTM_REG_IRQ_MASK, 0x1u, 0); /* another register disarms */
  expect(test, "disarmed", read_reg(test, model, CTM_REG_INJ_KEY), CTM_INJ_IDLE);
  /* Interval 1 from here: every word scrubbed within four cycles. */
  write_reg(test, model, CTM_REG_SCRUB_INTERVAL, 1, 0);
  idle(model, 8);
  expect(test, "injected copy repaired", ctm_copy(model, 2, 1), 0);
  expect(test, "counted", read_reg(test, model, CTM_REG_CORRECTIONS_0 + 2), 1);
  ctm_free(model);
}

static void test_slverr(selftest_t *test) {
  ctm_model_t *model = running_model(4, 0, NULL);
  int slverr;
  write_reg(test, model, CTM_REG_ID, 0, 1);
  write_reg(test, model, CTM_REG_PASS_CRC, 0, 1);
  write_reg(test, model, CTM_REG_WORD_BASE + 4, 0, 1);
  write_reg(test, model, 0x0Fu, 0, 1);
  write_reg(test, model, CTM_REG_SCRUB_INTERVAL, 0x01000000u, 1);
  write_reg(test, model, CTM_REG_IRQ_MASK, 0x2u, 1);
  (void)transfer(model, 0, 0x7Fu, 0, &slverr);
  expect(test, "unmapped read", (uint32_t)slverr, 1);
  (void)transfer(model, 0, CTM_REG_WORD_BASE + 4, 0, &slverr);
  expect(test, "read past the last word", (uint32_t)slverr, 1);
  expect(test, "PARAMS", read_reg(test, model, CTM_REG_PARAMS), 4);
  expect(test, "interval unchanged", read_reg(test, model, CTM_REG_SCRUB_INTERVAL), 0);
  expect(test, "mask unchanged", read_reg(test, model, CTM_REG_IRQ_MASK), 1);
  write_reg(test, model, 0xF83u, 0xCAFEu, 0); /* block-number bits are not decoded */
  expect(test, "word 3 written", read_reg(test, model, CTM_REG_WORD_BASE + 3), 0xCAFEu);
  ctm_free(model);
}

int ctm_selftest(int verbose) {
  selftest_t test = {0, 0, verbose};
  test_crc(&test);
  test_scrub_timing(&test);
  test_upset(&test);
  test_double_upset(&test);
  test_write_race(&test);
  test_injection(&test);
  test_slverr(&test);
  if (verbose) {
    printf("cedar_tmr_model selftest: %d checks, %d failed\n", test.checks, test.failures);
  }
  return test.failures;
}
