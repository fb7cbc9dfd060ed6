// fv_record_merge_dut: cedar_record_merge for two datapaths (eight channels) with merge FIFOs
// of four records, read without its assertions. Packed ports: the harness is read in a second
// pass and sees this module by its ports.
`default_nettype none

module fv_record_merge_dut
  import cedar_pkg::*;
#(
    localparam int unsigned NDP = 2
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic    [        NDP-1:0] dp_rec_valid_i,
    input  record_t [        NDP-1:0] dp_rec_i,
    input  logic    [     SLOT_W-1:0] slot_i,
    input  logic                      tick_i,
    output logic                      stg_wr_valid_o,
    output record_t                   stg_wr_data_o,
    input  logic                      stg_full_i,
    input  logic                      gap_pop_i,
    output logic    [GAP_COUNT_W-1:0] gap_count_o,
    output logic                      gap_empty_o,
    output logic    [            2:0] drop_inc_o,
    output logic                      empty_o
);

  // Two datapaths exercise the merge across FIFOs; four records is the smallest legal FIFO,
  // so it fills soonest.
  function automatic cfg_t formal_cfg();
    cfg_t cfg = CFG_DEFAULT;
    cfg.channels         = 5'(NDP * SLOTS_PER_DP);
    cfg.merge_fifo_depth = 4'd4;
    return cfg;
  endfunction
  localparam cfg_t CFG = formal_cfg();

  logic    dp_rec_valid[NDP];
  record_t dp_rec      [NDP];
  for (genvar dp = 0; dp < NDP; dp++) begin : gen_dp
    assign dp_rec_valid[dp] = dp_rec_valid_i[dp];
    assign dp_rec[dp]       = dp_rec_i[dp];
  end

  cedar_record_merge #(
      .CFG(CFG)
  ) u_merge (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .dp_rec_valid_i(dp_rec_valid),
      .dp_rec_i      (dp_rec),
      .slot_i        (slot_i),
      .tick_i        (tick_i),
      .stg_wr_valid_o(stg_wr_valid_o),
      .stg_wr_data_o (stg_wr_data_o),
      .stg_full_i    (stg_full_i),
      .gap_pop_i     (gap_pop_i),
      .gap_count_o   (gap_count_o),
      .gap_empty_o   (gap_empty_o),
      .drop_inc_o    (drop_inc_o),
      .empty_o       (empty_o)
  );

endmodule

`default_nettype wire
