// cedar_tmr_dpi: DPI-C imports of the configuration store model (model/dpi/cedar_tmr_dpi.c
// documents each function). Included by tb_tmr_pkg.

import "DPI-C" function chandle ctm_dpi_new(
  input int unsigned words,
  input int unsigned interval_reset,
  input bit [127:0][31:0] reset_image
);
import "DPI-C" function void ctm_dpi_free(input chandle model);
import "DPI-C" function void ctm_dpi_cycle(
  input chandle model,
  input bit rst_n,
  input bit sel,
  input bit enable,
  input bit write,
  input int unsigned addr,
  input int unsigned wdata
);
import "DPI-C" function void ctm_dpi_upset(
  input chandle model,
  input int unsigned copy,
  input int unsigned word,
  input int unsigned mask
);
import "DPI-C" function void ctm_dpi_set_corrections(
  input chandle model,
  input int unsigned copy,
  input int unsigned value
);
import "DPI-C" function void ctm_dpi_set_pass_count(
  input chandle model,
  input int unsigned value
);
import "DPI-C" function bit ctm_dpi_ready(input chandle model);
import "DPI-C" function bit ctm_dpi_slverr(input chandle model);
import "DPI-C" function bit ctm_dpi_irq(input chandle model);
import "DPI-C" function int unsigned ctm_dpi_rdata(input chandle model);
import "DPI-C" function int ctm_dpi_image_mismatch(
  input chandle model,
  input bit [127:0][31:0] image
);
import "DPI-C" function int unsigned ctm_dpi_image(
  input chandle model,
  input int unsigned word
);
import "DPI-C" function int unsigned ctm_dpi_copy(
  input chandle model,
  input int unsigned copy,
  input int unsigned word
);
import "DPI-C" function int unsigned ctm_dpi_voted(
  input chandle model,
  input int unsigned word
);
import "DPI-C" function bit ctm_dpi_running(input chandle model);
import "DPI-C" function int unsigned ctm_dpi_timer(input chandle model);
import "DPI-C" function int unsigned ctm_dpi_next_word(input chandle model);
import "DPI-C" function int unsigned ctm_dpi_interval(input chandle model);
import "DPI-C" function int unsigned ctm_dpi_inj_state(input chandle model);
import "DPI-C" function int unsigned ctm_dpi_peek(
  input chandle model,
  input int unsigned addr
);
import "DPI-C" function bit ctm_dpi_peek_slverr(
  input chandle model,
  input int unsigned addr
);
import "DPI-C" function longint unsigned ctm_dpi_stat(
  input chandle model,
  input int unsigned which
);
import "DPI-C" function int unsigned ctm_dpi_crc_init();
import "DPI-C" function int unsigned ctm_dpi_crc_word(
  input int unsigned state,
  input int unsigned word
);
import "DPI-C" function int unsigned ctm_dpi_crc_final(input int unsigned state);
import "DPI-C" function int ctm_dpi_selftest(input int verbose);
