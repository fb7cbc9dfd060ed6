// tb_coinc_pkg: the cedar_coinc bench classes: register master, sample source, environment
// and tests, with the model's DPI-C imports.
package tb_coinc_pkg;
  import cedar_tb_pkg::*;

  localparam realtime CLK_PERIOD = 2.5ns;

  // Bench cycle of the current time: the clock rises at (k + 1/2) periods.
  function automatic longint unsigned bench_cycle();
    return longint'($floor($realtime / CLK_PERIOD));
  endfunction

  `include "coinc_dpi.svh"
  `include "coinc_reg_master.svh"
  `include "coinc_source.svh"
  `include "coinc_env.svh"
  `include "coinc_tests.svh"
endpackage
