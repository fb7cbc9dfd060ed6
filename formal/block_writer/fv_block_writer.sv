// fv_block_writer: formal harness of the block writer's ring and exposure order, watched on
// its memory port. Free records, controls, grants and read data; the record source holds an
// offer until it is taken; reads are answered after their grant; reset at any time. The
// properties are on the port; helper invariants tie the writer's sequencing registers to the
// harness's counts so that the induction closes over a 1024-word block.
`default_nettype none

module fv_block_writer
  import cedar_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         rec_valid_i,
    input logic       [ MEM_DATA_W-1:0] rec_word_i,
    input logic                         rec_first_i,
    input logic       [  REC_LEN_W-1:0] rec_len_i,
    input timestamp_t                   rec_ts_i,
    input logic       [GAP_COUNT_W-1:0] rec_drops_i,
    input timestamp_t                   timestamp_i,
    input logic                         strobe_i,
    input logic                         stream_start_i,
    input logic       [           31:0] stream_blocks_i,
    input logic                         flush_req_i,
    input mem_rsp_t                     mem_rsp_i
);

  // As in fv_block_writer_dut: two slots; cedar_daq's records are two words.
  localparam int unsigned RING_BLOCKS = 2;
  localparam int unsigned MAX_RECORD_WORDS = 2;
  localparam int unsigned WIDX_W = $clog2(BLOCK_WORDS);
  localparam int unsigned SLOT_HI_W = MEM_ADDR_W - WIDX_W;
  localparam logic [SLOT_HI_W-1:0] RING_HI = CFG_DEFAULT.ring_base[MEM_ADDR_W-1:WIDX_W];
  localparam logic [MEM_ADDR_W-1:0] PRODUCER_ADDR = CFG_DEFAULT.ctrl_base + PRODUCER_OFFSET;
  localparam logic [MEM_ADDR_W-1:0] CONSUMER_ADDR = CFG_DEFAULT.ctrl_base + CONSUMER_OFFSET;
  localparam logic [WIDX_W:0] PAYLOAD_ALL = (WIDX_W + 1)'(PAYLOAD_WORDS);
  localparam logic [3:0] HEADER_ALL = 4'(HEADER_WORDS);
  // The writer's states, as numbered in cedar_block_writer.
  localparam logic [3:0] S_POLL_RESP = 4'd4;
  localparam logic [3:0] S_PAYLOAD = 4'd5;
  localparam logic [3:0] S_PAD = 4'd6;
  localparam logic [3:0] S_HEADER = 4'd7;
  localparam logic [3:0] S_EXPOSE = 4'd8;
  localparam logic [3:0] S_EXPOSE_WAIT = 4'd9;

  logic                     rec_ready;
  logic                     flush_done;
  logic                     streaming;
  logic                     ring_full;
  logic                     block_exposed;
  logic                     block_irq;
  mem_req_t                 mem_req;
  logic     [          3:0] state;
  logic     [   WIDX_W-1:0] widx;
  logic                     req_payload;
  logic                     req_expose;
  logic     [SLOT_HI_W-1:0] slot_hi_reg;
  logic     [         31:0] prod;
  logic     [         31:0] prod_next;
  logic     [         31:0] cons;
  logic                     slot_free;
  logic                     ring_stale;
  logic     [          7:0] irq_count;

  fv_block_writer_dut u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rec_valid_i    (rec_valid_i),
      .rec_word_i     (rec_word_i),
      .rec_first_i    (rec_first_i),
      .rec_len_i      (rec_len_i),
      .rec_ts_i       (rec_ts_i),
      .rec_drops_i    (rec_drops_i),
      .rec_ready_o    (rec_ready),
      .timestamp_i    (timestamp_i),
      .strobe_i       (strobe_i),
      .stream_start_i (stream_start_i),
      .stream_blocks_i(stream_blocks_i),
      .flush_req_i    (flush_req_i),
      .flush_done_o   (flush_done),
      .streaming_o    (streaming),
      .ring_full_o    (ring_full),
      .block_exposed_o(block_exposed),
      .block_irq_o    (block_irq),
      .mem_req_o      (mem_req),
      .mem_rsp_i      (mem_rsp_i),
      .state_o        (state),
      .widx_o         (widx),
      .req_payload_o  (req_payload),
      .req_expose_o   (req_expose),
      .slot_hi_o      (slot_hi_reg),
      .prod_o         (prod),
      .prod_next_o    (prod_next),
      .cons_o         (cons),
      .slot_free_o    (slot_free),
      .ring_stale_o   (ring_stale),
      .irq_count_o    (irq_count)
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

  // Port events and the request's place in the address map.
  logic                 granted;
  logic                 ring_write;
  logic                 payload_write;
  logic                 header_write;
  logic                 producer_write;
  logic [   WIDX_W-1:0] word_index;
  logic [SLOT_HI_W-1:0] slot_hi;

  assign granted        = mem_req.req && mem_rsp_i.gnt;
  assign word_index     = mem_req.addr[WIDX_W-1:0];
  assign ring_write     = mem_req.req && mem_req.we && mem_req.addr != PRODUCER_ADDR;
  assign payload_write  = ring_write && 32'(word_index) >= HEADER_WORDS;
  assign header_write   = ring_write && 32'(word_index) < HEADER_WORDS;
  assign producer_write = mem_req.req && mem_req.we && mem_req.addr == PRODUCER_ADDR;

  // Blocks exposed (producer writes granted), the consumer index last read, the words of the
  // open block granted so far, the read outstanding, last cycle's offer and interrupt.
  logic [         31:0] exposed_q;
  logic [         31:0] consumer_q;
  logic [     WIDX_W:0] payload_q;
  logic [          3:0] header_q;
  logic                 read_out_q;
  logic                 expose_granted_q;
  logic                 irq_q;
  logic                 offer_held_q;
  logic [         31:0] offer_word_q;
  logic                 offer_first_q;
  logic [REC_LEN_W-1:0] offer_len_q;

  assign slot_hi = RING_HI + SLOT_HI_W'(exposed_q[0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exposed_q        <= '0;
      consumer_q       <= '0;
      payload_q        <= '0;
      header_q         <= '0;
      read_out_q       <= 1'b0;
      expose_granted_q <= 1'b0;
      irq_q            <= 1'b0;
      offer_held_q     <= 1'b0;
      offer_word_q     <= '0;
      offer_first_q    <= 1'b0;
      offer_len_q      <= '0;
    end else begin
      if (granted && producer_write) begin
        exposed_q <= exposed_q + 32'd1;
        payload_q <= '0;
        header_q  <= '0;
      end else if (granted && payload_write) begin
        payload_q <= payload_q + (WIDX_W + 1)'(1);
      end else if (granted && header_write) begin
        header_q <= header_q + 4'd1;
      end
      if (mem_rsp_i.rvalid) begin
        consumer_q <= mem_rsp_i.rdata;
        read_out_q <= 1'b0;
      end else if (granted && !mem_req.we) begin
        read_out_q <= 1'b1;
      end
      expose_granted_q <= granted && producer_write;
      irq_q            <= block_irq;
      offer_held_q     <= rec_valid_i && !rec_ready;
      offer_word_q     <= rec_word_i;
      offer_first_q    <= rec_first_i;
      offer_len_q      <= rec_len_i;
    end
  end

  // Environment: the source holds an offered word, unchanged, until it is taken, and gives a
  // record's length 1..max_record_words with its first word; read data comes only for a read
  // granted in an earlier cycle and not yet answered.
  always_comb begin
    if (rst_ni) begin
      if (offer_held_q) begin
        assume (rec_valid_i && rec_word_i == offer_word_q && rec_first_i == offer_first_q &&
                rec_len_i == offer_len_q);
      end
      if (rec_valid_i && rec_first_i) begin
        assume (rec_len_i != '0 && 32'(rec_len_i) <= MAX_RECORD_WORDS);
      end
      if (!read_out_q) begin
        assume (!mem_rsp_i.rvalid);
      end
    end
  end

  // Words of the open block loaded into the request register but not yet granted.
  logic pend_payload;
  logic pend_header;
  logic block_open;
  assign pend_payload = mem_req.req && req_payload;
  assign pend_header  = mem_req.req && mem_req.we && !req_payload && !req_expose;
  assign block_open   = state >= S_PAYLOAD && state <= S_EXPOSE_WAIT;

  always_comb begin
    if (rst_ni) begin
      // Properties. The only read is of the consumer index; every write is to the producer
      // index or to the slot of the block being written, P mod ring_blocks.
      assert (!(mem_req.req && !mem_req.we && mem_req.addr != CONSUMER_ADDR));
      assert (!(ring_write && mem_req.addr[MEM_ADDR_W-1:WIDX_W] != slot_hi));
      // Payload words in address order before any header word; header words in order after
      // the last payload word; the producer index only after all 1024 words were granted.
      assert (!(payload_write && (header_q != '0 ||
                                  32'(word_index) != HEADER_WORDS + 32'(payload_q))));
      assert (!(header_write && (payload_q != PAYLOAD_ALL || 4'(word_index) != header_q)));
      assert (!(producer_write && (payload_q != PAYLOAD_ALL || header_q != HEADER_ALL)));
      // A block opens only on a free slot: its first word is presented only while fewer than
      // ring_blocks blocks are exposed and not consumed, by the last consumer index read.
      assert (!(payload_write && payload_q == '0 && exposed_q - consumer_q >= 32'(RING_BLOCKS)));
      // The exposure pulse and the interrupt follow the granted producer-index write.
      assert (block_exposed == expose_granted_q);
      assert (!(block_irq && !irq_q && !block_exposed));

      // Helper invariants: the writer's indices against the port counts, its ring check, and
      // its word index against the words granted and pending, per state.
      assert (state <= S_EXPOSE_WAIT);
      assert (prod_next == prod + 32'd1);
      assert (prod + 32'(block_exposed) == exposed_q);
      assert (cons == consumer_q);
      assert (ring_stale || slot_free == (prod - cons < 32'(RING_BLOCKS)));
      assert (block_irq == (irq_count != '0));
      assert (!block_open ||
              (!block_exposed && !read_out_q && slot_hi_reg == slot_hi &&
               exposed_q - consumer_q < 32'(RING_BLOCKS)));
      assert (block_open || (payload_q == '0 && header_q == '0));
      assert (!(mem_req.req && !mem_req.we) || (state == S_POLL_RESP && !read_out_q));
      assert (!read_out_q || (state == S_POLL_RESP && !mem_req.req));
      assert (!(mem_req.req && mem_req.we) || block_open);
      assert (!(mem_req.req && req_expose) || (state == S_EXPOSE_WAIT && producer_write));
      assert (!(mem_req.req && mem_req.we && !req_expose) ||
              mem_req.addr[MEM_ADDR_W-1:WIDX_W] == slot_hi_reg);
      assert (!(pend_payload || pend_header) || mem_req.addr[WIDX_W-1:0] == widx - WIDX_W'(1));
      if (state == S_PAYLOAD || state == S_PAD) begin
        assert (header_q == '0 && !pend_header && widx >= WIDX_W'(HEADER_WORDS) &&
                (WIDX_W + 1)'(widx) == (WIDX_W + 1)'(HEADER_WORDS) + payload_q +
                (WIDX_W + 1)'(pend_payload));
      end
      if (state == S_HEADER) begin
        assert (payload_q + (WIDX_W + 1)'(pend_payload) == PAYLOAD_ALL &&
                4'(widx) == header_q + 4'(pend_header) && widx < WIDX_W'(HEADER_WORDS) &&
                (!pend_payload || (header_q == '0 && widx == '0)));
      end
      if (state == S_EXPOSE) begin
        assert (payload_q == PAYLOAD_ALL && !pend_payload &&
                header_q + 4'(pend_header) == HEADER_ALL);
      end
      if (state == S_EXPOSE_WAIT) begin
        assert (payload_q == PAYLOAD_ALL && header_q == HEADER_ALL && mem_req.req && req_expose);
      end
    end
  end

endmodule

`default_nettype wire
