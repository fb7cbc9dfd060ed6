// wave_tb_pkg: the classes of the cedar_wave bench and the DPI-C imports of its model.
package wave_tb_pkg;
  import cedar_tb_pkg::*;

  `include "wave_dpi.svh"
  `include "wave_source.svh"
  `include "wave_env.svh"
  `include "wave_tests.svh"
endpackage
