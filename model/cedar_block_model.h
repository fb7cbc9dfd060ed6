/* cedar_block_model: reference block packer of cedar-daq and of the companion blocks (Record
 * path, memory and blocks; Companion blocks, blocks and the shared block writer). Takes the
 * record stream, close events and stream commands and produces the expected 1024-word blocks,
 * header and CRC-32 included, in exposure order; models the record-age drop point. */
#ifndef CEDAR_BLOCK_MODEL_H
#define CEDAR_BLOCK_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

#define CBM_BLOCK_WORDS 1024u
#define CBM_HEADER_WORDS 8u
#define CBM_PAYLOAD_WORDS (CBM_BLOCK_WORDS - CBM_HEADER_WORDS)
#define CBM_RECORDS_PER_BLOCK (CBM_PAYLOAD_WORDS / 2u)
#define CBM_MAGIC 0xCEDAu
#define CBM_TYPE_EVENT 0x01u
#define CBM_TYPE_STREAM 0x02u
#define CBM_FLAG_DROP 0x1u
#define CBM_FLAG_PADDED 0x2u
#define CBM_FLAG_STREAM 0x4u
#define CBM_PAD_WORD 0x00000000u
#define CBM_REC_FLAG_GAP (1u << 26)
#define CBM_HDR_MAGIC 0u
#define CBM_HDR_SEQUENCE 1u
#define CBM_HDR_COUNT 2u
#define CBM_HDR_FLAGS 3u
#define CBM_HDR_DROPS 4u
#define CBM_HDR_TS_LOW 5u
#define CBM_HDR_TS_HIGH 6u
#define CBM_HDR_CRC 7u
#define CBM_PRODUCER_OFFSET 0u
#define CBM_CONSUMER_OFFSET 1u
#define CBM_DAQ_RECORD_WORDS 2u
/* A record this old (current time minus its ts_low, sample periods) at the staging head is
 * dropped. */
#define CBM_RECORD_AGE_LIMIT 0x40000000u
/* rec_drops of the writer's word stream: 16 bits, saturating. */
#define CBM_REC_DROPS_MAX 0xFFFFu

typedef struct cbm_block {
  uint32_t sequence;  /* block number P */
  uint32_t address;   /* word address of the ring slot */
  uint32_t words[CBM_BLOCK_WORDS];
  struct cbm_block *next;
} cbm_block_t;

typedef struct cbm_model {
  uint32_t ring_blocks;
  uint32_t ring_base;
  uint32_t ctrl_base;
  uint32_t produced;      /* P: blocks completed since reset */
  uint32_t block_type;    /* header type of record blocks */
  uint32_t max_record_words;
  /* open record block */
  uint32_t open_records;
  uint32_t open_words;    /* payload words used */
  uint32_t open_drops;
  uint64_t open_th;
  uint32_t open_payload[CBM_PAYLOAD_WORDS];
  /* stream state */
  int stream_active;
  uint32_t stream_left;   /* blocks still to stream; 0 with stream_active means until stop */
  int stream_unbounded;
  uint32_t stream_counter;
  /* completed blocks, oldest first */
  cbm_block_t *head;
  cbm_block_t *tail;
  uint32_t pending;
  /* record-age drop point: drops not yet carried by a passing record, and all since reset */
  uint32_t age_carry;
  uint64_t age_dropped;
  /* words of a record being assembled one word at a time (DPI) */
  uint32_t build_words[CBM_PAYLOAD_WORDS];
  uint32_t build_length;
} cbm_model_t;

/* CRC-32 as in zlib (reflected 0xEDB88320, init and final XOR 0xFFFFFFFF). */
uint32_t cbm_crc32_bytes_bitwise(const uint8_t *data, uint32_t length);
uint32_t cbm_crc32_bytes_table(const uint8_t *data, uint32_t length);
/* Incremental form over 32-bit words, least significant byte first. */
uint32_t cbm_crc32_init(void);
uint32_t cbm_crc32_word(uint32_t state, uint32_t word);
uint32_t cbm_crc32_final(uint32_t state);
/* CRC of a block's payload words 8..1023. */
uint32_t cbm_payload_crc(const uint32_t *block_words);

/* A new model packs cedar_daq's event blocks: type 0x01, two-word records. */
cbm_model_t *cbm_new(uint32_t ring_blocks, uint32_t ring_base, uint32_t ctrl_base);
/* Record source of another writer instance: its block type and longest record
 * (1..CBM_PAYLOAD_WORDS words). Returns -1 if out of range, 0 otherwise. Call before the
 * first record. */
int cbm_set_source(cbm_model_t *model, uint32_t block_type, uint32_t max_record_words);
void cbm_free(cbm_model_t *model);
/* Reset of the chip: block numbering restarts, open block and queue are discarded. */
void cbm_reset(cbm_model_t *model);

/* One record accepted into staging, in staging order. word0 as emitted by the datapath;
 * the model sets the gap flag when gap_count is non-zero and adds gap_count to the drop
 * count of the block that takes the record. ts_full is the record's 48-bit timestamp; its
 * low 32 bits must equal word1 (returns -1 otherwise, 0 on success). */
int cbm_record(cbm_model_t *model, uint32_t word0, uint32_t word1, uint64_t ts_full,
               uint32_t gap_count);
/* One record of the writer's word stream, taken whole: length words (1..max_record_words),
 * written verbatim; ts_full is its rec_ts, drops its rec_drops. If fewer than length payload
 * words remain in the open block, that block is completed padded first; a block whose
 * payload is used up is completed unpadded. Returns the number of blocks completed (0..2),
 * or -1 for a bad length. */
int cbm_record_words(cbm_model_t *model, const uint32_t *words, uint32_t length,
                     uint64_t ts_full, uint32_t drops);
/* cedar_daq's record feed between staging and the writer: the record at the staging head
 * with the gap count popped for it (0 if its gap flag is clear; word0 as in staging, gap flag
 * included) and the 48-bit current time t_now when it is taken. Age (t_now - word1) mod 2^32
 * at or above CBM_RECORD_AGE_LIMIT: dropped, counted, and it and its gap count are carried by
 * the next passing record. Otherwise it passes with rec_ts = t_now - age and rec_drops = gap
 * count plus the carried drops (16-bit saturating), gap flag set when that is non-zero.
 * Returns 1 dropped, 0 passed (blocks completed are in the queue). */
int cbm_feed_record(cbm_model_t *model, uint32_t word0, uint32_t word1, uint64_t t_now,
                    uint32_t gap_count);
/* Full 48-bit timestamp of a record with low half ts_low, taken at time t_now. */
uint64_t cbm_full_timestamp(uint64_t t_now, uint32_t ts_low);
uint32_t cbm_age_carry(const cbm_model_t *model);
uint64_t cbm_age_dropped(const cbm_model_t *model);
/* Flush, flush_timeout or span close: the open block (if any) is padded and completed.
 * Returns 1 if a block was completed, 0 if nothing was open. */
int cbm_close(cbm_model_t *model);
/* Stream command: blocks == 0 streams until cbm_stream_stop. The counter restarts at 0. */
void cbm_stream_start(cbm_model_t *model, uint32_t blocks);
/* Completes the next stream block with header timestamp th. Returns 1, or 0 if no stream
 * is active (the count has run out or it was stopped). */
int cbm_stream_block(cbm_model_t *model, uint64_t th);
/* Stop during a stream: no further stream blocks (the one in progress must already have
 * been produced with cbm_stream_block). */
void cbm_stream_stop(cbm_model_t *model);
int cbm_streaming(const cbm_model_t *model);

/* Expected blocks, in exposure order. */
uint32_t cbm_pending(const cbm_model_t *model);
const cbm_block_t *cbm_head(const cbm_model_t *model);
void cbm_pop(cbm_model_t *model);
uint32_t cbm_open_records(const cbm_model_t *model);
uint32_t cbm_open_words(const cbm_model_t *model);
uint32_t cbm_produced(const cbm_model_t *model);
/* Slot address of block number sequence. */
uint32_t cbm_slot_address(const cbm_model_t *model, uint32_t sequence);

/* Self-test of the CRC and the packer; returns the number of failures (0: pass). */
int cbm_selftest(int verbose);

#ifdef __cplusplus
}
#endif

#endif
