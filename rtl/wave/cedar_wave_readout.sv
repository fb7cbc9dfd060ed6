// cedar_wave_readout: turns the frozen ring's window into one trace record per selected
// channel: header words, then the channel's samples of every window row, two per word, into
// the word FIFO. A trace starts only when the FIFO has room for all of it and then runs without
// a stop, one row read per cycle; the RAM output is registered before pairing. A trace that
// finds no room while the block writer waits for a ring slot is dropped whole and counted.
module cedar_wave_readout #(
    parameter  cedar_wave_pkg::wave_cfg_t CFG      = cedar_wave_pkg::WAVE_CFG_DEFAULT,
    localparam int unsigned               CHANNELS = int'(CFG.channels),
    localparam int unsigned               ROW_W    = CHANNELS * cedar_pkg::SAMPLE_W
) (
    input  logic                                                             clk_i,
    input  logic                                                             rst_ni,
    // Window of the ring handed over by the ring control.
    input  logic                                                             start_i,
    input  cedar_wave_pkg::window_t                                          window_i,
    output logic                                                             done_o,
    output logic                                                             busy_o,
    // Reads of the ring being read; data one cycle after the read.
    output logic                                                             rd_en_o,
    output logic                      [      cedar_wave_pkg::ROW_ADDR_W-1:0] rd_addr_o,
    input  logic                      [                           ROW_W-1:0] rd_data_i,
    // Word FIFO: free words (registered), empty; record side information.
    input  logic                      [$clog2(int'(CFG.fifo_words) + 1)-1:0] fifo_free_i,
    input  logic                                                             fifo_empty_i,
    input  logic                                                             info_room_i,
    output logic                                                             push_valid_o,
    output logic                      [                                31:0] push_word_o,
    output logic                                                             push_first_o,
    output logic                                                             info_push_o,
    output cedar_wave_pkg::rec_info_t                                        info_o,
    // Block writer: ring full, flush.
    input  logic                                                             ring_full_i,
    input  logic                                                             flush_req_i,
    output logic                                                             flush_o,
    input  logic                                                             flush_done_i,
    output logic                                                             flush_pend_o,
    // Counter events.
    output logic                                                             trace_o,
    output logic                                                             drop_o
);

  import cedar_wave_pkg::*;

  localparam int unsigned SAMPLE_W = cedar_pkg::SAMPLE_W;
  localparam int unsigned MAXCH = cedar_pkg::MAX_CHANNELS;
  localparam int unsigned CH_W = cedar_pkg::CHANNEL_W;
  localparam int unsigned LEN_W = cedar_pkg::REC_LEN_W;
  localparam logic [HDR_WORD_W-1:0] LAST_HDR = HDR_WORD4;
  localparam logic [DROP_COUNT_W-1:0] DROPS_MAX = '1;

  if (int'(HDR_WORD4) != TRACE_HEADER_WORDS - 1) begin : gen_header_check
    $error("cedar_wave_readout: header word 4 must be the last header word");
  end

  typedef enum logic [2:0] {
    RD_IDLE   = 3'd0,
    RD_CHOOSE = 3'd1,
    RD_HEADER = 3'd2,
    RD_ROWS   = 3'd3,
    RD_DRAIN  = 3'd4
  } rd_state_e;

  rd_state_e                    state_q;
  // verilator lint_off UNUSEDSIGNAL  // the channel mask is taken into remaining_q at the start
  window_t                      win_q;
  // verilator lint_on UNUSEDSIGNAL
  logic      [       MAXCH-1:0] remaining_q;
  logic      [        CH_W-1:0] channel_q;
  logic      [  HDR_WORD_W-1:0] hdr_idx_q;
  logic      [  ROW_ADDR_W-1:0] rd_addr_q;
  logic      [       WIN_W-1:0] rows_left_q;
  logic                         second_q;
  // Drops since the last trace handed over, and the gap flag of the next one.
  logic      [DROP_COUNT_W-1:0] drops_q;
  logic                         gap_q;
  logic                         gap_cur_q;
  logic                         flush_pend_q;
  logic                         flush_q;
  // From the flush passed on until the writer reports it done: no trace is started.
  logic                         flush_busy_q;
  // Record length of the window's traces.
  logic      [       LEN_W-1:0] trace_len_q;

  // ---------------------------------------------------------------------------------------
  // Channel choice: the lowest remaining channel
  // ---------------------------------------------------------------------------------------
  logic      [        CH_W-1:0] lowest;
  logic      [       MAXCH-1:0] remaining_next;

  always_comb begin
    lowest = '0;
    for (int channel = MAXCH - 1; channel >= 0; channel--) begin
      if (remaining_q[channel]) begin
        lowest = CH_W'(channel);
      end
    end
  end
  assign remaining_next = remaining_q & (remaining_q - MAXCH'(1));

  logic choose_done;
  logic choose_drop;
  logic choose_take;
  logic header_push;
  logic row_read;

  assign choose_done = (state_q == RD_CHOOSE) && (remaining_q == '0);
  // A trace starts only when the FIFO has room for all of it (and the side FIFO for its
  // information), so it is never left half pushed and the next choice always comes; and not
  // while a flush is in progress, so the flush closes the block it was asked for. A trace that
  // finds no room after the writer has waited RING_FULL_HOLD cycles for a ring slot is dropped:
  // a consumer that stops never stops capture, while a short wait for a slot (a stale consumer
  // index) or a withheld grant only delays the choice.
  logic                       room;
  logic [RING_FULL_CNT_W-1:0] full_count_q;
  logic                       stalled;

  assign room = info_room_i && (32'(fifo_free_i) >= 32'(trace_len_q)) && !flush_busy_q;
  assign stalled = (full_count_q == RING_FULL_CNT_W'(RING_FULL_HOLD));
  assign choose_drop = (state_q == RD_CHOOSE) && (remaining_q != '0) && !room && stalled;
  assign choose_take = (state_q == RD_CHOOSE) && (remaining_q != '0) && room;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_count_q <= '0;
    end else if (!ring_full_i) begin
      full_count_q <= '0;
    end else if (!stalled) begin
      full_count_q <= full_count_q + RING_FULL_CNT_W'(1);
    end
  end

  assign header_push = (state_q == RD_HEADER);
  assign row_read = (state_q == RD_ROWS);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= RD_IDLE;
      win_q       <= '0;
      remaining_q <= '0;
      channel_q   <= '0;
      hdr_idx_q   <= '0;
      rd_addr_q   <= '0;
      trace_len_q <= '0;
      rows_left_q <= '0;
      second_q    <= 1'b0;
      drops_q     <= '0;
      gap_q       <= 1'b0;
      gap_cur_q   <= 1'b0;
    end else begin
      case (state_q)
        RD_IDLE: begin
          if (start_i) begin
            win_q       <= window_i;
            remaining_q <= window_i.chan_mask;
            trace_len_q <= LEN_W'(TRACE_HEADER_WORDS) + LEN_W'((window_i.rows + WIN_W'(1)) >> 1);
            state_q     <= RD_CHOOSE;
          end
        end
        RD_CHOOSE: begin
          if (choose_done) begin
            state_q <= RD_IDLE;
          end else if (choose_drop) begin
            remaining_q <= remaining_next;
            gap_q       <= 1'b1;
            if (drops_q != DROPS_MAX) begin
              drops_q <= drops_q + DROP_COUNT_W'(1);
            end
          end else if (choose_take) begin
            remaining_q <= remaining_next;
            channel_q   <= lowest;
            gap_cur_q   <= gap_q;
            gap_q       <= 1'b0;
            drops_q     <= '0;
            hdr_idx_q   <= '0;
            rd_addr_q   <= win_q.start_addr;
            rows_left_q <= win_q.rows;
            second_q    <= 1'b0;
            state_q     <= RD_HEADER;
          end
        end
        RD_HEADER: begin
          if (header_push) begin
            hdr_idx_q <= hdr_idx_q + HDR_WORD_W'(1);
            if (hdr_idx_q == LAST_HDR) begin
              state_q <= RD_ROWS;
            end
          end
        end
        RD_ROWS: begin
          if (row_read) begin
            rd_addr_q   <= rd_addr_q + ROW_ADDR_W'(1);
            rows_left_q <= rows_left_q - WIN_W'(1);
            second_q    <= !second_q;
            if (rows_left_q == WIN_W'(1)) begin
              state_q <= RD_DRAIN;
            end
          end
        end
        RD_DRAIN: begin
          // The last row's sample reaches the FIFO in this cycle's successor, before any
          // header word of the next trace.
          state_q <= RD_CHOOSE;
        end
        default: begin
          state_q <= RD_IDLE;
        end
      endcase
    end
  end

  // ---------------------------------------------------------------------------------------
  // Row pipeline: read, register the channel's sample, pair
  // ---------------------------------------------------------------------------------------
  logic                s1_valid_q;
  logic                s1_second_q;
  logic                s1_last_q;
  logic                s2_valid_q;
  logic                s2_second_q;
  logic                s2_last_q;
  logic [SAMPLE_W-1:0] sample_q;
  logic [SAMPLE_W-1:0] hold_q;
  logic [SAMPLE_W-1:0] rd_sample;

  always_comb begin
    rd_sample = rd_data_i[SAMPLE_W-1:0];
    for (int channel = 1; channel < CHANNELS; channel++) begin
      if (channel_q == CH_W'(channel)) begin
        rd_sample = rd_data_i[channel*SAMPLE_W+:SAMPLE_W];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q  <= 1'b0;
      s1_second_q <= 1'b0;
      s1_last_q   <= 1'b0;
      s2_valid_q  <= 1'b0;
      s2_second_q <= 1'b0;
      s2_last_q   <= 1'b0;
      sample_q    <= '0;
      hold_q      <= '0;
    end else begin
      s1_valid_q  <= row_read;
      s1_second_q <= second_q;
      s1_last_q   <= (rows_left_q == WIN_W'(1));
      s2_valid_q  <= s1_valid_q;
      s2_second_q <= s1_second_q;
      s2_last_q   <= s1_last_q;
      if (s1_valid_q) begin
        sample_q <= rd_sample;
      end
      if (s2_valid_q && !s2_second_q) begin
        hold_q <= sample_q;
      end
    end
  end

  logic        pair_push;
  logic [31:0] pair_word;
  logic [31:0] header_word;
  logic [ 3:0] flags;

  always_comb begin
    flags              = '0;
    flags[TFLAG_LOST]  = (win_q.lost_count != '0);
    flags[TFLAG_SHORT] = win_q.short_pre;
    flags[TFLAG_GAP]   = gap_cur_q;
  end

  assign pair_push = s2_valid_q && (s2_second_q || s2_last_q);
  assign pair_word = s2_second_q ? {2'b00, sample_q, 2'b00, hold_q} : {18'd0, sample_q};

  hdr_word0_t word0;
  hdr_word2_t word2;
  hdr_word4_t word4;

  always_comb begin
    word0           = '0;
    word0.channel   = channel_q;
    word0.flags     = flags;
    word0.sources   = win_q.sources;
    word0.self_hits = win_q.self_hits;
    word2           = '{lost_count: win_q.lost_count, ts_high: win_q.trig_ts[47:32]};
    word4           = '0;
    word4.rows      = win_q.rows;
    word4.pre_rows  = win_q.pre_rows;
    case (hdr_idx_q)
      HDR_WORD0: header_word = word0;
      HDR_WORD1: header_word = win_q.trig_ts[31:0];
      HDR_WORD2: header_word = word2;
      HDR_WORD3: header_word = win_q.trig_num;
      default:   header_word = word4;
    endcase
  end

  assign push_valid_o = header_push || pair_push;
  assign push_word_o = header_push ? header_word : pair_word;
  assign push_first_o = header_push && (hdr_idx_q == '0);

  // Record side information, pushed when the trace is chosen, before its first word.
  assign info_push_o = choose_take;
  assign info_o.len = trace_len_q;
  assign info_o.ts = win_q.trig_ts;
  assign info_o.drops = drops_q;

  // ---------------------------------------------------------------------------------------
  // Flush: passed to the writer once the readout is idle and every word has been taken
  // ---------------------------------------------------------------------------------------
  logic flush_go;
  assign flush_go = flush_pend_q && !flush_busy_q && state_q == RD_IDLE && !start_i &&
      fifo_empty_i && !s2_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_pend_q <= 1'b0;
      flush_q      <= 1'b0;
      flush_busy_q <= 1'b0;
    end else begin
      flush_q      <= flush_go;
      flush_pend_q <= (flush_pend_q && !flush_go) || flush_req_i;
      if (flush_go) begin
        flush_busy_q <= 1'b1;
      end else if (flush_done_i) begin
        flush_busy_q <= 1'b0;
      end
    end
  end

  assign rd_en_o      = row_read;
  assign rd_addr_o    = rd_addr_q;
  assign done_o       = choose_done;
  assign busy_o       = (state_q != RD_IDLE);
  assign flush_o      = flush_q;
  assign flush_pend_o = flush_pend_q || flush_busy_q;
  assign trace_o      = choose_take;
  assign drop_o       = choose_drop;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == RD_IDLE)
  else $error("cedar_wave_readout: window handed over while busy");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(header_push && pair_push))
  else $error("cedar_wave_readout: header word and sample word in one cycle");
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> window_i.rows != '0)
  else $error("cedar_wave_readout: empty window");
  // Every trace pushes exactly its record length: header words, then ceil(W_a / 2) pairs
  // (a shadow count kept only for these checks).
  logic [LEN_W-1:0] chk_words_left_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_words_left_q <= '0;
    end else if (choose_take) begin
      chk_words_left_q <= info_o.len;
    end else if (push_valid_o) begin
      chk_words_left_q <= chk_words_left_q - LEN_W'(1);
    end
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_valid_o |-> chk_words_left_q != '0)
  else $error("cedar_wave_readout: more words than the record length");
  // The previous trace's last word may be pushed in the cycle that chooses the next.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   choose_take |-> chk_words_left_q == LEN_W'(push_valid_o))
  else $error("cedar_wave_readout: trace chosen before the previous one was complete");
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_valid_o |-> !$isunknown(push_word_o))
  else $error("cedar_wave_readout: unknown word pushed");

endmodule
