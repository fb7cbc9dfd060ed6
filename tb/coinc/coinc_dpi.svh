// coinc_dpi: DPI-C imports of the coincidence trigger model (model/dpi/cedar_coinc_dpi.c
// documents each function).
import "DPI-C" function chandle ccm_dpi_new(
  input int unsigned channels,
  input int unsigned ring_blocks,
  input int unsigned ring_base,
  input int unsigned ctrl_base
);
import "DPI-C" function void ccm_dpi_free(input chandle model);
import "DPI-C" function void ccm_dpi_reset(input chandle model);
import "DPI-C" function int ccm_dpi_reg_write(
  input chandle model,
  input int unsigned addr,
  input int unsigned data
);
import "DPI-C" function int ccm_dpi_reg_read(
  input chandle model,
  input int unsigned addr,
  output int unsigned data
);
import "DPI-C" function void ccm_dpi_sample(
  input chandle model,
  input int unsigned channel,
  input int unsigned code
);
import "DPI-C" function int unsigned ccm_dpi_period(input chandle model);
import "DPI-C" function int unsigned ccm_dpi_last_hits(input chandle model);
import "DPI-C" function int unsigned ccm_dpi_last_gated(input chandle model);
import "DPI-C" function int ccm_dpi_stage5(input chandle model);
import "DPI-C" function void ccm_dpi_flush(input chandle model);
import "DPI-C" function void ccm_dpi_check_word(
  input chandle model,
  input int unsigned index,
  input int unsigned word
);
import "DPI-C" function int ccm_dpi_check_block(
  input chandle model,
  input int unsigned block_number,
  input int unsigned address,
  input int drops_allowed
);
import "DPI-C" function string ccm_dpi_message(input chandle model);
import "DPI-C" function int unsigned ccm_dpi_items_left(input chandle model);
import "DPI-C" function longint unsigned ccm_dpi_records_expected(input chandle model);
import "DPI-C" function longint unsigned ccm_dpi_records_dropped(input chandle model);
import "DPI-C" function int unsigned ccm_dpi_drop_remaining(input chandle model);
import "DPI-C" function int ccm_dpi_selftest(input int verbose);
