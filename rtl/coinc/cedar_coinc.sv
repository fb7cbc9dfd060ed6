// cedar_coinc: coincidence trigger. Leading-edge discriminators and hit gates on every
// channel, four multiplicity terms with veto and prescale, trigger_o at a fixed latency of two
// sample periods, one coincidence record per trigger into its own ring of blocks, and hit and
// trigger counters latched together at the end of each rate gate.
module cedar_coinc #(
    parameter  cedar_coinc_pkg::coinc_cfg_t CFG       = cedar_coinc_pkg::COINC_CFG_DEFAULT,
    parameter  type                         req_t     = cedar_pkg::mem_req_t,
    parameter  type                         rsp_t     = cedar_pkg::mem_rsp_t,
    parameter  type                         reg_req_t = cedar_pkg::reg_req_t,
    parameter  type                         reg_rsp_t = cedar_pkg::reg_rsp_t,
    localparam int unsigned                 BUS_W     = int'(CFG.channels) * cedar_pkg::SAMPLE_W
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   sample_strobe_i,
    input  logic     [                  BUS_W-1:0] sample_i,
    input  reg_req_t                               reg_req_i,
    output reg_rsp_t                               reg_rsp_o,
    output req_t                                   mem_req_o,
    input  rsp_t                                   mem_rsp_i,
    output logic                                   irq_o,
    output logic                                   trigger_o,
    output logic     [cedar_coinc_pkg::TERM_W-1:0] trigger_term_o
);

  import cedar_coinc_pkg::*;

  localparam int unsigned CHANNELS = int'(CFG.channels);
  localparam cedar_pkg::writer_cfg_t WCFG = coinc_writer_cfg(CFG);

  if (CHANNELS < 1 || CHANNELS > MAX_CHANNELS) begin : gen_channels_check
    $error("cedar_coinc: CFG.channels must be 1..16");
  end

  logic rst_sync_n;

  cedar_reset_sync u_reset_sync (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rst_sync_no(rst_sync_n)
  );

  // ---------------------------------------------------------------------------------------
  // Registers, capture
  // ---------------------------------------------------------------------------------------
  logic                                   gate_start;
  disc_set_t                              disc         [CHANNELS];
  logic                  [GATE_CNT_W-1:0] gate_left    [CHANNELS];
  term_set_t                              terms        [   TERMS];
  logic                                   flush;
  logic                                   ring_full;
  logic                                   flush_busy;
  logic                                   fifo_empty;
  logic                  [   COUNT_W-1:0] hits_latched [CHANNELS];
  logic                  [   COUNT_W-1:0] term_count   [   TERMS];
  logic                  [   COUNT_W-1:0] gate_seq;
  logic                  [   COUNT_W-1:0] gate_periods;
  logic                  [   COUNT_W-1:0] triggers;
  logic                  [   COUNT_W-1:0] dropped;
  logic                  [   COUNT_W-1:0] blocks;
  logic                  [     BUS_W-1:0] samples;
  period_t                                period0;
  cedar_pkg::timestamp_t                  next_ts;

  cedar_coinc_regs #(
      .CFG      (CFG),
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_regs (
      .clk_i         (clk_i),
      .rst_ni        (rst_sync_n),
      .reg_req_i     (reg_req_i),
      .reg_rsp_o     (reg_rsp_o),
      .strobe_i      (sample_strobe_i),
      .gate_start_o  (gate_start),
      .disc_o        (disc),
      .gate_left_o   (gate_left),
      .terms_o       (terms),
      .flush_o       (flush),
      .ring_full_i   (ring_full),
      .flush_busy_i  (flush_busy),
      .empty_i       (fifo_empty),
      .hits_i        (hits_latched),
      .term_count_i  (term_count),
      .gate_seq_i    (gate_seq),
      .gate_periods_i(gate_periods),
      .triggers_i    (triggers),
      .dropped_i     (dropped),
      .blocks_i      (blocks)
  );

  cedar_coinc_capture #(
      .CFG(CFG)
  ) u_capture (
      .clk_i       (clk_i),
      .rst_ni      (rst_sync_n),
      .strobe_i    (sample_strobe_i),
      .sample_i    (sample_i),
      .gate_start_i(gate_start),
      .samples_o   (samples),
      .period_o    (period0),
      .next_ts_o   (next_ts)
  );

  // ---------------------------------------------------------------------------------------
  // Pipeline: discriminators, gates, terms
  // ---------------------------------------------------------------------------------------
  period_t    period1;
  chan_mask_t hits1;
  period_t    period2;
  chan_mask_t hits2;
  chan_mask_t gated2;
  period_t    period4;
  chan_mask_t hits4;
  chan_mask_t gated4;
  term_mask_t fired4;
  term_mask_t triggered4;

  cedar_coinc_disc #(
      .CFG(CFG)
  ) u_disc (
      .clk_i    (clk_i),
      .rst_ni   (rst_sync_n),
      .period_i (period0),
      .samples_i(samples),
      .disc_i   (disc),
      .period_o (period1),
      .hits_o   (hits1)
  );

  cedar_coinc_gates #(
      .CFG(CFG)
  ) u_gates (
      .clk_i      (clk_i),
      .rst_ni     (rst_sync_n),
      .period_i   (period1),
      .hits_i     (hits1),
      .gate_left_i(gate_left),
      .period_o   (period2),
      .hits_o     (hits2),
      .gated_o    (gated2)
  );

  cedar_coinc_terms u_terms (
      .clk_i      (clk_i),
      .rst_ni     (rst_sync_n),
      .period_i   (period2),
      .hits_i     (hits2),
      .gated_i    (gated2),
      .terms_i    (terms),
      .period_o   (period4),
      .hits_o     (hits4),
      .gated_o    (gated4),
      .fired_o    (fired4),
      .triggered_o(triggered4)
  );

  // ---------------------------------------------------------------------------------------
  // Stage 5: trigger output, records, counters
  // ---------------------------------------------------------------------------------------
  logic                                               drop;
  logic                                               flush_req;
  logic                                               flush_done;
  logic                                               block_exposed;
  logic                                               rec_valid;
  logic                  [                      31:0] rec_word;
  logic                                               rec_first;
  logic                  [  cedar_pkg::REC_LEN_W-1:0] rec_len;
  cedar_pkg::timestamp_t                              rec_ts;
  logic                  [cedar_pkg::GAP_COUNT_W-1:0] rec_drops;
  logic                                               rec_ready;

  cedar_coinc_record #(
      .CFG(CFG)
  ) u_record (
      .clk_i         (clk_i),
      .rst_ni        (rst_sync_n),
      .period_i      (period4),
      .hits_i        (hits4),
      .gated_i       (gated4),
      .fired_i       (fired4),
      .triggered_i   (triggered4),
      .trigger_o     (trigger_o),
      .trigger_term_o(trigger_term_o),
      .drop_o        (drop),
      .flush_i       (flush),
      .flush_req_o   (flush_req),
      .flush_done_i  (flush_done),
      .flush_busy_o  (flush_busy),
      .empty_o       (fifo_empty),
      .rec_valid_o   (rec_valid),
      .rec_word_o    (rec_word),
      .rec_first_o   (rec_first),
      .rec_len_o     (rec_len),
      .rec_ts_o      (rec_ts),
      .rec_drops_o   (rec_drops),
      .rec_ready_i   (rec_ready)
  );

  cedar_coinc_rate #(
      .CFG(CFG)
  ) u_rate (
      .clk_i         (clk_i),
      .rst_ni        (rst_sync_n),
      .period_i      (period4),
      .hits_i        (hits4),
      .triggered_i   (triggered4),
      .drop_i        (drop),
      .block_i       (block_exposed),
      .hits_o        (hits_latched),
      .term_count_o  (term_count),
      .gate_seq_o    (gate_seq),
      .gate_periods_o(gate_periods),
      .triggers_o    (triggers),
      .dropped_o     (dropped),
      .blocks_o      (blocks)
  );

  // verilator lint_off PINCONNECTEMPTY  // no stream mode
  cedar_block_writer #(
      .WCFG (WCFG),
      .req_t(req_t),
      .rsp_t(rsp_t)
  ) u_writer (
      .clk_i          (clk_i),
      .rst_ni         (rst_sync_n),
      .rec_valid_i    (rec_valid),
      .rec_word_i     (rec_word),
      .rec_first_i    (rec_first),
      .rec_len_i      (rec_len),
      .rec_ts_i       (rec_ts),
      .rec_drops_i    (rec_drops),
      .rec_ready_o    (rec_ready),
      .timestamp_i    (next_ts),
      .strobe_i       (sample_strobe_i),
      .stream_start_i (1'b0),
      .stream_blocks_i(32'd0),
      .flush_req_i    (flush_req),
      .flush_done_o   (flush_done),
      .streaming_o    (),
      .ring_full_o    (ring_full),
      .block_exposed_o(block_exposed),
      .block_irq_o    (irq_o),
      .mem_req_o      (mem_req_o),
      .mem_rsp_i      (mem_rsp_i)
  );
  // verilator lint_on PINCONNECTEMPTY

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  // The fixed latency: trigger_o rises exactly TRIGGER_RISE_CYCLES after the capture edge of
  // the period that triggered, seen here as the capture token TRIGGER_RISE_CYCLES - 1 cycles
  // before the stage 4 token; the stage tokens are one cycle apart.
  assert property (@(posedge clk_i) disable iff (!rst_sync_n)
                   period0.valid |-> ##(TRIGGER_RISE_CYCLES - 1) period4.valid)
  else $error("cedar_coinc: pipeline depth differs from the stated latency");
  assert property (@(posedge clk_i) disable iff (!rst_sync_n)
                   period0.valid |-> ##(TRIGGER_RISE_CYCLES - 1) period4.ts == $past(
      period0.ts, TRIGGER_RISE_CYCLES - 1
  ))
  else $error("cedar_coinc: period token lost its timestamp in the pipeline");
  logic chk_trigger_q;
  logic chk_rise;
  always_ff @(posedge clk_i or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      chk_trigger_q <= 1'b0;
    end else begin
      chk_trigger_q <= trigger_o;
    end
  end
  assign chk_rise = trigger_o && !chk_trigger_q;
  assert property (@(posedge clk_i) disable iff (!rst_sync_n) chk_rise |-> $past(
      period0.valid, TRIGGER_RISE_CYCLES
  ))
  else $error("cedar_coinc: trigger_o not at the stated latency");
  // Seen at capture edges, a trigger is high at the capture edge TRIGGER_LATENCY_PERIODS
  // after its set's capture edge.
  assert property (@(posedge clk_i) disable iff (!rst_sync_n)
                   chk_rise |-> ##(TRIGGER_HIGH_CYCLES * TRIGGER_LATENCY_PERIODS -
                                   TRIGGER_RISE_CYCLES - 1) sample_strobe_i && trigger_o)
  else $error("cedar_coinc: trigger_o not high at the stated capture edge");
  // One record at a time on the word stream, each exactly three words.
  logic [cedar_pkg::REC_LEN_W-1:0] chk_left_q;
  always_ff @(posedge clk_i or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      chk_left_q <= '0;
    end else if (rec_valid && rec_ready) begin
      chk_left_q <= rec_first ? rec_len - cedar_pkg::REC_LEN_W'(1) :
          chk_left_q - cedar_pkg::REC_LEN_W'(1);
    end
  end
  assert property (@(posedge clk_i) disable iff (!rst_sync_n)
                   rec_valid |-> rec_first == (chk_left_q == '0))
  else $error("cedar_coinc: word stream record boundary out of place");

endmodule
