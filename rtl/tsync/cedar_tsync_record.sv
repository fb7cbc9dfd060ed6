// cedar_tsync_record: time-correlation record of each pulse event. Corrects the run-start time
// by the synchronizer latency (in two halves), builds the four record words and the last-pulse
// set, holds one record for the block writer's word stream, drops and counts a record that
// finds it occupied, and passes a flush on once no record is in flight, offering nothing more
// until the writer reports the flush done.
module cedar_tsync_record (
    input  logic                                                       clk_i,
    input  logic                                                       rst_ni,
    input  logic                                                       pe_valid_i,
    input  cedar_tsync_pkg::pulse_event_t                              pe_i,
    // Mission time one cycle after the event: the seconds after the pulse.
    input  logic                          [                      31:0] seconds_i,
    input  logic                                                       loaded_i,
    // Last pulse, for the registers.
    output cedar_tsync_pkg::pulse_info_t                               last_o,
    output logic                                                       drop_o,
    // Flush request from CMD, passed on to the writer, and the writer's completion.
    input  logic                                                       flush_req_i,
    output logic                                                       flush_o,
    input  logic                                                       flush_done_i,
    output logic                                                       flush_pend_o,
    // Word stream to the block writer.
    output logic                                                       rec_valid_o,
    output logic                          [                      31:0] rec_word_o,
    output logic                                                       rec_first_o,
    output logic                          [  cedar_pkg::REC_LEN_W-1:0] rec_len_o,
    output cedar_pkg::timestamp_t                                      rec_ts_o,
    output logic                          [cedar_pkg::GAP_COUNT_W-1:0] rec_drops_o,
    input  logic                                                       rec_ready_i
);

  import cedar_tsync_pkg::*;

  localparam int unsigned LOW_W = LT_LOW_W;
  localparam int unsigned HIGH_W = LT_HIGH_W;
  localparam int unsigned TS_W = cedar_pkg::TS_W;
  localparam int unsigned DROP_W = DROP_COUNT_W;
  localparam logic [DROP_W-1:0] DROP_MAX = '1;
  localparam logic [1:0] LAST_WORD = 2'(RECORD_WORDS - 1);

  // Stage 1 (cycle after the event): the event and the low half of E = R - SYNC_STAGES.
  logic                               stage1_q;
  pulse_event_t                       event_q;
  logic                  [ LOW_W-1:0] time_low_q;
  logic                               time_borrow_q;
  // Last pulse and the offer buffer.
  pulse_info_t                        last_q;
  logic                               buf_valid_q;
  pulse_info_t                        buf_q;
  cedar_pkg::timestamp_t              buf_ts_q;
  logic                  [DROP_W-1:0] buf_drops_q;
  logic                  [       1:0] word_index_q;
  logic                  [DROP_W-1:0] drops_q;
  logic                               drop_q;
  logic                               flush_pend_q;
  logic                               flush_q;
  // From the flush passed on until the writer's flush_done: no record is offered.
  logic                               flush_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_q      <= 1'b0;
      event_q       <= '0;
      time_low_q    <= '0;
      time_borrow_q <= 1'b0;
    end else begin
      stage1_q <= pe_valid_i;
      if (pe_valid_i) begin
        event_q <= pe_i;
        {time_borrow_q, time_low_q} <= {1'b0, pe_i.run_time[LOW_W-1:0]} -
            (LOW_W + 1)'(cedar_pkg::SYNC_STAGES);
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 2: the record; the buffer takes it if free, else it is dropped
  // ---------------------------------------------------------------------------------------
  logic                               early;
  logic                  [HIGH_W-1:0] time_high;
  local_time_t                        pulse_time;
  cedar_pkg::timestamp_t              pulse_ts;
  logic                  [       7:0] flags;
  pulse_info_t                        info;
  logic                               word_taken;
  logic                               record_taken;
  logic                               buf_free;

  assign early = (event_q.class_id == CLASS_EARLY);
  assign time_high = event_q.run_time[LT_W-1:LOW_W] - HIGH_W'(time_borrow_q);
  assign pulse_time = {time_high, time_low_q};
  assign pulse_ts = pulse_time[LT_W-1:PHASE_W];
  assign word_taken = buf_valid_q && rec_ready_i;
  assign record_taken = word_taken && (word_index_q == LAST_WORD);
  assign buf_free = !buf_valid_q || record_taken;

  always_comb begin
    flags                 = '0;
    flags[FLAG_GOOD]      = (event_q.class_id == CLASS_GOOD);
    flags[FLAG_EARLY]     = early;
    flags[FLAG_GENERATED] = (event_q.class_id == CLASS_MISSING);
    flags[FLAG_FIRST]     = (event_q.class_id == CLASS_FIRST);
    flags[FLAG_LOADED]    = !early && loaded_i;
    flags[FLAG_LOCKED]    = (event_q.state == LOCK_LOCKED) || (event_q.state == LOCK_HOLDOVER);
    flags[FLAG_HOLDOVER]  = event_q.holdover;
    // Records dropped since the last offered one, whether this record is offered or dropped
    // itself: the last-pulse registers show every record (time-correlation record).
    flags[FLAG_GAP]       = (drops_q != '0);
  end

  always_comb begin
    info               = '0;
    info.seconds       = seconds_i;
    info.ts_low        = pulse_ts[31:0];
    info.word2.flags   = flags;
    info.word2.state   = event_q.state;
    info.word2.phase   = pulse_time[PHASE_W-1:0];
    info.word2.ts_high = pulse_ts[TS_W-1:32];
    info.period        = event_q.period;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q       <= '0;
      buf_valid_q  <= 1'b0;
      buf_q        <= '0;
      buf_ts_q     <= '0;
      buf_drops_q  <= '0;
      word_index_q <= '0;
      drops_q      <= '0;
      drop_q       <= 1'b0;
    end else begin
      drop_q <= stage1_q && !buf_free;
      if (stage1_q) begin
        last_q <= info;
      end
      if (stage1_q && buf_free) begin
        buf_valid_q  <= 1'b1;
        buf_q        <= info;
        buf_ts_q     <= pulse_ts;
        buf_drops_q  <= drops_q;
        word_index_q <= '0;
        drops_q      <= '0;
      end else begin
        if (record_taken) begin
          buf_valid_q <= 1'b0;
        end
        if (word_taken) begin
          word_index_q <= word_index_q + 2'd1;
        end
        if (stage1_q && drops_q != DROP_MAX) begin
          drops_q <= drops_q + DROP_W'(1);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Word stream: the offer comes from registers and holds until taken
  // ---------------------------------------------------------------------------------------
  always_comb begin
    case (word_index_q)
      2'd0: rec_word_o = buf_q.seconds;
      2'd1: rec_word_o = buf_q.ts_low;
      2'd2: rec_word_o = buf_q.word2;
      default: rec_word_o = buf_q.period;
    endcase
  end

  // Held while a flush is in the writer, so that the flush closes only the block open at its
  // request; a record taken into the buffer meanwhile is offered after flush_done.
  assign rec_valid_o = buf_valid_q && !flush_busy_q;
  assign rec_first_o = (word_index_q == '0);
  assign rec_len_o   = cedar_pkg::REC_LEN_W'(RECORD_WORDS);
  assign rec_ts_o    = buf_ts_q;
  assign rec_drops_o = buf_drops_q;

  // ---------------------------------------------------------------------------------------
  // Flush: passed on once no record is in flight, so the writer then finds nothing offered,
  // and only one at a time: a request while a flush waits to be passed on joins it; one while
  // a flush is in the writer waits until that flush is done and the record path is empty.
  // ---------------------------------------------------------------------------------------
  logic in_flight;
  logic flush_want;
  logic flush_go;
  assign in_flight  = pe_valid_i || stage1_q || buf_valid_q;
  assign flush_want = flush_req_i || flush_pend_q;
  assign flush_go   = flush_want && !in_flight && !flush_busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_pend_q <= 1'b0;
      flush_q      <= 1'b0;
      flush_busy_q <= 1'b0;
    end else begin
      flush_q      <= flush_go;
      flush_pend_q <= flush_want && !flush_go;
      if (flush_go) begin
        flush_busy_q <= 1'b1;
      end else if (flush_done_i) begin
        flush_busy_q <= 1'b0;
      end
    end
  end

  assign last_o       = last_q;
  assign drop_o       = drop_q;
  assign flush_o      = flush_q;
  // Pending from the cycle after the CMD.flush write until the writer's flush_done.
  assign flush_pend_o = flush_req_i || flush_pend_q || flush_busy_q;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  // Every pulse event becomes one record: offered, or dropped and counted.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pe_valid_i |=> ##1 (buf_valid_q && word_index_q == '0 && buf_q == last_q) ||
                   drop_q)
  else $error("cedar_tsync_record: pulse event without a record or a drop");
  // A word offered stays offered, unchanged, until taken.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rec_valid_o && !rec_ready_i |=> rec_valid_o && $stable(
      rec_word_o
  ) && $stable(
      rec_first_o
  ) && $stable(
      rec_ts_o
  ))
  else $error("cedar_tsync_record: offer changed before it was taken");
  // Record timestamps never decrease.
  cedar_pkg::timestamp_t chk_last_ts_q;
  logic                  chk_any_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_last_ts_q <= '0;
      chk_any_q     <= 1'b0;
    end else if (stage1_q) begin
      chk_last_ts_q <= pulse_ts;
      chk_any_q     <= 1'b1;
    end
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   stage1_q && chk_any_q |-> pulse_ts >= chk_last_ts_q)
  else $error("cedar_tsync_record: pulse time before the previous pulse's");
  // The flush is passed on only with nothing in flight: no record in the buffer or stage 1.
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_o |-> !buf_valid_q && !stage1_q)
  else $error("cedar_tsync_record: flush passed on with a record in flight");
  // From the cycle the flush is passed on until the cycle of the writer's flush_done no word
  // is offered; one flush at a time, and flush_done only for one passed on (a shadow flag
  // kept only for these checks, set by flush_o and cleared after flush_done_i).
  logic chk_flush_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_flush_q <= 1'b0;
    end else if (flush_o) begin
      chk_flush_q <= 1'b1;
    end else if (flush_done_i) begin
      chk_flush_q <= 1'b0;
    end
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rec_valid_o && (flush_o || chk_flush_q)))
  else $error("cedar_tsync_record: word offered while a flush is in progress");
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_o |-> !chk_flush_q)
  else $error("cedar_tsync_record: flush passed on before the previous one was done");
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_done_i |-> chk_flush_q)
  else $error("cedar_tsync_record: flush done without a flush passed on");
  // STATUS shows the flush pending for as long as it is in progress.
  assert property (@(posedge clk_i) disable iff (!rst_ni) chk_flush_q |-> flush_pend_o)
  else $error("cedar_tsync_record: flush in progress not shown as pending");

endmodule
