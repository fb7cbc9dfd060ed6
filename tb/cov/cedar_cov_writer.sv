// cedar_cov_writer: cover points of the block writer (test plan, cover points), bound into
// every cedar_block_writer: each block close reason (full; padded by a stop, the flush timeout,
// the span limit or a record that does not fit), stream with a count and until stop, ring
// full with a poll answered and left, a block flagged for drops, and a reset mid-block.
module cedar_cov_writer (
    input logic clk_i,
    input logic rst_ni,
    input logic close_full_i,
    input logic close_pad_i,
    input logic flush_i,
    input logic timeout_i,
    input logic span_i,
    input logic no_fit_i,
    input logic stream_stop_i,
    input logic stream_endless_i,
    input logic poll_answer_i,
    input logic ring_full_i,
    input logic drop_flag_i,
    input logic busy_i
);
  logic busy_seen_q;

  initial busy_seen_q = 1'b0;
  always @(posedge clk_i) begin
    busy_seen_q <= rst_ni && busy_i;
  end

  cov_wr_close_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) close_full_i);
  cov_wr_stop_partial :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      close_pad_i && flush_i && !timeout_i && !span_i && !no_fit_i);
  cov_wr_flush_timeout :
  cover property (@(posedge clk_i) disable iff (!rst_ni) close_pad_i && timeout_i);
  cov_wr_span_limit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) close_pad_i && span_i);
  cov_wr_close_no_fit :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      close_pad_i && no_fit_i && !timeout_i && !span_i);
  cov_wr_stream_count :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      stream_stop_i && !stream_endless_i && !flush_i);
  cov_wr_stream_until_stop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stream_stop_i && stream_endless_i);
  cov_wr_ring_full_poll :
  cover property (@(posedge clk_i) disable iff (!rst_ni) poll_answer_i && ring_full_i);
  cov_wr_ring_full_left :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ring_full_i ##1 !ring_full_i);
  cov_wr_drop_flag :
  cover property (@(posedge clk_i) disable iff (!rst_ni) drop_flag_i);
  cov_wr_reset_busy :
  cover property (@(posedge clk_i) !rst_ni && busy_seen_q);
endmodule

// Close reasons are taken where the last payload word (full) or the first pad word is loaded.
bind cedar_block_writer cedar_cov_writer u_cov_writer (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .close_full_i(state_q == PAYLOAD && load && !blk_stream_q && !close_pad && widx_q == LAST_WORD),
    .close_pad_i(state_q == PAYLOAD && load && !blk_stream_q && close_pad),
    .flush_i(flush_pend_q),
    .timeout_i(tmo_hit_q),
    .span_i(span_hit_q),
    .no_fit_i(rec_valid_i && !rec_fits),
    .stream_stop_i(stream_stop && streaming_q),
    .stream_endless_i(stream_endless_q),
    .poll_answer_i(state_q == POLL_RESP && mem_rsp_i.rvalid),
    .ring_full_i(ring_full_o),
    .drop_flag_i(state_q == HEADER && load && widx_q[2:0] == 3'(cedar_pkg::HDR_FLAGS) &&
                 drop_count_q != '0),
    .busy_i(state_q != IDLE)
);
