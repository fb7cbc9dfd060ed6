// wave_dpi: DPI-C imports of the cedar_wave model (model/dpi/cedar_wave_dpi.c documents each
// function). Included by wave_tb_pkg.

import "DPI-C" function chandle cwm_dpi_new(
  input int unsigned channels,
  input int unsigned ring_blocks,
  input int unsigned ring_base,
  input int unsigned ctrl_base
);
import "DPI-C" function void cwm_dpi_free(input chandle model);
import "DPI-C" function void cwm_dpi_reset(input chandle model);
import "DPI-C" function int cwm_dpi_reg_write(
  input chandle model,
  input int unsigned addr,
  input int unsigned data
);
import "DPI-C" function int cwm_dpi_reg_read(
  input chandle model,
  input int unsigned addr,
  output int unsigned data
);
import "DPI-C" function int unsigned cwm_dpi_flush_writes(input chandle model);
import "DPI-C" function void cwm_dpi_set_code(
  input chandle model,
  input int unsigned channel,
  input int unsigned code
);
import "DPI-C" function int cwm_dpi_capture(
  input chandle model,
  input int unsigned trigger_in
);
import "DPI-C" function int cwm_dpi_write_row(input chandle model);
import "DPI-C" function int cwm_dpi_resolve(input chandle model);
import "DPI-C" function int cwm_dpi_decide(input chandle model);
import "DPI-C" function int cwm_dpi_release(input chandle model);
import "DPI-C" function int unsigned cwm_dpi_ring_state(
  input chandle model,
  input int unsigned ring
);
import "DPI-C" function int unsigned cwm_dpi_status(input chandle model);
import "DPI-C" function int cwm_dpi_reading(input chandle model);
import "DPI-C" function longint unsigned cwm_dpi_next_ts(input chandle model);
import "DPI-C" function int unsigned cwm_dpi_win_field(
  input chandle model,
  input int which,
  input int field
);
import "DPI-C" function longint unsigned cwm_dpi_win_ts(
  input chandle model,
  input int which,
  input int field
);
import "DPI-C" function int unsigned cwm_dpi_trace_pending(input chandle model);
import "DPI-C" function int unsigned cwm_dpi_trace_len(
  input chandle model,
  input int unsigned index
);
import "DPI-C" function int unsigned cwm_dpi_trace_channel(
  input chandle model,
  input int unsigned index
);
import "DPI-C" function int unsigned cwm_dpi_trace_window(
  input chandle model,
  input int unsigned index
);
import "DPI-C" function int unsigned cwm_dpi_trace_word(
  input chandle model,
  input int unsigned index,
  input int unsigned word
);
import "DPI-C" function longint unsigned cwm_dpi_trace_ts(
  input chandle model,
  input int unsigned index
);
import "DPI-C" function void cwm_dpi_trace_pop(input chandle model);
import "DPI-C" function void cwm_dpi_pack_trace(
  input chandle model,
  input int unsigned index,
  input int unsigned drops
);
import "DPI-C" function int cwm_dpi_pack_close(input chandle model);
import "DPI-C" function int unsigned cwm_dpi_block_pending(input chandle model);
import "DPI-C" function int unsigned cwm_dpi_block_word(
  input chandle model,
  input int index
);
import "DPI-C" function int unsigned cwm_dpi_block_address(input chandle model);
import "DPI-C" function int unsigned cwm_dpi_block_sequence(input chandle model);
import "DPI-C" function void cwm_dpi_block_pop(input chandle model);
import "DPI-C" function int unsigned cwm_dpi_open_words(input chandle model);
import "DPI-C" function int cwm_dpi_selftest(input int verbose);
