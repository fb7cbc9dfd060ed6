// cedar_record_feed: between the staging buffer and the block writer. Checks the age of the
// staging head against RECORD_AGE_LIMIT in a registered stage, drops and counts records that
// are too old, rebuilds the full timestamp of the others and offers each to the writer as a
// two-word record of its word stream. Passes the flush request on once it and staging are empty.
module cedar_record_feed (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    // Staging buffer read side.
    input  logic                                               stg_valid_i,
    input  cedar_pkg::record_t                                 stg_data_i,
    output logic                                               stg_pop_o,
    // Gap FIFO of the record merge.
    output logic                                               gap_pop_o,
    input  logic                  [cedar_pkg::GAP_COUNT_W-1:0] gap_count_i,
    // Timestamp of the next capture.
    input  cedar_pkg::timestamp_t                              timestamp_i,
    // Records dropped this cycle: the merge's in, the record path's out.
    input  logic                  [                       2:0] merge_drop_inc_i,
    output logic                  [                       2:0] drop_inc_o,
    // Flush: from the command controller, on to the writer.
    input  logic                                               flush_req_i,
    output logic                                               flush_req_o,
    // Word stream to the block writer.
    output logic                                               rec_valid_o,
    output logic                  [ cedar_pkg::MEM_DATA_W-1:0] rec_word_o,
    output logic                                               rec_first_o,
    output logic                  [  cedar_pkg::REC_LEN_W-1:0] rec_len_o,
    output cedar_pkg::timestamp_t                              rec_ts_o,
    output logic                  [cedar_pkg::GAP_COUNT_W-1:0] rec_drops_o,
    input  logic                                               rec_ready_i
);

  localparam int unsigned DATA_W = cedar_pkg::MEM_DATA_W;
  localparam int unsigned TS_W = cedar_pkg::TS_W;
  localparam int unsigned GAP_W = cedar_pkg::GAP_COUNT_W;
  localparam int unsigned RECORD_WORDS = cedar_pkg::RECORD_W / DATA_W;
  // Two records: one being offered, one checked and waiting, so that the writer finds a word
  // in every cycle while the check stage needs two cycles per record.
  localparam int unsigned BUF_DEPTH = 2;
  localparam int unsigned BUF_CNT_W = $clog2(BUF_DEPTH + 1);

  if (RECORD_WORDS != 2) begin : gen_record_check
    $error("cedar_record_feed: the word serializer assumes two-word records");
  end

  typedef struct packed {
    cedar_pkg::record_t    rec;
    cedar_pkg::timestamp_t ts;
    logic [GAP_W-1:0]      drops;
  } entry_t;

  // ---------------------------------------------------------------------------------------
  // Age check: registered, for the head as it stands in this cycle
  // ---------------------------------------------------------------------------------------
  logic                 chk_valid_q;
  logic                 chk_old_q;
  logic                 chk_borrow_q;
  logic [    TS_W-33:0] chk_ts_hi_q;
  logic [         32:0] age_diff;
  logic                 buf_room;
  logic                 pop;
  logic                 drop;
  logic                 push;
  logic [BUF_CNT_W-1:0] buf_count_q;

  // age = (T_now[31:0] - ts_low) mod 2^32; the borrow says ts_low lies above T_now's low half.
  assign age_diff = {1'b0, timestamp_i[31:0]} - {1'b0, stg_data_i.ts_low};
  // Room is judged from the registered count alone: no path from the writer's ready (and so
  // from the memory grant) to the staging pop.
  assign buf_room = (buf_count_q != BUF_CNT_W'(BUF_DEPTH));
  // The verdict describes the head only if it was not popped in the cycle it was formed.
  assign pop = chk_valid_q && (chk_old_q || buf_room);
  assign drop = pop && chk_old_q;
  assign push = pop && !chk_old_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_valid_q  <= 1'b0;
      chk_old_q    <= 1'b0;
      chk_borrow_q <= 1'b0;
      chk_ts_hi_q  <= '0;
    end else begin
      chk_valid_q  <= stg_valid_i && !pop;
      chk_old_q    <= (age_diff[31:0] >= cedar_pkg::RECORD_AGE_LIMIT);
      chk_borrow_q <= age_diff[32];
      chk_ts_hi_q  <= timestamp_i[TS_W-1:32];
    end
  end

  assign stg_pop_o = pop;

  // ---------------------------------------------------------------------------------------
  // Drops and gap counts
  // ---------------------------------------------------------------------------------------
  // Records dropped here are handed on, with the gap counts they carried, to the next record
  // that passes.
  logic             head_gap;
  logic [GAP_W-1:0] head_gap_count;
  logic [GAP_W-1:0] pending_q;
  logic [  GAP_W:0] pass_sum;
  logic [  GAP_W:0] drop_sum;
  logic [GAP_W-1:0] pass_drops;

  assign head_gap       = stg_data_i.flags[cedar_pkg::FLAG_GAP];
  assign head_gap_count = head_gap ? gap_count_i : '0;
  assign gap_pop_o      = pop && head_gap;
  assign pass_sum       = {1'b0, pending_q} + {1'b0, head_gap_count};
  assign drop_sum       = pass_sum + (GAP_W + 1)'(1);
  assign pass_drops     = pass_sum[GAP_W] ? '1 : pass_sum[GAP_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else if (drop) begin
      pending_q <= drop_sum[GAP_W] ? '1 : drop_sum[GAP_W-1:0];
    end else if (push) begin
      pending_q <= '0;
    end
  end

  // At most the merge's five (one per merge FIFO and the staging point) plus one.
  assign drop_inc_o = merge_drop_inc_i + 3'(drop);

  // ---------------------------------------------------------------------------------------
  // Output buffer and word serializer
  // ---------------------------------------------------------------------------------------
  entry_t buf_q        [BUF_DEPTH];
  logic   buf_wr_ptr_q;
  logic   buf_rd_ptr_q;
  logic   word_sel_q;
  entry_t new_entry;
  entry_t head_entry;
  logic   take;
  logic   buf_pop;

  always_comb begin
    new_entry = '0;
    new_entry.rec = stg_data_i;
    // A record after drops here carries the gap flag even if the merge did not set it.
    new_entry.rec.flags[cedar_pkg::FLAG_GAP] = head_gap || (pending_q != '0);
    new_entry.ts = {chk_ts_hi_q - (TS_W - 32)'(chk_borrow_q), stg_data_i.ts_low};
    new_entry.drops = pass_drops;
  end

  assign head_entry  = buf_q[buf_rd_ptr_q];
  assign rec_valid_o = (buf_count_q != '0);
  assign rec_word_o  = word_sel_q ? head_entry.rec[2*DATA_W-1:DATA_W] : head_entry.rec[DATA_W-1:0];
  assign rec_first_o = !word_sel_q;
  assign rec_len_o   = cedar_pkg::REC_LEN_W'(RECORD_WORDS);
  assign rec_ts_o    = head_entry.ts;
  assign rec_drops_o = head_entry.drops;

  // The writer's ready follows the memory grant: it moves only the read pointer, the word
  // select and the count, never the entries.
  assign take        = rec_valid_o && rec_ready_i;
  assign buf_pop     = take && word_sel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_wr_ptr_q <= 1'b0;
      buf_rd_ptr_q <= 1'b0;
      buf_count_q  <= '0;
      word_sel_q   <= 1'b0;
    end else begin
      if (push) begin
        buf_wr_ptr_q <= !buf_wr_ptr_q;
      end
      if (buf_pop) begin
        buf_rd_ptr_q <= !buf_rd_ptr_q;
      end
      if (take) begin
        word_sel_q <= !word_sel_q;
      end
      if (push && !buf_pop) begin
        buf_count_q <= buf_count_q + BUF_CNT_W'(1);
      end else if (!push && buf_pop) begin
        buf_count_q <= buf_count_q - BUF_CNT_W'(1);
      end
    end
  end

  // Entries are offered only after they are written; reset anyway so that no offer is unknown.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int entry = 0; entry < BUF_DEPTH; entry++) begin
        buf_q[entry] <= '0;
      end
    end else if (push) begin
      buf_q[buf_wr_ptr_q] <= new_entry;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Flush
  // ---------------------------------------------------------------------------------------
  // The writer closes its block when no word is offered at a record boundary, so it sees the
  // flush only once every staged record has been offered and taken.
  logic flush_wait_q;
  logic feed_empty;
  logic flush_want;

  assign feed_empty  = !stg_valid_i && (buf_count_q == '0);
  assign flush_want  = flush_req_i || flush_wait_q;
  assign flush_req_o = flush_want && feed_empty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_wait_q <= 1'b0;
    end else begin
      flush_wait_q <= flush_want && !feed_empty;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  assert property (@(posedge clk_i) disable iff (!rst_ni) !stg_pop_o || stg_valid_i)
  else $error("cedar_record_feed: staging popped while empty");
  // Staging loses its head only by a pop, so a verdict always describes a shown record.
  assert property (@(posedge clk_i) disable iff (!rst_ni) !chk_valid_q || stg_valid_i)
  else $error("cedar_record_feed: age verdict without a head record");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(push && buf_count_q == BUF_CNT_W'(
      BUF_DEPTH)))
  else $error("cedar_record_feed: output buffer written while full");
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(buf_count_q) <= BUF_DEPTH)
  else $error("cedar_record_feed: output buffer count beyond its depth");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !rec_ready_i || rec_valid_o)
  else $error("cedar_record_feed: word taken while none offered");
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(merge_drop_inc_i) + 32'(drop) <= 7)
  else $error("cedar_record_feed: drop increment overflows");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !flush_req_o || feed_empty)
  else $error("cedar_record_feed: flush passed on with records left");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {stg_pop_o, gap_pop_o, rec_valid_o, flush_req_o, drop_inc_o}
  ))
  else $error("cedar_record_feed: unknown control output");

  // An offered word stays offered, unchanged, until taken: concurrent form and a registered
  // shadow of the previous cycle's offer for the one-expression form.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rec_valid_o && !rec_ready_i |=> rec_valid_o && $stable(
      {rec_word_o, rec_first_o, rec_ts_o, rec_drops_o}
  ))
  else $error("cedar_record_feed: offer withdrawn or changed before it was taken");

  logic                       chk_held_q;
  logic [DATA_W+TS_W+GAP_W:0] chk_offer_q;
  logic [DATA_W+TS_W+GAP_W:0] chk_offer;
  assign chk_offer = {rec_word_o, rec_first_o, rec_ts_o, rec_drops_o};

  // Every record that passes was younger than the limit against the full 48-bit time of its
  // check, so its rebuilt timestamp is exact: an independent 48-bit subtraction shows it.
  cedar_pkg::timestamp_t chk_tnow_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_held_q  <= 1'b0;
      chk_offer_q <= '0;
      chk_tnow_q  <= '0;
    end else begin
      chk_held_q  <= rec_valid_o && !rec_ready_i;
      chk_offer_q <= chk_offer;
      chk_tnow_q  <= timestamp_i;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !chk_held_q || (rec_valid_o && chk_offer == chk_offer_q))
  else $error("cedar_record_feed: offer withdrawn or changed before it was taken");
  cedar_pkg::timestamp_t chk_push_age;
  assign chk_push_age = chk_tnow_q - new_entry.ts;

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !push || chk_push_age < TS_W'(cedar_pkg::RECORD_AGE_LIMIT))
  else $error("cedar_record_feed: passed record not younger than the age limit");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !drop || (chk_tnow_q[31:0] - stg_data_i.ts_low) >= cedar_pkg::RECORD_AGE_LIMIT)
  else $error("cedar_record_feed: record dropped that was not too old");

  // Every drop counted exactly once: the drops and gap counts that came in equal those handed
  // to the writer plus those pending and those in the buffer (until a count saturates).
  logic [31:0] chk_drops_in_q;
  logic [31:0] chk_drops_out_q;
  logic [31:0] chk_drops_buffered;
  logic        chk_sat_q;
  logic [31:0] chk_popped_q;
  logic [31:0] chk_dropped_q;
  logic [31:0] chk_offered_q;

  always_comb begin
    chk_drops_buffered = '0;
    for (int entry = 0; entry < BUF_DEPTH; entry++) begin
      if (entry < int'(buf_count_q)) begin
        chk_drops_buffered = chk_drops_buffered + 32'(buf_q[1'(int'(buf_rd_ptr_q)+entry)].drops);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_drops_in_q  <= '0;
      chk_drops_out_q <= '0;
      chk_sat_q       <= 1'b0;
      chk_popped_q    <= '0;
      chk_dropped_q   <= '0;
      chk_offered_q   <= '0;
    end else begin
      if (pop) begin
        chk_drops_in_q <= chk_drops_in_q + 32'(drop) + 32'(head_gap_count);
      end
      if (buf_pop) begin
        chk_drops_out_q <= chk_drops_out_q + 32'(rec_drops_o);
      end
      if (pop && (pass_sum[GAP_W] || drop_sum[GAP_W])) begin
        chk_sat_q <= 1'b1;
      end
      chk_popped_q  <= chk_popped_q + 32'(pop);
      chk_dropped_q <= chk_dropped_q + 32'(drop_inc_o) - 32'(merge_drop_inc_i);
      chk_offered_q <= chk_offered_q + 32'(buf_pop);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   chk_sat_q || chk_drops_in_q == chk_drops_out_q + 32'(pending_q) +
                   chk_drops_buffered)
  else $error("cedar_record_feed: a drop is missing from the counts handed to the writer");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   chk_popped_q == chk_dropped_q + chk_offered_q + 32'(buf_count_q))
  else $error("cedar_record_feed: a record popped from staging was lost or counted twice");

  // The gap FIFO is popped exactly for a popped gap-flagged record, and a drop is counted here
  // only for a record popped in the same cycle.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   gap_pop_o == (stg_pop_o && stg_data_i.flags[cedar_pkg::FLAG_GAP]))
  else $error("cedar_record_feed: gap FIFO popped without its gap-flagged record");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   32'(drop_inc_o) == 32'(merge_drop_inc_i) + 32'(drop) && (!drop || stg_pop_o))
  else $error("cedar_record_feed: drop counted without a popped record");

endmodule
