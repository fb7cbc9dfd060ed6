// tsync_dpi: DPI-C imports of the timestamp synchronizer model (model/dpi/cedar_tsync_dpi.c
// documents each function). Included by tb_tsync_pkg.

import "DPI-C" function chandle ctm_dpi_new(
  input int unsigned filter_width,
  input int unsigned expected_period,
  input int unsigned tolerance,
  input int unsigned lock_count,
  input int unsigned loss_count,
  input int unsigned frac_log2,
  input int unsigned expected_min,
  input int unsigned expected_max,
  input int unsigned tolerance_max,
  input int unsigned ring_blocks,
  input int unsigned ring_base,
  input int unsigned ctrl_base
);
import "DPI-C" function void ctm_dpi_free(input chandle model);
import "DPI-C" function void ctm_dpi_reset(input chandle model);
import "DPI-C" function int ctm_dpi_step(
  input chandle model,
  input int pin_at_end,
  input int source_busy
);
import "DPI-C" function longint unsigned ctm_dpi_mission_time(input chandle model);
import "DPI-C" function int unsigned ctm_dpi_event_word(
  input chandle model,
  input int unsigned index
);
import "DPI-C" function longint unsigned ctm_dpi_event_cycle(input chandle model);
import "DPI-C" function longint unsigned ctm_dpi_event_local_time(input chandle model);
import "DPI-C" function longint unsigned ctm_dpi_event_run_start(input chandle model);
import "DPI-C" function int unsigned ctm_dpi_event_class(input chandle model);
import "DPI-C" function int unsigned ctm_dpi_event_dropped(input chandle model);
import "DPI-C" function int unsigned ctm_dpi_event_drops(input chandle model);
import "DPI-C" function int ctm_dpi_reg_write(
  input chandle model,
  input int unsigned addr,
  input int unsigned data
);
import "DPI-C" function int ctm_dpi_reg_read(
  input chandle model,
  input int unsigned addr,
  output int unsigned data
);
import "DPI-C" function int unsigned ctm_dpi_status(input chandle model);
import "DPI-C" function int unsigned ctm_dpi_state(input chandle model);
import "DPI-C" function int unsigned ctm_dpi_step_value(input chandle model);
import "DPI-C" function int ctm_dpi_flush(input chandle model);
import "DPI-C" function void ctm_dpi_block_exposed(input chandle model);
import "DPI-C" function chandle ctm_dpi_blocks(input chandle model);
import "DPI-C" function string ctm_dpi_error(input chandle model);
import "DPI-C" function int ctm_dpi_selftest(input int verbose);
