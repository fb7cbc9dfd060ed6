// tsync_sys_pkg: the system test of cedar_daq with cedar_tsync.
package tsync_sys_pkg;
  import cedar_pkg::*;
  import cedar_tb_pkg::*;
  import cedar_tsync_pkg::*;
  import top_tb_pkg::*;
  import tb_tsync_pkg::*;

  `include "tsync_sys_test.svh"

endpackage
