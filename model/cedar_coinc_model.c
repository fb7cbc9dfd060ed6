/* cedar_coinc_model: reference model of the coincidence trigger, written from the Coincidence
 * trigger chapter of the specification (see cedar_coinc_model.h). */
#include "cedar_coinc_model.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

static uint32_t sat_inc(uint32_t value) { return value == 0xFFFFFFFFu ? value : value + 1u; }

static uint32_t popcount16(uint32_t value) {
  uint32_t count = 0;
  for (uint32_t bit = 0; bit < CCM_CHANNELS; bit++) count += (value >> bit) & 1u;
  return count;
}

static void settings_reset(ccm_settings_t *set) {
  for (uint32_t ch = 0; ch < CCM_CHANNELS; ch++) {
    set->channel[ch].level = CCM_SAMPLE_MAX;
    set->channel[ch].hyst = 16;
    set->channel[ch].negative = 0;
    set->channel[ch].gate = 4;
  }
  for (uint32_t term = 0; term < CCM_TERMS; term++) {
    set->term[term].require = 0;
    set->term[term].veto = 0;
    set->term[term].mult = 1;
    set->term[term].enable = 0;
    set->term[term].prescale = 1;
  }
  set->rate_gate = CCM_RATE_GATE_RESET;
}

static void items_clear(ccm_model_t *model) {
  ccm_item_t *item = model->items_head;
  while (item != 0) {
    ccm_item_t *next = item->next;
    free(item);
    item = next;
  }
  model->items_head = 0;
  model->items_tail = 0;
  model->items_count = 0;
}

static void items_push(ccm_model_t *model, ccm_item_t *item) {
  item->next = 0;
  if (model->items_tail != 0) {
    model->items_tail->next = item;
  } else {
    model->items_head = item;
  }
  model->items_tail = item;
  if (!item->is_flush) model->items_count++;
}

static ccm_item_t *items_pop(ccm_model_t *model) {
  ccm_item_t *item = model->items_head;
  if (item == 0) return 0;
  model->items_head = item->next;
  if (model->items_head == 0) model->items_tail = 0;
  if (!item->is_flush) model->items_count--;
  return item;
}

ccm_model_t *ccm_new(uint32_t channels, uint32_t ring_blocks, uint32_t ring_base,
                     uint32_t ctrl_base) {
  ccm_model_t *model = (ccm_model_t *)calloc(1, sizeof(ccm_model_t));
  if (model == 0) return 0;
  if (channels < 1) channels = 1;
  if (channels > CCM_CHANNELS) channels = CCM_CHANNELS;
  model->channels = channels;
  model->channel_mask = (channels >= 32u) ? 0xFFFFFFFFu : ((1u << channels) - 1u);
  model->packer = cbm_new(ring_blocks, ring_base, ctrl_base);
  if (model->packer == 0 || cbm_set_source(model->packer, CCM_BLOCK_TYPE, CCM_RECORD_WORDS)) {
    free(model);
    return 0;
  }
  ccm_reset(model);
  return model;
}

void ccm_free(ccm_model_t *model) {
  if (model == 0) return;
  items_clear(model);
  cbm_free(model->packer);
  free(model);
}

void ccm_reset(ccm_model_t *model) {
  settings_reset(&model->shadow);
  settings_reset(&model->active);
  model->restart_request = 0;
  model->armed = 0;
  memset(model->gate_count, 0, sizeof(model->gate_count));
  model->cond_prev = 0;
  memset(model->prescale_count, 0, sizeof(model->prescale_count));
  model->periods = 0;
  model->gate_left = 0;
  model->pipe_head = 0;
  model->pipe_count = 0;
  memset(model->work_hits, 0, sizeof(model->work_hits));
  memset(model->work_triggers, 0, sizeof(model->work_triggers));
  model->work_periods = 0;
  memset(model->latched_hits, 0, sizeof(model->latched_hits));
  memset(model->latched_triggers, 0, sizeof(model->latched_triggers));
  model->latched_periods = 0;
  model->gate_seq = 0;
  model->gate_open = 0;
  model->triggers_live = 0;
  items_clear(model);
  model->records_expected = 0;
  model->records_dropped = 0;
  model->flushes = 0;
  cbm_reset(model->packer);
  model->message[0] = 0;
}

/* ---- registers ---- */

int ccm_reg_read(const ccm_model_t *model, uint32_t addr, uint32_t *data) {
  uint32_t value = 0;
  addr &= 0xFFu;
  *data = 0;
  if (addr == CCM_REG_ID) {
    value = CCM_ID_VALUE;
  } else if (addr == CCM_REG_CMD) {
    value = 0;
  } else if (addr == CCM_REG_RATE_GATE) {
    value = model->shadow.rate_gate;
  } else if (addr == CCM_REG_STATUS || addr == CCM_REG_DROPPED || addr == CCM_REG_BLOCKS) {
    return CCM_REG_UNMODELLED;
  } else if (addr == CCM_REG_GATE_SEQ) {
    value = model->gate_seq;
  } else if (addr == CCM_REG_GATE_PERIODS) {
    value = model->latched_periods;
  } else if (addr == CCM_REG_TRIGGERS) {
    value = model->triggers_live;
  } else if (addr >= CCM_REG_TERM_BASE && addr < CCM_REG_TERM_BASE + 4u * CCM_TERMS) {
    const ccm_term_set_t *term = &model->shadow.term[(addr - CCM_REG_TERM_BASE) / 4u];
    switch ((addr - CCM_REG_TERM_BASE) % 4u) {
      case 0: value = term->require; break;
      case 1: value = term->veto; break;
      case 2: value = (term->mult << 8) | term->enable; break;
      default: value = term->prescale; break;
    }
  } else if (addr >= CCM_REG_TERM_COUNT && addr < CCM_REG_TERM_COUNT + CCM_TERMS) {
    value = model->latched_triggers[addr - CCM_REG_TERM_COUNT];
  } else if (addr >= CCM_REG_CH_LEVEL && addr < CCM_REG_CH_LEVEL + model->channels) {
    const ccm_channel_set_t *ch = &model->shadow.channel[addr - CCM_REG_CH_LEVEL];
    value = ch->level | (ch->hyst << 16) | (ch->negative << 31);
  } else if (addr >= CCM_REG_CH_GATE && addr < CCM_REG_CH_GATE + model->channels) {
    value = model->shadow.channel[addr - CCM_REG_CH_GATE].gate;
  } else if (addr >= CCM_REG_CH_HITS && addr < CCM_REG_CH_HITS + model->channels) {
    value = model->latched_hits[addr - CCM_REG_CH_HITS];
  } else {
    return CCM_REG_SLVERR;
  }
  *data = value;
  return CCM_REG_OK;
}

int ccm_reg_write(ccm_model_t *model, uint32_t addr, uint32_t data) {
  addr &= 0xFFu;
  if (addr == CCM_REG_CMD) {
    if (data & 1u) model->restart_request = 1;
    if (data & 2u) ccm_flush(model);
    return CCM_REG_OK;
  }
  if (addr == CCM_REG_RATE_GATE) {
    if (data == 0) return CCM_REG_SLVERR;
    model->shadow.rate_gate = data;
    return CCM_REG_OK;
  }
  if (addr >= CCM_REG_TERM_BASE && addr < CCM_REG_TERM_BASE + 4u * CCM_TERMS) {
    ccm_term_set_t *term = &model->shadow.term[(addr - CCM_REG_TERM_BASE) / 4u];
    switch ((addr - CCM_REG_TERM_BASE) % 4u) {
      case 0: term->require = data & 0xFFFFu & model->channel_mask; break;
      case 1: term->veto = data & 0xFFFFu & model->channel_mask; break;
      case 2: {
        uint32_t mult = (data >> 8) & 0x1Fu;
        if (mult < 1u || mult > CCM_MULT_MAX) return CCM_REG_SLVERR;
        term->mult = mult;
        term->enable = data & 1u;
        break;
      }
      default: {
        uint32_t prescale = data & 0xFFFFu;
        if (prescale == 0) return CCM_REG_SLVERR;
        term->prescale = prescale;
        break;
      }
    }
    return CCM_REG_OK;
  }
  if (addr >= CCM_REG_CH_LEVEL && addr < CCM_REG_CH_LEVEL + model->channels) {
    ccm_channel_set_t *ch = &model->shadow.channel[addr - CCM_REG_CH_LEVEL];
    ch->level = data & CCM_SAMPLE_MAX;
    ch->hyst = (data >> 16) & CCM_SAMPLE_MAX;
    ch->negative = data >> 31;
    return CCM_REG_OK;
  }
  if (addr >= CCM_REG_CH_GATE && addr < CCM_REG_CH_GATE + model->channels) {
    uint32_t gate = data & 0x7Fu;
    if (gate < 1u || gate > CCM_GATE_MAX) return CCM_REG_SLVERR;
    model->shadow.channel[addr - CCM_REG_CH_GATE].gate = gate;
    return CCM_REG_OK;
  }
  /* Identity, status and counters are read only; everything else is unmapped. */
  return CCM_REG_SLVERR;
}

/* ---- datapath ---- */

ccm_period_t ccm_period(ccm_model_t *model, const uint32_t *samples) {
  ccm_period_t result;
  memset(&result, 0, sizeof(result));
  result.ts = model->periods & 0xFFFFFFFFFFFFull;
  result.gate_start = model->periods == 0 || model->restart_request || model->gate_left == 0;
  if (result.gate_start) {
    model->active = model->shadow;
    model->gate_left = model->active.rate_gate;
    model->restart_request = 0;
  }
  const ccm_settings_t *set = &model->active;
  for (uint32_t ch = 0; ch < model->channels; ch++) {
    const ccm_channel_set_t *chs = &set->channel[ch];
    uint32_t sample = samples[ch] & CCM_SAMPLE_MAX;
    uint32_t cross, rearm;
    if (chs->negative) {
      uint32_t limit = chs->level + chs->hyst;
      if (limit > CCM_SAMPLE_MAX) limit = CCM_SAMPLE_MAX;
      cross = sample <= chs->level;
      rearm = sample > limit;
    } else {
      uint32_t limit = chs->level >= chs->hyst ? chs->level - chs->hyst : 0u;
      cross = sample >= chs->level;
      rearm = sample < limit;
    }
    uint32_t armed = (model->armed >> ch) & 1u;
    uint32_t hit = armed && cross;
    uint32_t next_armed = armed ? !cross : rearm;
    model->armed = (model->armed & ~(1u << ch)) | (next_armed << ch);
    uint32_t gated = hit || model->gate_count[ch] != 0;
    if (hit) {
      model->gate_count[ch] = chs->gate - 1u;
    } else if (model->gate_count[ch] != 0) {
      model->gate_count[ch]--;
    }
    result.hits |= hit << ch;
    result.gated |= gated << ch;
  }
  for (uint32_t term = 0; term < CCM_TERMS; term++) {
    const ccm_term_set_t *ts = &set->term[term];
    uint32_t cond = ts->enable && popcount16(result.gated & ts->require) >= ts->mult &&
                    (result.gated & ts->veto) == 0;
    uint32_t fired = cond && !((model->cond_prev >> term) & 1u);
    model->cond_prev = (model->cond_prev & ~(1u << term)) | (cond << term);
    if (fired) {
      result.fired |= 1u << term;
      if (model->prescale_count[term] == 0) {
        result.triggered |= 1u << term;
        model->prescale_count[term] = ts->prescale - 1u;
      } else {
        model->prescale_count[term]--;
      }
    }
  }
  for (uint32_t term = 0; term < CCM_TERMS; term++) {
    if ((result.triggered >> term) & 1u) {
      result.term = term;
      break;
    }
  }
  model->gate_left--;
  model->periods++;
  if (model->pipe_count < CCM_PIPE) {
    model->pipe[(model->pipe_head + model->pipe_count) % CCM_PIPE] = result;
    model->pipe_count++;
  }
  return result;
}

void ccm_record_words(const ccm_period_t *result, uint32_t *words) {
  words[0] = (result->triggered << 28) | (result->fired << 24) |
             (uint32_t)((result->ts >> 32) & 0xFFFFu);
  words[1] = (uint32_t)result->ts;
  words[2] = (result->hits << 16) | result->gated;
}

int ccm_stage5(ccm_model_t *model) {
  if (model->pipe_count == 0) return -1;
  ccm_period_t result = model->pipe[model->pipe_head];
  model->pipe_head = (model->pipe_head + 1u) % CCM_PIPE;
  model->pipe_count--;
  if (result.gate_start) {
    if (model->gate_open) {
      memcpy(model->latched_hits, model->work_hits, sizeof(model->work_hits));
      memcpy(model->latched_triggers, model->work_triggers, sizeof(model->work_triggers));
      model->latched_periods = model->work_periods;
      model->gate_seq = sat_inc(model->gate_seq);
    }
    memset(model->work_hits, 0, sizeof(model->work_hits));
    memset(model->work_triggers, 0, sizeof(model->work_triggers));
    model->work_periods = 0;
    model->gate_open = 1;
  }
  model->work_periods = sat_inc(model->work_periods);
  for (uint32_t ch = 0; ch < CCM_CHANNELS; ch++) {
    if ((result.hits >> ch) & 1u) model->work_hits[ch] = sat_inc(model->work_hits[ch]);
  }
  for (uint32_t term = 0; term < CCM_TERMS; term++) {
    if ((result.triggered >> term) & 1u) {
      model->work_triggers[term] = sat_inc(model->work_triggers[term]);
    }
  }
  if (result.triggered != 0) {
    ccm_item_t *item = (ccm_item_t *)calloc(1, sizeof(ccm_item_t));
    model->triggers_live = sat_inc(model->triggers_live);
    if (item == 0) return -1;
    item->is_flush = 0;
    item->ts = result.ts;
    ccm_record_words(&result, item->words);
    items_push(model, item);
    model->records_expected++;
  }
  return 0;
}

uint32_t ccm_pending_periods(const ccm_model_t *model) { return model->pipe_count; }

void ccm_flush(ccm_model_t *model) {
  ccm_item_t *item = (ccm_item_t *)calloc(1, sizeof(ccm_item_t));
  if (item == 0) return;
  item->is_flush = 1;
  items_push(model, item);
  model->flushes++;
}

/* ---- blocks ---- */

void ccm_check_word(ccm_model_t *model, uint32_t index, uint32_t word) {
  if (index < CBM_BLOCK_WORDS) model->check_words[index] = word;
}

const char *ccm_message(const ccm_model_t *model) { return model->message; }
uint32_t ccm_items_left(const ccm_model_t *model) { return model->items_count; }
uint64_t ccm_records_dropped(const ccm_model_t *model) { return model->records_dropped; }
uint64_t ccm_records_expected(const ccm_model_t *model) { return model->records_expected; }

uint32_t ccm_drop_remaining(ccm_model_t *model) {
  uint32_t dropped = 0;
  ccm_item_t *item;
  while ((item = items_pop(model)) != 0) {
    if (item->is_flush) {
      cbm_close(model->packer);
    } else {
      dropped++;
      model->records_dropped++;
    }
    free(item);
  }
  return dropped;
}

#define CCM_FAIL(...)                                                     \
  do {                                                                    \
    snprintf(model->message, sizeof(model->message), __VA_ARGS__);        \
    return -1;                                                            \
  } while (0)

int ccm_check_block(ccm_model_t *model, uint32_t sequence, uint32_t address, int drops_allowed) {
  const uint32_t *words = model->check_words;
  uint32_t capacity = CBM_PAYLOAD_WORDS / CCM_RECORD_WORDS;
  uint32_t count = words[CBM_HDR_COUNT];
  model->message[0] = 0;
  if ((words[CBM_HDR_MAGIC] & 0xFFu) != CCM_BLOCK_TYPE) {
    CCM_FAIL("block %u: header word 0 is 0x%08x, not a coincidence block", sequence,
             words[CBM_HDR_MAGIC]);
  }
  if (count == 0 || count > capacity) {
    CCM_FAIL("block %u: header count %u (1 .. %u)", sequence, count, capacity);
  }
  if (cbm_pending(model->packer) != 0) {
    CCM_FAIL("block %u: the model completed block %u, which was never exposed", sequence,
             cbm_head(model->packer)->sequence);
  }
  for (uint32_t rec = 0; rec < count; rec++) {
    const uint32_t *actual = &words[CBM_HEADER_WORDS + CCM_RECORD_WORDS * rec];
    uint64_t ts = ((uint64_t)(actual[0] & 0xFFFFu) << 32) | actual[1];
    uint32_t skipped = 0;
    ccm_item_t *item;
    for (;;) {
      item = items_pop(model);
      if (item == 0) {
        CCM_FAIL("block %u record %u (ts %llu, words %08x %08x %08x): no such record expected",
                 sequence, rec, (unsigned long long)ts, actual[0], actual[1], actual[2]);
      }
      if (item->is_flush) {
        free(item);
        cbm_close(model->packer);
        if (cbm_pending(model->packer) != 0) {
          CCM_FAIL("block %u record %u (ts %llu): a flush requested before it should have "
                   "closed the block", sequence, rec, (unsigned long long)ts);
        }
        continue;
      }
      if (item->ts == ts) break;
      if (!drops_allowed) {
        uint64_t want = item->ts;
        free(item);
        CCM_FAIL("block %u record %u: ts %llu found where ts %llu was expected (record "
                 "missing)", sequence, rec, (unsigned long long)ts, (unsigned long long)want);
      }
      skipped++;
      model->records_dropped++;
      free(item);
    }
    uint32_t expected[CCM_RECORD_WORDS];
    memcpy(expected, item->words, sizeof(expected));
    free(item);
    if (skipped != 0) expected[0] |= CCM_REC_GAP_BIT;
    for (uint32_t word = 0; word < CCM_RECORD_WORDS; word++) {
      if (actual[word] != expected[word]) {
        CCM_FAIL("block %u record %u (ts %llu) word %u: 0x%08x, expected 0x%08x (%u dropped "
                 "before it)", sequence, rec, (unsigned long long)ts, word, actual[word],
                 expected[word], skipped);
      }
    }
    uint32_t drops = skipped > CCM_DROPS_MAX ? CCM_DROPS_MAX : skipped;
    if (cbm_record_words(model->packer, expected, CCM_RECORD_WORDS, ts, drops) < 0) {
      CCM_FAIL("block %u: packer refused a record", sequence);
    }
    if (cbm_pending(model->packer) != 0) {
      CCM_FAIL("block %u record %u: the model's block closed before this record", sequence, rec);
    }
  }
  if (count < capacity) {
    /* Closed short: only a flush does that here (no flush timeout in the bench's
     * configurations); expected records before the flush are drops. */
    ccm_item_t *item;
    for (;;) {
      item = items_pop(model);
      if (item == 0) {
        CCM_FAIL("block %u closed after %u records without a flush", sequence, count);
      }
      if (item->is_flush) {
        free(item);
        break;
      }
      if (!drops_allowed) {
        uint64_t want = item->ts;
        free(item);
        CCM_FAIL("block %u closed after %u records without a flush; record ts %llu expected "
                 "next", sequence, count, (unsigned long long)want);
      }
      model->records_dropped++;
      free(item);
    }
  }
  cbm_close(model->packer);
  if (cbm_pending(model->packer) != 1) {
    CCM_FAIL("block %u: the model has %u blocks, expected 1", sequence,
             cbm_pending(model->packer));
  }
  const cbm_block_t *block = cbm_head(model->packer);
  if (block->sequence != sequence || block->address != address) {
    CCM_FAIL("block %u at 0x%06x: the model's is block %u at 0x%06x", sequence, address,
             block->sequence, block->address);
  }
  for (uint32_t word = 0; word < CBM_BLOCK_WORDS; word++) {
    if (block->words[word] != words[word]) {
      uint32_t want = block->words[word];
      cbm_pop(model->packer);
      CCM_FAIL("block %u word %u: 0x%08x, expected 0x%08x", sequence, word, words[word], want);
    }
  }
  cbm_pop(model->packer);
  return 0;
}
