// ram_if: ports of one cedar_ram_1r1w instance as seen by its tester.
interface ram_if #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 256
) (
    input logic clk
);
  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic              rst_n;
  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [ WIDTH-1:0] wr_data;
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [ WIDTH-1:0] rd_data;
endinterface
