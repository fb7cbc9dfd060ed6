// cedar_dp_dpi_pkg: DPI-C imports of the channel datapath model; the C glue's header comment
// documents each function.
package cedar_dp_dpi_pkg;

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
  import "DPI-C" function real dpi_dp_ref_y2(input int channel);
  import "DPI-C" function void dpi_dp_ref_max_clear(input int channel);
  import "DPI-C" function real dpi_dp_ref_max(input int channel);
  import "DPI-C" function int dpi_dp_peak_state(input int channel);

endpackage
