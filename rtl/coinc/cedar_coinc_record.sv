// cedar_coinc_record: the trigger stage and record source. Drives trigger_o for one strobe
// period per triggering period, pushes one coincidence record per trigger into the record
// FIFO (or drops it whole and counts it), and offers the records as three-word records on
// the block writer's word stream; holds the offers while a flush is in progress.
module cedar_coinc_record #(
    parameter  cedar_coinc_pkg::coinc_cfg_t CFG    = cedar_coinc_pkg::COINC_CFG_DEFAULT,
    localparam int unsigned                 DEPTH  = int'(CFG.fifo_depth),
    localparam int unsigned                 TERMS  = cedar_coinc_pkg::TERMS,
    localparam int unsigned                 TERM_W = cedar_coinc_pkg::TERM_W
) (
    input  logic                                                     clk_i,
    input  logic                                                     rst_ni,
    // Stage 4 results of one period.
    // verilator lint_off UNUSEDSIGNAL  // records need no rate-gate start
    input  cedar_coinc_pkg::period_t                                 period_i,
    // verilator lint_on UNUSEDSIGNAL
    input  cedar_coinc_pkg::chan_mask_t                              hits_i,
    input  cedar_coinc_pkg::chan_mask_t                              gated_i,
    input  cedar_coinc_pkg::term_mask_t                              fired_i,
    input  cedar_coinc_pkg::term_mask_t                              triggered_i,
    output logic                                                     trigger_o,
    output logic                        [                TERM_W-1:0] trigger_term_o,
    output logic                                                     drop_o,
    // Flush: request from the register port; to and from the block writer.
    input  logic                                                     flush_i,
    output logic                                                     flush_req_o,
    input  logic                                                     flush_done_i,
    output logic                                                     flush_busy_o,
    output logic                                                     empty_o,
    // Word stream to the block writer.
    output logic                                                     rec_valid_o,
    output logic                        [                      31:0] rec_word_o,
    output logic                                                     rec_first_o,
    output logic                        [  cedar_pkg::REC_LEN_W-1:0] rec_len_o,
    output cedar_pkg::timestamp_t                                    rec_ts_o,
    output logic                        [cedar_pkg::GAP_COUNT_W-1:0] rec_drops_o,
    input  logic                                                     rec_ready_i
);

  import cedar_coinc_pkg::*;

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned LEVEL_W = ADDR_W + 1;
  localparam logic [WORD_IDX_W-1:0] WORD_LAST = WORD_IDX_W'(RECORD_WORDS - 1);
  localparam logic [1:0] HIGH_LAST = 2'(TRIGGER_HIGH_CYCLES - 1);

  if (DEPTH != 8 && DEPTH != 16 && DEPTH != 32) begin : gen_depth_check
    $error("cedar_coinc_record: CFG.fifo_depth must be 8, 16 or 32");
  end

  // ---------------------------------------------------------------------------------------
  // trigger_o: set with the stage 4 token, held for exactly four cycles
  // ---------------------------------------------------------------------------------------
  logic              any_triggered;
  logic [TERM_W-1:0] lowest_term;
  logic              trigger_q;
  logic [TERM_W-1:0] trigger_term_q;
  logic [       1:0] high_left_q;

  assign any_triggered = (triggered_i != '0);

  always_comb begin
    lowest_term = '0;
    for (int term = TERMS - 1; term >= 0; term--) begin
      if (triggered_i[term]) begin
        lowest_term = TERM_W'(term);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trigger_q      <= 1'b0;
      trigger_term_q <= '0;
      high_left_q    <= '0;
    end else if (period_i.valid && any_triggered) begin
      trigger_q      <= 1'b1;
      trigger_term_q <= lowest_term;
      high_left_q    <= HIGH_LAST;
    end else if (high_left_q != '0) begin
      high_left_q <= high_left_q - 2'd1;
    end else begin
      trigger_q      <= 1'b0;
      trigger_term_q <= '0;
    end
  end

  assign trigger_o      = trigger_q;
  assign trigger_term_o = trigger_term_q;

  // ---------------------------------------------------------------------------------------
  // Record FIFO: push or drop, drop accounting
  // ---------------------------------------------------------------------------------------
  logic         [      ADDR_W-1:0] wr_ptr_q;
  logic         [      ADDR_W-1:0] rd_ptr_q;
  logic         [     LEVEL_W-1:0] level_q;
  logic         [DROP_COUNT_W-1:0] pending_drops_q;
  logic                            full;
  logic                            push;
  logic                            drop;
  logic                            read;
  coinc_entry_t                    wr_entry;
  coinc_entry_t                    rd_entry;

  assign full = (level_q == LEVEL_W'(DEPTH));
  assign push = period_i.valid && any_triggered && !full;
  assign drop = period_i.valid && any_triggered && full;

  always_comb begin
    wr_entry.drops     = pending_drops_q;
    wr_entry.triggered = triggered_i;
    wr_entry.fired     = fired_i;
    wr_entry.hits      = hits_i;
    wr_entry.gated     = gated_i;
    wr_entry.ts        = period_i.ts;
  end

  cedar_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(DEPTH)
  ) u_fifo_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (push),
      .wr_addr_i(wr_ptr_q),
      .wr_data_i(wr_entry),
      .rd_en_i  (read),
      .rd_addr_i(rd_ptr_q),
      .rd_data_o(rd_entry)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q        <= '0;
      rd_ptr_q        <= '0;
      level_q         <= '0;
      pending_drops_q <= '0;
    end else begin
      if (push) begin
        wr_ptr_q        <= wr_ptr_q + ADDR_W'(1);
        pending_drops_q <= '0;
      end else if (drop && pending_drops_q != '1) begin
        pending_drops_q <= pending_drops_q + DROP_COUNT_W'(1);
      end
      if (read) begin
        rd_ptr_q <= rd_ptr_q + ADDR_W'(1);
      end
      level_q <= level_q + LEVEL_W'(push) - LEVEL_W'(read);
    end
  end

  assign drop_o = drop;

  // ---------------------------------------------------------------------------------------
  // Output registers: the next record (read ahead) and the record on offer
  // ---------------------------------------------------------------------------------------
  logic                          rd_pending_q;
  logic                          next_valid_q;
  coinc_entry_t                  next_q;
  logic                          head_valid_q;
  coinc_entry_t                  head_q;
  logic         [WORD_IDX_W-1:0] word_idx_q;
  logic                          hold_q;
  logic                          taken;
  logic                          last_taken;
  logic                          head_free;

  // A read is issued only into a free next register with nothing in flight, so the read data
  // always have a place to go.
  assign read       = (level_q != '0) && !rd_pending_q && !next_valid_q;
  assign taken      = rec_valid_o && rec_ready_i;
  assign last_taken = taken && (word_idx_q == WORD_LAST);
  assign head_free  = !head_valid_q || last_taken;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_pending_q <= 1'b0;
      next_valid_q <= 1'b0;
      next_q       <= '0;
      head_valid_q <= 1'b0;
      head_q       <= '0;
      word_idx_q   <= '0;
    end else begin
      rd_pending_q <= read;
      if (rd_pending_q) begin
        next_q       <= rd_entry;
        next_valid_q <= 1'b1;
      end else if (head_free && next_valid_q) begin
        next_valid_q <= 1'b0;
      end
      if (head_free && next_valid_q) begin
        head_q       <= next_q;
        head_valid_q <= 1'b1;
        word_idx_q   <= '0;
      end else if (last_taken) begin
        head_valid_q <= 1'b0;
        word_idx_q   <= '0;
      end else if (taken) begin
        word_idx_q <= word_idx_q + WORD_IDX_W'(1);
      end
    end
  end

  rec_word0_t word0;
  always_comb begin
    word0.triggered = head_q.triggered;
    word0.fired     = head_q.fired;
    word0.zero      = '0;
    word0.gap       = (head_q.drops != '0);
    word0.ts_high   = head_q.ts[cedar_pkg::TS_W-1:32];
    case (word_idx_q)
      2'd0: rec_word_o = word0;
      2'd1: rec_word_o = head_q.ts[31:0];
      default: rec_word_o = {head_q.hits, head_q.gated};
    endcase
  end

  assign rec_valid_o = head_valid_q && !hold_q;
  assign rec_first_o = (word_idx_q == '0);
  assign rec_len_o   = cedar_pkg::REC_LEN_W'(RECORD_WORDS);
  assign rec_ts_o    = head_q.ts;
  assign rec_drops_o = head_q.drops;

  // ---------------------------------------------------------------------------------------
  // Flush: passed on once nothing is stored or being pushed; no offer until the writer is done
  // ---------------------------------------------------------------------------------------
  logic flush_pend_q;
  logic flush_req_q;
  logic empty;
  logic pass_flush;

  assign empty      = (level_q == '0) && !rd_pending_q && !next_valid_q && !head_valid_q;
  assign pass_flush = flush_pend_q && empty && !push && !hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_pend_q <= 1'b0;
      flush_req_q  <= 1'b0;
      hold_q       <= 1'b0;
    end else begin
      flush_req_q <= pass_flush;
      if (flush_i) begin
        flush_pend_q <= 1'b1;
      end else if (pass_flush) begin
        flush_pend_q <= 1'b0;
      end
      if (pass_flush) begin
        hold_q <= 1'b1;
      end else if (flush_done_i) begin
        hold_q <= 1'b0;
      end
    end
  end

  assign flush_req_o  = flush_req_q;
  assign flush_busy_o = flush_pend_q || hold_q;
  assign empty_o      = empty;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  // trigger_o: one strobe period (four cycles) per triggering period, rising exactly one
  // cycle after the stage 4 token that triggers.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   period_i.valid && any_triggered |=> trigger_o [* TRIGGER_HIGH_CYCLES])
  else $error("cedar_coinc_record: trigger_o shorter than one strobe period");
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      trigger_o
  ) |-> $past(
      period_i.valid && any_triggered
  ))
  else $error("cedar_coinc_record: trigger_o rose without a triggering period");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   trigger_o && high_left_q == '0 && !(period_i.valid && any_triggered) |=> !trigger_o)
  else $error("cedar_coinc_record: trigger_o longer than one strobe period");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !trigger_o |-> trigger_term_o == '0)
  else $error("cedar_coinc_record: term number without a trigger");
  // FIFO never written full or read empty.
  assert property (@(posedge clk_i) disable iff (!rst_ni) level_q <= LEVEL_W'(DEPTH))
  else $error("cedar_coinc_record: FIFO level above its depth");
  assert property (@(posedge clk_i) disable iff (!rst_ni) read |-> level_q != '0)
  else $error("cedar_coinc_record: FIFO read while empty");
  // The read data always find the next register free.
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_pending_q |-> !next_valid_q)
  else $error("cedar_coinc_record: read data with the next register full");
  // An offered word stays offered, unchanged, until taken.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rec_valid_o && !rec_ready_i |=> rec_valid_o && $stable(
      rec_word_o
  ) && $stable(
      rec_first_o
  ) && $stable(
      rec_ts_o
  ) && $stable(
      rec_drops_o
  ))
  else $error("cedar_coinc_record: offer changed before it was taken");
  // Nothing is offered between passing a flush and its completion.
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_req_o |-> !rec_valid_o)
  else $error("cedar_coinc_record: word offered with the flush");

endmodule
