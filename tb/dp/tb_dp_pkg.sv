// tb_dp_pkg: classes of the channel datapath bench (tb_dp): generator, pulse source,
// per-datapath environment and the tests.
package tb_dp_pkg;
  timeunit 1ns; timeprecision 1ps;

  `include "dp_rng.svh"
  `include "dp_source.svh"
  `include "dp_env.svh"
  `include "dp_tests.svh"

endpackage
