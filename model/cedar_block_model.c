/* cedar_block_model: reference block packer of cedar-daq and the companion blocks, written
 * from the specification (Record path, memory and blocks: block format, ring and exposure,
 * stream blocks, record age; Companion blocks: blocks and the shared block writer). */
#include "cedar_block_model.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define CBM_CRC_POLY 0xEDB88320u
#define CBM_CRC_INIT 0xFFFFFFFFu
#define CBM_CRC_XOR_OUT 0xFFFFFFFFu
#define CBM_STREAM_COUNT CBM_PAYLOAD_WORDS

static uint32_t crc_table[256];
static int crc_table_ready = 0;

static void crc_make_table(void) {
  uint32_t index;
  for (index = 0; index < 256u; index++) {
    uint32_t value = index;
    int bit;
    for (bit = 0; bit < 8; bit++) {
      value = (value & 1u) ? (value >> 1) ^ CBM_CRC_POLY : (value >> 1);
    }
    crc_table[index] = value;
  }
  crc_table_ready = 1;
}

uint32_t cbm_crc32_bytes_bitwise(const uint8_t *data, uint32_t length) {
  uint32_t crc = CBM_CRC_INIT;
  uint32_t index;
  for (index = 0; index < length; index++) {
    int bit;
    crc ^= data[index];
    for (bit = 0; bit < 8; bit++) {
      crc = (crc & 1u) ? (crc >> 1) ^ CBM_CRC_POLY : (crc >> 1);
    }
  }
  return crc ^ CBM_CRC_XOR_OUT;
}

static uint32_t crc_table_byte(uint32_t state, uint8_t byte) {
  if (!crc_table_ready) {
    crc_make_table();
  }
  return (state >> 8) ^ crc_table[(state ^ byte) & 0xFFu];
}

uint32_t cbm_crc32_bytes_table(const uint8_t *data, uint32_t length) {
  uint32_t crc = CBM_CRC_INIT;
  uint32_t index;
  for (index = 0; index < length; index++) {
    crc = crc_table_byte(crc, data[index]);
  }
  return crc ^ CBM_CRC_XOR_OUT;
}

uint32_t cbm_crc32_init(void) { return CBM_CRC_INIT; }

uint32_t cbm_crc32_word(uint32_t state, uint32_t word) {
  int byte_index;
  for (byte_index = 0; byte_index < 4; byte_index++) {
    state = crc_table_byte(state, (uint8_t)(word >> (8 * byte_index)));
  }
  return state;
}

uint32_t cbm_crc32_final(uint32_t state) { return state ^ CBM_CRC_XOR_OUT; }

uint32_t cbm_payload_crc(const uint32_t *block_words) {
  uint32_t state = cbm_crc32_init();
  uint32_t index;
  for (index = CBM_HEADER_WORDS; index < CBM_BLOCK_WORDS; index++) {
    state = cbm_crc32_word(state, block_words[index]);
  }
  return cbm_crc32_final(state);
}

cbm_model_t *cbm_new(uint32_t ring_blocks, uint32_t ring_base, uint32_t ctrl_base) {
  cbm_model_t *model = (cbm_model_t *)calloc(1, sizeof(cbm_model_t));
  if (model == NULL) {
    return NULL;
  }
  model->ring_blocks = ring_blocks;
  model->ring_base = ring_base;
  model->ctrl_base = ctrl_base;
  model->block_type = CBM_TYPE_EVENT;
  model->max_record_words = CBM_DAQ_RECORD_WORDS;
  cbm_reset(model);
  return model;
}

int cbm_set_source(cbm_model_t *model, uint32_t block_type, uint32_t max_record_words) {
  if (block_type > 0xFFu || max_record_words == 0 || max_record_words > CBM_PAYLOAD_WORDS) {
    return -1;
  }
  model->block_type = block_type;
  model->max_record_words = max_record_words;
  return 0;
}

static void clear_queue(cbm_model_t *model) {
  while (model->head != NULL) {
    cbm_pop(model);
  }
}

void cbm_free(cbm_model_t *model) {
  if (model == NULL) {
    return;
  }
  clear_queue(model);
  free(model);
}

void cbm_reset(cbm_model_t *model) {
  clear_queue(model);
  model->produced = 0;
  model->open_records = 0;
  model->open_words = 0;
  model->open_drops = 0;
  model->open_th = 0;
  model->age_carry = 0;
  model->age_dropped = 0;
  model->build_length = 0;
  model->stream_active = 0;
  model->stream_left = 0;
  model->stream_unbounded = 0;
  model->stream_counter = 0;
}

uint32_t cbm_slot_address(const cbm_model_t *model, uint32_t sequence) {
  return model->ring_base + CBM_BLOCK_WORDS * (sequence % model->ring_blocks);
}

/* Appends a finished block with the given header fields and payload; the CRC and the
 * sequence number are filled in here. */
static void complete_block(cbm_model_t *model, uint32_t type, uint32_t count, uint32_t flags,
                           uint32_t drops, uint64_t th, const uint32_t *payload) {
  cbm_block_t *block = (cbm_block_t *)calloc(1, sizeof(cbm_block_t));
  if (block == NULL) {
    fprintf(stderr, "cedar_block_model: out of memory\n");
    exit(1);
  }
  block->sequence = model->produced;
  block->address = cbm_slot_address(model, model->produced);
  block->words[CBM_HDR_MAGIC] = (CBM_MAGIC << 16) | (CBM_HEADER_WORDS << 8) | type;
  block->words[CBM_HDR_SEQUENCE] = model->produced;
  block->words[CBM_HDR_COUNT] = count;
  block->words[CBM_HDR_FLAGS] = flags | (drops != 0 ? CBM_FLAG_DROP : 0u);
  block->words[CBM_HDR_DROPS] = drops;
  block->words[CBM_HDR_TS_LOW] = (uint32_t)th;
  block->words[CBM_HDR_TS_HIGH] = (uint32_t)(th >> 32) & 0xFFFFu;
  memcpy(&block->words[CBM_HEADER_WORDS], payload, CBM_PAYLOAD_WORDS * sizeof(uint32_t));
  block->words[CBM_HDR_CRC] = cbm_payload_crc(block->words);
  block->next = NULL;
  if (model->tail == NULL) {
    model->head = block;
  } else {
    model->tail->next = block;
  }
  model->tail = block;
  model->pending++;
  model->produced++;
}

static void complete_event_block(cbm_model_t *model, int padded) {
  uint32_t index;
  for (index = model->open_words; index < CBM_PAYLOAD_WORDS; index++) {
    model->open_payload[index] = CBM_PAD_WORD;
  }
  complete_block(model, model->block_type, model->open_records, padded ? CBM_FLAG_PADDED : 0u,
                 model->open_drops, model->open_th, model->open_payload);
  model->open_records = 0;
  model->open_words = 0;
  model->open_drops = 0;
}

int cbm_record_words(cbm_model_t *model, const uint32_t *words, uint32_t length,
                     uint64_t ts_full, uint32_t drops) {
  uint32_t sum;
  uint32_t index;
  int completed = 0;
  if (length == 0 || length > model->max_record_words) {
    return -1;
  }
  /* A record is written whole into one block. */
  if (model->open_records != 0 && CBM_PAYLOAD_WORDS - model->open_words < length) {
    complete_event_block(model, 1);
    completed++;
  }
  if (model->open_records == 0) {
    model->open_th = ts_full & 0xFFFFFFFFFFFFull;
    model->open_drops = 0;
  }
  /* The header's drop count saturates at its 32-bit width. */
  sum = model->open_drops + drops;
  model->open_drops = (sum < model->open_drops) ? 0xFFFFFFFFu : sum;
  for (index = 0; index < length; index++) {
    model->open_payload[model->open_words + index] = words[index];
  }
  model->open_words += length;
  model->open_records++;
  if (model->open_words == CBM_PAYLOAD_WORDS) {
    complete_event_block(model, 0);
    completed++;
  }
  return completed;
}

int cbm_record(cbm_model_t *model, uint32_t word0, uint32_t word1, uint64_t ts_full,
               uint32_t gap_count) {
  uint32_t words[CBM_DAQ_RECORD_WORDS];
  if ((uint32_t)ts_full != word1) {
    return -1;
  }
  words[0] = (gap_count != 0) ? (word0 | CBM_REC_FLAG_GAP) : word0;
  words[1] = word1;
  return cbm_record_words(model, words, CBM_DAQ_RECORD_WORDS, ts_full, gap_count) < 0 ? -1 : 0;
}

uint64_t cbm_full_timestamp(uint64_t t_now, uint32_t ts_low) {
  uint32_t age = (uint32_t)t_now - ts_low;
  return (t_now - (uint64_t)age) & 0xFFFFFFFFFFFFull;
}

static uint32_t add_drops(uint32_t count, uint32_t more) {
  uint32_t sum = count + more;
  return (sum < count || sum > CBM_REC_DROPS_MAX) ? CBM_REC_DROPS_MAX : sum;
}

int cbm_feed_record(cbm_model_t *model, uint32_t word0, uint32_t word1, uint64_t t_now,
                    uint32_t gap_count) {
  uint32_t age = (uint32_t)t_now - word1;
  uint32_t drops;
  uint32_t words[CBM_DAQ_RECORD_WORDS];
  if (age >= CBM_RECORD_AGE_LIMIT) {
    model->age_carry = add_drops(add_drops(model->age_carry, gap_count), 1u);
    model->age_dropped++;
    return 1;
  }
  drops = add_drops(gap_count, model->age_carry);
  model->age_carry = 0;
  words[0] = (drops != 0) ? (word0 | CBM_REC_FLAG_GAP) : word0;
  words[1] = word1;
  (void)cbm_record_words(model, words, CBM_DAQ_RECORD_WORDS, cbm_full_timestamp(t_now, word1),
                         drops);
  return 0;
}

uint32_t cbm_age_carry(const cbm_model_t *model) { return model->age_carry; }

uint64_t cbm_age_dropped(const cbm_model_t *model) { return model->age_dropped; }

int cbm_close(cbm_model_t *model) {
  if (model->open_records == 0) {
    return 0;
  }
  complete_event_block(model, 1);
  return 1;
}

void cbm_stream_start(cbm_model_t *model, uint32_t blocks) {
  model->stream_active = 1;
  model->stream_unbounded = (blocks == 0);
  model->stream_left = blocks;
  model->stream_counter = 0;
}

int cbm_stream_block(cbm_model_t *model, uint64_t th) {
  uint32_t payload[CBM_PAYLOAD_WORDS];
  uint32_t index;
  if (!model->stream_active) {
    return 0;
  }
  for (index = 0; index < CBM_PAYLOAD_WORDS; index++) {
    payload[index] = model->stream_counter++;
  }
  complete_block(model, CBM_TYPE_STREAM, CBM_STREAM_COUNT, CBM_FLAG_STREAM, 0u,
                 th & 0xFFFFFFFFFFFFull, payload);
  if (!model->stream_unbounded) {
    model->stream_left--;
    if (model->stream_left == 0) {
      model->stream_active = 0;
    }
  }
  return 1;
}

void cbm_stream_stop(cbm_model_t *model) {
  model->stream_active = 0;
  model->stream_left = 0;
  model->stream_unbounded = 0;
}

int cbm_streaming(const cbm_model_t *model) { return model->stream_active; }

uint32_t cbm_pending(const cbm_model_t *model) { return model->pending; }

const cbm_block_t *cbm_head(const cbm_model_t *model) { return model->head; }

void cbm_pop(cbm_model_t *model) {
  cbm_block_t *block = model->head;
  if (block == NULL) {
    return;
  }
  model->head = block->next;
  if (model->head == NULL) {
    model->tail = NULL;
  }
  model->pending--;
  free(block);
}

uint32_t cbm_open_records(const cbm_model_t *model) { return model->open_records; }

uint32_t cbm_open_words(const cbm_model_t *model) { return model->open_words; }

uint32_t cbm_produced(const cbm_model_t *model) { return model->produced; }

/* ------------------------------------------------------------------------------------- */
/* Self-test                                                                               */
/* ------------------------------------------------------------------------------------- */

static int expect(int verbose, const char *what, uint32_t got, uint32_t want) {
  if (got != want) {
    fprintf(stderr, "cedar_block_model selftest: %s: got 0x%08x, expected 0x%08x\n", what,
            got, want);
    return 1;
  }
  if (verbose) {
    printf("cedar_block_model selftest: %s = 0x%08x ok\n", what, got);
  }
  return 0;
}

/* Records of another source: 133-word records (seven fit, the eighth closes the block padded),
 * one-word records that fill a block exactly, a record of a whole payload, bad lengths. */
static int selftest_word_stream(int verbose) {
  const uint32_t long_words = 133u;
  const uint64_t ts_base = 0x000100000000ull;
  int failures = 0;
  uint32_t record[CBM_PAYLOAD_WORDS] = {0};
  uint32_t index;
  uint32_t number;
  uint32_t drops_sum = 0;
  cbm_model_t *model = cbm_new(256, 0x10000, 0x30);
  const cbm_block_t *block;
  if (model == NULL) {
    return 1;
  }
  failures += expect(verbose, "source of length 0 refused", (uint32_t)cbm_set_source(model, 3, 0),
                     0xFFFFFFFFu);
  failures += expect(verbose, "source longer than a payload refused",
                     (uint32_t)cbm_set_source(model, 3, CBM_PAYLOAD_WORDS + 1u), 0xFFFFFFFFu);
  failures += expect(verbose, "source of 133-word records", (uint32_t)cbm_set_source(model, 3, 133),
                     0u);
  failures += expect(verbose, "record longer than the source's refused",
                     (uint32_t)cbm_record_words(model, record, 134, 0, 0), 0xFFFFFFFFu);
  failures += expect(verbose, "empty record refused",
                     (uint32_t)cbm_record_words(model, record, 0, 0, 0), 0xFFFFFFFFu);
  for (number = 0; number < 8u; number++) {
    int completed;
    for (index = 0; index < long_words; index++) {
      record[index] = 0x03000000u | (number << 12) | index;
    }
    completed = cbm_record_words(model, record, long_words, ts_base + 100u * number, number);
    /* 7 x 133 = 931 words leave 85: the eighth record closes the block. */
    failures += expect(verbose, "blocks completed by a 133-word record", (uint32_t)completed,
                       number == 7u ? 1u : 0u);
    if (number < 7u) {
      drops_sum += number;
    }
  }
  block = cbm_head(model);
  failures += expect(verbose, "133-word block magic", block->words[0], 0xCEDA0803u);
  failures += expect(verbose, "133-word block count", block->words[2], 7u);
  failures += expect(verbose, "133-word block flags", block->words[3],
                     CBM_FLAG_DROP | CBM_FLAG_PADDED);
  failures += expect(verbose, "133-word block drops", block->words[4], drops_sum);
  failures += expect(verbose, "133-word block ts low", block->words[5], 0u);
  failures += expect(verbose, "133-word block ts high", block->words[6], 1u);
  failures += expect(verbose, "133-word block last record word", block->words[8 + 930],
                     0x03006084u);
  failures += expect(verbose, "133-word block first pad word", block->words[8 + 931], CBM_PAD_WORD);
  failures += expect(verbose, "133-word block crc (zlib)", block->words[7], 0x73005632u);
  failures += expect(verbose, "133-word block slot", block->address, 0x10000u);
  cbm_pop(model);
  failures += expect(verbose, "eighth record opens the next block", cbm_open_words(model), 133u);
  failures += expect(verbose, "close of the eighth record's block", (uint32_t)cbm_close(model), 1u);
  block = cbm_head(model);
  failures += expect(verbose, "next block count", block->words[2], 1u);
  failures += expect(verbose, "next block drops", block->words[4], 7u);
  failures += expect(verbose, "next block ts low", block->words[5], 700u);
  failures += expect(verbose, "next block crc (zlib)", block->words[7], 0xD9A20D63u);
  cbm_pop(model);

  /* One-word records fill a payload exactly: completed unpadded at the last word. */
  failures += expect(verbose, "source of one-word records", (uint32_t)cbm_set_source(model, 6, 1),
                     0u);
  for (index = 0; index < CBM_PAYLOAD_WORDS; index++) {
    record[0] = 0x06000000u + index * 0x01010101u;
    failures += expect(verbose == 2, "one-word record", (uint32_t)cbm_record_words(
                           model, record, 1, 0x0000FFFFFFFFull + index, 0),
                       index + 1u == CBM_PAYLOAD_WORDS ? 1u : 0u);
  }
  block = cbm_head(model);
  failures += expect(verbose, "one-word block magic", block->words[0], 0xCEDA0806u);
  failures += expect(verbose, "one-word block count", block->words[2], CBM_PAYLOAD_WORDS);
  failures += expect(verbose, "one-word block flags", block->words[3], 0u);
  failures += expect(verbose, "one-word block ts", block->words[5], 0xFFFFFFFFu);
  failures += expect(verbose, "one-word block sequence", block->words[1], 2u);
  failures += expect(verbose, "one-word block crc (zlib)", block->words[7], 0xCE2FA3C5u);
  cbm_pop(model);

  /* A record of a whole payload, then one that needs a new block. */
  failures += expect(verbose, "source of whole-payload records",
                     (uint32_t)cbm_set_source(model, 4, CBM_PAYLOAD_WORDS), 0u);
  failures += expect(verbose, "one record, one block",
                     (uint32_t)cbm_record_words(model, record, CBM_PAYLOAD_WORDS, 1, 2), 1u);
  failures += expect(verbose, "a second record stays open",
                     (uint32_t)cbm_record_words(model, record, 5, 2, 0), 0u);
  block = cbm_head(model);
  failures += expect(verbose, "whole-payload block count", block->words[2], 1u);
  failures += expect(verbose, "whole-payload block flags", block->words[3], CBM_FLAG_DROP);
  failures += expect(verbose, "records left open", cbm_open_records(model), 1u);
  cbm_free(model);
  return failures;
}

/* cedar_daq's record feed: records at or above the age limit are dropped and carried, with
 * their own gap counts, by the next record that passes; T_H rebuilt from the low half. */
static int selftest_record_age(int verbose) {
  const uint64_t t_now = 0x000123456789ull;
  int failures = 0;
  cbm_model_t *model = cbm_new(8, 0x400, 0x20);
  const cbm_block_t *block;
  if (model == NULL) {
    return 1;
  }
  failures += expect(verbose, "full timestamp across a wrap",
                     (uint32_t)(cbm_full_timestamp(0x000200000005ull, 0xFFFFFFF0u) >> 32), 1u);
  failures += expect(verbose, "record at the age limit dropped",
                     (uint32_t)cbm_feed_record(model, 0x200000FFu,
                                               (uint32_t)t_now - CBM_RECORD_AGE_LIMIT, t_now, 0),
                     1u);
  failures += expect(verbose, "record just under the age limit passes",
                     (uint32_t)cbm_feed_record(model, 0x20000100u | CBM_REC_FLAG_GAP,
                                               (uint32_t)t_now - (CBM_RECORD_AGE_LIMIT - 1u),
                                               t_now, 3),
                     0u);
  failures += expect(verbose, "carry cleared by a passing record", cbm_age_carry(model), 0u);
  failures += expect(verbose, "aged record with a gap dropped",
                     (uint32_t)cbm_feed_record(model, 0x30000102u | CBM_REC_FLAG_GAP,
                                               (uint32_t)t_now - CBM_RECORD_AGE_LIMIT - 5u, t_now,
                                               2),
                     1u);
  failures += expect(verbose, "its gap carried", cbm_age_carry(model), 3u);
  failures += expect(verbose, "young record passes",
                     (uint32_t)cbm_feed_record(model, 0x30000101u, (uint32_t)t_now, t_now, 0), 0u);
  failures += expect(verbose, "aged records counted", (uint32_t)cbm_age_dropped(model), 2u);
  failures += expect(verbose, "close of the aged block", (uint32_t)cbm_close(model), 1u);
  block = cbm_head(model);
  failures += expect(verbose, "aged block count", block->words[2], 2u);
  failures += expect(verbose, "aged block drops", block->words[4], 7u);
  failures += expect(verbose, "aged block flags", block->words[3], CBM_FLAG_DROP | CBM_FLAG_PADDED);
  failures += expect(verbose, "aged block ts low", block->words[5], 0xE345678Au);
  failures += expect(verbose, "aged block ts high", block->words[6], 0u);
  failures += expect(verbose, "carrying record flagged", block->words[10],
                     0x30000101u | CBM_REC_FLAG_GAP);
  failures += expect(verbose, "aged block crc (zlib)", block->words[7], 0x8B5EC7D0u);
  /* Carried drops saturate at rec_drops' 16 bits. */
  (void)cbm_feed_record(model, 0, (uint32_t)t_now - CBM_RECORD_AGE_LIMIT, t_now, 0xFFF0u);
  (void)cbm_feed_record(model, 0, (uint32_t)t_now - CBM_RECORD_AGE_LIMIT, t_now, 0x20u);
  failures += expect(verbose, "carry saturates", cbm_age_carry(model), CBM_REC_DROPS_MAX);
  cbm_free(model);
  return failures;
}

int cbm_selftest(int verbose) {
  static const uint8_t check_string[] = "123456789";
  /* Published check value of CRC-32 (zlib, IEEE 802.3) over "123456789". */
  const uint32_t check_value = 0xCBF43926u;
  int failures = 0;
  uint8_t bytes[4 * CBM_PAYLOAD_WORDS];
  uint32_t words[CBM_BLOCK_WORDS];
  uint32_t index;
  uint32_t state;
  cbm_model_t *model;
  const cbm_block_t *block;

  failures += expect(verbose, "bitwise crc32(\"123456789\")",
                     cbm_crc32_bytes_bitwise(check_string, 9), check_value);
  failures += expect(verbose, "table crc32(\"123456789\")",
                     cbm_crc32_bytes_table(check_string, 9), check_value);
  failures += expect(verbose, "crc32 of no bytes", cbm_crc32_bytes_bitwise(check_string, 0), 0u);
  /* An all-pad payload: 4064 zero bytes, value from zlib.crc32. */
  memset(words, 0, sizeof(words));
  failures += expect(verbose, "crc32 of an all-pad payload", cbm_payload_crc(words), 0x7AA610C7u);

  /* Word form, least significant byte first, against the bitwise byte form. */
  memset(words, 0, sizeof(words));
  for (index = CBM_HEADER_WORDS; index < CBM_BLOCK_WORDS; index++) {
    uint32_t word = index * 0x9E3779B9u + 0x12345u;
    uint32_t offset = 4u * (index - CBM_HEADER_WORDS);
    words[index] = word;
    bytes[offset + 0] = (uint8_t)word;
    bytes[offset + 1] = (uint8_t)(word >> 8);
    bytes[offset + 2] = (uint8_t)(word >> 16);
    bytes[offset + 3] = (uint8_t)(word >> 24);
  }
  failures += expect(verbose, "payload crc word form against byte form",
                     cbm_payload_crc(words), cbm_crc32_bytes_bitwise(bytes, sizeof(bytes)));
  state = cbm_crc32_word(cbm_crc32_init(), 0x34333231u);
  failures += expect(verbose, "word crc of \"1234\"", cbm_crc32_final(state),
                     cbm_crc32_bytes_bitwise(check_string, 4));

  /* Packer: a full block, a padded block and two stream blocks. */
  model = cbm_new(4, 0x400, 0x20);
  if (model == NULL) {
    return failures + 1;
  }
  for (index = 0; index < CBM_RECORDS_PER_BLOCK + 3u; index++) {
    uint64_t ts = 0x0000FFFFFFF0ull + index;
    failures += (cbm_record(model, 0x10000000u | index, (uint32_t)ts, ts,
                            index == 5u ? 7u : 0u) != 0);
  }
  failures += expect(verbose, "blocks after 511 records", cbm_pending(model), 1u);
  block = cbm_head(model);
  failures += expect(verbose, "full block magic", block->words[0], 0xCEDA0801u);
  failures += expect(verbose, "full block count", block->words[2], CBM_RECORDS_PER_BLOCK);
  failures += expect(verbose, "full block flags", block->words[3], CBM_FLAG_DROP);
  failures += expect(verbose, "full block drops", block->words[4], 7u);
  failures += expect(verbose, "full block ts high", block->words[6], 0u);
  failures += expect(verbose, "full block gap record", block->words[8 + 10],
                     0x10000005u | CBM_REC_FLAG_GAP);
  failures += expect(verbose, "full block crc", block->words[7], cbm_payload_crc(block->words));
  cbm_pop(model);
  failures += expect(verbose, "padded close", (uint32_t)cbm_close(model), 1u);
  block = cbm_head(model);
  failures += expect(verbose, "padded block sequence", block->words[1], 1u);
  failures += expect(verbose, "padded block address", block->address, 0x800u);
  failures += expect(verbose, "padded block count", block->words[2], 3u);
  failures += expect(verbose, "padded block flags", block->words[3], CBM_FLAG_PADDED);
  failures += expect(verbose, "padded block ts low", block->words[5], 0x000001ECu);
  failures += expect(verbose, "padded block ts high", block->words[6], 1u);
  failures += expect(verbose, "padded block pad word", block->words[8 + 6], CBM_PAD_WORD);
  /* Values computed independently with zlib.crc32 over the payload bytes. */
  failures += expect(verbose, "padded block crc (zlib)", block->words[7], 0xF1FA80BEu);
  cbm_pop(model);
  failures += expect(verbose, "close with nothing open", (uint32_t)cbm_close(model), 0u);
  cbm_stream_start(model, 2);
  failures += (cbm_stream_block(model, 0x123456789ABCull) != 1);
  failures += (cbm_stream_block(model, 0x5ull) != 1);
  failures += expect(verbose, "stream ends after its count", (uint32_t)cbm_stream_block(model, 0), 0u);
  block = cbm_head(model);
  failures += expect(verbose, "stream magic", block->words[0], 0xCEDA0802u);
  failures += expect(verbose, "stream flags", block->words[3], CBM_FLAG_STREAM);
  failures += expect(verbose, "stream count", block->words[2], CBM_PAYLOAD_WORDS);
  failures += expect(verbose, "stream ts high", block->words[6], 0x1234u);
  failures += expect(verbose, "stream ts low", block->words[5], 0x56789ABCu);
  failures += expect(verbose, "stream drop count", block->words[4], 0u);
  failures += expect(verbose, "stream block 0 crc (zlib)", block->words[7], 0x95371925u);
  cbm_pop(model);
  block = cbm_head(model);
  failures += expect(verbose, "stream counter continues", block->words[8], CBM_PAYLOAD_WORDS);
  failures += expect(verbose, "stream block slot", block->address, 0x1000u);
  failures += expect(verbose, "stream block 1 crc (zlib)", block->words[7], 0xA204F1F8u);
  failures += expect(verbose, "stream block 1 sequence", block->words[1], 3u);
  cbm_free(model);
  failures += selftest_word_stream(verbose);
  failures += selftest_record_age(verbose);
  return failures;
}
