/* cedar_wave_model: reference model of cedar_wave, written from the specification
 * (Waveform-window capture; Companion blocks: shared conventions, shared block writer). It
 * keeps the two rings as the RAMs hold them (row addresses from 0 at each hand-over) and
 * reads traces back from them, so ring addressing, hand-over and window placement are all
 * modelled, not only the sample values. */
#include "cedar_wave_model.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define CWM_SAMPLE_MAX 0x3FFFu
#define CWM_LOST_MAX 0xFFFFu
#define CWM_COUNTER_MAX 0xFFFFFFFFu
#define CWM_TS_MASK 0xFFFFFFFFFFFFull

static uint32_t sat_inc(uint32_t value) { return value == CWM_COUNTER_MAX ? value : value + 1u; }

static uint32_t channel_mask(const cwm_model_t *model) {
  return model->channels >= 16u ? 0xFFFFu : ((1u << model->channels) - 1u);
}

cwm_model_t *cwm_new(uint32_t channels, uint32_t ring_blocks, uint32_t ring_base,
                     uint32_t ctrl_base) {
  cwm_model_t *model = (cwm_model_t *)calloc(1, sizeof(cwm_model_t));
  if (model == NULL) {
    return NULL;
  }
  model->channels = (channels == 0 || channels > CWM_MAX_CHANNELS) ? CWM_MAX_CHANNELS : channels;
  model->packer = cbm_new(ring_blocks == 0 ? 1u : ring_blocks, ring_base, ctrl_base);
  if (model->packer == NULL ||
      cbm_set_source(model->packer, CWM_BLOCK_TYPE_WAVE, CWM_TRACE_MAX_WORDS) != 0) {
    cbm_free(model->packer);
    free(model);
    return NULL;
  }
  cwm_reset(model);
  return model;
}

void cwm_free(cwm_model_t *model) {
  if (model == NULL) {
    return;
  }
  cbm_free(model->packer);
  free(model->traces);
  free(model);
}

void cwm_reset(cwm_model_t *model) {
  uint32_t channel;
  model->regs.ctrl = 0;
  model->regs.pre = 64;
  model->regs.win = 256;
  model->regs.chan_mask = channel_mask(model);
  model->regs.latency = 0;
  model->regs.self_mask = 0;
  for (channel = 0; channel < CWM_MAX_CHANNELS; channel++) {
    model->self_level[channel] = CWM_SELF_LEVEL_RESET;
    model->self_armed[channel] = 0;
  }
  model->flush_writes = 0;
  model->next_ts = 0;
  model->row_stage = 0;
  model->self_hits = 0;
  model->sw_pending = 0;
  model->cand_valid = 0;
  model->cand_extra_lost = 0;
  /* Ring contents are not reset (RAM); only the states are. */
  model->ring[0].state = CWM_RING_LIVE;
  model->ring[1].state = CWM_RING_FREE;
  model->live = 0;
  model->live_count = 0;
  model->wr_addr = 0;
  model->armed = 0;
  model->held[0] = -1;
  model->held[1] = -1;
  model->held_count = 0;
  model->reading = -1;
  model->lost_since = 0;
  model->trig_count = 0;
  model->cnt_accepted = 0;
  model->cnt_lost = 0;
  model->cnt_short = 0;
  model->cnt_dead = 0;
  model->trace_head = 0;
  model->trace_tail = 0;
  cbm_reset(model->packer);
}

/* ------------------------------------------------------------------------------------- */
/* Registers                                                                               */
/* ------------------------------------------------------------------------------------- */

static int self_level_index(const cwm_model_t *model, uint32_t addr, uint32_t *channel) {
  if (addr < CWM_REG_SELF_LEVEL || addr >= CWM_REG_SELF_LEVEL + model->channels) {
    return 0;
  }
  *channel = addr - CWM_REG_SELF_LEVEL;
  return 1;
}

int cwm_reg_write(cwm_model_t *model, uint32_t addr, uint32_t data) {
  uint32_t channel;
  uint32_t pre;
  uint32_t win;
  addr &= 0xFFu;
  switch (addr) {
    case CWM_REG_CTRL:
      model->regs.ctrl = data & 0x7u;
      return 0;
    case CWM_REG_CMD:
      if ((data & CWM_CMD_SW_TRIGGER) && (model->regs.ctrl & CWM_CTRL_SW)) {
        model->sw_pending = 1;
      }
      if (data & CWM_CMD_FLUSH) {
        model->flush_writes++;
      }
      return 0;
    case CWM_REG_WINDOW:
      pre = data & 0xFFu;
      win = (data >> 16) & 0x1FFu;
      if (win == 0 || win > CWM_RING_ROWS || pre >= win) {
        return 1;
      }
      model->regs.pre = pre;
      model->regs.win = win;
      return 0;
    case CWM_REG_CHAN_MASK:
      model->regs.chan_mask = data & channel_mask(model);
      return 0;
    case CWM_REG_EXT_LATENCY:
      if (data >> 6) {
        return 1;
      }
      model->regs.latency = data;
      return 0;
    case CWM_REG_SELF_MASK:
      model->regs.self_mask = data & channel_mask(model);
      return 0;
    default:
      break;
  }
  if (self_level_index(model, addr, &channel)) {
    model->self_level[channel] = data & 0xBFFF3FFFu;
    return 0;
  }
  /* Identity, status, counters and unmapped addresses. */
  return 1;
}

uint32_t cwm_ring_state(const cwm_model_t *model, uint32_t ring) {
  return model->ring[ring & 1u].state;
}

uint32_t cwm_status(const cwm_model_t *model) {
  return model->ring[0].state | (model->ring[1].state << 2) | (model->armed ? 0x10u : 0u) |
         (model->reading >= 0 ? 0x20u : 0u);
}

int cwm_reg_read(const cwm_model_t *model, uint32_t addr, uint32_t *data) {
  uint32_t channel;
  addr &= 0xFFu;
  switch (addr) {
    case CWM_REG_ID: *data = CWM_ID_VALUE; return 0;
    case CWM_REG_CTRL: *data = model->regs.ctrl; return 0;
    case CWM_REG_CMD: *data = 0; return 0;
    case CWM_REG_WINDOW: *data = model->regs.pre | (model->regs.win << 16); return 0;
    case CWM_REG_CHAN_MASK: *data = model->regs.chan_mask; return 0;
    case CWM_REG_EXT_LATENCY: *data = model->regs.latency; return 0;
    case CWM_REG_SELF_MASK: *data = model->regs.self_mask; return 0;
    case CWM_REG_STATUS: *data = cwm_status(model); return 0;
    case CWM_REG_ACCEPTED: *data = model->cnt_accepted; return 0;
    case CWM_REG_LOST: *data = model->cnt_lost; return 0;
    case CWM_REG_SHORT: *data = model->cnt_short; return 0;
    case CWM_REG_DEAD: *data = model->cnt_dead; return 0;
    /* TRACES, DROPPED and BLOCKS depend on the block writer's ring and grant: the bench
     * counts them from the blocks it sees. */
    case CWM_REG_TRACES:
    case CWM_REG_DROPPED:
    case CWM_REG_BLOCKS: *data = 0; return 0;
    default: break;
  }
  if (self_level_index(model, addr, &channel)) {
    *data = model->self_level[channel];
    return 0;
  }
  *data = 0;
  return 1;
}

/* ------------------------------------------------------------------------------------- */
/* Row pipeline                                                                            */
/* ------------------------------------------------------------------------------------- */

int cwm_capture(cwm_model_t *model, const uint16_t *codes, uint32_t trigger_in) {
  uint32_t channel;
  if (model->row_stage != 0) {
    return -1;
  }
  model->row_ts = model->next_ts;
  model->next_ts = (model->next_ts + 1u) & CWM_TS_MASK;
  for (channel = 0; channel < CWM_MAX_CHANNELS; channel++) {
    model->row_codes[channel] =
        channel < model->channels ? (uint16_t)(codes[channel] & CWM_SAMPLE_MAX) : 0u;
  }
  model->row_trigger_in = trigger_in ? 1u : 0u;
  model->latch = model->regs;
  model->row_stage = 1;
  return 0;
}

/* One channel's comparators and arm state on sample x. Returns 1 on a fire. */
static uint32_t self_trigger(cwm_model_t *model, uint32_t channel, uint32_t sample) {
  uint32_t word = model->self_level[channel];
  uint32_t level = word & CWM_SAMPLE_MAX;
  uint32_t hyst = (word >> 16) & CWM_SAMPLE_MAX;
  uint32_t negative = word >> 31;
  uint32_t cross;
  uint32_t rearm;
  uint32_t fire;
  if (negative) {
    uint32_t rearm_level = level + hyst > CWM_SAMPLE_MAX ? CWM_SAMPLE_MAX : level + hyst;
    cross = sample <= level;
    rearm = sample > rearm_level;
  } else {
    uint32_t rearm_level = hyst > level ? 0u : level - hyst;
    cross = sample >= level;
    rearm = sample < rearm_level;
  }
  fire = model->self_armed[channel] && cross;
  model->self_armed[channel] = model->self_armed[channel] ? !cross : rearm;
  return fire;
}

int cwm_write_row(cwm_model_t *model) {
  uint32_t channel;
  if (model->row_stage != 1) {
    return -1;
  }
  if (model->live >= 0) {
    memcpy(model->ring[model->live].rows[model->wr_addr], model->row_codes,
           sizeof(model->row_codes));
    model->wr_addr = (model->wr_addr + 1u) % CWM_RING_ROWS;
    if (model->live_count < CWM_RING_ROWS) {
      model->live_count++;
    }
  }
  model->self_hits = 0;
  for (channel = 0; channel < model->channels; channel++) {
    if (self_trigger(model, channel, model->row_codes[channel]) &&
        (model->latch.ctrl & CWM_CTRL_SELF) && ((model->latch.self_mask >> channel) & 1u)) {
      model->self_hits |= 1u << channel;
    }
  }
  model->row_stage = 2;
  return 0;
}

int cwm_resolve(cwm_model_t *model) {
  uint32_t internal = 0;
  uint32_t external;
  if (model->row_stage != 2) {
    return -1;
  }
  if (model->sw_pending) {
    internal |= CWM_SRC_SW;
    model->sw_pending = 0;
  }
  if (model->self_hits) {
    internal |= CWM_SRC_SELF;
  }
  external = (model->row_trigger_in && (model->latch.ctrl & CWM_CTRL_EXT)) ? CWM_SRC_EXT : 0u;
  model->cand_valid = 0;
  model->cand_extra_lost = 0;
  model->cand_hits = 0;
  if (model->latch.latency == 0) {
    if (internal | external) {
      model->cand_valid = 1;
      model->cand_delay = 0;
      model->cand_sources = internal | external;
      model->cand_hits = (internal & CWM_SRC_SELF) ? model->self_hits : 0u;
    }
  } else if (external) {
    model->cand_valid = 1;
    model->cand_delay = model->latch.latency;
    model->cand_sources = CWM_SRC_EXT;
    model->cand_extra_lost = internal ? 1u : 0u;
  } else if (internal) {
    model->cand_valid = 1;
    model->cand_delay = 0;
    model->cand_sources = internal;
    model->cand_hits = (internal & CWM_SRC_SELF) ? model->self_hits : 0u;
  }
  model->row_stage = 3;
  return 0;
}

static void push_trace(cwm_model_t *model, const cwm_trace_t *trace) {
  uint32_t count = model->trace_tail - model->trace_head;
  if (model->trace_head > 0 && model->trace_tail == model->trace_cap) {
    memmove(model->traces, model->traces + model->trace_head, count * sizeof(cwm_trace_t));
    model->trace_head = 0;
    model->trace_tail = count;
  }
  if (model->trace_tail == model->trace_cap) {
    uint32_t new_cap = model->trace_cap == 0 ? 64u : 2u * model->trace_cap;
    cwm_trace_t *grown = (cwm_trace_t *)realloc(model->traces, new_cap * sizeof(cwm_trace_t));
    if (grown == NULL) {
      fprintf(stderr, "cedar_wave_model: out of memory\n");
      exit(1);
    }
    model->traces = grown;
    model->trace_cap = new_cap;
  }
  model->traces[model->trace_tail++] = *trace;
}

/* The trace records of a frozen window, read from its ring as the readout reads them. */
static void make_traces(cwm_model_t *model, cwm_window_t *window) {
  const cwm_ring_t *ring = &model->ring[window->ring];
  uint32_t channel;
  window->traces = 0;
  for (channel = 0; channel < model->channels; channel++) {
    cwm_trace_t trace;
    uint32_t index;
    if (!((window->chan_mask >> channel) & 1u)) {
      continue;
    }
    memset(&trace, 0, sizeof(trace));
    trace.channel = channel;
    trace.window = window->trig_num;
    trace.ts = window->trig_ts;
    trace.length = CWM_TRACE_HEADER_WORDS + (window->rows + 1u) / 2u;
    trace.words[0] = (channel << 28) | (window->lost_count ? CWM_FLAG_LOST : 0u) |
                     (window->short_pre ? CWM_FLAG_SHORT : 0u) | (window->sources << 16) |
                     (window->self_hits & 0xFFFFu);
    trace.words[1] = (uint32_t)window->trig_ts;
    trace.words[2] = ((uint32_t)(window->trig_ts >> 32) & 0xFFFFu) | (window->lost_count << 16);
    trace.words[3] = window->trig_num;
    trace.words[4] = window->pre_rows | (window->rows << 16);
    for (index = 0; index < window->rows; index++) {
      uint32_t addr = (window->start_addr + index) % CWM_RING_ROWS;
      uint32_t code = ring->rows[addr][channel];
      trace.words[CWM_TRACE_HEADER_WORDS + index / 2u] |= (index & 1u) ? (code << 16) : code;
    }
    push_trace(model, &trace);
    window->traces++;
  }
}

static void start_readout(cwm_model_t *model) {
  if (model->reading >= 0 || model->held_count == 0) {
    return;
  }
  model->reading = model->held[0];
  model->reading_window = model->held_window[0];
  model->held[0] = model->held[1];
  model->held_window[0] = model->held_window[1];
  model->held[1] = -1;
  model->held_count--;
  model->ring[model->reading].state = CWM_RING_READ;
}

static void freeze(cwm_model_t *model, cwm_window_t *window) {
  int other = 1 - model->live;
  window->freeze_ts = model->row_ts;
  model->ring[model->live].state = CWM_RING_FROZEN;
  make_traces(model, window);
  model->held[model->held_count] = model->live;
  model->held_window[model->held_count] = *window;
  model->held_count++;
  model->last_frozen = *window;
  model->armed = 0;
  if (model->ring[other].state == CWM_RING_FREE) {
    model->live = other;
    model->ring[other].state = CWM_RING_LIVE;
  } else {
    model->live = -1;
  }
  model->live_count = 0;
  model->wr_addr = 0;
  start_readout(model);
}

static void count_lost(cwm_model_t *model, uint32_t count) {
  while (count-- > 0) {
    model->cnt_lost = sat_inc(model->cnt_lost);
    if (model->lost_since < CWM_LOST_MAX) {
      model->lost_since++;
    }
  }
}

int cwm_decide(cwm_model_t *model) {
  int events = 0;
  uint32_t dead;
  if (model->row_stage != 3) {
    return -1;
  }
  model->row_stage = 0;
  dead = model->live < 0 || model->armed;
  if (dead) {
    model->cnt_dead = sat_inc(model->cnt_dead);
    events |= CWM_EV_DEAD;
  }
  if (model->cand_valid) {
    uint32_t delay = model->cand_delay;
    if (dead || model->live_count <= delay) {
      count_lost(model, 1u);
      events |= CWM_EV_LOST;
    } else {
      cwm_window_t window;
      uint32_t post = model->latch.win - model->latch.pre;
      uint32_t avail = model->live_count - 1u - delay;
      int remaining = (int)post - 1 - (int)delay;
      memset(&window, 0, sizeof(window));
      window.ring = (uint32_t)model->live;
      window.pre_rows = model->latch.pre < avail ? model->latch.pre : avail;
      window.rows = window.pre_rows + post;
      window.trig_ts = (model->row_ts - delay) & CWM_TS_MASK;
      window.first_ts = (window.trig_ts - window.pre_rows) & CWM_TS_MASK;
      /* Row n is at wr_addr - 1; the trigger row d rows before it. */
      window.start_addr =
          (model->wr_addr + 2u * CWM_RING_ROWS - 1u - delay - window.pre_rows) % CWM_RING_ROWS;
      window.trig_num = model->trig_count;
      window.sources = model->cand_sources;
      window.self_hits = model->cand_hits;
      window.lost_count = model->lost_since;
      window.short_pre = window.pre_rows < model->latch.pre;
      window.chan_mask = model->latch.chan_mask;
      model->trig_count++;
      model->lost_since = 0;
      model->cnt_accepted = sat_inc(model->cnt_accepted);
      events |= CWM_EV_ACCEPTED;
      if (window.short_pre) {
        model->cnt_short = sat_inc(model->cnt_short);
        events |= CWM_EV_SHORT;
      }
      model->last_accepted = window;
      if (remaining <= 0) {
        freeze(model, &window);
        events |= CWM_EV_FROZE;
      } else {
        model->armed = 1;
        model->armed_window = window;
        model->freeze_at = (model->row_ts + (uint64_t)remaining) & CWM_TS_MASK;
        events |= CWM_EV_ARMED;
      }
    }
  }
  if (model->cand_extra_lost) {
    count_lost(model, 1u);
    events |= CWM_EV_LOST;
  }
  if (!(events & CWM_EV_ACCEPTED) && model->armed && model->row_ts == model->freeze_at) {
    freeze(model, &model->armed_window);
    events |= CWM_EV_FROZE;
  }
  return events;
}

int cwm_release(cwm_model_t *model) {
  int ring = model->reading;
  if (ring < 0) {
    return -1;
  }
  model->reading = -1;
  if (model->live < 0) {
    model->live = ring;
    model->ring[ring].state = CWM_RING_LIVE;
    model->live_count = 0;
    model->wr_addr = 0;
  } else {
    model->ring[ring].state = CWM_RING_FREE;
  }
  start_readout(model);
  return ring;
}

uint32_t cwm_trace_pending(const cwm_model_t *model) {
  return model->trace_tail - model->trace_head;
}

const cwm_trace_t *cwm_trace_at(const cwm_model_t *model, uint32_t index) {
  if (index >= cwm_trace_pending(model)) {
    return NULL;
  }
  return &model->traces[model->trace_head + index];
}

void cwm_trace_pop(cwm_model_t *model) {
  if (model->trace_head < model->trace_tail) {
    model->trace_head++;
  }
}

/* ------------------------------------------------------------------------------------- */
/* Block packing                                                                           */
/* ------------------------------------------------------------------------------------- */

void cwm_pack_record(cwm_model_t *model, const uint32_t *words, uint32_t length, uint64_t ts,
                     uint32_t drops) {
  if (cbm_record_words(model->packer, words, length, ts, drops) < 0) {
    fprintf(stderr, "cedar_wave_model: trace record of %u words refused by the packer\n",
            (unsigned)length);
    exit(1);
  }
}

int cwm_pack_close(cwm_model_t *model) { return cbm_close(model->packer); }

uint32_t cwm_block_pending(const cwm_model_t *model) { return cbm_pending(model->packer); }

const cbm_block_t *cwm_block_head(const cwm_model_t *model) { return cbm_head(model->packer); }

void cwm_block_pop(cwm_model_t *model) { cbm_pop(model->packer); }

uint32_t cwm_open_words(const cwm_model_t *model) { return cbm_open_words(model->packer); }
