/* cedar_coinc_dpi: DPI-C functions of the coincidence trigger model for the testbenches.
 *
 * The SystemVerilog imports are in tb/coinc/coinc_dpi.svh. A model instance is a chandle.
 *
 *   chandle ccm_dpi_new(int unsigned channels, int unsigned ring_blocks,
 *                       int unsigned ring_base, int unsigned ctrl_base)
 *   void ccm_dpi_free(chandle m), void ccm_dpi_reset(chandle m)     block reset
 *   int  ccm_dpi_reg_write(chandle m, int unsigned addr, int unsigned data)
 *   int  ccm_dpi_reg_read(chandle m, int unsigned addr, output int unsigned data)
 *                                  0 ok, 1 slverr, 2 mapped but not modelled (STATUS,
 *                                  DROPPED, BLOCKS)
 *   void ccm_dpi_sample(chandle m, int unsigned channel, int unsigned code)
 *   int unsigned ccm_dpi_period(chandle m)   stages 0..4 of the period with the codes set
 *                                  by ccm_dpi_sample: triggered in 3:0, fired in 7:4, lowest
 *                                  triggered term in 9:8, gate start in bit 12
 *   int unsigned ccm_dpi_last_hits(chandle m), ccm_dpi_last_gated(chandle m)
 *   int  ccm_dpi_stage5(chandle m)  stage 5 of the oldest pending period; -1 if none
 *   void ccm_dpi_flush(chandle m)   flush marker in the expected record order
 *   void ccm_dpi_check_word(chandle m, int unsigned index, int unsigned word)
 *   int  ccm_dpi_check_block(chandle m, int unsigned sequence, int unsigned address,
 *                            int drops_allowed)       0 or -1 (ccm_dpi_message tells why)
 *   string ccm_dpi_message(chandle m)
 *   int unsigned ccm_dpi_items_left(chandle m)        expected records not yet in a block
 *   longint unsigned ccm_dpi_records_expected(chandle m), ccm_dpi_records_dropped(chandle m)
 *   int unsigned ccm_dpi_drop_remaining(chandle m)   queued records counted as dropped
 *   int  ccm_dpi_selftest(int verbose)
 */
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "../cedar_coinc_model.h"

typedef struct {
  ccm_model_t *model;
  uint32_t samples[CCM_CHANNELS];
  ccm_period_t last;
} ccm_dpi_t;

#ifdef __cplusplus
extern "C" {
#endif

void *ccm_dpi_new(unsigned int channels, unsigned int ring_blocks, unsigned int ring_base,
                  unsigned int ctrl_base) {
  ccm_dpi_t *instance = (ccm_dpi_t *)calloc(1, sizeof(ccm_dpi_t));
  if (instance == 0) return 0;
  instance->model = ccm_new(channels, ring_blocks, ring_base, ctrl_base);
  return instance;
}

void ccm_dpi_free(void *handle) {
  ccm_dpi_t *instance = (ccm_dpi_t *)handle;
  ccm_free(instance->model);
  free(instance);
}

void ccm_dpi_reset(void *handle) { ccm_reset(((ccm_dpi_t *)handle)->model); }

int ccm_dpi_reg_write(void *handle, unsigned int addr, unsigned int data) {
  return ccm_reg_write(((ccm_dpi_t *)handle)->model, addr, data);
}

int ccm_dpi_reg_read(void *handle, unsigned int addr, unsigned int *data) {
  uint32_t value = 0;
  int answer = ccm_reg_read(((ccm_dpi_t *)handle)->model, addr, &value);
  *data = value;
  return answer;
}

void ccm_dpi_sample(void *handle, unsigned int channel, unsigned int code) {
  if (channel < CCM_CHANNELS) ((ccm_dpi_t *)handle)->samples[channel] = code;
}

unsigned int ccm_dpi_period(void *handle) {
  ccm_dpi_t *instance = (ccm_dpi_t *)handle;
  instance->last = ccm_period(instance->model, instance->samples);
  return instance->last.triggered | (instance->last.fired << 4) | (instance->last.term << 8) |
         ((uint32_t)instance->last.gate_start << 12);
}

unsigned int ccm_dpi_last_hits(void *handle) { return ((ccm_dpi_t *)handle)->last.hits; }
unsigned int ccm_dpi_last_gated(void *handle) { return ((ccm_dpi_t *)handle)->last.gated; }

int ccm_dpi_stage5(void *handle) { return ccm_stage5(((ccm_dpi_t *)handle)->model); }

void ccm_dpi_flush(void *handle) { ccm_flush(((ccm_dpi_t *)handle)->model); }

void ccm_dpi_check_word(void *handle, unsigned int index, unsigned int word) {
  ccm_check_word(((ccm_dpi_t *)handle)->model, index, word);
}

int ccm_dpi_check_block(void *handle, unsigned int sequence, unsigned int address,
                        int drops_allowed) {
  return ccm_check_block(((ccm_dpi_t *)handle)->model, sequence, address, drops_allowed);
}

const char *ccm_dpi_message(void *handle) { return ccm_message(((ccm_dpi_t *)handle)->model); }

unsigned int ccm_dpi_items_left(void *handle) {
  return ccm_items_left(((ccm_dpi_t *)handle)->model);
}

unsigned long long ccm_dpi_records_expected(void *handle) {
  return ccm_records_expected(((ccm_dpi_t *)handle)->model);
}

unsigned long long ccm_dpi_records_dropped(void *handle) {
  return ccm_records_dropped(((ccm_dpi_t *)handle)->model);
}

unsigned int ccm_dpi_drop_remaining(void *handle) {
  return ccm_drop_remaining(((ccm_dpi_t *)handle)->model);
}

int ccm_dpi_selftest(int verbose) { return ccm_selftest(verbose); }

#ifdef __cplusplus
}
#endif
