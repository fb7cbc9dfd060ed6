// fv_record_feed_dut: cedar_record_feed read without its assertions.
`default_nettype none

module fv_record_feed_dut
  import cedar_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         stg_valid_i,
    input  record_t                      stg_data_i,
    output logic                         stg_pop_o,
    output logic                         gap_pop_o,
    input  logic       [GAP_COUNT_W-1:0] gap_count_i,
    input  timestamp_t                   timestamp_i,
    input  logic       [            2:0] merge_drop_inc_i,
    output logic       [            2:0] drop_inc_o,
    input  logic                         flush_req_i,
    output logic                         flush_req_o,
    output logic                         rec_valid_o,
    output logic       [ MEM_DATA_W-1:0] rec_word_o,
    output logic                         rec_first_o,
    output logic       [  REC_LEN_W-1:0] rec_len_o,
    output timestamp_t                   rec_ts_o,
    output logic       [GAP_COUNT_W-1:0] rec_drops_o,
    input  logic                         rec_ready_i,
    output logic       [            2:0] held_o
);

  cedar_record_feed u_feed (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .stg_valid_i     (stg_valid_i),
      .stg_data_i      (stg_data_i),
      .stg_pop_o       (stg_pop_o),
      .gap_pop_o       (gap_pop_o),
      .gap_count_i     (gap_count_i),
      .timestamp_i     (timestamp_i),
      .merge_drop_inc_i(merge_drop_inc_i),
      .drop_inc_o      (drop_inc_o),
      .flush_req_i     (flush_req_i),
      .flush_req_o     (flush_req_o),
      .rec_valid_o     (rec_valid_o),
      .rec_word_o      (rec_word_o),
      .rec_first_o     (rec_first_o),
      .rec_len_o       (rec_len_o),
      .rec_ts_o        (rec_ts_o),
      .rec_drops_o     (rec_drops_o),
      .rec_ready_i     (rec_ready_i)
  );

  // The records the feed holds, those in its output buffer, by hierarchical reference.
  assign held_o = 3'(u_feed.buf_count_q);

endmodule

`default_nettype wire
