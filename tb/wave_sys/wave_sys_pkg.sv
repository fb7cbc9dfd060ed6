// wave_sys_pkg: the system test of cedar_daq with cedar_wave.
package wave_sys_pkg;
  import cedar_tb_pkg::*;
  import top_tb_pkg::*;
  import wave_tb_pkg::*;

  `include "wave_sys_test.svh"
endpackage
