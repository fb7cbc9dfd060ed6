// sync_if: pins of one cedar_sync instance as seen by its tester.
interface sync_if #(
    parameter int unsigned WIDTH = 1
) (
    input logic clk
);
  timeunit 1ns; timeprecision 1ps;

  logic             rst_n;
  logic [WIDTH-1:0] data_in;
  logic [WIDTH-1:0] data_out;
endinterface
