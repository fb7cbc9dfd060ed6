/* cedar_block_model: reference block packer of cedar-daq (Record path, memory and blocks).
 * Takes the accepted record stream, close events and stream commands and produces the
 * expected 1024-word blocks, header and CRC-32 included, in exposure order. */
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
  /* open event block */
  uint32_t open_records;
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

cbm_model_t *cbm_new(uint32_t ring_blocks, uint32_t ring_base, uint32_t ctrl_base);
void cbm_free(cbm_model_t *model);
/* Reset of the chip: block numbering restarts, open block and queue are discarded. */
void cbm_reset(cbm_model_t *model);

/* One record accepted into staging, in staging order. word0 as emitted by the datapath;
 * the model sets the gap flag when gap_count is non-zero and adds gap_count to the drop
 * count of the block that takes the record. ts_full is the record's 48-bit timestamp; its
 * low 32 bits must equal word1 (returns -1 otherwise, 0 on success). */
int cbm_record(cbm_model_t *model, uint32_t word0, uint32_t word1, uint64_t ts_full,
               uint32_t gap_count);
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
uint32_t cbm_produced(const cbm_model_t *model);
/* Slot address of block number sequence. */
uint32_t cbm_slot_address(const cbm_model_t *model, uint32_t sequence);

/* Self-test of the CRC and the packer; returns the number of failures (0: pass). */
int cbm_selftest(int verbose);

#ifdef __cplusplus
}
#endif

#endif
