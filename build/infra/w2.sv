module w (input logic a_i, input logic b_i, output logic y_o);
  logic nothing;
  logic spare;
  assign spare = b_i;
  assign y_o = a_i;
endmodule
