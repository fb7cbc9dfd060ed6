/* cedar_tmr_dpi: DPI-C functions of the configuration store model for the testbench.
 *
 * The SystemVerilog imports are in tb/tmr/cedar_tmr_dpi.svh. A model instance is a chandle.
 *
 *   chandle ctm_dpi_new(int unsigned words, int unsigned interval_reset,
 *                       bit [127:0][31:0] reset_image)   new model, held in reset
 *   void ctm_dpi_free(chandle m)
 *   void ctm_dpi_cycle(chandle m, bit rst_n, bit sel, bit enable, bit write,
 *                      int unsigned addr, int unsigned wdata)   one clock cycle with the pad
 *                                                     reset and the register request of it
 *   void ctm_dpi_upset(chandle m, int unsigned copy, int unsigned word, int unsigned mask)
 *                                                     bench-side flip of a store copy now
 *   void ctm_dpi_set_corrections(chandle m, int unsigned copy, int unsigned value)
 *   void ctm_dpi_set_pass_count(chandle m, int unsigned value)   deposits into the status
 *   bit  ctm_dpi_ready(chandle m), ctm_dpi_slverr(chandle m), ctm_dpi_irq(chandle m)
 *   int unsigned ctm_dpi_rdata(chandle m)             outputs of the current cycle
 *   int  ctm_dpi_image_mismatch(chandle m, bit [127:0][31:0] image)   first word of image
 *                                                     that differs from the expected image_o,
 *                                                     -1 if none
 *   int unsigned ctm_dpi_image(chandle m, int unsigned word)   expected image_o word
 *   int unsigned ctm_dpi_copy(chandle m, int unsigned copy, int unsigned word)
 *   int unsigned ctm_dpi_voted(chandle m, int unsigned word)
 *   bit  ctm_dpi_running(chandle m)                   out of reset
 *   int unsigned ctm_dpi_timer(chandle m), ctm_dpi_next_word(chandle m),
 *                ctm_dpi_interval(chandle m), ctm_dpi_inj_state(chandle m)
 *   int unsigned ctm_dpi_peek(chandle m, int unsigned addr)   what a read returns now
 *   bit  ctm_dpi_peek_slverr(chandle m, int unsigned addr)    whether it answers slverr
 *   longint unsigned ctm_dpi_stat(chandle m, int unsigned which)   0 steps, 1 corrected
 *                                                     copies, 2 blocked steps, 3 word writes,
 *                                                     4 injections, 5 slverr answers,
 *                                                     6 passes
 *   int unsigned ctm_dpi_crc_init(), ctm_dpi_crc_word(int unsigned state, int unsigned word),
 *                ctm_dpi_crc_final(int unsigned state)   zlib CRC-32, word LSB first
 *   int  ctm_dpi_selftest(int verbose)                worked examples; number of failures
 */
#include <stdint.h>

#include "../cedar_tmr_model.h"

#ifdef __cplusplus
extern "C" {
#endif

/* A packed bit vector argument arrives as 32-bit chunks, bits 31:0 first (svBitVecVal). */
typedef uint32_t ctm_bit_vec_t;

void *ctm_dpi_new(unsigned int words, unsigned int interval_reset,
                  const ctm_bit_vec_t *reset_image) {
  return ctm_new(words, interval_reset, reset_image);
}

void ctm_dpi_free(void *model) { ctm_free((ctm_model_t *)model); }

void ctm_dpi_cycle(void *model, unsigned char rst_n, unsigned char sel, unsigned char enable,
                   unsigned char write, unsigned int addr, unsigned int wdata) {
  ctm_cycle((ctm_model_t *)model, rst_n, sel, enable, write, addr, wdata);
}

void ctm_dpi_upset(void *model, unsigned int copy, unsigned int word, unsigned int mask) {
  ctm_upset((ctm_model_t *)model, copy, word, mask);
}

void ctm_dpi_set_corrections(void *model, unsigned int copy, unsigned int value) {
  ctm_set_corrections((ctm_model_t *)model, copy, value);
}

void ctm_dpi_set_pass_count(void *model, unsigned int value) {
  ctm_set_pass_count((ctm_model_t *)model, value);
}

unsigned char ctm_dpi_ready(void *model) { return (unsigned char)ctm_ready((ctm_model_t *)model); }

unsigned char ctm_dpi_slverr(void *model) {
  return (unsigned char)ctm_slverr((ctm_model_t *)model);
}

unsigned char ctm_dpi_irq(void *model) { return (unsigned char)ctm_irq((ctm_model_t *)model); }

unsigned int ctm_dpi_rdata(void *model) { return ctm_rdata((ctm_model_t *)model); }

int ctm_dpi_image_mismatch(void *model, const ctm_bit_vec_t *image) {
  const ctm_model_t *instance = (const ctm_model_t *)model;
  uint32_t word;
  for (word = 0; word < instance->words; word++) {
    if (image[word] != ctm_image(instance, word)) {
      return (int)word;
    }
  }
  return -1;
}

unsigned int ctm_dpi_image(void *model, unsigned int word) {
  return ctm_image((const ctm_model_t *)model, word);
}

unsigned int ctm_dpi_copy(void *model, unsigned int copy, unsigned int word) {
  return ctm_copy((const ctm_model_t *)model, copy, word);
}

unsigned int ctm_dpi_voted(void *model, unsigned int word) {
  return ctm_voted((const ctm_model_t *)model, word);
}

unsigned char ctm_dpi_running(void *model) {
  return (unsigned char)ctm_running((const ctm_model_t *)model);
}

unsigned int ctm_dpi_timer(void *model) { return ctm_timer((const ctm_model_t *)model); }

unsigned int ctm_dpi_next_word(void *model) { return ctm_next_word((const ctm_model_t *)model); }

unsigned int ctm_dpi_interval(void *model) { return ctm_interval((const ctm_model_t *)model); }

unsigned int ctm_dpi_inj_state(void *model) { return ctm_inj_state((const ctm_model_t *)model); }

unsigned int ctm_dpi_peek(void *model, unsigned int addr) {
  int slverr;
  return ctm_peek((const ctm_model_t *)model, addr, &slverr);
}

unsigned char ctm_dpi_peek_slverr(void *model, unsigned int addr) {
  int slverr;
  (void)ctm_peek((const ctm_model_t *)model, addr, &slverr);
  return (unsigned char)slverr;
}

unsigned long long ctm_dpi_stat(void *model, unsigned int which) {
  const ctm_model_t *instance = (const ctm_model_t *)model;
  switch (which) {
    case 0:
      return instance->steps;
    case 1:
      return instance->corrected_copies;
    case 2:
      return instance->blocked_steps;
    case 3:
      return instance->word_writes;
    case 4:
      return instance->injections;
    case 5:
      return instance->slverrs;
    case 6:
      return instance->passes;
    default:
      return 0;
  }
}

unsigned int ctm_dpi_crc_init(void) { return ctm_crc32_init(); }

unsigned int ctm_dpi_crc_word(unsigned int state, unsigned int word) {
  return ctm_crc32_word(state, word);
}

unsigned int ctm_dpi_crc_final(unsigned int state) { return ctm_crc32_final(state); }

int ctm_dpi_selftest(int verbose) { return ctm_selftest(verbose); }

#ifdef __cplusplus
}
#endif
