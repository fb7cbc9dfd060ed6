// top_dpi: DPI-C imports of the channel-datapath and command-decoder models (their C glue
// documents each function). The block packer's imports come with cedar_tb_pkg.

import "DPI-C" function void dpi_dp_init(input int channel);
import "DPI-C" function void dpi_dp_step(
  input int channel,
  input int k1,
  input int k2,
  input int thr,
  input int cfg_word,
  input int long_limit,
  input int code,
  input longint ts,
  input int running,
  output int d,
  output int y1,
  output int y2,
  output int rec_valid,
  output int rec_w0,
  output int rec_w1
);

import "DPI-C" function void cedar_cmd_dpi_init(
  input int unsigned  channels,
  input byte unsigned presel_adc,
  input byte unsigned presel_clk,
  input byte unsigned presel_dac
);
import "DPI-C" function void cedar_cmd_dpi_reset();
import "DPI-C" function void cedar_cmd_dpi_count(
  input int unsigned counter,
  input longint unsigned amount
);
import "DPI-C" function longint unsigned cedar_cmd_dpi_counter(input int unsigned counter);
import "DPI-C" function void cedar_cmd_dpi_set_counter(
  input int unsigned     counter,
  input longint unsigned value
);
import "DPI-C" function void cedar_cmd_dpi_set_flags(
  input int unsigned streaming,
  input int unsigned ring_full
);
import "DPI-C" function int unsigned cedar_cmd_dpi_running();
import "DPI-C" function int unsigned cedar_cmd_dpi_streaming();
import "DPI-C" function void cedar_cmd_dpi_set_mailbox(
  input int unsigned index,
  input int unsigned word
);
import "DPI-C" function void cedar_cmd_dpi_set_reg(
  input int unsigned outcome,
  input int unsigned rdata
);
import "DPI-C" function int unsigned cedar_cmd_dpi_decode(
  input longint unsigned ts_run,
  input longint unsigned ts_stop,
  input longint unsigned ts_apply,
  input byte unsigned spi_rdata
);
import "DPI-C" function int unsigned cedar_cmd_dpi_reply_words();
import "DPI-C" function int unsigned cedar_cmd_dpi_reply(input int unsigned index);
import "DPI-C" function int unsigned cedar_cmd_dpi_effect();
import "DPI-C" function int unsigned cedar_cmd_dpi_field(input int unsigned field);
import "DPI-C" function void cedar_cmd_dpi_commit();
