// cedar_wave: waveform-window capture. Keeps every channel's raw samples in two 256-row
// history rings and, on an external, software or self trigger, writes one trace record per
// selected channel of the window around the trigger row into its own ring of blocks.
module cedar_wave #(
    parameter  cedar_wave_pkg::wave_cfg_t CFG       = cedar_wave_pkg::WAVE_CFG_DEFAULT,
    parameter  type                       req_t     = cedar_pkg::mem_req_t,
    parameter  type                       rsp_t     = cedar_pkg::mem_rsp_t,
    parameter  type                       reg_req_t = cedar_pkg::reg_req_t,
    parameter  type                       reg_rsp_t = cedar_pkg::reg_rsp_t,
    localparam int unsigned               ROW_W     = int'(CFG.channels) * cedar_pkg::SAMPLE_W
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 sample_strobe_i,
    input  logic     [ROW_W-1:0] sample_i,
    input  logic                 trigger_i,
    input  reg_req_t             reg_req_i,
    output reg_rsp_t             reg_rsp_o,
    output req_t                 mem_req_o,
    input  rsp_t                 mem_rsp_i,
    output logic                 irq_o
);

  import cedar_wave_pkg::*;

  localparam int unsigned CHANNELS = int'(CFG.channels);
  localparam cedar_pkg::writer_cfg_t WCFG = wave_writer_cfg(CFG);

  if (CHANNELS < 1 || CHANNELS > cedar_pkg::MAX_CHANNELS) begin : gen_channels_check
    $error("cedar_wave: CFG.channels must be 1..16");
  end

  logic rst_sync_n;

  cedar_reset_sync u_reset_sync (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rst_sync_no(rst_sync_n)
  );

  // ---------------------------------------------------------------------------------------
  // Capture, self-trigger, registers
  // ---------------------------------------------------------------------------------------
  settings_t                            settings;
  settings_t                            row_settings;
  self_level_t                          levels       [CHANNELS];
  logic                                 sw_trig;
  logic                                 flush_req;
  logic                  [   ROW_W-1:0] row;
  cedar_pkg::timestamp_t                row_ts;
  cedar_pkg::timestamp_t                ext_ts;
  cedar_pkg::timestamp_t                next_ts;
  logic                                 ext_trig;
  logic                                 cycle1;
  logic                                 cycle2;
  logic                                 cycle3;
  logic                  [CHANNELS-1:0] self_fire;

  cedar_wave_capture #(
      .CFG(CFG)
  ) u_capture (
      .clk_i     (clk_i),
      .rst_ni    (rst_sync_n),
      .strobe_i  (sample_strobe_i),
      .sample_i  (sample_i),
      .trigger_i (trigger_i),
      .settings_i(settings),
      .row_o     (row),
      .row_ts_o  (row_ts),
      .ext_o     (ext_trig),
      .settings_o(row_settings),
      .cycle1_o  (cycle1),
      .cycle2_o  (cycle2),
      .cycle3_o  (cycle3),
      .ext_ts_o  (ext_ts),
      .next_ts_o (next_ts)
  );

  cedar_wave_self_trig #(
      .CFG(CFG)
  ) u_self_trig (
      .clk_i   (clk_i),
      .rst_ni  (rst_sync_n),
      .cycle1_i(cycle1),
      .row_i   (row),
      .levels_i(levels),
      .fire_o  (self_fire)
  );

  // ---------------------------------------------------------------------------------------
  // Ring control, rings, readout
  // ---------------------------------------------------------------------------------------
  logic                         wr_en;
  logic                         wr_ring;
  logic        [ROW_ADDR_W-1:0] wr_addr;
  logic                         rd_start;
  window_t                      rd_window;
  logic                         rd_ring;
  logic                         rd_done;
  logic                         rd_busy;
  logic                         rd_en;
  logic        [ROW_ADDR_W-1:0] rd_addr;
  logic        [     ROW_W-1:0] rd_data;
  ring_state_e                  ring_state[2];
  logic                         armed;
  logic                         accept;
  logic        [           1:0] lost;
  logic                         short_pre;
  logic                         dead;

  cedar_wave_ctrl #(
      .CFG(CFG)
  ) u_ctrl (
      .clk_i       (clk_i),
      .rst_ni      (rst_sync_n),
      .cycle1_i    (cycle1),
      .cycle2_i    (cycle2),
      .cycle3_i    (cycle3),
      .settings_i  (row_settings),
      .ext_i       (ext_trig),
      .self_fire_i (self_fire),
      .sw_trig_i   (sw_trig),
      .row_ts_i    (row_ts),
      .ext_ts_i    (ext_ts),
      .wr_en_o     (wr_en),
      .wr_ring_o   (wr_ring),
      .wr_addr_o   (wr_addr),
      .rd_start_o  (rd_start),
      .rd_window_o (rd_window),
      .rd_ring_o   (rd_ring),
      .rd_done_i   (rd_done),
      .ring_state_o(ring_state),
      .armed_o     (armed),
      .accept_o    (accept),
      .lost_o      (lost),
      .short_o     (short_pre),
      .dead_o      (dead)
  );

  cedar_wave_rings #(
      .CFG(CFG)
  ) u_rings (
      .clk_i    (clk_i),
      .rst_ni   (rst_sync_n),
      .wr_en_i  (wr_en),
      .wr_ring_i(wr_ring),
      .wr_addr_i(wr_addr),
      .wr_row_i (row),
      .rd_en_i  (rd_en),
      .rd_ring_i(rd_ring),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_data)
  );

  logic      [$clog2(int'(CFG.fifo_words) + 1)-1:0] fifo_free;
  logic                                             fifo_empty;
  logic                                             info_room;
  logic                                             push_valid;
  logic      [                                31:0] push_word;
  logic                                             push_first;
  logic                                             info_push;
  rec_info_t                                        info;
  logic                                             ring_full;
  logic                                             flush;
  logic                                             flush_done;
  logic                                             flush_pend;
  logic                                             trace;
  logic                                             drop;

  cedar_wave_readout #(
      .CFG(CFG)
  ) u_readout (
      .clk_i       (clk_i),
      .rst_ni      (rst_sync_n),
      .start_i     (rd_start),
      .window_i    (rd_window),
      .done_o      (rd_done),
      .busy_o      (rd_busy),
      .rd_en_o     (rd_en),
      .rd_addr_o   (rd_addr),
      .rd_data_i   (rd_data),
      .fifo_free_i (fifo_free),
      .fifo_empty_i(fifo_empty),
      .info_room_i (info_room),
      .push_valid_o(push_valid),
      .push_word_o (push_word),
      .push_first_o(push_first),
      .info_push_o (info_push),
      .info_o      (info),
      .ring_full_i (ring_full),
      .flush_req_i (flush_req),
      .flush_o     (flush),
      .flush_done_i(flush_done),
      .flush_pend_o(flush_pend),
      .trace_o     (trace),
      .drop_o      (drop)
  );

  // ---------------------------------------------------------------------------------------
  // Word FIFO and block writer
  // ---------------------------------------------------------------------------------------
  logic                                             rec_valid;
  logic                  [                    31:0] rec_word;
  logic                                             rec_first;
  logic                  [cedar_pkg::REC_LEN_W-1:0] rec_len;
  cedar_pkg::timestamp_t                            rec_ts;
  logic                  [        DROP_COUNT_W-1:0] rec_drops;
  logic                                             rec_ready;
  logic                                             block_exposed;

  cedar_wave_fifo #(
      .CFG(CFG)
  ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_sync_n),
      .push_valid_i(push_valid),
      .push_word_i (push_word),
      .push_first_i(push_first),
      .info_push_i (info_push),
      .info_i      (info),
      .free_o      (fifo_free),
      .empty_o     (fifo_empty),
      .info_room_o (info_room),
      .rec_valid_o (rec_valid),
      .rec_word_o  (rec_word),
      .rec_first_o (rec_first),
      .rec_len_o   (rec_len),
      .rec_ts_o    (rec_ts),
      .rec_drops_o (rec_drops),
      .rec_ready_i (rec_ready)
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
      .flush_req_i    (flush),
      .flush_done_o   (flush_done),
      .streaming_o    (),
      .ring_full_o    (ring_full),
      .block_exposed_o(block_exposed),
      .block_irq_o    (irq_o),
      .mem_req_o      (mem_req_o),
      .mem_rsp_i      (mem_rsp_i)
  );
  // verilator lint_on PINCONNECTEMPTY

  cedar_wave_regs #(
      .CFG      (CFG),
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_regs (
      .clk_i       (clk_i),
      .rst_ni      (rst_sync_n),
      .reg_req_i   (reg_req_i),
      .reg_rsp_o   (reg_rsp_o),
      .settings_o  (settings),
      .levels_o    (levels),
      .sw_trig_o   (sw_trig),
      .flush_o     (flush_req),
      .ring_state_i(ring_state),
      .armed_i     (armed),
      .rd_busy_i   (rd_busy),
      .ring_full_i (ring_full),
      .flush_pend_i(flush_pend),
      .accept_i    (accept),
      .lost_i      (lost),
      .short_i     (short_pre),
      .dead_i      (dead),
      .trace_i     (trace),
      .drop_i      (drop),
      .block_i     (block_exposed)
  );

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  // One record at a time on the word stream, each exactly rec_len words long (a shadow count
  // kept only for these checks).
  logic [cedar_pkg::REC_LEN_W-1:0] chk_stream_left_q;
  logic                            chk_rec_take;
  assign chk_rec_take = rec_valid && rec_ready;
  always_ff @(posedge clk_i or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      chk_stream_left_q <= '0;
    end else if (chk_rec_take) begin
      chk_stream_left_q <= rec_first ? rec_len - cedar_pkg::REC_LEN_W'(1) :
          chk_stream_left_q - cedar_pkg::REC_LEN_W'(1);
    end
  end
  assert property (@(posedge clk_i) disable iff (!rst_sync_n)
                   rec_valid |-> rec_first == (chk_stream_left_q == '0))
  else $error("cedar_wave: word stream record boundary out of place");
  assert property (@(posedge clk_i) disable iff (!rst_sync_n)
                   rec_valid && rec_first |-> rec_len > cedar_pkg::REC_LEN_W'(TRACE_HEADER_WORDS) &&
                   rec_len <= cedar_pkg::REC_LEN_W'(TRACE_MAX_WORDS))
  else $error("cedar_wave: record length out of range");
  // The readout reads only the ring being read, the row write goes only to the live ring.
  assert property (@(posedge clk_i) disable iff (!rst_sync_n)
                   rd_en |-> ring_state[rd_ring] == RING_READ)
  else $error("cedar_wave: read of a ring that is not being read");
  assert property (@(posedge clk_i) disable iff (!rst_sync_n)
                   wr_en |-> ring_state[wr_ring] == RING_LIVE)
  else $error("cedar_wave: row write into a ring that is not live");
  assert property (@(posedge clk_i) disable iff (!rst_sync_n) rd_done |-> rd_busy)
  else $error("cedar_wave: readout done while idle");

endmodule
