// cedar_block_dpi: DPI-C imports of the block packer model (model/dpi/cedar_block_dpi.c
// documents each function). Included by cedar_tb_pkg.

import "DPI-C" function chandle cbm_dpi_new(
  input int unsigned ring_blocks,
  input int unsigned ring_base,
  input int unsigned ctrl_base
);
import "DPI-C" function void cbm_dpi_free(input chandle model);
import "DPI-C" function void cbm_dpi_reset(input chandle model);
import "DPI-C" function int cbm_dpi_record(
  input chandle model,
  input int unsigned word0,
  input int unsigned word1,
  input longint unsigned ts_full,
  input int unsigned gap_count
);
import "DPI-C" function int cbm_dpi_set_source(
  input chandle model,
  input int unsigned block_type,
  input int unsigned max_record_words
);
import "DPI-C" function void cbm_dpi_word(
  input chandle model,
  input int unsigned word
);
import "DPI-C" function int cbm_dpi_record_words(
  input chandle model,
  input longint unsigned ts_full,
  input int unsigned drops
);
import "DPI-C" function int cbm_dpi_feed_record(
  input chandle model,
  input int unsigned word0,
  input int unsigned word1,
  input longint unsigned t_now,
  input int unsigned gap_count
);
import "DPI-C" function int unsigned cbm_dpi_age_carry(input chandle model);
import "DPI-C" function longint unsigned cbm_dpi_age_dropped(input chandle model);
import "DPI-C" function longint unsigned cbm_dpi_full_timestamp(
  input longint unsigned t_now,
  input int unsigned ts_low
);
import "DPI-C" function int cbm_dpi_close(input chandle model);
import "DPI-C" function void cbm_dpi_stream_start(
  input chandle model,
  input int unsigned blocks
);
import "DPI-C" function int cbm_dpi_stream_block(
  input chandle model,
  input longint unsigned th
);
import "DPI-C" function void cbm_dpi_stream_stop(input chandle model);
import "DPI-C" function int cbm_dpi_streaming(input chandle model);
import "DPI-C" function int unsigned cbm_dpi_pending(input chandle model);
import "DPI-C" function int unsigned cbm_dpi_head_word(
  input chandle model,
  input int unsigned index
);
import "DPI-C" function int unsigned cbm_dpi_head_address(input chandle model);
import "DPI-C" function int unsigned cbm_dpi_head_sequence(input chandle model);
import "DPI-C" function void cbm_dpi_pop(input chandle model);
import "DPI-C" function int unsigned cbm_dpi_open_records(input chandle model);
import "DPI-C" function int unsigned cbm_dpi_open_words(input chandle model);
import "DPI-C" function int unsigned cbm_dpi_produced(input chandle model);
import "DPI-C" function int unsigned cbm_dpi_slot_address(
  input chandle model,
  input int unsigned block_number
);
import "DPI-C" function int unsigned cbm_dpi_crc_init();
import "DPI-C" function int unsigned cbm_dpi_crc_word(
  input int unsigned state,
  input int unsigned word
);
import "DPI-C" function int unsigned cbm_dpi_crc_final(input int unsigned state);
import "DPI-C" function int cbm_dpi_selftest(input int verbose);
