/* cedar_tsync_dpi: DPI-C functions of the timestamp synchronizer model for the benches.
 *
 * The SystemVerilog imports are in tb/tsync/tsync_dpi.svh. A model instance is a chandle.
 *
 *   chandle ctm_dpi_new(...)                 model of one configuration (fields of ctm_cfg_t
 *                                            in order), in reset state at cycle 0
 *   void ctm_dpi_free(chandle m), ctm_dpi_reset(chandle m)
 *   int  ctm_dpi_step(chandle m, int pin_at_end, int source_busy)   one cycle: 1 pulse
 *                                            event, 0 none, -1 undecided case (ctm_dpi_error)
 *   longint unsigned ctm_dpi_mission_time(chandle m)   mission_time_o of the next cycle
 *   int unsigned ctm_dpi_event_word(chandle m, int unsigned index)  record words of the
 *   longint unsigned ctm_dpi_event_cycle / _local_time / _run_start(chandle m)  last event
 *   int unsigned ctm_dpi_event_class / _dropped / _drops(chandle m)
 *   int  ctm_dpi_reg_write(chandle m, int unsigned addr, int unsigned data)   1: slverr
 *   int  ctm_dpi_reg_read(chandle m, int unsigned addr, output int unsigned data)
 *   int unsigned ctm_dpi_status / _state / _step(chandle m)
 *   int  ctm_dpi_flush(chandle m)            CMD.flush: the open block is completed
 *   void ctm_dpi_block_exposed(chandle m)
 *   chandle ctm_dpi_blocks(chandle m)        its block packer model, for cbm_dpi_* calls
 *   string ctm_dpi_error(chandle m)
 *   int  ctm_dpi_selftest(int verbose)       worked examples; returns the failures
 */
#include <stdint.h>

#include "../cedar_tsync_model.h"

#ifdef __cplusplus
extern "C" {
#endif

void *ctm_dpi_new(unsigned int filter_width, unsigned int expected_period,
                  unsigned int tolerance, unsigned int lock_count, unsigned int loss_count,
                  unsigned int frac_log2, unsigned int expected_min, unsigned int expected_max,
                  unsigned int tolerance_max, unsigned int ring_blocks, unsigned int ring_base,
                  unsigned int ctrl_base) {
  ctm_cfg_t cfg;
  cfg.filter_width = filter_width;
  cfg.expected_period = expected_period;
  cfg.tolerance = tolerance;
  cfg.lock_count = lock_count;
  cfg.loss_count = loss_count;
  cfg.frac_log2 = frac_log2;
  cfg.expected_min = expected_min;
  cfg.expected_max = expected_max;
  cfg.tolerance_max = tolerance_max;
  cfg.ring_blocks = ring_blocks;
  cfg.ring_base = ring_base;
  cfg.ctrl_base = ctrl_base;
  return ctm_new(&cfg);
}

void ctm_dpi_free(void *model) { ctm_free((ctm_model_t *)model); }

void ctm_dpi_reset(void *model) { ctm_reset((ctm_model_t *)model); }

int ctm_dpi_step(void *model, int pin_at_end, int source_busy) {
  return ctm_step((ctm_model_t *)model, pin_at_end, source_busy);
}

unsigned long long ctm_dpi_mission_time(void *model) {
  return ctm_mission_time((const ctm_model_t *)model);
}

unsigned int ctm_dpi_event_word(void *model, unsigned int index) {
  const ctm_model_t *instance = (const ctm_model_t *)model;
  return index < CTM_RECORD_WORDS ? instance->event.words[index] : 0u;
}

unsigned long long ctm_dpi_event_cycle(void *model) {
  return ((const ctm_model_t *)model)->event.event_cycle;
}

unsigned long long ctm_dpi_event_local_time(void *model) {
  return ((const ctm_model_t *)model)->event.local_time;
}

unsigned long long ctm_dpi_event_run_start(void *model) {
  return ((const ctm_model_t *)model)->event.run_start;
}

unsigned int ctm_dpi_event_class(void *model) {
  return ((const ctm_model_t *)model)->event.pulse_class;
}

unsigned int ctm_dpi_event_dropped(void *model) {
  return ((const ctm_model_t *)model)->event.dropped;
}

unsigned int ctm_dpi_event_drops(void *model) {
  return ((const ctm_model_t *)model)->event.drops;
}

int ctm_dpi_reg_write(void *model, unsigned int addr, unsigned int data) {
  return ctm_reg_write((ctm_model_t *)model, addr, data);
}

int ctm_dpi_reg_read(void *model, unsigned int addr, unsigned int *data) {
  uint32_t value = 0;
  int refused = ctm_reg_read((ctm_model_t *)model, addr, &value);
  *data = value;
  return refused;
}

unsigned int ctm_dpi_status(void *model) { return ctm_status((const ctm_model_t *)model); }

unsigned int ctm_dpi_state(void *model) { return ((const ctm_model_t *)model)->state; }

unsigned int ctm_dpi_step_value(void *model) { return ((const ctm_model_t *)model)->step; }

int ctm_dpi_flush(void *model) { return ctm_flush((ctm_model_t *)model); }

void ctm_dpi_block_exposed(void *model) { ctm_block_exposed((ctm_model_t *)model); }

void *ctm_dpi_blocks(void *model) { return ((ctm_model_t *)model)->blocks; }

const char *ctm_dpi_error(void *model) { return ctm_error((const ctm_model_t *)model); }

int ctm_dpi_selftest(int verbose) { return ctm_selftest(verbose); }

#ifdef __cplusplus
}
#endif
