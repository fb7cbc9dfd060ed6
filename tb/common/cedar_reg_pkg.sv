// cedar_reg_pkg: testbench class of a companion block's register port: the register-file slave
// model (cedar_reg_slave_model).
package cedar_reg_pkg;

  `include "cedar_reg_slave_model.sv"

endpackage
