/* cedar_tsync_model: cycle-accurate reference model of the timestamp synchronizer, written
 * from the specification (Timestamp synchronizer): glitch filter, validity window, lock and
 * holdover state machine, seconds, the fraction and its step divider, time-correlation
 * records and their blocks through the block packer model. One call of ctm_step per cycle. */
#ifndef CEDAR_TSYNC_MODEL_H
#define CEDAR_TSYNC_MODEL_H

#include <stdint.h>

#include "cedar_block_model.h"

#ifdef __cplusplus
extern "C" {
#endif

#define CTM_SYNC_STAGES 2u
#define CTM_RECORD_WORDS 4u
#define CTM_BLOCK_TYPE 0x06u
#define CTM_LT_MASK 0x3FFFFFFFFFFFFull /* 50-bit local time {n, p} */
#define CTM_DROPS_MAX 0xFFFFu
#define CTM_COUNT_MAX 0xFFFFFFFFu
#define CTM_RUN_MAX 255u
/* Cycles from a good pulse's event to the first cycle that adds its new step. */
#define CTM_DIV_LATENCY 34u

/* Lock states, as in record word 2 and STATUS 1:0. */
enum { CTM_SEARCH = 0, CTM_TRACK = 1, CTM_LOCKED = 2, CTM_HOLDOVER = 3 };

/* Pulse classes. */
enum { CTM_CLASS_FIRST = 0, CTM_CLASS_GOOD = 1, CTM_CLASS_EARLY = 2, CTM_CLASS_GENERATED = 3 };

/* Record word 2 flags (bits 31:24). */
#define CTM_FLAG_GOOD 0x01u
#define CTM_FLAG_EARLY 0x02u
#define CTM_FLAG_GENERATED 0x04u
#define CTM_FLAG_FIRST 0x08u
#define CTM_FLAG_LOADED 0x10u
#define CTM_FLAG_LOCKED 0x20u
#define CTM_FLAG_HOLDOVER 0x40u
#define CTM_FLAG_GAP 0x80u

/* Register word addresses. */
enum {
  CTM_REG_ID = 0x00,
  CTM_REG_CTRL = 0x01,
  CTM_REG_CMD = 0x02,
  CTM_REG_FILTER_WIDTH = 0x03,
  CTM_REG_EXPECTED = 0x04,
  CTM_REG_TOLERANCE = 0x05,
  CTM_REG_LOCK = 0x06,
  CTM_REG_SECONDS_NEXT = 0x07,
  CTM_REG_STATUS = 0x08,
  CTM_REG_PULSE_LT_LO = 0x09,
  CTM_REG_PULSE_LT_HI = 0x0A,
  CTM_REG_PULSE_PERIOD = 0x0B,
  CTM_REG_PULSE_SECONDS = 0x0C,
  CTM_REG_MT_SECONDS = 0x0D,
  CTM_REG_MT_FRACTION = 0x0E,
  CTM_REG_STEP = 0x0F,
  CTM_REG_CNT_GOOD = 0x10,
  CTM_REG_CNT_EARLY = 0x11,
  CTM_REG_CNT_MISSING = 0x12,
  CTM_REG_CNT_GLITCH = 0x13,
  CTM_REG_CNT_DROPPED = 0x14,
  CTM_REG_CNT_BLOCKS = 0x15,
  CTM_REG_COUNT = 0x16
};

/* The configuration fields the model uses, and the fixed-point scale of the fraction:
 * the accumulator counts units of 2^-frac_log2 s, the step is floor(2^frac_log2 / period). */
typedef struct {
  uint32_t filter_width;
  uint32_t expected_period;
  uint32_t tolerance;
  uint32_t lock_count;
  uint32_t loss_count;
  uint32_t frac_log2;    /* 32 + F (fraction_sub_bits): 58 for flight */
  uint32_t expected_min; /* legal range of EXPECTED */
  uint32_t expected_max;
  uint32_t tolerance_max;
  uint32_t ring_blocks;
  uint32_t ring_base;
  uint32_t ctrl_base;
} ctm_cfg_t;

/* One pulse event: its record and what the bench checks it against. */
typedef struct ctm_pulse {
  uint64_t event_cycle; /* cycle P of the pulse event */
  uint64_t run_start;   /* R (generated: R_ref + expected) */
  uint64_t local_time;  /* E = R - SYNC_STAGES, 50 bits */
  uint32_t pulse_class;
  uint32_t words[CTM_RECORD_WORDS];
  uint32_t dropped;     /* the record source was busy: not offered */
  uint32_t drops;       /* rec_drops of an offered record */
} ctm_pulse_t;

#define CTM_WRITE_QUEUE 4u

typedef struct {
  ctm_cfg_t cfg;
  uint64_t cycle; /* local time of the cycle the next ctm_step models */
  /* synchronizer: pin samples taken at the ends of the two previous cycles */
  int sync1, sync2;
  /* registers */
  uint32_t falling, pulse_irq;
  uint32_t falling_changed; /* CTRL.falling written in the cycle before: filter restart */
  uint32_t filter_width, expected, tolerance, lock_n, lock_m;
  uint32_t seconds_next, load_pending;
  uint32_t resync_pending; /* 1: apply in this cycle, 2: deferred by a pulse event */
  /* glitch filter */
  int filtered;
  uint32_t run_count;
  uint64_t run_start; /* R of the run in progress */
  /* confirmed edges: pulse event cycle and R, at most a few in flight */
  uint64_t edge_event[4];
  uint64_t edge_start[4];
  uint32_t edges;
  /* reference and window in use */
  int ref_valid;
  uint64_t ref;
  uint32_t win_expected, win_lo, win_hi;
  int generated_pending; /* missing declared in the cycle before: pulse event now */
  /* lock */
  uint32_t state, good_run, misses, holdover, last_flags;
  /* mission time */
  uint32_t seconds;
  uint64_t accum;
  uint32_t step;
  uint64_t div_done;    /* cycle from which the divided step is in use; 0: idle */
  uint32_t div_step;
  uint64_t mission_out; /* mission_time_o in the cycle being modelled */
  /* records */
  uint32_t pending_drops;
  uint64_t last_capture; /* event cycle of the last offered record */
  uint32_t any_capture;
  uint32_t last_words[CTM_RECORD_WORDS];
  /* register writes of the cycle being modelled; values latched by register reads */
  uint32_t queued;
  uint32_t queued_addr[CTM_WRITE_QUEUE];
  uint32_t queued_data[CTM_WRITE_QUEUE];
  uint32_t latched_hi, latched_period, latched_seconds, latched_fraction;
  /* counters */
  uint32_t cnt_good, cnt_early, cnt_missing, cnt_glitch, cnt_dropped, cnt_blocks;
  /* the pulse event of the last step, if any */
  int event_now;
  ctm_pulse_t event;
  uint64_t pulses;
  /* block packer */
  cbm_model_t *blocks;
  char error[160];
} ctm_model_t;

void ctm_default_cfg(ctm_cfg_t *cfg);
ctm_model_t *ctm_new(const ctm_cfg_t *cfg);
void ctm_free(ctm_model_t *model);
/* Reset of the block: cycle 0 is the first cycle after the internal reset release; the
 * synchronizer holds 0. Expected blocks are discarded and numbering restarts. */
void ctm_reset(ctm_model_t *model);

/* Models one cycle. pin_at_end: the pin level the first synchronizer flop takes at the rising
 * edge that ends this cycle. source_busy: the record source still offers a record in this
 * cycle (the writer has not taken its last word). Returns 1 if this cycle has a pulse event
 * (ctm_event), 0 if not, -1 on a case the specification does not decide (ctm_error). */
int ctm_step(ctm_model_t *model, int pin_at_end, int source_busy);

/* Register access whose access phase ends in the cycle ctm_step models next (the write takes
 * effect at the end of that cycle). Returns 1 if the block must answer with slverr. A read
 * returns its data in *rdata (fields that depend on the writer, STATUS 7:6, are zero). */
int ctm_reg_write(ctm_model_t *model, uint32_t addr, uint32_t data);
int ctm_reg_read(ctm_model_t *model, uint32_t addr, uint32_t *rdata);
/* CMD.flush: closes the open block of the packer model (1 if one was completed). */
int ctm_flush(ctm_model_t *model);
/* A block was exposed (counts CNT_BLOCKS). */
void ctm_block_exposed(ctm_model_t *model);

/* Outputs of the cycle ctm_step will model next. */
uint64_t ctm_mission_time(const ctm_model_t *model);
const ctm_pulse_t *ctm_event(const ctm_model_t *model);
uint32_t ctm_status(const ctm_model_t *model);
const char *ctm_error(const ctm_model_t *model);

/* Fraction shown for accumulator value accum. */
uint32_t ctm_fraction(const ctm_model_t *model, uint64_t accum);
/* floor(2^frac_log2 / period), by 32 restoring iterations as the block's divider does. */
uint32_t ctm_divide(uint32_t frac_log2, uint32_t period);

/* Self-test with worked examples from the specification; returns the number of failures. */
int ctm_selftest(int verbose);

#ifdef __cplusplus
}
#endif

#endif
