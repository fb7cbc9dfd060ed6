/* cedar_wave_model: reference model of the waveform-window capture block (Waveform-window
 * capture chapter): register map, row latch, self-trigger, trigger resolution and decision,
 * the two history rings and their hand-over, windows, lost triggers and dead time, trace
 * records, and the packing of trace records into 1024-word blocks. */
#ifndef CEDAR_WAVE_MODEL_H
#define CEDAR_WAVE_MODEL_H

#include <stdint.h>

#include "cedar_block_model.h"

#ifdef __cplusplus
extern "C" {
#endif

#define CWM_MAX_CHANNELS 16u
#define CWM_RING_ROWS 256u
#define CWM_TRACE_HEADER_WORDS 5u
#define CWM_TRACE_MAX_WORDS (CWM_TRACE_HEADER_WORDS + CWM_RING_ROWS / 2u)
#define CWM_BLOCK_TYPE_WAVE 0x03u
#define CWM_ID_VALUE 0xCEDA0310u

/* Register word addresses. */
#define CWM_REG_ID 0x00u
#define CWM_REG_CTRL 0x01u
#define CWM_REG_CMD 0x02u
#define CWM_REG_WINDOW 0x03u
#define CWM_REG_CHAN_MASK 0x04u
#define CWM_REG_EXT_LATENCY 0x05u
#define CWM_REG_SELF_MASK 0x06u
#define CWM_REG_STATUS 0x07u
#define CWM_REG_ACCEPTED 0x08u
#define CWM_REG_LOST 0x09u
#define CWM_REG_SHORT 0x0Au
#define CWM_REG_TRACES 0x0Bu
#define CWM_REG_DROPPED 0x0Cu
#define CWM_REG_DEAD 0x0Du
#define CWM_REG_BLOCKS 0x0Eu
#define CWM_REG_SELF_LEVEL 0x20u

#define CWM_CTRL_EXT 0x1u
#define CWM_CTRL_SW 0x2u
#define CWM_CTRL_SELF 0x4u
#define CWM_CMD_SW_TRIGGER 0x1u
#define CWM_CMD_FLUSH 0x2u
#define CWM_SELF_LEVEL_RESET 0x00103FFFu

/* Source bits of a trace header (word 0, bits 18:16). */
#define CWM_SRC_EXT 0x1u
#define CWM_SRC_SW 0x2u
#define CWM_SRC_SELF 0x4u
/* Flag bits of header word 0. */
#define CWM_FLAG_LOST (1u << 24)
#define CWM_FLAG_SHORT (1u << 25)
#define CWM_FLAG_GAP (1u << 26)

enum { CWM_RING_FREE = 0, CWM_RING_LIVE = 1, CWM_RING_FROZEN = 2, CWM_RING_READ = 3 };

/* Events of one decision, returned by cwm_decide. */
#define CWM_EV_ACCEPTED 0x1u
#define CWM_EV_FROZE 0x2u
#define CWM_EV_LOST 0x4u
#define CWM_EV_DEAD 0x8u
#define CWM_EV_SHORT 0x10u
#define CWM_EV_ARMED 0x20u

typedef struct {
  uint32_t ring;
  uint32_t start_addr;   /* ring address of the first row S */
  uint32_t pre_rows;     /* P_a */
  uint32_t rows;         /* W_a */
  uint64_t first_ts;     /* S */
  uint64_t trig_ts;      /* T */
  uint64_t freeze_ts;    /* row at whose decision the ring froze */
  uint32_t trig_num;
  uint32_t sources;
  uint32_t self_hits;
  uint32_t lost_count;
  uint32_t short_pre;
  uint32_t chan_mask;
  uint32_t traces;       /* trace records the window gives */
} cwm_window_t;

typedef struct {
  uint32_t channel;
  uint32_t length;
  uint32_t window;       /* trigger number of its window */
  uint64_t ts;           /* rec_ts: the trigger timestamp */
  uint32_t words[CWM_TRACE_MAX_WORDS];
} cwm_trace_t;

/* Settings taken by the row latch. */
typedef struct {
  uint32_t ctrl;
  uint32_t pre;
  uint32_t win;
  uint32_t chan_mask;
  uint32_t latency;
  uint32_t self_mask;
} cwm_latch_t;

typedef struct {
  uint32_t state;
  uint16_t rows[CWM_RING_ROWS][CWM_MAX_CHANNELS];
} cwm_ring_t;

typedef struct cwm_model {
  uint32_t channels;
  /* registers as written */
  cwm_latch_t regs;
  uint32_t self_level[CWM_MAX_CHANNELS];
  uint32_t flush_writes;     /* CMD writes with the flush bit */
  /* row in flight */
  uint64_t next_ts;          /* timestamp of the next capture */
  uint64_t row_ts;
  uint16_t row_codes[CWM_MAX_CHANNELS];
  uint32_t row_trigger_in;
  uint32_t row_stage;        /* 0 none, 1 captured, 2 written, 3 resolved */
  cwm_latch_t latch;
  uint32_t self_hits;
  uint32_t self_armed[CWM_MAX_CHANNELS];
  uint32_t sw_pending;
  /* candidate of the row, after resolution */
  uint32_t cand_valid;
  uint32_t cand_delay;
  uint32_t cand_sources;
  uint32_t cand_hits;
  uint32_t cand_extra_lost;
  /* rings */
  cwm_ring_t ring[2];
  int live;                  /* -1: none */
  uint32_t live_count;       /* saturates at 256 */
  uint32_t wr_addr;
  uint32_t armed;
  uint64_t freeze_at;
  cwm_window_t armed_window;
  int held[2];               /* frozen windows in freeze order (ring numbers), -1 empty */
  cwm_window_t held_window[2];
  uint32_t held_count;
  int reading;               /* ring being read, -1: none */
  cwm_window_t reading_window;
  /* triggers */
  uint32_t lost_since;
  uint32_t trig_count;       /* accepted triggers, wrapping: the next trigger number */
  /* counters (saturating) */
  uint32_t cnt_accepted;
  uint32_t cnt_lost;
  uint32_t cnt_short;
  uint32_t cnt_dead;
  /* last decision's window (valid after CWM_EV_ACCEPTED / CWM_EV_FROZE) */
  cwm_window_t last_accepted;
  cwm_window_t last_frozen;
  /* expected trace records, oldest first */
  cwm_trace_t *traces;
  uint32_t trace_head;
  uint32_t trace_tail;
  uint32_t trace_cap;
  /* block packing: the shared block packer model, as a source of trace records */
  cbm_model_t *packer;
} cwm_model_t;

cwm_model_t *cwm_new(uint32_t channels, uint32_t ring_blocks, uint32_t ring_base,
                     uint32_t ctrl_base);
void cwm_free(cwm_model_t *model);
/* Reset of the block: registers, rings, counters, trigger state, traces and blocks. */
void cwm_reset(cwm_model_t *model);

/* Register port. A write returns 1 if it answers slverr (and then changes nothing); a read
 * returns 1 on slverr, else 0 with the value in *data. CMD writes act at once (software
 * trigger pending, flush count). */
int cwm_reg_write(cwm_model_t *model, uint32_t addr, uint32_t data);
int cwm_reg_read(const cwm_model_t *model, uint32_t addr, uint32_t *data);

/* Row pipeline, called in cycle order. cwm_capture at the capture edge (codes of the
 * channels, trigger_i as sampled there); the row latch takes the registers as they are now.
 * cwm_write_row at the end of cycle 1 (ring write, self-trigger comparators with the levels
 * held in cycle 1); cwm_resolve at the end of cycle 2; cwm_decide at the end of cycle 3,
 * returning CWM_EV_* bits. Each returns -1 if called out of order. */
int cwm_capture(cwm_model_t *model, const uint16_t *codes, uint32_t trigger_in);
int cwm_write_row(cwm_model_t *model);
int cwm_resolve(cwm_model_t *model);
int cwm_decide(cwm_model_t *model);
/* The readout has finished the ring being read: it becomes live (if none is) or free, and
 * the next frozen ring is read. Returns the ring released, or -1 if none was being read. */
int cwm_release(cwm_model_t *model);
uint32_t cwm_ring_state(const cwm_model_t *model, uint32_t ring);
uint32_t cwm_status(const cwm_model_t *model); /* STATUS bits 5:0 */

/* Expected trace records in readout order; index 0 is the oldest not yet popped. */
uint32_t cwm_trace_pending(const cwm_model_t *model);
const cwm_trace_t *cwm_trace_at(const cwm_model_t *model, uint32_t index);
void cwm_trace_pop(cwm_model_t *model);

/* Block packing of the trace records handed to the block writer, in order, through the shared
 * block packer model (cbm_record_words: a record that does not fit closes the open block
 * padded, a block whose payload is full closes unpadded); cwm_pack_close (flush) pads and
 * closes the open block, returning 1, or 0 if none was open. drops is the record's rec_drops
 * (saturating at 16 bits by the source). */
void cwm_pack_record(cwm_model_t *model, const uint32_t *words, uint32_t length, uint64_t ts,
                     uint32_t drops);
int cwm_pack_close(cwm_model_t *model);
/* Expected blocks, in exposure order. */
uint32_t cwm_block_pending(const cwm_model_t *model);
const cbm_block_t *cwm_block_head(const cwm_model_t *model);
void cwm_block_pop(cwm_model_t *model);
uint32_t cwm_open_words(const cwm_model_t *model);

/* Worked examples of the chapter; returns the number of failed checks. */
int cwm_selftest(int verbose);

#ifdef __cplusplus
}
#endif

#endif
