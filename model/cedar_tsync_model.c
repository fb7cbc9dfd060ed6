/* cedar_tsync_model: reference model of the timestamp synchronizer, written from the
 * specification (Timestamp synchronizer), one call per clock cycle. Blocks go through the
 * block packer model (Companion blocks, blocks and the shared block writer). */
#include "cedar_tsync_model.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define CTM_ID_MAGIC 0xCEDAu
#define CTM_VERSION 0x10u

void ctm_default_cfg(ctm_cfg_t *cfg) {
  cfg->filter_width = 40u;
  cfg->expected_period = 400000000u;
  cfg->tolerance = 400000u;
  cfg->lock_count = 4u;
  cfg->loss_count = 8u;
  cfg->frac_log2 = 58u;
  cfg->expected_min = 1u << 27;
  cfg->expected_max = 0xFFFFFFFFu - (1u << 24) + 1u;
  cfg->tolerance_max = (1u << 24) - 1u;
  cfg->ring_blocks = 4u;
  cfg->ring_base = 0x010000u;
  cfg->ctrl_base = 0x000070u;
}

uint32_t ctm_divide(uint32_t frac_log2, uint32_t period) {
  /* Restoring division of 2^frac_log2 by period, one quotient bit per iteration; the
   * quotient fits 32 bits because period > 2^(frac_log2 - 32). */
  uint64_t remainder = 1ull << (frac_log2 - 32u);
  uint32_t quotient = 0;
  int bit;
  for (bit = 0; bit < 32; bit++) {
    remainder <<= 1;
    quotient <<= 1;
    if (remainder >= period) {
      remainder -= period;
      quotient |= 1u;
    }
  }
  return quotient;
}

uint32_t ctm_fraction(const ctm_model_t *model, uint64_t accum) {
  uint32_t shift = model->cfg.frac_log2;
  if (accum >= (1ull << shift)) {
    return 0xFFFFFFFFu;
  }
  return (uint32_t)(accum >> (shift - 32u));
}

ctm_model_t *ctm_new(const ctm_cfg_t *cfg) {
  ctm_model_t *model = (ctm_model_t *)calloc(1, sizeof(ctm_model_t));
  if (model == 0) {
    return 0;
  }
  model->cfg = *cfg;
  model->blocks = cbm_new(cfg->ring_blocks, cfg->ring_base, cfg->ctrl_base);
  if (model->blocks == 0 || cbm_set_source(model->blocks, CTM_BLOCK_TYPE, CTM_RECORD_WORDS) != 0) {
    free(model);
    return 0;
  }
  ctm_reset(model);
  return model;
}

void ctm_free(ctm_model_t *model) {
  if (model != 0) {
    cbm_free(model->blocks);
    free(model);
  }
}

void ctm_reset(ctm_model_t *model) {
  cbm_model_t *blocks = model->blocks;
  ctm_cfg_t cfg = model->cfg;
  memset(model, 0, sizeof(*model));
  model->cfg = cfg;
  model->blocks = blocks;
  cbm_reset(blocks);
  model->filter_width = cfg.filter_width;
  model->expected = cfg.expected_period;
  model->tolerance = cfg.tolerance;
  model->lock_n = cfg.lock_count;
  model->lock_m = cfg.loss_count;
  model->state = CTM_SEARCH;
  model->step = ctm_divide(cfg.frac_log2, cfg.expected_period);
}

/* ---- register port ---- */

/* Writes take effect at the end of the cycle of their access (the datapath sees them from
 * the cycle after); they are held until ctm_step has modelled that cycle. */
int ctm_reg_write(ctm_model_t *model, uint32_t addr, uint32_t data) {
  int refused = 0;
  switch (addr) {
    case CTM_REG_CTRL:
    case CTM_REG_CMD:
    case CTM_REG_SECONDS_NEXT:
      break;
    case CTM_REG_FILTER_WIDTH:
      refused = (data == 0u || data > 0xFFFFu);
      break;
    case CTM_REG_EXPECTED:
      refused = (data < model->cfg.expected_min || data > model->cfg.expected_max);
      break;
    case CTM_REG_TOLERANCE:
      refused = (data > model->cfg.tolerance_max);
      break;
    case CTM_REG_LOCK:
      refused = ((data & 0xFFu) == 0u || ((data >> 8) & 0xFFu) == 0u);
      break;
    default:
      /* Read-only and unmapped addresses. */
      refused = 1;
      break;
  }
  if (!refused && model->queued < CTM_WRITE_QUEUE) {
    model->queued_addr[model->queued] = addr;
    model->queued_data[model->queued] = data;
    model->queued++;
  }
  return refused;
}

static void apply_write(ctm_model_t *model, uint32_t addr, uint32_t data) {
  switch (addr) {
    case CTM_REG_CTRL:
      if ((data & 1u) != model->falling) {
        model->falling_changed = 1;
      }
      model->falling = data & 1u;
      model->pulse_irq = (data >> 1) & 1u;
      break;
    case CTM_REG_CMD:
      if (data & 2u) {
        model->resync_pending = 1;
      }
      break;
    case CTM_REG_FILTER_WIDTH:
      model->filter_width = data;
      break;
    case CTM_REG_EXPECTED:
      model->expected = data;
      break;
    case CTM_REG_TOLERANCE:
      model->tolerance = data;
      break;
    case CTM_REG_LOCK:
      model->lock_n = data & 0xFFu;
      model->lock_m = (data >> 8) & 0xFFu;
      break;
    case CTM_REG_SECONDS_NEXT:
      model->seconds_next = data;
      model->load_pending = 1;
      break;
    default:
      break;
  }
}

uint32_t ctm_status(const ctm_model_t *model) {
  uint32_t locked = (model->state == CTM_LOCKED || model->state == CTM_HOLDOVER);
  return model->state | (locked << 2) | (model->holdover << 3) | (model->load_pending << 4) |
         ((uint32_t)model->ref_valid << 5) | (model->last_flags << 8) | (model->good_run << 16) |
         (model->misses << 24);
}

int ctm_reg_read(ctm_model_t *model, uint32_t addr, uint32_t *rdata) {
  uint32_t value = 0;
  int refused = 0;
  switch (addr) {
    case CTM_REG_ID:
      value = (CTM_ID_MAGIC << 16) | (CTM_BLOCK_TYPE << 8) | CTM_VERSION;
      break;
    case CTM_REG_CTRL:
      value = model->falling | (model->pulse_irq << 1);
      break;
    case CTM_REG_CMD:
      value = 0;
      break;
    case CTM_REG_FILTER_WIDTH:
      value = model->filter_width;
      break;
    case CTM_REG_EXPECTED:
      value = model->expected;
      break;
    case CTM_REG_TOLERANCE:
      value = model->tolerance;
      break;
    case CTM_REG_LOCK:
      value = model->lock_n | (model->lock_m << 8);
      break;
    case CTM_REG_SECONDS_NEXT:
      value = model->seconds_next;
      break;
    case CTM_REG_STATUS:
      value = ctm_status(model);
      break;
    case CTM_REG_PULSE_LT_LO:
      value = model->last_words[1];
      model->latched_hi = model->last_words[2] & 0x3FFFFu;
      model->latched_period = model->last_words[3];
      model->latched_seconds = model->last_words[0];
      break;
    case CTM_REG_PULSE_LT_HI:
      value = model->latched_hi;
      break;
    case CTM_REG_PULSE_PERIOD:
      value = model->latched_period;
      break;
    case CTM_REG_PULSE_SECONDS:
      value = model->latched_seconds;
      break;
    case CTM_REG_MT_SECONDS:
      value = (uint32_t)(model->mission_out >> 32);
      model->latched_fraction = (uint32_t)model->mission_out;
      break;
    case CTM_REG_MT_FRACTION:
      value = model->latched_fraction;
      break;
    case CTM_REG_STEP:
      value = model->step;
      break;
    case CTM_REG_CNT_GOOD:
      value = model->cnt_good;
      break;
    case CTM_REG_CNT_EARLY:
      value = model->cnt_early;
      break;
    case CTM_REG_CNT_MISSING:
      value = model->cnt_missing;
      break;
    case CTM_REG_CNT_GLITCH:
      value = model->cnt_glitch;
      break;
    case CTM_REG_CNT_DROPPED:
      value = model->cnt_dropped;
      break;
    case CTM_REG_CNT_BLOCKS:
      value = model->cnt_blocks;
      break;
    default:
      refused = 1;
      break;
  }
  *rdata = refused ? 0u : value;
  return refused;
}

int ctm_flush(ctm_model_t *model) { return cbm_close(model->blocks); }

static uint32_t saturate_inc(uint32_t count, uint32_t limit) {
  return count < limit ? count + 1u : limit;
}

void ctm_block_exposed(ctm_model_t *model) {
  model->cnt_blocks = saturate_inc(model->cnt_blocks, CTM_COUNT_MAX);
}

uint64_t ctm_mission_time(const ctm_model_t *model) { return model->mission_out; }

const ctm_pulse_t *ctm_event(const ctm_model_t *model) {
  return model->event_now ? &model->event : 0;
}

const char *ctm_error(const ctm_model_t *model) { return model->error; }

/* ---- lock state machine: one pulse event of class cls ----
 * Good run and misses count pulses in a row (saturating), updated before the state's
 * condition is read: first clears both, good counts the run and clears the misses, early
 * clears the run, missing clears the run and counts the misses. */
static void lock_update(ctm_model_t *model, uint32_t cls) {
  switch (cls) {
    case CTM_CLASS_FIRST:
      model->good_run = 0;
      model->misses = 0;
      break;
    case CTM_CLASS_GOOD:
      model->good_run = saturate_inc(model->good_run, CTM_RUN_MAX);
      model->misses = 0;
      break;
    case CTM_CLASS_EARLY:
      model->good_run = 0;
      break;
    default:
      model->good_run = 0;
      model->misses = saturate_inc(model->misses, CTM_RUN_MAX);
      break;
  }
  switch (model->state) {
    case CTM_SEARCH:
      if (cls == CTM_CLASS_FIRST) model->state = CTM_TRACK;
      break;
    case CTM_TRACK:
      if (cls == CTM_CLASS_GOOD && model->good_run >= model->lock_n) {
        model->state = CTM_LOCKED;
      } else if (cls == CTM_CLASS_GENERATED && model->misses >= model->lock_m) {
        model->state = CTM_SEARCH;
      }
      break;
    case CTM_LOCKED:
      if (cls == CTM_CLASS_GENERATED) {
        model->state = (model->misses >= model->lock_m) ? CTM_SEARCH : CTM_HOLDOVER;
      }
      break;
    default: /* HOLDOVER */
      if (cls == CTM_CLASS_GOOD) {
        model->state = CTM_LOCKED;
      } else if (cls == CTM_CLASS_GENERATED && model->misses >= model->lock_m) {
        model->state = CTM_SEARCH;
      }
      break;
  }
}

/* ---- one pulse event in cycle t ---- */
static int pulse_event(ctm_model_t *model, int generated, uint64_t start, int source_busy) {
  uint64_t t = model->cycle;
  uint64_t one_second = 1ull << model->cfg.frac_log2;
  ctm_pulse_t *event = &model->event;
  uint32_t cls;
  uint32_t period;
  uint32_t flags = 0;
  uint32_t loaded = 0;
  int busy;

  memset(event, 0, sizeof(*event));
  if (generated) {
    start = (model->ref + model->win_expected) & CTM_LT_MASK;
    period = model->win_expected;
    cls = CTM_CLASS_GENERATED;
  } else if (model->state == CTM_SEARCH) {
    cls = CTM_CLASS_FIRST;
    period = model->ref_valid ? (uint32_t)(start - model->ref) : 0u;
  } else {
    uint64_t measured = (start - model->ref) & CTM_LT_MASK;
    if (measured < model->win_lo) {
      cls = CTM_CLASS_EARLY;
    } else if (measured <= model->win_hi) {
      cls = CTM_CLASS_GOOD;
    } else {
      snprintf(model->error, sizeof(model->error),
               "cycle %llu: real pulse after the window without a generated pulse first",
               (unsigned long long)t);
      return -1;
    }
    period = (uint32_t)measured;
  }

  /* Seconds, holdover flag, fraction and reference: every class but early. */
  if (cls != CTM_CLASS_EARLY) {
    if (model->load_pending) {
      model->seconds = model->seconds_next;
      model->load_pending = 0;
      loaded = 1;
    } else {
      model->seconds++;
    }
    model->holdover = (cls == CTM_CLASS_GENERATED);
    model->ref = start;
    model->ref_valid = 1;
    model->win_expected = model->expected;
    model->win_lo = model->expected - model->tolerance;
    model->win_hi = model->expected + model->tolerance;
  }
  if (cls == CTM_CLASS_GOOD) {
    model->div_step = ctm_divide(model->cfg.frac_log2, period);
    model->div_done = t + CTM_DIV_LATENCY;
  }
  lock_update(model, cls);
  switch (cls) {
    case CTM_CLASS_GOOD:
      model->cnt_good = saturate_inc(model->cnt_good, CTM_COUNT_MAX);
      flags |= CTM_FLAG_GOOD;
      break;
    case CTM_CLASS_EARLY:
      model->cnt_early = saturate_inc(model->cnt_early, CTM_COUNT_MAX);
      flags |= CTM_FLAG_EARLY;
      break;
    case CTM_CLASS_GENERATED:
      model->cnt_missing = saturate_inc(model->cnt_missing, CTM_COUNT_MAX);
      flags |= CTM_FLAG_GENERATED;
      break;
    default:
      flags |= CTM_FLAG_FIRST;
      break;
  }
  if (loaded) flags |= CTM_FLAG_LOADED;
  if (model->state == CTM_LOCKED || model->state == CTM_HOLDOVER) flags |= CTM_FLAG_LOCKED;
  if (model->holdover) flags |= CTM_FLAG_HOLDOVER;
  if (model->pending_drops != 0) flags |= CTM_FLAG_GAP;
  model->last_flags = flags;

  event->event_cycle = t;
  event->run_start = start;
  event->local_time = (start - CTM_SYNC_STAGES) & CTM_LT_MASK;
  event->pulse_class = cls;
  event->words[0] = model->seconds;
  event->words[1] = (uint32_t)(event->local_time >> 2);
  event->words[2] = (flags << 24) | (model->state << 20) |
                    ((uint32_t)(event->local_time & 3u) << 16) |
                    (uint32_t)((event->local_time >> 34) & 0xFFFFu);
  event->words[3] = period;
  memcpy(model->last_words, event->words, sizeof(model->last_words));

  /* The record source holds one record: busy while the writer has not taken the previous
   * record's last word, and in the cycles before it is offered (from P + 3). */
  busy = source_busy || (model->any_capture && t - model->last_capture < 3u);
  if (busy) {
    event->dropped = 1;
    model->cnt_dropped = saturate_inc(model->cnt_dropped, CTM_COUNT_MAX);
    model->pending_drops = saturate_inc(model->pending_drops, CTM_DROPS_MAX);
  } else {
    event->drops = model->pending_drops;
    model->pending_drops = 0;
    model->last_capture = t;
    model->any_capture = 1;
    if (cbm_record_words(model->blocks, event->words, CTM_RECORD_WORDS, event->local_time >> 2,
                         event->drops) < 0) {
      snprintf(model->error, sizeof(model->error), "block model refused a record");
      return -1;
    }
  }

  /* Accumulator at P + 1. */
  if (cls == CTM_CLASS_GOOD || cls == CTM_CLASS_FIRST) {
    model->accum = 0;
  } else if (cls == CTM_CLASS_GENERATED) {
    model->accum = (model->accum < one_second) ? 0 : model->accum + model->step - one_second;
  } else {
    return 0; /* early: the accumulator steps as usual */
  }
  return 1;
}

int ctm_step(ctm_model_t *model, int pin_at_end, int source_busy) {
  uint64_t t = model->cycle;
  uint64_t three_seconds = 3ull << model->cfg.frac_log2;
  uint64_t window_end;
  int x = model->sync2 ^ (int)model->falling;
  int filtered_next = model->filtered;
  int confirm = 0;
  /* A run in progress is one counted in an earlier cycle: in the cycle that ends it (x back
   * at the filtered level) it still blocks a missing-pulse decision. */
  int in_progress = (model->run_count != 0) && (model->filtered == 0);
  int blocked = 0;
  int accum_set = 0;
  uint32_t index;
  uint32_t seconds_shown = model->seconds;
  uint64_t accum_shown = model->accum;
  int real_event = -1;

  model->event_now = 0;

  /* Glitch filter. */
  if (model->falling_changed) {
    filtered_next = x;
    model->run_count = 0;
    model->falling_changed = 0;
  } else if (x != model->filtered) {
    if (model->run_count == 0) {
      model->run_start = t;
    }
    model->run_count++;
    if (model->run_count >= model->filter_width) {
      filtered_next = x;
      model->run_count = 0;
      confirm = (x == 1);
    }
  } else {
    if (model->run_count != 0) {
      model->cnt_glitch = saturate_inc(model->cnt_glitch, CTM_COUNT_MAX);
    }
    model->run_count = 0;
  }

  /* A real pulse event in this cycle. */
  for (index = 0; index < model->edges; index++) {
    if (model->edge_event[index] == t) {
      real_event = (int)index;
    }
  }
  if (real_event >= 0 && model->generated_pending) {
    snprintf(model->error, sizeof(model->error),
             "cycle %llu: a real and a generated pulse event in one cycle", (unsigned long long)t);
    return -1;
  }
  if (real_event >= 0 || model->generated_pending) {
    uint64_t start = real_event >= 0 ? model->edge_start[real_event] : 0;
    int result;
    if (real_event >= 0) {
      for (index = (uint32_t)real_event; index + 1u < model->edges; index++) {
        model->edge_event[index] = model->edge_event[index + 1u];
        model->edge_start[index] = model->edge_start[index + 1u];
      }
      model->edges--;
    }
    result = pulse_event(model, model->generated_pending, start, source_busy);
    model->generated_pending = 0;
    if (result < 0) {
      return -1;
    }
    accum_set = result;
    model->event_now = 1;
    model->pulses++;
  } else if (model->ref_valid) {
    /* Missing pulse: overdue, and no in-window run or edge still to be decided. */
    window_end = model->ref + model->win_hi;
    if (t > window_end) {
      blocked = in_progress && model->run_start <= window_end;
      for (index = 0; index < model->edges; index++) {
        if (model->edge_start[index] <= window_end) {
          blocked = 1;
        }
      }
      if (!blocked) {
        model->generated_pending = 1;
      }
    }
  }

  /* Resync: in the cycle after the write, or one later if a pulse event is in that cycle. */
  if (model->resync_pending == 1u && model->event_now) {
    model->resync_pending = 2u;
  } else if (model->resync_pending != 0u) {
    model->state = CTM_SEARCH;
    model->good_run = 0;
    model->misses = 0;
    model->resync_pending = 0;
  }

  /* Mission time output of the next cycle: the seconds and accumulator of this one. */
  model->mission_out = ((uint64_t)seconds_shown << 32) | ctm_fraction(model, accum_shown);
  if (!accum_set) {
    if (model->accum < three_seconds) {
      model->accum += model->step;
    }
  }
  if (model->div_done != 0 && t + 1u == model->div_done) {
    model->step = model->div_step;
    model->div_done = 0;
  }

  /* Synchronizer, confirmed edges, filtered level, register writes. */
  model->sync2 = model->sync1;
  model->sync1 = pin_at_end ? 1 : 0;
  if (confirm) {
    /* An edge confirmed while an earlier one still waits for its class is lost (counted
     * with the glitches, never classified). */
    for (index = 0; index < model->edges; index++) {
      if (model->edge_event[index] >= t + 1u) {
        confirm = 0;
      }
    }
    if (!confirm) {
      model->cnt_glitch = saturate_inc(model->cnt_glitch, CTM_COUNT_MAX);
    }
  }
  if (confirm) {
    if (model->edges >= 4u) {
      snprintf(model->error, sizeof(model->error), "cycle %llu: too many edges in flight",
               (unsigned long long)t);
      return -1;
    }
    model->edge_event[model->edges] = t + 3u;
    model->edge_start[model->edges] = model->run_start;
    model->edges++;
  }
  model->filtered = filtered_next;
  for (index = 0; index < model->queued; index++) {
    apply_write(model, model->queued_addr[index], model->queued_data[index]);
  }
  model->queued = 0;
  model->cycle = t + 1u;
  return model->event_now;
}

/* ---- self-test: worked examples from the specification ---- */

static int st_checks;
static int st_failures;
static int st_verbose;

static void st_check(int ok, const char *what, unsigned long long got, unsigned long long want) {
  st_checks++;
  if (!ok) {
    st_failures++;
    printf("ctm_selftest: FAIL %s: got %llu (0x%llx), expected %llu (0x%llx)\n", what, got, got,
           want, want);
  } else if (st_verbose > 1) {
    printf("ctm_selftest: ok %s\n", what);
  }
}

#define ST_EQ(what, got, want) \
  st_check((unsigned long long)(got) == (unsigned long long)(want), what, \
           (unsigned long long)(got), (unsigned long long)(want))

/* Steps the model to cycle `until` with the pin at `level`; returns the last pulse event seen
 * (its cycle in *event_cycle, 0 if none) and copies it to *out. */
static int st_run(ctm_model_t *model, uint64_t until, int level, ctm_pulse_t *out,
                  uint64_t *event_cycle) {
  int events = 0;
  while (model->cycle < until) {
    uint64_t cycle = model->cycle;
    int result = ctm_step(model, level, 0);
    if (result < 0) {
      printf("ctm_selftest: model error: %s\n", ctm_error(model));
      st_failures++;
      return events;
    }
    if (result == 1) {
      *out = *ctm_event(model);
      *event_cycle = cycle;
      events++;
    }
  }
  return events;
}

/* A pulse: the pin is sampled high at the end of cycles edge .. edge + width - 1. */
static int st_pulse(ctm_model_t *model, uint64_t edge, uint64_t width, uint64_t until,
                    ctm_pulse_t *out, uint64_t *event_cycle) {
  int events = st_run(model, edge, 0, out, event_cycle);
  events += st_run(model, edge + width, 1, out, event_cycle);
  events += st_run(model, until, 0, out, event_cycle);
  return events;
}

int ctm_selftest(int verbose) {
  ctm_cfg_t cfg;
  ctm_model_t *model;
  ctm_pulse_t event;
  uint64_t event_cycle = 0;
  uint64_t accum;
  uint32_t rdata;
  int events;

  st_checks = 0;
  st_failures = 0;
  st_verbose = verbose;

  /* The specification's figures: S = floor(2^58 / 400,000,000) = 720,575,940 (2^58 =
   * 288,230,376,151,711,744). */
  ST_EQ("divider at 400 M cycles", ctm_divide(58, 400000000u), 720575940u);
  ST_EQ("divider at 2^27", ctm_divide(58, 1u << 27), 1u << 31);
  ST_EQ("divider at 2^27 - 2^24 + 1", ctm_divide(58, (1u << 27) - (1u << 24) + 1u),
        (uint32_t)((1ull << 58) / ((1u << 27) - (1u << 24) + 1u)));

  /* A small configuration: 2^44 units per second (period 10,000 cycles: S = floor(2^44 /
   * 10000) = 1,759,218,604), W = 3, window 9,900 .. 10,100, N = 2, M = 2. */
  ctm_default_cfg(&cfg);
  cfg.frac_log2 = 44;
  cfg.expected_min = 4096;
  cfg.expected_period = 10000;
  cfg.tolerance = 100;
  cfg.filter_width = 3;
  cfg.lock_count = 2;
  cfg.loss_count = 2;
  model = ctm_new(&cfg);
  if (model == 0) {
    printf("ctm_selftest: ctm_new failed\n");
    return 1;
  }
  ST_EQ("reset step", model->step, 1759218604u);

  /* Pulse 1: the pin changes during cycle 100 (sampled high at the end of it). Run start at
   * 102 (R), W-th count at 104, filtered level high at 105, pulse event at 107 = c + 4 + W.
   * E = 100: n = 25, p = 0. Class first (SEARCH, no reference): period 0, seconds 0 + 1,
   * state TRACK after it, flags first only. */
  events = st_run(model, 100, 0, &event, &event_cycle);
  events += st_run(model, 108, 1, &event, &event_cycle);
  ST_EQ("pulse 1 events", events, 1);
  ST_EQ("pulse 1 event cycle", event_cycle, 107);
  ST_EQ("pulse 1 run start", event.run_start, 102);
  ST_EQ("pulse 1 class", event.pulse_class, CTM_CLASS_FIRST);
  ST_EQ("pulse 1 word 0 seconds", event.words[0], 1);
  ST_EQ("pulse 1 word 1 n", event.words[1], 25);
  ST_EQ("pulse 1 word 2", event.words[2], (CTM_FLAG_FIRST << 24) | (CTM_TRACK << 20));
  ST_EQ("pulse 1 word 3 period", event.words[3], 0);
  /* Mission time: in cycle 108 the output shows cycle 107's seconds (0) and accumulator
   * (107 steps from 0); from 109 it shows {1, 0}. */
  accum = 107ull * 1759218604ull;
  ST_EQ("mission time before pulse 1", ctm_mission_time(model), accum >> 12);
  st_run(model, 109, 1, &event, &event_cycle);
  ST_EQ("mission time after pulse 1", ctm_mission_time(model), 1ull << 32);
  st_run(model, 110, 1, &event, &event_cycle);
  ST_EQ("mission time one step later", ctm_mission_time(model),
        (1ull << 32) | (1759218604ull >> 12));
  st_run(model, 120, 1, &event, &event_cycle);

  /* Pulse 2 at cycle 10,150 (p = 2): R = 10,152, period 10,050, good; TRACK with good run 1;
   * divider: S = floor(2^44 / 10050) = 1,750,466,273 in use from 10,157 + 34 = 10,191.
   * A loaded seconds value: SECONDS_NEXT = 500 written before it. */
  ctm_reg_write(model, CTM_REG_SECONDS_NEXT, 500);
  events = st_pulse(model, 10150, 30, 10158, &event, &event_cycle);
  ST_EQ("pulse 2 events", events, 1);
  ST_EQ("pulse 2 event cycle", event_cycle, 10157);
  ST_EQ("pulse 2 class", event.pulse_class, CTM_CLASS_GOOD);
  ST_EQ("pulse 2 seconds loaded", event.words[0], 500);
  ST_EQ("pulse 2 word 1", event.words[1], 10150 / 4);
  ST_EQ("pulse 2 word 2", event.words[2],
        ((CTM_FLAG_GOOD | CTM_FLAG_LOADED) << 24) | (CTM_TRACK << 20) | (2u << 16));
  ST_EQ("pulse 2 period", event.words[3], 10050);
  ctm_reg_read(model, CTM_REG_STATUS, &rdata);
  ST_EQ("status after pulse 2", rdata,
        CTM_TRACK | (1u << 5) | ((CTM_FLAG_GOOD | CTM_FLAG_LOADED) << 8) | (1u << 16));
  st_run(model, 10190, 0, &event, &event_cycle);
  ST_EQ("old step up to P + 33", model->step, 1759218604u);
  st_run(model, 10191, 0, &event, &event_cycle);
  ST_EQ("new step from P + 34", model->step, 1750466273u);
  st_run(model, 10192, 0, &event, &event_cycle);
  /* A at 10,191 is 33 old steps from 0 (cycles 10,158 .. 10,190); at 10,192 one new more. */
  ST_EQ("accumulator with the new step", model->accum,
        33ull * 1759218604ull + 1750466273ull);

  /* Pulse 3 at 20,148: period 9,998, good; good run 2 = N: LOCKED. Seconds 501. New step
   * floor(2^44 / 9998) = 1,759,570,518. */
  events = st_pulse(model, 20148, 30, 20200, &event, &event_cycle);
  ST_EQ("pulse 3 class", event.pulse_class, CTM_CLASS_GOOD);
  ST_EQ("pulse 3 period", event.words[3], 9998);
  ST_EQ("pulse 3 seconds", event.words[0], 501);
  ST_EQ("pulse 3 state", (event.words[2] >> 20) & 3u, CTM_LOCKED);
  ST_EQ("pulse 3 flags", event.words[2] >> 24, CTM_FLAG_GOOD | CTM_FLAG_LOCKED);
  ctm_reg_read(model, CTM_REG_STATUS, &rdata);
  ST_EQ("good run 2 after pulse 3", (rdata >> 16) & 0xFFu, 2);

  /* Early pulse at 25,000 (period 4,850 < 9,900): flagged, seconds unchanged (501), reference
   * unchanged, state LOCKED. */
  events = st_pulse(model, 25000, 10, 25100, &event, &event_cycle);
  ST_EQ("early events", events, 1);
  ST_EQ("early class", event.pulse_class, CTM_CLASS_EARLY);
  ST_EQ("early seconds", event.words[0], 501);
  ST_EQ("early period", event.words[3], 25002 - 20150);
  ST_EQ("early flags", event.words[2] >> 24, CTM_FLAG_EARLY | CTM_FLAG_LOCKED);
  ctm_reg_read(model, CTM_REG_STATUS, &rdata);
  ST_EQ("early clears the good run", (rdata >> 16) & 0xFFu, 0);

  /* A glitch of two cycles (< W): counted, no event. */
  events = st_pulse(model, 26000, 2, 26100, &event, &event_cycle);
  ST_EQ("glitch events", events, 0);
  ctm_reg_read(model, CTM_REG_CNT_GLITCH, &rdata);
  ST_EQ("glitch count", rdata, 1);

  /* No pulse near 30,150: the reference is 20,150 and hi 10,100, so the window closes after
   * 30,250; the generated pulse's event is in 30,252, with R = 30,150 and E = 30,148
   * (n = 7537, p = 0). LOCKED -> HOLDOVER (M = 2), misses 1, seconds 502. The accumulator
   * had passed one second (step 1,759,570,518 over 10,000 cycles > 2^44), so it keeps
   * A + S - 1 s. */
  {
    uint64_t accum_before;
    events = st_run(model, 30252, 0, &event, &event_cycle);
    ST_EQ("no event before the deadline", events, 0);
    accum_before = model->accum;
    events = st_run(model, 30253, 0, &event, &event_cycle);
    ST_EQ("generated event", events, 1);
    ST_EQ("generated event cycle", event_cycle, 30252);
    ST_EQ("generated class", event.pulse_class, CTM_CLASS_GENERATED);
    ST_EQ("generated word 1", event.words[1], 30148 / 4);
    ST_EQ("generated period", event.words[3], 10000);
    ST_EQ("generated seconds", event.words[0], 502);
    ST_EQ("generated flags", event.words[2] >> 24,
          CTM_FLAG_GENERATED | CTM_FLAG_LOCKED | CTM_FLAG_HOLDOVER);
    ST_EQ("generated state", (event.words[2] >> 20) & 3u, CTM_HOLDOVER);
    ctm_reg_read(model, CTM_REG_STATUS, &rdata);
    ST_EQ("misses 1 after the first miss", rdata >> 24, 1);
    ST_EQ("accumulator carried", model->accum, accum_before + 1759570518ull - (1ull << 44));
    ST_EQ("fraction held at one before the carry", accum_before >= (1ull << 44), 1);
  }

  /* Second missing pulse: reference 30,150 (window from EXPECTED 10,000): event at
   * 30,150 + 10,100 + 2 = 40,252; misses 2 = M: SEARCH. */
  events = st_run(model, 40253, 0, &event, &event_cycle);
  ST_EQ("second generated", events, 1);
  ST_EQ("second generated cycle", event_cycle, 40252);
  ST_EQ("second generated state", (event.words[2] >> 20) & 3u, CTM_SEARCH);
  ST_EQ("second generated flags", event.words[2] >> 24, CTM_FLAG_GENERATED | CTM_FLAG_HOLDOVER);
  ctm_reg_read(model, CTM_REG_STATUS, &rdata);
  ST_EQ("status misses", rdata >> 24, 2);

  /* A real pulse in SEARCH is first, whatever its period: at 45,000 (R 45,002, reference
   * 40,150): period 4,852 reported, TRACK, seconds 504. A glitch that straddles the deadline
   * of the new reference comes next. */
  events = st_pulse(model, 45000, 10, 45100, &event, &event_cycle);
  ST_EQ("first after search", event.pulse_class, CTM_CLASS_FIRST);
  ST_EQ("first period with a reference", event.words[3], 4852);
  ST_EQ("first seconds", event.words[0], 504);

  /* Deadline with a run in progress: reference 45,002, window closes after 55,102. A glitch
   * starting at R = 55,101 (pin from 55,099, two cycles) ends at 55,103 (x back low); the
   * missing pulse is declared in 55,104 and its event is in 55,105. */
  events = st_pulse(model, 55099, 2, 55106, &event, &event_cycle);
  ST_EQ("deferred generated", events, 1);
  ST_EQ("deferred generated cycle", event_cycle, 55105);
  ST_EQ("deferred generated class", event.pulse_class, CTM_CLASS_GENERATED);

  /* Registers: identity, refused values change nothing, unmapped and read-only refused. */
  ST_EQ("id read", ctm_reg_read(model, CTM_REG_ID, &rdata), 0);
  ST_EQ("id value", rdata, 0xCEDA0610u);
  ST_EQ("write to id refused", ctm_reg_write(model, CTM_REG_ID, 1), 1);
  ST_EQ("unmapped read refused", ctm_reg_read(model, 0x16, &rdata), 1);
  ST_EQ("filter width 0 refused", ctm_reg_write(model, CTM_REG_FILTER_WIDTH, 0), 1);
  ST_EQ("filter width 65536 refused", ctm_reg_write(model, CTM_REG_FILTER_WIDTH, 65536), 1);
  ST_EQ("lock N 0 refused", ctm_reg_write(model, CTM_REG_LOCK, 0x0300), 1);
  ST_EQ("tolerance 2^24 refused", ctm_reg_write(model, CTM_REG_TOLERANCE, 1u << 24), 1);
  st_run(model, model->cycle + 2, 0, &event, &event_cycle);
  ctm_reg_read(model, CTM_REG_FILTER_WIDTH, &rdata);
  ST_EQ("filter width unchanged", rdata, 3);

  ctm_free(model);
  if (verbose) {
    printf("ctm_selftest: %d checks, %d failed\n", st_checks, st_failures);
  }
  return st_failures;
}
