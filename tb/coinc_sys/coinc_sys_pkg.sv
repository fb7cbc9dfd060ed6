// coinc_sys_pkg: the two-block test of cedar_coinc driving cedar_wave's external trigger.
package coinc_sys_pkg;
  import cedar_tb_pkg::*;
  import tb_coinc_pkg::*;
  import wave_tb_pkg::*;

  `include "coinc_sys_test.svh"
endpackage
