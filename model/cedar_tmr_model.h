/* cedar_tmr_model: cycle model of the triple-redundant configuration store (Triple-redundant
 * configuration store: register map, transfer timing, the store, scrubber, pass CRC,
 * interrupt, fault injection). One call per clock cycle; the outputs of a cycle are read
 * before the call that ends it. */
#ifndef CEDAR_TMR_MODEL_H
#define CEDAR_TMR_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define CTM_MAX_WORDS 128u
#define CTM_COPIES 3u
#define CTM_INTERVAL_MASK 0xFFFFFFu
#define CTM_SYNC_STAGES 2u

#define CTM_REG_ID 0x00u
#define CTM_REG_PARAMS 0x01u
#define CTM_REG_SCRUB_INTERVAL 0x02u
#define CTM_REG_IRQ_MASK 0x03u
#define CTM_REG_IRQ_STATUS 0x04u
#define CTM_REG_STATUS 0x05u
#define CTM_REG_CORRECTIONS_0 0x06u
#define CTM_REG_LAST_CORRECTION 0x09u
#define CTM_REG_PASS_COUNT 0x0Au
#define CTM_REG_PASS_CRC 0x0Bu
#define CTM_REG_INJ_KEY 0x0Cu
#define CTM_REG_INJ_MASK 0x0Du
#define CTM_REG_INJ_FIRE 0x0Eu
#define CTM_REG_WORD_BASE 0x80u

#define CTM_ID_VALUE 0xCEDA0710u
#define CTM_INJECT_KEY 0xFA171EC7u
#define CTM_INJ_IDLE 0u
#define CTM_INJ_ARMED 1u
#define CTM_INJ_LOADED 2u
#define CTM_LAST_VALID 0x80000000u

typedef struct ctm_model {
  /* configuration */
  uint32_t words;
  uint32_t interval_reset;
  uint32_t reset_image[CTM_MAX_WORDS];
  /* reset synchronizer: the block runs once both stages are 1 */
  uint32_t sync_stages;
  /* store and output registers */
  uint32_t copy[CTM_COPIES][CTM_MAX_WORDS];
  uint32_t image[CTM_MAX_WORDS];
  int irq_out;
  /* register port: request captured in setup, response of the previous access cycle */
  int captured;
  int cap_write;
  uint32_t cap_addr;
  uint32_t cap_wdata;
  int rsp_ready;
  int rsp_slverr;
  uint32_t rsp_rdata;
  /* control registers */
  uint32_t interval;
  int irq_mask;
  int irq_pending;
  uint32_t inj_state;
  uint32_t inj_mask;
  /* scrubber walk and the step of the previous cycle */
  uint32_t timer;
  uint32_t next_word;
  int stage_valid;
  uint32_t stage_addr;
  uint32_t stage_disagree;
  uint32_t stage_word;
  int stage_last;
  int stage_dirty;
  /* running pass */
  uint32_t crc_run;
  int dirty_run;
  /* status */
  uint32_t corrections[CTM_COPIES];
  uint32_t last_correction;
  uint32_t pass_count;
  uint32_t pass_crc;
  int pass_dirty;
  /* statistics for the bench: events since the model was created */
  uint64_t steps;
  uint64_t corrected_copies;
  uint64_t blocked_steps;
  uint64_t word_writes;
  uint64_t injections;
  uint64_t slverrs;
  uint64_t passes;
} ctm_model_t;

/* CRC-32 as zlib (reflected 0xEDB88320, init and final XOR 0xFFFFFFFF), over words least
 * significant byte first. */
uint32_t ctm_crc32_init(void);
uint32_t ctm_crc32_word(uint32_t state, uint32_t word);
uint32_t ctm_crc32_final(uint32_t state);
uint32_t ctm_crc32_bytes(const uint8_t *data, uint32_t length);
uint32_t ctm_crc32_words(const uint32_t *words, uint32_t count);

/* words 1..128, interval_reset < 2^24, reset_image words (NULL: zeros). NULL if out of range.
 * The new model is held in reset until its first cycle with rst_n high. */
ctm_model_t *ctm_new(uint32_t words, uint32_t interval_reset, const uint32_t *reset_image);
void ctm_free(ctm_model_t *model);

/* One clock cycle. rst_n is the pad reset in this cycle (0 resets at once); sel, enable,
 * write, addr (bits 7:0 decoded), wdata the register port request in this cycle. Bench-side
 * upsets of this cycle must be applied before the call. */
void ctm_cycle(ctm_model_t *model, int rst_n, int sel, int enable, int write, uint32_t addr,
               uint32_t wdata);
/* Flips the bits of mask in copy copy of word word now (an upset between two edges). */
void ctm_upset(ctm_model_t *model, uint32_t copy, uint32_t word, uint32_t mask);
/* Replaces the status counters (a deposit into every copy of the triplicated status). */
void ctm_set_corrections(ctm_model_t *model, uint32_t copy, uint32_t value);
void ctm_set_pass_count(ctm_model_t *model, uint32_t value);

/* Outputs of the current cycle. */
int ctm_ready(const ctm_model_t *model);
int ctm_slverr(const ctm_model_t *model);
uint32_t ctm_rdata(const ctm_model_t *model);
int ctm_irq(const ctm_model_t *model);
uint32_t ctm_image(const ctm_model_t *model, uint32_t word);

/* State in the current cycle. */
int ctm_running(const ctm_model_t *model); /* out of reset */
uint32_t ctm_copy(const ctm_model_t *model, uint32_t copy, uint32_t word);
uint32_t ctm_voted(const ctm_model_t *model, uint32_t word);
uint32_t ctm_timer(const ctm_model_t *model);
uint32_t ctm_next_word(const ctm_model_t *model);
uint32_t ctm_interval(const ctm_model_t *model);
uint32_t ctm_inj_state(const ctm_model_t *model);
/* The value a read of addr would return now, and whether it answers slverr. */
uint32_t ctm_peek(const ctm_model_t *model, uint32_t addr, int *slverr);

/* Self-test with worked examples; returns the number of failures. */
int ctm_selftest(int verbose);

#ifdef __cplusplus
}
#endif

#endif
