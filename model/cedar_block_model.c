/* cedar_block_model: reference block packer of cedar-daq, written from the specification
 * (Record path, memory and blocks: block format, ring and exposure, stream blocks). */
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
  cbm_reset(model);
  return model;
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
  model->open_drops = 0;
  model->open_th = 0;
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
  for (index = 2u * model->open_records; index < CBM_PAYLOAD_WORDS; index++) {
    model->open_payload[index] = CBM_PAD_WORD;
  }
  complete_block(model, CBM_TYPE_EVENT, model->open_records, padded ? CBM_FLAG_PADDED : 0u,
                 model->open_drops, model->open_th, model->open_payload);
  model->open_records = 0;
  model->open_drops = 0;
}

int cbm_record(cbm_model_t *model, uint32_t word0, uint32_t word1, uint64_t ts_full,
               uint32_t gap_count) {
  uint32_t sum;
  if ((uint32_t)ts_full != word1) {
    return -1;
  }
  if (model->open_records == 0) {
    model->open_th = ts_full & 0xFFFFFFFFFFFFull;
    model->open_drops = 0;
  }
  if (gap_count != 0) {
    word0 |= CBM_REC_FLAG_GAP;
  }
  /* Drop count saturates at its 32-bit width. */
  sum = model->open_drops + gap_count;
  model->open_drops = (sum < model->open_drops) ? 0xFFFFFFFFu : sum;
  model->open_payload[2u * model->open_records] = word0;
  model->open_payload[2u * model->open_records + 1u] = word1;
  model->open_records++;
  if (model->open_records == CBM_RECORDS_PER_BLOCK) {
    complete_event_block(model, 0);
  }
  return 0;
}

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
  return failures;
}
