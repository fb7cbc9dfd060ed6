/* cedar_block_dpi: DPI-C functions of the block packer model for the testbenches.
 *
 * The SystemVerilog imports are in tb/common/cedar_block_dpi.svh (part of cedar_tb_pkg).
 * A model instance is a chandle; several may exist at once.
 *
 *   chandle cbm_dpi_new(int unsigned ring_blocks, int unsigned ring_base,
 *                       int unsigned ctrl_base)       new model, block number 0, nothing open
 *   void cbm_dpi_free(chandle m)
 *   void cbm_dpi_reset(chandle m)                     chip reset: numbering restarts, open
 *                                                     block and expected queue discarded
 *   int  cbm_dpi_set_source(chandle m, int unsigned block_type,
 *                           int unsigned max_record_words)   another writer instance's
 *                                                     source; -1 if out of range
 *   int  cbm_dpi_record(chandle m, int unsigned word0, int unsigned word1,
 *                       longint unsigned ts_full, int unsigned gap_count)
 *                                                     record accepted into staging, in order;
 *                                                     gap_count != 0 sets the gap flag and is
 *                                                     added to the block's drop count;
 *                                                     returns -1 if ts_full[31:0] != word1
 *   void cbm_dpi_word(chandle m, int unsigned word)   next word of a record being assembled
 *   int  cbm_dpi_record_words(chandle m, longint unsigned ts_full, int unsigned drops)
 *                                                     the assembled words as one record of the
 *                                                     writer's word stream; returns blocks
 *                                                     completed, -1 for a bad length
 *   int  cbm_dpi_feed_record(chandle m, int unsigned word0, int unsigned word1,
 *                            longint unsigned t_now, int unsigned gap_count)
 *                                                     cedar_daq's record feed at the staging
 *                                                     head: 1 dropped by age, 0 passed
 *   int unsigned cbm_dpi_age_carry(chandle m)         age drops not yet carried
 *   longint unsigned cbm_dpi_age_dropped(chandle m)   records dropped by age since reset
 *   longint unsigned cbm_dpi_full_timestamp(longint unsigned t_now, int unsigned ts_low)
 *   int  cbm_dpi_close(chandle m)                     flush / flush_timeout / span close:
 *                                                     pads and completes the open block;
 *                                                     returns 1 if a block was completed
 *   void cbm_dpi_stream_start(chandle m, int unsigned blocks)   0 = until stop
 *   int  cbm_dpi_stream_block(chandle m, longint unsigned th)   next stream block with header
 *                                                     timestamp th; 0 if no stream active
 *   void cbm_dpi_stream_stop(chandle m)
 *   int  cbm_dpi_streaming(chandle m)
 *   int unsigned cbm_dpi_pending(chandle m)           expected blocks not yet popped
 *   int unsigned cbm_dpi_head_word(chandle m, int unsigned index)   word 0..1023 of the
 *                                                     oldest expected block (0 if none)
 *   int unsigned cbm_dpi_head_address(chandle m)      its ring slot address
 *   int unsigned cbm_dpi_head_sequence(chandle m)     its block number P
 *   void cbm_dpi_pop(chandle m)
 *   int unsigned cbm_dpi_open_records(chandle m)      records in the open event block
 *   int unsigned cbm_dpi_open_words(chandle m)        payload words used in the open block
 *   int unsigned cbm_dpi_produced(chandle m)          blocks completed since reset
 *   int unsigned cbm_dpi_slot_address(chandle m, int unsigned sequence)
 *   int unsigned cbm_dpi_crc_init()                   CRC-32 (zlib) over words, least
 *   int unsigned cbm_dpi_crc_word(int unsigned state, int unsigned word)   significant byte
 *   int unsigned cbm_dpi_crc_final(int unsigned state)                     first
 *   int  cbm_dpi_selftest(int verbose)                CRC check value and packer self-test;
 *                                                     returns the number of failures
 */
#include <stdint.h>

#include "../cedar_block_model.h"

#ifdef __cplusplus
extern "C" {
#endif

void *cbm_dpi_new(unsigned int ring_blocks, unsigned int ring_base, unsigned int ctrl_base) {
  return cbm_new(ring_blocks, ring_base, ctrl_base);
}

void cbm_dpi_free(void *model) { cbm_free((cbm_model_t *)model); }

void cbm_dpi_reset(void *model) { cbm_reset((cbm_model_t *)model); }

int cbm_dpi_record(void *model, unsigned int word0, unsigned int word1,
                   unsigned long long ts_full, unsigned int gap_count) {
  return cbm_record((cbm_model_t *)model, word0, word1, (uint64_t)ts_full, gap_count);
}

int cbm_dpi_set_source(void *model, unsigned int block_type, unsigned int max_record_words) {
  return cbm_set_source((cbm_model_t *)model, block_type, max_record_words);
}

void cbm_dpi_word(void *model, unsigned int word) {
  cbm_model_t *instance = (cbm_model_t *)model;
  if (instance->build_length < CBM_PAYLOAD_WORDS) {
    instance->build_words[instance->build_length] = word;
  }
  /* A record longer than a payload is counted on and refused as a whole below. */
  instance->build_length++;
}

int cbm_dpi_record_words(void *model, unsigned long long ts_full, unsigned int drops) {
  cbm_model_t *instance = (cbm_model_t *)model;
  uint32_t length = instance->build_length;
  instance->build_length = 0;
  if (length > CBM_PAYLOAD_WORDS) {
    return -1;
  }
  return cbm_record_words(instance, instance->build_words, length, (uint64_t)ts_full, drops);
}

int cbm_dpi_feed_record(void *model, unsigned int word0, unsigned int word1,
                        unsigned long long t_now, unsigned int gap_count) {
  return cbm_feed_record((cbm_model_t *)model, word0, word1, (uint64_t)t_now, gap_count);
}

unsigned int cbm_dpi_age_carry(void *model) { return cbm_age_carry((const cbm_model_t *)model); }

unsigned long long cbm_dpi_age_dropped(void *model) {
  return cbm_age_dropped((const cbm_model_t *)model);
}

unsigned long long cbm_dpi_full_timestamp(unsigned long long t_now, unsigned int ts_low) {
  return cbm_full_timestamp((uint64_t)t_now, ts_low);
}

int cbm_dpi_close(void *model) { return cbm_close((cbm_model_t *)model); }

void cbm_dpi_stream_start(void *model, unsigned int blocks) {
  cbm_stream_start((cbm_model_t *)model, blocks);
}

int cbm_dpi_stream_block(void *model, unsigned long long th) {
  return cbm_stream_block((cbm_model_t *)model, (uint64_t)th);
}

void cbm_dpi_stream_stop(void *model) { cbm_stream_stop((cbm_model_t *)model); }

int cbm_dpi_streaming(void *model) { return cbm_streaming((const cbm_model_t *)model); }

unsigned int cbm_dpi_pending(void *model) { return cbm_pending((const cbm_model_t *)model); }

unsigned int cbm_dpi_head_word(void *model, unsigned int index) {
  const cbm_block_t *block = cbm_head((const cbm_model_t *)model);
  if (block == 0 || index >= CBM_BLOCK_WORDS) {
    return 0;
  }
  return block->words[index];
}

unsigned int cbm_dpi_head_address(void *model) {
  const cbm_block_t *block = cbm_head((const cbm_model_t *)model);
  return block == 0 ? 0u : block->address;
}

unsigned int cbm_dpi_head_sequence(void *model) {
  const cbm_block_t *block = cbm_head((const cbm_model_t *)model);
  return block == 0 ? 0u : block->sequence;
}

void cbm_dpi_pop(void *model) { cbm_pop((cbm_model_t *)model); }

unsigned int cbm_dpi_open_records(void *model) {
  return cbm_open_records((const cbm_model_t *)model);
}

unsigned int cbm_dpi_open_words(void *model) {
  return cbm_open_words((const cbm_model_t *)model);
}

unsigned int cbm_dpi_produced(void *model) { return cbm_produced((const cbm_model_t *)model); }

unsigned int cbm_dpi_slot_address(void *model, unsigned int sequence) {
  return cbm_slot_address((const cbm_model_t *)model, sequence);
}

unsigned int cbm_dpi_crc_init(void) { return cbm_crc32_init(); }

unsigned int cbm_dpi_crc_word(unsigned int state, unsigned int word) {
  return cbm_crc32_word(state, word);
}

unsigned int cbm_dpi_crc_final(unsigned int state) { return cbm_crc32_final(state); }

int cbm_dpi_selftest(int verbose) { return cbm_selftest(verbose); }

#ifdef __cplusplus
}
#endif
