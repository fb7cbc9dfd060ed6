// reset_sync_if: pins of the cedar_reset_sync instance as seen by its tester.
interface reset_sync_if (
    input logic clk
);
  timeunit 1ns; timeprecision 1ps;

  logic rst_pad_n;
  logic rst_sync_n;
endinterface
