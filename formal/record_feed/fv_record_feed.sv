// fv_record_feed: formal harness of the record feed's staging and gap-FIFO pops and its drop
// count. The staging head holds until popped; free timestamps, gap counts, merge drops and
// flushes; the writer takes only an offered word; reset at any time.
`default_nettype none

module fv_record_feed
  import cedar_pkg::*;
#(
    // The checks this run proves: 0 pops and drop count, 1 every popped record counted once.
    parameter int unsigned CHECK = 0
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         stg_valid_i,
    input record_t                      stg_data_i,
    input logic       [GAP_COUNT_W-1:0] gap_count_i,
    input timestamp_t                   timestamp_i,
    input logic       [            2:0] merge_drop_inc_i,
    input logic                         flush_req_i,
    input logic                         rec_ready_i
);

  logic                         stg_pop;
  logic                         gap_pop;
  logic       [            2:0] drop_inc;
  logic                         flush_req;
  logic                         rec_valid;
  logic       [ MEM_DATA_W-1:0] rec_word;
  logic                         rec_first;
  logic       [  REC_LEN_W-1:0] rec_len;
  timestamp_t                   rec_ts;
  logic       [GAP_COUNT_W-1:0] rec_drops;
  logic       [            2:0] held;

  fv_record_feed_dut u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .stg_valid_i     (stg_valid_i),
      .stg_data_i      (stg_data_i),
      .stg_pop_o       (stg_pop),
      .gap_pop_o       (gap_pop),
      .gap_count_i     (gap_count_i),
      .timestamp_i     (timestamp_i),
      .merge_drop_inc_i(merge_drop_inc_i),
      .drop_inc_o      (drop_inc),
      .flush_req_i     (flush_req_i),
      .flush_req_o     (flush_req),
      .rec_valid_o     (rec_valid),
      .rec_word_o      (rec_word),
      .rec_first_o     (rec_first),
      .rec_len_o       (rec_len),
      .rec_ts_o        (rec_ts),
      .rec_drops_o     (rec_drops),
      .rec_ready_i     (rec_ready_i),
      .held_o          (held)
  );

  // Reset in the first cycle; later resets may come at any time.
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end
  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  // Last cycle's staging head, and the drops this cycle beyond the merge's.
  logic          stg_held_q;
  record_t       stg_data_q;
  logic    [2:0] feed_drop;
  assign feed_drop = drop_inc - merge_drop_inc_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stg_held_q <= 1'b0;
      stg_data_q <= '0;
    end else begin
      stg_held_q <= stg_valid_i && !stg_pop;
      stg_data_q <= stg_data_i;
    end
  end

  // Environment: staging's head stays, unchanged, until popped; the writer takes a word only
  // when one is offered; the merge reports at most one drop per merge FIFO and one at staging.
  always_comb begin
    if (rst_ni) begin
      if (stg_held_q) begin
        assume (stg_valid_i && stg_data_i == stg_data_q);
      end
      if (rec_ready_i) begin
        assume (rec_valid);
      end
      assume (merge_drop_inc_i <= 3'd5);
    end
  end

  // Records popped from staging less records dropped here less records handed to the writer
  // (the second word of a two-word record taken): what the feed holds.
  logic [2:0] left_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_q <= '0;
    end else begin
      left_q <= left_q + 3'(stg_pop) - feed_drop - 3'(rec_valid && rec_ready_i && !rec_first);
    end
  end

  always_comb begin
    if (rst_ni && CHECK == 1) begin
      // Every popped record is dropped and counted, handed on, or held, exactly once.
      assert (left_q == held);
    end
  end

  always_comb begin
    if (rst_ni && CHECK == 0) begin
      // Staging is popped only while its head is valid, and the gap FIFO only for a
      // gap-flagged record.
      assert (!stg_pop || stg_valid_i);
      assert (gap_pop == (stg_pop && stg_data_i.flags[FLAG_GAP]));
      // The merge's drops pass through, and one more exactly for a record popped and
      // dropped here (no record is dropped without a pop, none counted twice).
      assert (drop_inc == merge_drop_inc_i + 3'(feed_drop) && feed_drop <= 3'd1);
      assert (!feed_drop[0] || stg_pop);
    end
  end

endmodule

`default_nettype wire
