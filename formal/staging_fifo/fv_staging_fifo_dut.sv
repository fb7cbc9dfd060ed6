// fv_staging_fifo_dut: cedar_staging_fifo of the smallest legal depth, read without its
// assertions; the RAM macros are left black boxes (their read data free).
`default_nettype none

module fv_staging_fifo_dut
  import cedar_pkg::*;
#(
    localparam int unsigned DEPTH   = 128,
    localparam int unsigned LEVEL_W = $clog2(DEPTH + 1)
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                wr_valid_i,
    input  logic [RECORD_W-1:0] wr_data_i,
    output logic                full_o,
    output logic                empty_o,
    output logic [ LEVEL_W-1:0] level_o,
    output logic                rd_valid_o,
    output logic [RECORD_W-1:0] rd_data_o,
    input  logic                rd_pop_i
);

  // Occupancy and flags do not depend on the depth beyond the counter width.
  function automatic cfg_t formal_cfg();
    cfg_t cfg = CFG_DEFAULT;
    cfg.staging_depth = 11'(DEPTH);
    return cfg;
  endfunction
  localparam cfg_t CFG = formal_cfg();

  cedar_staging_fifo #(
      .CFG(CFG)
  ) u_fifo (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .wr_valid_i(wr_valid_i),
      .wr_data_i (wr_data_i),
      .full_o    (full_o),
      .empty_o   (empty_o),
      .level_o   (level_o),
      .rd_valid_o(rd_valid_o),
      .rd_data_o (rd_data_o),
      .rd_pop_i  (rd_pop_i)
  );

endmodule

`default_nettype wire
