/* cedar_wave_dpi: DPI-C functions of the cedar_wave model for the testbenches.
 *
 * The SystemVerilog imports are in tb/wave/wave_dpi.svh. A model instance is a chandle.
 *
 *   chandle cwm_dpi_new(int unsigned channels, int unsigned ring_blocks,
 *                       int unsigned ring_base, int unsigned ctrl_base)
 *   void cwm_dpi_free(chandle m), void cwm_dpi_reset(chandle m)     block reset
 *   int  cwm_dpi_reg_write(chandle m, int unsigned addr, int unsigned data)  1: slverr
 *   int  cwm_dpi_reg_read(chandle m, int unsigned addr, output int unsigned data)  1: slverr
 *   int unsigned cwm_dpi_flush_writes(chandle m)     CMD writes with the flush bit
 *   void cwm_dpi_set_code(chandle m, int unsigned channel, int unsigned code)
 *   int  cwm_dpi_capture(chandle m, int unsigned trigger_in)   capture edge (codes set before)
 *   int  cwm_dpi_write_row(chandle m)                          end of cycle 1
 *   int  cwm_dpi_resolve(chandle m)                            end of cycle 2
 *   int  cwm_dpi_decide(chandle m)                             end of cycle 3: CWM_EV_* bits
 *   int  cwm_dpi_release(chandle m)                            readout done: ring or -1
 *   int unsigned cwm_dpi_ring_state(chandle m, int unsigned ring), cwm_dpi_status(chandle m)
 *   int  cwm_dpi_reading(chandle m)                            ring being read or -1
 *   longint unsigned cwm_dpi_next_ts(chandle m)                timestamp of the next capture
 *   window of the last acceptance (which = 0) or the last freeze (which = 1):
 *   int unsigned cwm_dpi_win_field(chandle m, int which, int field)
 *       field 0 ring, 1 P_a, 2 W_a, 3 trigger number, 4 traces, 5 sources, 6 self hits,
 *       7 lost count, 8 short, 9 channel mask
 *   longint unsigned cwm_dpi_win_ts(chandle m, int which, int field)
 *       field 0 first row S, 1 trigger row T, 2 freeze row
 *   int unsigned cwm_dpi_trace_pending(chandle m)
 *   int unsigned cwm_dpi_trace_len / _channel / _window(chandle m, int unsigned index)
 *   int unsigned cwm_dpi_trace_word(chandle m, int unsigned index, int unsigned word)
 *   longint unsigned cwm_dpi_trace_ts(chandle m, int unsigned index)
 *   void cwm_dpi_trace_pop(chandle m)
 *   void cwm_dpi_pack_trace(chandle m, int unsigned index, int unsigned drops)
 *       hands expected trace `index` to the block packer, with the gap flag when drops != 0
 *   int  cwm_dpi_pack_close(chandle m)                          flush: 1 if a block closed
 *   int unsigned cwm_dpi_block_pending(chandle m), cwm_dpi_block_word(chandle m, int index),
 *       cwm_dpi_block_address(chandle m), cwm_dpi_block_sequence(chandle m),
 *       cwm_dpi_open_words(chandle m); void cwm_dpi_block_pop(chandle m)
 *   int  cwm_dpi_selftest(int verbose)    worked examples; returns the failed checks
 */
#include <stdint.h>

#include "../cedar_wave_model.h"

#ifdef __cplusplus
extern "C" {
#endif

int cwm_selftest(int verbose);

void *cwm_dpi_new(unsigned int channels, unsigned int ring_blocks, unsigned int ring_base,
                  unsigned int ctrl_base) {
  return cwm_new(channels, ring_blocks, ring_base, ctrl_base);
}

void cwm_dpi_free(void *model) { cwm_free((cwm_model_t *)model); }

void cwm_dpi_reset(void *model) { cwm_reset((cwm_model_t *)model); }

int cwm_dpi_reg_write(void *model, unsigned int addr, unsigned int data) {
  return cwm_reg_write((cwm_model_t *)model, addr, data);
}

int cwm_dpi_reg_read(void *model, unsigned int addr, unsigned int *data) {
  uint32_t value = 0;
  int slverr = cwm_reg_read((const cwm_model_t *)model, addr, &value);
  *data = value;
  return slverr;
}

unsigned int cwm_dpi_flush_writes(void *model) { return ((cwm_model_t *)model)->flush_writes; }

static uint16_t dpi_codes[CWM_MAX_CHANNELS];

void cwm_dpi_set_code(void *model, unsigned int channel, unsigned int code) {
  (void)model;
  if (channel < CWM_MAX_CHANNELS) {
    dpi_codes[channel] = (uint16_t)(code & 0x3FFFu);
  }
}

int cwm_dpi_capture(void *model, unsigned int trigger_in) {
  return cwm_capture((cwm_model_t *)model, dpi_codes, trigger_in);
}

int cwm_dpi_write_row(void *model) { return cwm_write_row((cwm_model_t *)model); }

int cwm_dpi_resolve(void *model) { return cwm_resolve((cwm_model_t *)model); }

int cwm_dpi_decide(void *model) { return cwm_decide((cwm_model_t *)model); }

int cwm_dpi_release(void *model) { return cwm_release((cwm_model_t *)model); }

unsigned int cwm_dpi_ring_state(void *model, unsigned int ring) {
  return cwm_ring_state((const cwm_model_t *)model, ring);
}

unsigned int cwm_dpi_status(void *model) { return cwm_status((const cwm_model_t *)model); }

int cwm_dpi_reading(void *model) { return ((cwm_model_t *)model)->reading; }

unsigned long long cwm_dpi_next_ts(void *model) { return ((cwm_model_t *)model)->next_ts; }

static const cwm_window_t *dpi_window(void *model, int which) {
  const cwm_model_t *wave = (const cwm_model_t *)model;
  return which ? &wave->last_frozen : &wave->last_accepted;
}

unsigned int cwm_dpi_win_field(void *model, int which, int field) {
  const cwm_window_t *window = dpi_window(model, which);
  switch (field) {
    case 0: return window->ring;
    case 1: return window->pre_rows;
    case 2: return window->rows;
    case 3: return window->trig_num;
    case 4: return window->traces;
    case 5: return window->sources;
    case 6: return window->self_hits;
    case 7: return window->lost_count;
    case 8: return window->short_pre;
    case 9: return window->chan_mask;
    default: return 0;
  }
}

unsigned long long cwm_dpi_win_ts(void *model, int which, int field) {
  const cwm_window_t *window = dpi_window(model, which);
  switch (field) {
    case 0: return window->first_ts;
    case 1: return window->trig_ts;
    case 2: return window->freeze_ts;
    default: return 0;
  }
}

unsigned int cwm_dpi_trace_pending(void *model) {
  return cwm_trace_pending((const cwm_model_t *)model);
}

static const cwm_trace_t *dpi_trace(void *model, unsigned int index) {
  return cwm_trace_at((const cwm_model_t *)model, index);
}

unsigned int cwm_dpi_trace_len(void *model, unsigned int index) {
  const cwm_trace_t *trace = dpi_trace(model, index);
  return trace == 0 ? 0u : trace->length;
}

unsigned int cwm_dpi_trace_channel(void *model, unsigned int index) {
  const cwm_trace_t *trace = dpi_trace(model, index);
  return trace == 0 ? 0u : trace->channel;
}

unsigned int cwm_dpi_trace_window(void *model, unsigned int index) {
  const cwm_trace_t *trace = dpi_trace(model, index);
  return trace == 0 ? 0u : trace->window;
}

unsigned int cwm_dpi_trace_word(void *model, unsigned int index, unsigned int word) {
  const cwm_trace_t *trace = dpi_trace(model, index);
  return (trace == 0 || word >= CWM_TRACE_MAX_WORDS) ? 0u : trace->words[word];
}

unsigned long long cwm_dpi_trace_ts(void *model, unsigned int index) {
  const cwm_trace_t *trace = dpi_trace(model, index);
  return trace == 0 ? 0u : trace->ts;
}

void cwm_dpi_trace_pop(void *model) { cwm_trace_pop((cwm_model_t *)model); }

void cwm_dpi_pack_trace(void *model, unsigned int index, unsigned int drops) {
  const cwm_trace_t *trace = dpi_trace(model, index);
  uint32_t words[CWM_TRACE_MAX_WORDS];
  uint32_t word;
  if (trace == 0) {
    return;
  }
  for (word = 0; word < trace->length; word++) {
    words[word] = trace->words[word];
  }
  if (drops != 0) {
    words[0] |= CWM_FLAG_GAP;
  }
  cwm_pack_record((cwm_model_t *)model, words, trace->length, trace->ts, drops);
}

int cwm_dpi_pack_close(void *model) { return cwm_pack_close((cwm_model_t *)model); }

unsigned int cwm_dpi_block_pending(void *model) {
  return cwm_block_pending((const cwm_model_t *)model);
}

unsigned int cwm_dpi_block_word(void *model, int index) {
  const cbm_block_t *block = cwm_block_head((const cwm_model_t *)model);
  if (block == 0 || index < 0 || index >= (int)CBM_BLOCK_WORDS) {
    return 0;
  }
  return block->words[index];
}

unsigned int cwm_dpi_block_address(void *model) {
  const cbm_block_t *block = cwm_block_head((const cwm_model_t *)model);
  return block == 0 ? 0u : block->address;
}

unsigned int cwm_dpi_block_sequence(void *model) {
  const cbm_block_t *block = cwm_block_head((const cwm_model_t *)model);
  return block == 0 ? 0u : block->sequence;
}

void cwm_dpi_block_pop(void *model) { cwm_block_pop((cwm_model_t *)model); }

unsigned int cwm_dpi_open_words(void *model) { return cwm_open_words((const cwm_model_t *)model); }

int cwm_dpi_selftest(int verbose) { return cwm_selftest(verbose); }

#ifdef __cplusplus
}
#endif
