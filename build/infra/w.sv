module w (input logic a_i, input logic b_i, output logic y_o);
  logic nothing;
  // verilator lint_off UNUSEDSIGNAL  // b_i is spare
  logic spare;
  // verilator lint_on UNUSEDSIGNAL
  assign spare = b_i;
  assign y_o = a_i;
endmodule
