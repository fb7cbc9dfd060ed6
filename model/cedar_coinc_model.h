/* cedar_coinc_model: reference model of the coincidence trigger (Coincidence trigger chapter of
 * the specification): discriminators, hit gates, the four terms with prescale, the triggering
 * periods with their trigger output timing, the coincidence records packed into blocks by the
 * block packer model, the rate gates with their counters, and the register map with the
 * boundary at which settings apply. Stepped once per sample period (ccm_period) and once per
 * period's stage 5 (ccm_stage5); register accesses are applied between them in cycle order. */
#ifndef CEDAR_COINC_MODEL_H
#define CEDAR_COINC_MODEL_H

#include <stdint.h>

#include "cedar_block_model.h"

#ifdef __cplusplus
extern "C" {
#endif

#define CCM_CHANNELS 16u
#define CCM_TERMS 4u
#define CCM_RECORD_WORDS 3u
#define CCM_BLOCK_TYPE 0x04u
#define CCM_ID_VALUE 0xCEDA0410u
#define CCM_SAMPLE_MAX 0x3FFFu
#define CCM_GATE_MAX 64u
#define CCM_MULT_MAX 16u
#define CCM_DROPS_MAX 0xFFFFu
#define CCM_REC_GAP_BIT (1u << 16)
/* Cycles from a period's capture edge to the edge that registers its stage 5, and the edges
 * at which trigger_o is seen high (cycles 6..9 end at those edges). */
#define CCM_STAGE5_CYCLES 5u
#define CCM_TRIGGER_FIRST_CYCLE 6u
#define CCM_TRIGGER_LAST_CYCLE 9u

/* Register word addresses. */
#define CCM_REG_ID 0x00u
#define CCM_REG_CMD 0x01u
#define CCM_REG_RATE_GATE 0x02u
#define CCM_REG_STATUS 0x03u
#define CCM_REG_GATE_SEQ 0x04u
#define CCM_REG_GATE_PERIODS 0x05u
#define CCM_REG_TRIGGERS 0x06u
#define CCM_REG_DROPPED 0x07u
#define CCM_REG_BLOCKS 0x08u
#define CCM_REG_TERM_BASE 0x10u /* + 4t: REQUIRE, VETO, CTRL, PRESCALE */
#define CCM_REG_TERM_COUNT 0x20u
#define CCM_REG_CH_LEVEL 0x40u
#define CCM_REG_CH_GATE 0x50u
#define CCM_REG_CH_HITS 0x60u
#define CCM_RATE_GATE_RESET 100000000u

/* Answer of a register access. */
#define CCM_REG_OK 0
#define CCM_REG_SLVERR 1
/* Mapped, but the value is the block writer's or the FIFO's state, which the model does not
 * follow cycle by cycle (STATUS, DROPPED, BLOCKS): the bench checks it its own way. */
#define CCM_REG_UNMODELLED 2

typedef struct {
  uint32_t level;    /* V */
  uint32_t hyst;     /* H */
  uint32_t negative; /* polarity */
  uint32_t gate;     /* G, 1..64 */
} ccm_channel_set_t;

typedef struct {
  uint32_t require;
  uint32_t veto;
  uint32_t mult;
  uint32_t enable;
  uint32_t prescale;
} ccm_term_set_t;

/* Every setting that is loaded at a rate-gate start. */
typedef struct {
  ccm_channel_set_t channel[CCM_CHANNELS];
  ccm_term_set_t term[CCM_TERMS];
  uint32_t rate_gate;
} ccm_settings_t;

/* Result of one period (stages 1 to 4), committed at its stage 5. */
typedef struct {
  uint64_t ts;
  uint32_t hits;      /* channels with a hit */
  uint32_t gated;     /* gated pattern */
  uint32_t fired;     /* terms fired */
  uint32_t triggered; /* terms triggered (after the prescale) */
  uint32_t term;      /* lowest triggered term, 0 if none */
  int gate_start;     /* first period of a rate gate */
} ccm_period_t;

/* One expected coincidence record, or a flush marker, in the order they reach the writer. */
typedef struct ccm_item {
  int is_flush;
  uint64_t ts;
  uint32_t words[CCM_RECORD_WORDS]; /* gap bit clear */
  struct ccm_item *next;
} ccm_item_t;

#define CCM_PIPE 4u

typedef struct {
  uint32_t channels;
  uint32_t channel_mask;
  /* registers */
  ccm_settings_t shadow;
  ccm_settings_t active;
  int restart_request; /* CMD bit 0 written: the next period starts a rate gate */
  /* datapath state */
  uint32_t armed;
  uint32_t gate_count[CCM_CHANNELS];
  uint32_t cond_prev;
  uint32_t prescale_count[CCM_TERMS];
  uint64_t periods;     /* periods processed since reset (the next timestamp) */
  uint32_t gate_left;   /* periods left in the current rate gate, this one included */
  /* stage 5 results not yet committed */
  ccm_period_t pipe[CCM_PIPE];
  uint32_t pipe_head;
  uint32_t pipe_count;
  /* rate gate counters: working (stage 5 of the current gate) and latched */
  uint32_t work_hits[CCM_CHANNELS];
  uint32_t work_triggers[CCM_TERMS];
  uint32_t work_periods;
  uint32_t latched_hits[CCM_CHANNELS];
  uint32_t latched_triggers[CCM_TERMS];
  uint32_t latched_periods;
  uint32_t gate_seq;
  int gate_open; /* stage 5 has seen the first period of a gate since reset */
  uint32_t triggers_live;
  /* expected records and flushes, and the packer */
  ccm_item_t *items_head;
  ccm_item_t *items_tail;
  uint32_t items_count; /* records among the items */
  uint64_t records_expected;
  uint64_t records_dropped; /* found missing from blocks (skipped) */
  uint64_t flushes;
  cbm_model_t *packer;
  /* block being checked */
  uint32_t check_words[CBM_BLOCK_WORDS];
  char message[256];
} ccm_model_t;

ccm_model_t *ccm_new(uint32_t channels, uint32_t ring_blocks, uint32_t ring_base,
                     uint32_t ctrl_base);
void ccm_free(ccm_model_t *model);
/* Reset of the block: registers, state, counters and packer restart; time restarts at 0. */
void ccm_reset(ccm_model_t *model);

/* A register access that completes (ready) at a bench edge; a write changes the shadow at
 * that edge. Returns CCM_REG_OK, CCM_REG_SLVERR or CCM_REG_UNMODELLED; *data is the read
 * value. */
int ccm_reg_write(ccm_model_t *model, uint32_t addr, uint32_t data);
int ccm_reg_read(const ccm_model_t *model, uint32_t addr, uint32_t *data);

/* Stage 0 to 4 of the period captured at a capture edge; samples[c] for c < 16 (channels
 * at or above the configuration's are ignored). Loads the active set first if the period
 * starts a rate gate. Returns the period's result (also queued for stage 5). */
ccm_period_t ccm_period(ccm_model_t *model, const uint32_t *samples);
/* Stage 5 of the oldest period not yet committed: live trigger count, rate gate counters,
 * latch at a gate's first period, and the record queued for the writer. Returns 0, or -1 if
 * no period is pending. */
int ccm_stage5(ccm_model_t *model);
uint32_t ccm_pending_periods(const ccm_model_t *model);

/* Record words of a period result (gap bit clear). */
void ccm_record_words(const ccm_period_t *result, uint32_t *words);

/* Flush requested (CMD bit 1) at a point where every record before it has been queued and no
 * record follows before the flushed block is exposed. */
void ccm_flush(ccm_model_t *model);

/* Checks one exposed block: its records against the expected queue in order, where an
 * expected record missing before a present one is a drop (allowed only with drops_allowed;
 * the present record must then carry the gap flag and the header the drops), a block that
 * closes short needs a flush in the queue, and every word must equal the packer's block.
 * words are set with ccm_check_word first. Returns 0, or -1 with ccm_message set. */
void ccm_check_word(ccm_model_t *model, uint32_t index, uint32_t word);
int ccm_check_block(ccm_model_t *model, uint32_t sequence, uint32_t address, int drops_allowed);
const char *ccm_message(const ccm_model_t *model);
/* Expected records not yet found in a block (flush markers not counted). */
uint32_t ccm_items_left(const ccm_model_t *model);
uint64_t ccm_records_dropped(const ccm_model_t *model);
uint64_t ccm_records_expected(const ccm_model_t *model);
/* Expected records still queued and not in a block, counted as dropped (the end of a test
 * with drops, once the FIFO is empty). */
uint32_t ccm_drop_remaining(ccm_model_t *model);

/* Self-test of worked examples; returns the number of failures. */
int ccm_selftest(int verbose);

#ifdef __cplusplus
}
#endif

#endif
