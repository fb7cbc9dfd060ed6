// cedar_block_writer: packs a word stream of records (or, in stream mode, a counter) into
// 1024-word blocks in the SRAM ring, each record whole inside one block: payload and padding
// first with an on-the-fly CRC-32, the header last, then the producer-index write that exposes
// the block. Checks the ring slot against the cached consumer index and polls it while the
// ring is full. One word per cycle while grant is high: the next word is prepared from
// registers, and a grant only loads it. Shared by cedar_daq and the companion blocks.
module cedar_block_writer #(
    parameter cedar_pkg::writer_cfg_t WCFG  = cedar_pkg::daq_writer_cfg(cedar_pkg::CFG_DEFAULT),
    parameter type                    req_t = cedar_pkg::mem_req_t,
    parameter type                    rsp_t = cedar_pkg::mem_rsp_t
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    // Word stream with record boundaries; length, timestamp and drops come with the first word.
    input  logic                                               rec_valid_i,
    input  logic                  [ cedar_pkg::MEM_DATA_W-1:0] rec_word_i,
    input  logic                                               rec_first_i,
    input  logic                  [  cedar_pkg::REC_LEN_W-1:0] rec_len_i,
    input  cedar_pkg::timestamp_t                              rec_ts_i,
    input  logic                  [cedar_pkg::GAP_COUNT_W-1:0] rec_drops_i,
    output logic                                               rec_ready_o,
    // Time: timestamp of the next capture, and the sample strobe.
    input  cedar_pkg::timestamp_t                              timestamp_i,
    input  logic                                               strobe_i,
    // Control from the command controller.
    input  logic                                               stream_start_i,
    input  logic                  [                      31:0] stream_blocks_i,
    input  logic                                               flush_req_i,
    output logic                                               flush_done_o,
    output logic                                               streaming_o,
    output logic                                               ring_full_o,
    output logic                                               block_exposed_o,
    output logic                                               block_irq_o,
    // Memory master.
    output req_t                                               mem_req_o,
    input  rsp_t                                               mem_rsp_i
);

  localparam int unsigned ADDR_W = cedar_pkg::MEM_ADDR_W;
  localparam int unsigned DATA_W = cedar_pkg::MEM_DATA_W;
  localparam int unsigned TS_W = cedar_pkg::TS_W;
  localparam int unsigned WIDX_W = $clog2(cedar_pkg::BLOCK_WORDS);
  localparam int unsigned SLOT_HI_W = ADDR_W - WIDX_W;
  localparam int unsigned LEN_W = cedar_pkg::REC_LEN_W;
  localparam int unsigned GAP_W = cedar_pkg::GAP_COUNT_W;
  // Records in a block: up to one per payload word.
  localparam int unsigned REC_CNT_W = $clog2(cedar_pkg::PAYLOAD_WORDS + 1);
  localparam logic [WIDX_W-1:0] FIRST_PAYLOAD = WIDX_W'(cedar_pkg::HEADER_WORDS);
  localparam logic [WIDX_W-1:0] LAST_WORD = WIDX_W'(cedar_pkg::BLOCK_WORDS - 1);
  localparam logic [WIDX_W-1:0] LAST_HEADER = WIDX_W'(cedar_pkg::HEADER_WORDS - 1);
  localparam logic [SLOT_HI_W-1:0] RING_HI = WCFG.ring_base[ADDR_W-1:WIDX_W];
  localparam logic [SLOT_HI_W-1:0] RING_MASK = SLOT_HI_W'(int'(WCFG.ring_blocks) - 1);
  localparam logic [ADDR_W-1:0] PRODUCER_ADDR = WCFG.ctrl_base + cedar_pkg::PRODUCER_OFFSET;
  localparam logic [ADDR_W-1:0] CONSUMER_ADDR = WCFG.ctrl_base + cedar_pkg::CONSUMER_OFFSET;
  localparam logic [31:0] STREAM_COUNT = cedar_pkg::PAYLOAD_WORDS;
  localparam logic [31:0] SPAN_LIMIT_LO = cedar_pkg::BLOCK_SPAN_LIMIT[31:0];
  localparam logic [15:0] SPAN_LIMIT_HI = cedar_pkg::BLOCK_SPAN_LIMIT[TS_W-1:32];

  if (WCFG.ring_base[WIDX_W-1:0] != '0) begin : gen_ring_base_check
    $error("cedar_block_writer: ring_base must be a multiple of 1024");
  end
  if (WCFG.ring_blocks < 1 || WCFG.ring_blocks > 256 ||
      (WCFG.ring_blocks & (WCFG.ring_blocks - 9'd1)) != '0) begin : gen_ring_blocks_check
    $error("cedar_block_writer: ring_blocks must be a power of two, 1..256");
  end
  if (WCFG.poll_interval < 16'd1) begin : gen_poll_check
    $error("cedar_block_writer: poll_interval must be at least 1");
  end
  if (WCFG.irq_pulse_cycles < 8'd1) begin : gen_irq_check
    $error("cedar_block_writer: irq_pulse_cycles must be at least 1");
  end
  if (WCFG.max_record_words < 1 || 32'(WCFG.max_record_words) > cedar_pkg::PAYLOAD_WORDS)
  begin : gen_record_words_check
    $error("cedar_block_writer: max_record_words must be 1..1016");
  end
  if (WCFG.block_type == cedar_pkg::BLOCK_TYPE_STREAM) begin : gen_block_type_check
    $error("cedar_block_writer: the block type of record blocks must differ from the stream type");
  end

  // One block, in order; POLL_RESP waits for the consumer-index read data and EXPOSE_WAIT
  // for the grant of the producer-index write.
  typedef enum logic [3:0] {
    IDLE        = 4'd0,
    CHECK       = 4'd1,
    POLL_WAIT   = 4'd2,
    POLL_READ   = 4'd3,
    POLL_RESP   = 4'd4,
    PAYLOAD     = 4'd5,
    PAD         = 4'd6,
    HEADER      = 4'd7,
    EXPOSE      = 4'd8,
    EXPOSE_WAIT = 4'd9
  } state_e;

  // CRC-32 (zlib, reflected) of one 32-bit word taken least significant byte first: with a
  // reflected CRC that is the word's bits from bit 0 up. Unrolls to an XOR network.
  function automatic logic [31:0] crc32_word(input logic [31:0] crc, input logic [31:0] word);
    logic [31:0] state;
    state = crc;
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      if (state[0] ^ word[bit_index]) begin
        state = (state >> 1) ^ cedar_pkg::CRC_POLY_REFLECTED;
      end else begin
        state = state >> 1;
      end
    end
    return state;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------
  state_e                 state_q;
  // Request register: the word on the port, held until granted.
  logic                   req_valid_q;
  logic                   req_we_q;
  logic   [   ADDR_W-1:0] req_addr_q;
  logic   [   DATA_W-1:0] req_wdata_q;
  logic                   req_payload_q;
  logic                   req_expose_q;
  // Block being written.
  logic                   blk_stream_q;
  logic   [   WIDX_W-1:0] widx_q;
  // Words of the record in progress still to come: zero at a record boundary.
  logic   [    LEN_W-1:0] rec_left_q;
  logic   [REC_CNT_W-1:0] rec_count_q;
  logic                   padded_q;
  logic   [SLOT_HI_W-1:0] slot_hi_q;
  logic   [         31:0] crc_q;
  logic   [         31:0] drop_count_q;
  // Ring.
  logic   [         31:0] prod_q;
  logic   [         31:0] prod_next_q;
  logic   [         31:0] cons_q;
  logic                   slot_free_q;
  logic                   ring_stale_q;
  logic   [         15:0] poll_count_q;
  // Stream mode.
  logic                   streaming_q;
  logic                   stream_endless_q;
  logic   [         31:0] stream_left_q;
  logic   [         31:0] stream_word;
  // Flush.
  logic                   flush_pend_q;
  logic                   flush_done_q;
  // Exposure outputs.
  logic                   exposed_q;
  logic   [          7:0] irq_count_q;
  logic                   irq_q;
  logic                   ring_full_q;

  // ---------------------------------------------------------------------------------------
  // Next word
  // ---------------------------------------------------------------------------------------
  logic                   granted;
  logic                   reg_free;
  logic                   at_boundary;
  logic                   rec_fits;
  logic                   close_pad;
  logic                   tmo_hit_q;
  logic                   span_hit_q;
  logic   [   DATA_W-1:0] header_word;
  logic                   gen_valid;
  logic                   gen_we;
  logic   [   ADDR_W-1:0] gen_addr;
  logic   [   DATA_W-1:0] gen_wdata;
  logic                   gen_payload;
  logic                   gen_expose;
  logic                   gen_take;
  logic                   load;
  logic   [         31:0] th_lo_q;
  logic   [         15:0] th_hi_q;

  assign granted = req_valid_q && mem_rsp_i.gnt;
  assign reg_free = !req_valid_q || mem_rsp_i.gnt;

  // An open record block closes padded at a record boundary: by a close condition, or when
  // the offered record needs more words than the block has left. The record's length and the
  // word index are registers, so the compare needs no grant.
  assign at_boundary = (rec_left_q == '0);
  assign rec_fits = (WIDX_W + 1)'(rec_len_i) <=
      (WIDX_W + 1)'(cedar_pkg::BLOCK_WORDS) - (WIDX_W + 1)'(widx_q);
  assign close_pad = at_boundary && (rec_count_q != '0) &&
                     (tmo_hit_q || span_hit_q || (flush_pend_q && !rec_valid_i) ||
                      (rec_valid_i && !rec_fits));

  always_comb begin
    logic [31:0] flags;
    flags = '0;
    flags[cedar_pkg::BLK_FLAG_DROP] = (drop_count_q != '0);
    flags[cedar_pkg::BLK_FLAG_PADDED] = padded_q;
    flags[cedar_pkg::BLK_FLAG_STREAM] = blk_stream_q;
    case (widx_q[2:0])
      3'(cedar_pkg::HDR_MAGIC): begin
        header_word = {
          cedar_pkg::BLOCK_MAGIC,
          8'(cedar_pkg::HEADER_WORDS),
          blk_stream_q ? cedar_pkg::BLOCK_TYPE_STREAM : WCFG.block_type
        };
      end
      3'(cedar_pkg::HDR_SEQUENCE): header_word = prod_q;
      3'(cedar_pkg::HDR_COUNT): header_word = blk_stream_q ? STREAM_COUNT : 32'(rec_count_q);
      3'(cedar_pkg::HDR_FLAGS): header_word = flags;
      3'(cedar_pkg::HDR_DROPS): header_word = drop_count_q;
      3'(cedar_pkg::HDR_TS_LOW): header_word = th_lo_q;
      3'(cedar_pkg::HDR_TS_HIGH): header_word = {16'h0000, th_hi_q};
      default: header_word = crc_q ^ cedar_pkg::CRC_XOR_OUT;
    endcase
  end

  always_comb begin
    gen_valid   = 1'b0;
    gen_we      = 1'b1;
    gen_addr    = {slot_hi_q, widx_q};
    gen_wdata   = cedar_pkg::PAD_WORD;
    gen_payload = 1'b0;
    gen_expose  = 1'b0;
    gen_take    = 1'b0;
    case (state_q)
      POLL_READ: begin
        gen_valid = 1'b1;
        gen_we    = 1'b0;
        gen_addr  = CONSUMER_ADDR;
        gen_wdata = '0;
      end
      PAYLOAD: begin
        gen_payload = 1'b1;
        if (blk_stream_q) begin
          gen_valid = 1'b1;
          gen_wdata = stream_word;
        end else if (close_pad) begin
          gen_valid = 1'b1;
        end else if (rec_valid_i) begin
          gen_valid = 1'b1;
          gen_wdata = rec_word_i;
          gen_take  = 1'b1;
        end
      end
      PAD: begin
        gen_valid   = 1'b1;
        gen_payload = 1'b1;
      end
      HEADER: begin
        gen_valid = 1'b1;
        gen_wdata = header_word;
      end
      EXPOSE: begin
        gen_valid  = 1'b1;
        gen_addr   = PRODUCER_ADDR;
        gen_wdata  = prod_next_q;
        gen_expose = 1'b1;
      end
      default: ;
    endcase
  end

  assign load = gen_valid && reg_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q   <= 1'b0;
      req_we_q      <= 1'b0;
      req_addr_q    <= '0;
      req_wdata_q   <= '0;
      req_payload_q <= 1'b0;
      req_expose_q  <= 1'b0;
    end else if (load) begin
      req_valid_q   <= 1'b1;
      req_we_q      <= gen_we;
      req_addr_q    <= gen_addr;
      req_wdata_q   <= gen_wdata;
      req_payload_q <= gen_payload;
      req_expose_q  <= gen_expose;
    end else if (granted) begin
      req_valid_q <= 1'b0;
    end
  end

  always_comb begin
    mem_req_o       = '0;
    mem_req_o.req   = req_valid_q;
    mem_req_o.we    = req_we_q;
    mem_req_o.addr  = req_addr_q;
    mem_req_o.wdata = req_wdata_q;
  end

  // ---------------------------------------------------------------------------------------
  // Block sequencing
  // ---------------------------------------------------------------------------------------
  logic [         31:0] ring_used;
  logic                 poll_granted;
  logic                 block_start_ok;
  logic [SLOT_HI_W-1:0] slot_hi;
  logic                 block_init;
  logic                 first_word;
  logic                 rec_take;
  logic                 rec_start;
  logic                 expose_granted;
  logic                 stream_stop;
  logic                 flush_seen;

  // A flush counts from the cycle of its request: a stream block that has not loaded its
  // first payload word by then is not begun.
  assign flush_seen     = flush_pend_q || flush_req_i;

  // The ring check is registered (subtract and compare in a cycle of their own); the result
  // is stale for the one cycle after either index changes, and CHECK waits that cycle out.
  // A consumer index ahead of the producer index counts as full: nothing is overwritten.
  assign block_start_ok = !ring_stale_q && slot_free_q && !(blk_stream_q && flush_seen);

  assign ring_used      = prod_q - cons_q;
  assign slot_hi        = RING_HI + (prod_q[SLOT_HI_W-1:0] & RING_MASK);
  assign block_init     = (state_q == CHECK) && block_start_ok;
  assign poll_granted   = (state_q == POLL_RESP) && granted;
  assign first_word     = load && (state_q == PAYLOAD) && (widx_q == FIRST_PAYLOAD);
  assign rec_take       = load && gen_take;
  assign rec_start      = rec_take && at_boundary;
  assign expose_granted = (state_q == EXPOSE_WAIT) && granted;

  assign rec_ready_o    = rec_take;

  state_e state_d;

  always_comb begin
    state_d     = state_q;
    stream_stop = 1'b0;
    case (state_q)
      IDLE: begin
        if (streaming_q) begin
          if (flush_seen) begin
            stream_stop = 1'b1;
          end else begin
            state_d = CHECK;
          end
        end else if (rec_valid_i) begin
          state_d = CHECK;
        end
      end
      CHECK: begin
        if (blk_stream_q && flush_seen) begin
          // The stream block has not started: the stream ends here.
          state_d     = IDLE;
          stream_stop = 1'b1;
        end else if (ring_stale_q) begin
          state_d = CHECK;
        end else if (slot_free_q) begin
          state_d = PAYLOAD;
        end else begin
          // Ring full: the next consumer-index read waits for the poll interval to pass.
          state_d = POLL_WAIT;
        end
      end
      POLL_WAIT: begin
        if (blk_stream_q && flush_seen) begin
          state_d     = IDLE;
          stream_stop = 1'b1;
        end else if (poll_count_q <= 16'd1) begin
          // POLL_READ loads the read in the next cycle, granted at the earliest one cycle
          // later: poll_interval + 1 cycles after the previous read's grant.
          state_d = POLL_READ;
        end
      end
      POLL_READ: begin
        if (load) begin
          state_d = POLL_RESP;
        end
      end
      POLL_RESP: begin
        if (mem_rsp_i.rvalid) begin
          state_d = CHECK;
        end
      end
      PAYLOAD: begin
        if (load) begin
          // The last payload word ends the payload: a stream word, a pad word, or the last
          // word of a record (a record is taken only if it fits).
          if (widx_q == LAST_WORD) begin
            state_d = HEADER;
          end else if (!blk_stream_q && close_pad) begin
            state_d = PAD;
          end
        end
      end
      PAD: begin
        if (load && widx_q == LAST_WORD) begin
          state_d = HEADER;
        end
      end
      HEADER: begin
        if (load && widx_q == LAST_HEADER) begin
          state_d = EXPOSE;
        end
      end
      EXPOSE: begin
        if (load) begin
          state_d = EXPOSE_WAIT;
        end
      end
      EXPOSE_WAIT: begin
        if (granted) begin
          state_d = IDLE;
          if (blk_stream_q && (flush_pend_q || (!stream_endless_q && stream_left_q == 32'd1))) begin
            stream_stop = 1'b1;
          end
        end
      end
      default: state_d = IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= IDLE;
      blk_stream_q <= 1'b0;
      widx_q       <= '0;
      rec_left_q   <= '0;
      rec_count_q  <= '0;
      padded_q     <= 1'b0;
      slot_hi_q    <= '0;
      poll_count_q <= '0;
      cons_q       <= '0;
      prod_q       <= '0;
      prod_next_q  <= 32'd1;
      slot_free_q  <= 1'b1;
      ring_stale_q <= 1'b0;
    end else begin
      state_q <= state_d;
      if (state_q == IDLE) begin
        blk_stream_q <= streaming_q;
      end
      if (block_init) begin
        widx_q      <= FIRST_PAYLOAD;
        rec_left_q  <= '0;
        rec_count_q <= '0;
        padded_q    <= 1'b0;
        slot_hi_q   <= slot_hi;
      end else if (load && state_q != POLL_READ && state_q != EXPOSE) begin
        // Every payload, pad and header word advances the word index (wrapping to the
        // header after the last payload word).
        widx_q <= widx_q + WIDX_W'(1);
        if (state_q == PAYLOAD && !blk_stream_q) begin
          if (!gen_take) begin
            padded_q <= 1'b1;
          end else if (at_boundary) begin
            rec_left_q  <= rec_len_i - LEN_W'(1);
            rec_count_q <= rec_count_q + REC_CNT_W'(1);
          end else begin
            rec_left_q <= rec_left_q - LEN_W'(1);
          end
        end
      end
      // The poll interval runs from the grant of one consumer-index read to the next.
      if (poll_granted) begin
        poll_count_q <= WCFG.poll_interval - 16'd1;
      end else if (poll_count_q != '0) begin
        poll_count_q <= poll_count_q - 16'd1;
      end
      if (state_q == POLL_RESP && mem_rsp_i.rvalid) begin
        cons_q <= mem_rsp_i.rdata;
      end
      // The indices step in the cycle after the producer write's grant, from the registered
      // exposure pulse: the grant then never reaches the incrementers' carry chains.
      if (exposed_q) begin
        prod_q      <= prod_next_q;
        prod_next_q <= prod_next_q + 32'd1;
      end
      slot_free_q  <= (ring_used < 32'(WCFG.ring_blocks));
      ring_stale_q <= exposed_q || (state_q == POLL_RESP && mem_rsp_i.rvalid);
    end
  end

  // ---------------------------------------------------------------------------------------
  // CRC and drop count
  // ---------------------------------------------------------------------------------------
  // A record's drop count is registered as its first word is taken and added in the next
  // cycle, away from the grant; the header needs the sum several cycles later.
  logic             drop_add_q;
  logic [GAP_W-1:0] drop_value_q;
  logic [     32:0] drop_sum;
  assign drop_sum = {1'b0, drop_count_q} + 33'(drop_value_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_q        <= cedar_pkg::CRC_INIT;
      drop_count_q <= '0;
      drop_add_q   <= 1'b0;
      drop_value_q <= '0;
    end else begin
      drop_add_q <= rec_start;
      if (rec_start) begin
        drop_value_q <= rec_drops_i;
      end
      if (block_init) begin
        crc_q <= cedar_pkg::CRC_INIT;
      end else if (granted && req_payload_q) begin
        // Granted order is issue order is address order.
        crc_q <= crc32_word(crc_q, req_wdata_q);
      end
      if (block_init) begin
        drop_count_q <= '0;
      end else if (drop_add_q) begin
        drop_count_q <= drop_sum[32] ? '1 : drop_sum[31:0];
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // First-record timestamp, flush timeout and span limit
  // ---------------------------------------------------------------------------------------
  // T_H is the first record's full timestamp (the source rebuilt it), or the current time for
  // a stream block. The span deadline T_H + BLOCK_SPAN_LIMIT is added in two registered halves
  // over the cycles after the first word; the header needs T_H a block later.
  localparam logic [1:0] TH_READY = 2'd3;
  logic [ 1:0] th_stage_q;
  logic [31:0] deadline_lo_q;
  logic        deadline_carry_q;
  logic [15:0] deadline_hi_q;
  logic        cmp_valid_q;
  logic        cmp_hi_gt_q;
  logic        cmp_hi_eq_q;
  logic        cmp_lo_ge_q;
  logic        tmo_armed_q;
  logic [31:0] tmo_left_q;
  logic [32:0] deadline_lo_sum;

  assign deadline_lo_sum = {1'b0, th_lo_q} + {1'b0, SPAN_LIMIT_LO};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      th_stage_q       <= '0;
      th_lo_q          <= '0;
      th_hi_q          <= '0;
      deadline_lo_q    <= '0;
      deadline_carry_q <= 1'b0;
      deadline_hi_q    <= '0;
      cmp_valid_q      <= 1'b0;
      cmp_hi_gt_q      <= 1'b0;
      cmp_hi_eq_q      <= 1'b0;
      cmp_lo_ge_q      <= 1'b0;
      span_hit_q       <= 1'b0;
      tmo_armed_q      <= 1'b0;
      tmo_left_q       <= '0;
      tmo_hit_q        <= 1'b0;
    end else begin
      if (block_init) begin
        th_stage_q  <= '0;
        cmp_valid_q <= 1'b0;
        span_hit_q  <= 1'b0;
        tmo_armed_q <= 1'b0;
        tmo_hit_q   <= 1'b0;
      end else if (first_word) begin
        th_stage_q  <= 2'd1;
        th_lo_q     <= blk_stream_q ? timestamp_i[31:0] : rec_ts_i[31:0];
        th_hi_q     <= blk_stream_q ? timestamp_i[TS_W-1:32] : rec_ts_i[TS_W-1:32];
        // The flush timeout counts sample periods from the block's first record.
        tmo_armed_q <= !blk_stream_q && (WCFG.flush_timeout != '0);
        tmo_left_q  <= WCFG.flush_timeout;
      end else begin
        if (th_stage_q != '0 && th_stage_q != TH_READY) begin
          th_stage_q <= th_stage_q + 2'd1;
        end
        if (th_stage_q == 2'd1) begin
          {deadline_carry_q, deadline_lo_q} <= deadline_lo_sum;
        end
        if (th_stage_q == 2'd2) begin
          deadline_hi_q <= th_hi_q + SPAN_LIMIT_HI + 16'(deadline_carry_q);
        end
        // Span limit: T_now >= T_H + BLOCK_SPAN_LIMIT, compared in two registered halves.
        cmp_valid_q <= (th_stage_q == TH_READY) && !blk_stream_q;
        cmp_hi_gt_q <= timestamp_i[TS_W-1:32] > deadline_hi_q;
        cmp_hi_eq_q <= timestamp_i[TS_W-1:32] == deadline_hi_q;
        cmp_lo_ge_q <= timestamp_i[31:0] >= deadline_lo_q;
        if (cmp_valid_q && (cmp_hi_gt_q || (cmp_hi_eq_q && cmp_lo_ge_q))) begin
          span_hit_q <= 1'b1;
        end
        if (tmo_armed_q && strobe_i && !tmo_hit_q) begin
          if (tmo_left_q == 32'd1) begin
            tmo_hit_q <= 1'b1;
          end else begin
            tmo_left_q <= tmo_left_q - 32'd1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stream mode, flush and exposure outputs
  // ---------------------------------------------------------------------------------------
  // The stream counter steps with every loaded word, so its enable comes from the grant. Only
  // the low nibble counts under that enable; the high part takes a prepared increment when
  // the nibble wraps, and the next increment is prepared from a register in the following
  // cycle (the next wrap is at least 16 words later). So no grant reaches a long carry chain.
  localparam int unsigned STREAM_LOW_W = 4;
  localparam int unsigned STREAM_HIGH_W = DATA_W - STREAM_LOW_W;
  logic [ STREAM_LOW_W-1:0] stream_low_q;
  logic [STREAM_HIGH_W-1:0] stream_high_q;
  logic [STREAM_HIGH_W-1:0] stream_high_next_q;
  logic                     stream_wrap_q;
  logic                     stream_load;
  logic                     stream_wrap;

  // The counter source exists only where the configuration builds stream mode.
  logic                     stream_start;
  assign stream_start = WCFG.stream_source && stream_start_i;
  assign stream_word  = {stream_high_q, stream_low_q};
  assign stream_load  = load && (state_q == PAYLOAD) && blk_stream_q;
  assign stream_wrap  = stream_load && (stream_low_q == '1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      streaming_q        <= 1'b0;
      stream_endless_q   <= 1'b0;
      stream_left_q      <= '0;
      stream_low_q       <= '0;
      stream_high_q      <= '0;
      stream_high_next_q <= STREAM_HIGH_W'(1);
      stream_wrap_q      <= 1'b0;
    end else begin
      if (stream_start && !streaming_q) begin
        streaming_q        <= 1'b1;
        stream_endless_q   <= (stream_blocks_i == '0);
        stream_left_q      <= stream_blocks_i;
        stream_low_q       <= '0;
        stream_high_q      <= '0;
        stream_high_next_q <= STREAM_HIGH_W'(1);
        stream_wrap_q      <= 1'b0;
      end else begin
        if (stream_stop) begin
          streaming_q <= 1'b0;
        end
        if (exposed_q && blk_stream_q && !stream_endless_q) begin
          stream_left_q <= stream_left_q - 32'd1;
        end
        if (stream_load) begin
          stream_low_q <= stream_low_q + STREAM_LOW_W'(1);
        end
        if (stream_wrap) begin
          stream_high_q <= stream_high_next_q;
        end
        stream_wrap_q <= stream_wrap;
        if (stream_wrap_q) begin
          stream_high_next_q <= stream_high_next_q + STREAM_HIGH_W'(1);
        end
      end
    end
  end

  logic flush_done;
  assign flush_done = (state_q == IDLE) && flush_pend_q && !streaming_q && !rec_valid_i;

  logic [7:0] irq_count_d;
  always_comb begin
    irq_count_d = irq_count_q;
    if (expose_granted) begin
      irq_count_d = WCFG.irq_pulse_cycles;
    end else if (irq_count_q != '0) begin
      irq_count_d = irq_count_q - 8'd1;
    end
  end

  // Waiting for a slot: polling, and the re-check that follows each consumer-index read, so
  // the status flag stays up until CHECK finds a slot (or a flush ends the stream).
  logic ring_wait;
  assign ring_wait = (state_d == POLL_WAIT) || (state_d == POLL_READ) ||
      (state_d == POLL_RESP) || (state_d == CHECK && ring_full_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_pend_q <= 1'b0;
      flush_done_q <= 1'b0;
      exposed_q    <= 1'b0;
      irq_count_q  <= '0;
      irq_q        <= 1'b0;
      ring_full_q  <= 1'b0;
    end else begin
      if (flush_req_i) begin
        flush_pend_q <= 1'b1;
      end else if (flush_done) begin
        flush_pend_q <= 1'b0;
      end
      flush_done_q <= flush_done;
      exposed_q    <= expose_granted;
      irq_count_q  <= irq_count_d;
      irq_q        <= (irq_count_d != '0);
      ring_full_q  <= ring_wait;
    end
  end

  assign flush_done_o    = flush_done_q;
  assign streaming_o     = streaming_q;
  assign ring_full_o     = ring_full_q;
  assign block_exposed_o = exposed_q;
  assign block_irq_o     = irq_q;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  // Shadow registers kept only for the checks: the previous cycle's request and handshake
  // state, so that each key property also has a one-expression form.
  logic              chk_wait_q;
  logic              chk_we_q;
  logic [ADDR_W-1:0] chk_addr_q;
  logic [DATA_W-1:0] chk_wdata_q;
  logic              chk_offer_held_q;
  logic [DATA_W-1:0] chk_offer_word_q;
  logic              chk_offer_first_q;
  logic              chk_irq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_wait_q        <= 1'b0;
      chk_we_q          <= 1'b0;
      chk_addr_q        <= '0;
      chk_wdata_q       <= '0;
      chk_offer_held_q  <= 1'b0;
      chk_offer_word_q  <= '0;
      chk_offer_first_q <= 1'b0;
      chk_irq_q         <= 1'b0;
    end else begin
      chk_wait_q        <= req_valid_q && !mem_rsp_i.gnt;
      chk_we_q          <= req_we_q;
      chk_addr_q        <= req_addr_q;
      chk_wdata_q       <= req_wdata_q;
      chk_offer_held_q  <= rec_valid_i && !rec_ready_o;
      chk_offer_word_q  <= rec_word_i;
      chk_offer_first_q <= rec_first_i;
      chk_irq_q         <= block_irq_o;
    end
  end

  // The request is held, unchanged, until granted.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_valid_q && !mem_rsp_i.gnt |=>
                   req_valid_q && $stable(
      req_we_q
  ) && $stable(
      req_addr_q
  ) && $stable(
      req_wdata_q
  ))
  else $error("cedar_block_writer: request changed before its grant");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !chk_wait_q || (req_valid_q && req_we_q == chk_we_q &&
                                   req_addr_q == chk_addr_q && req_wdata_q == chk_wdata_q))
  else $error("cedar_block_writer: request changed before its grant");

  // Word stream: a word is taken only when offered, only inside a record block's payload, the
  // first word exactly at a record boundary, with a legal length; an offer is held until taken.
  assert property (@(posedge clk_i) disable iff (!rst_ni) !rec_ready_o || rec_valid_i)
  else $error("cedar_block_writer: word taken while none offered");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !rec_ready_o || (state_q == PAYLOAD && !blk_stream_q))
  else $error("cedar_block_writer: word taken outside a record block's payload");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(rec_valid_i && state_q == PAYLOAD && !blk_stream_q) ||
                   rec_first_i == at_boundary)
  else $error("cedar_block_writer: record boundary of the word stream out of step");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !rec_start || (rec_len_i != '0 && rec_len_i <= WCFG.max_record_words))
  else $error("cedar_block_writer: record length outside 1..max_record_words");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !chk_offer_held_q ||
                   (rec_valid_i && rec_word_i == chk_offer_word_q &&
                    rec_first_i == chk_offer_first_q))
  else $error("cedar_block_writer: offer withdrawn or changed before it was taken");
  // A record is taken only if it fits, so the payload ends at a record boundary.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(rec_take && widx_q == LAST_WORD) ||
                   (at_boundary ? rec_len_i == LEN_W'(1) : rec_left_q == LEN_W'(1)))
  else $error("cedar_block_writer: record cut by the end of the block");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(state_q == PAD) || at_boundary)
  else $error("cedar_block_writer: padding inside a record");

  // The only read is the consumer index, one at a time.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(req_valid_q && !req_we_q) ||
                   (req_addr_q == CONSUMER_ADDR && state_q == POLL_RESP))
  else $error("cedar_block_writer: unexpected read");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !mem_rsp_i.rvalid || (state_q == POLL_RESP && !req_valid_q))
  else $error("cedar_block_writer: read data without a read outstanding");

  // Exposure and interrupt: the exposure pulse follows the granted producer-index write, and
  // the interrupt rises only with it.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !expose_granted || (req_expose_q && req_we_q && req_addr_q == PRODUCER_ADDR))
  else $error("cedar_block_writer: exposure without a granted producer write");
  assert property (@(posedge clk_i) disable iff (!rst_ni) block_exposed_o |-> $past(expose_granted))
  else $error("cedar_block_writer: block exposed without a granted producer write");
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(block_irq_o) |-> block_exposed_o)
  else $error("cedar_block_writer: block interrupt without an exposure");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(block_irq_o && !chk_irq_q) || block_exposed_o)
  else $error("cedar_block_writer: block interrupt without an exposure");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !flush_done_o || state_q != PAYLOAD)
  else $error("cedar_block_writer: flush done with a block open");
  // The prepared high part of the stream counter is ready at every wrap of the low nibble.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !stream_wrap ||
                   (!stream_wrap_q && stream_high_next_q == stream_high_q + STREAM_HIGH_W'(1)))
  else $error("cedar_block_writer: stream counter increment not prepared");
  assert property (@(posedge clk_i) disable iff (!rst_ni) WCFG.stream_source || !streaming_q)
  else $error("cedar_block_writer: streaming without a stream source");
  // The registered drop count is added before the next block is opened.
  assert property (@(posedge clk_i) disable iff (!rst_ni) !block_init || !drop_add_q)
  else $error("cedar_block_writer: drop count still pending at a block start");

  // A block opens only on a free slot, judged on a fresh ring check.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !block_init || (prod_q - cons_q < 32'(WCFG.ring_blocks)))
  else $error("cedar_block_writer: block opened on a slot that is not free");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !block_init || slot_free_q == (prod_q - cons_q < 32'(WCFG.ring_blocks)))
  else $error("cedar_block_writer: block opened on a stale ring check");
  // No empty record block is ever opened or padded.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(state_q == PAD) || (!blk_stream_q && rec_count_q != '0))
  else $error("cedar_block_writer: padding an empty or stream block");
  // Every block write lies inside the slot of the block being written, block P in slot
  // P mod ring_blocks; the producer index steps only after the exposure.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(req_valid_q && req_we_q && !req_expose_q) ||
                   req_addr_q[ADDR_W-1:WIDX_W] == RING_HI + (prod_q[SLOT_HI_W-1:0] & RING_MASK))
  else $error("cedar_block_writer: block write outside the current ring slot");

  // Words of the block granted so far, kept only for these checks: the header (8 words)
  // follows the 1016 payload words, and the producer write follows all 1024.
  logic [WIDX_W:0] chk_payload_q;
  logic [     3:0] chk_header_q;
  logic            chk_header_grant;
  assign chk_header_grant = granted && req_we_q && !req_payload_q && !req_expose_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_payload_q <= '0;
      chk_header_q  <= '0;
    end else if (expose_granted) begin
      chk_payload_q <= '0;
      chk_header_q  <= '0;
    end else begin
      if (granted && req_payload_q) begin
        chk_payload_q <= chk_payload_q + (WIDX_W + 1)'(1);
      end
      if (chk_header_grant) begin
        chk_header_q <= chk_header_q + 4'd1;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(granted && req_payload_q) ||
                   (32'(chk_payload_q) < cedar_pkg::PAYLOAD_WORDS && chk_header_q == '0))
  else $error("cedar_block_writer: payload word beyond the block or after the header");
  // Header words only after the last payload word was granted.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !chk_header_grant ||
                   (32'(chk_payload_q) == cedar_pkg::PAYLOAD_WORDS &&
                    32'(chk_header_q) < cedar_pkg::HEADER_WORDS))
  else $error("cedar_block_writer: header word before the payload or written twice");
  // The producer index is written only after every payload and header word was granted.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(req_valid_q && req_expose_q) ||
                   (32'(chk_payload_q) == cedar_pkg::PAYLOAD_WORDS &&
                    32'(chk_header_q) == cedar_pkg::HEADER_WORDS))
  else $error("cedar_block_writer: producer index written before the whole block was granted");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(req_valid_q && req_expose_q) ||
                   (req_addr_q == PRODUCER_ADDR && req_wdata_q == prod_q + 32'd1))
  else $error("cedar_block_writer: producer write with a wrong address or index");

  // A source passes a flush on only when it will offer nothing more: no word is offered from
  // the cycle of flush_req_i until the flush is done, the cycle of flush_done (flush_done_o
  // follows one cycle later, when the source may offer again). The flush stays pending through
  // a stream block, a wait for a free slot and the exposure of the closed block.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !((flush_req_i || flush_pend_q) && rec_valid_i))
  else $error("cedar_block_writer: word offered while a flush is pending");

endmodule
