// cedar_tsync: timestamp synchronizer to the spacecraft time pulse. Latches the local time of
// each active edge, checks it against the expected period, locks to it, replaces missing
// pulses, keeps mission time {seconds, fraction} and writes one time-correlation record per
// pulse into its own ring of blocks.
module cedar_tsync #(
    parameter cedar_tsync_pkg::tsync_cfg_t CFG       = cedar_tsync_pkg::TSYNC_CFG_DEFAULT,
    parameter type                         req_t     = cedar_pkg::mem_req_t,
    parameter type                         rsp_t     = cedar_pkg::mem_rsp_t,
    parameter type                         reg_req_t = cedar_pkg::reg_req_t,
    parameter type                         reg_rsp_t = cedar_pkg::reg_rsp_t
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           time_pulse_i,
    input  logic                           sample_strobe_i,
    input  reg_req_t                       reg_req_i,
    output reg_rsp_t                       reg_rsp_o,
    output req_t                           mem_req_o,
    input  rsp_t                           mem_rsp_i,
    output logic                           irq_o,
    output cedar_tsync_pkg::mission_time_t mission_time_o
);

  import cedar_tsync_pkg::*;

  localparam cedar_pkg::writer_cfg_t WCFG = tsync_writer_cfg(CFG);
  localparam int unsigned SUB_BITS = int'(CFG.fraction_sub_bits);
  localparam logic [31:0] STEP_RESET = step_of(CFG.expected_period, CFG.fraction_sub_bits);
  localparam logic [31:0] EXPECTED_MIN = expected_min(CFG.fraction_sub_bits);

  if (CFG.filter_width == '0) begin : gen_width_check
    $error("cedar_tsync: CFG.filter_width must be 1..65535");
  end
  if (SUB_BITS < SUB_BITS_MIN || SUB_BITS > SUB_BITS_MAX) begin : gen_sub_bits_check
    $error("cedar_tsync: CFG.fraction_sub_bits must be 8..26");
  end
  if (CFG.expected_period < EXPECTED_MIN || CFG.expected_period > EXPECTED_MAX)
  begin : gen_expected_check
    $error("cedar_tsync: CFG.expected_period must be 2^(F+1) .. 2^32 - 2^24");
  end
  if (CFG.tolerance >= tolerance_limit(CFG.fraction_sub_bits)) begin : gen_tolerance_check
    $error("cedar_tsync: CFG.tolerance must be below 2^24 and below 2^(F-1)");
  end
  if (CFG.lock_count == '0 || CFG.loss_count == '0) begin : gen_counts_check
    $error("cedar_tsync: CFG.lock_count and CFG.loss_count must be 1..255");
  end

  logic rst_sync_n;

  cedar_reset_sync u_reset_sync (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .rst_sync_no(rst_sync_n)
  );

  // ---------------------------------------------------------------------------------------
  // Time base, pin and filter
  // ---------------------------------------------------------------------------------------
  local_time_t                         local_time;
  cedar_pkg::timestamp_t               timestamp;
  logic                                falling;
  logic                                pulse_irq_en;
  logic                  [WIDTH_W-1:0] width_m1;
  logic                                restart;
  logic                                run_start;
  logic                                run_active;
  logic                                edge_event;
  logic                                glitch;

  cedar_tsync_timebase u_timebase (
      .clk_i       (clk_i),
      .rst_ni      (rst_sync_n),
      .strobe_i    (sample_strobe_i),
      .local_time_o(local_time),
      .timestamp_o (timestamp)
  );

  // verilator lint_off PINCONNECTEMPTY  // the filtered level is for benches only
  cedar_tsync_filter u_filter (
      .clk_i       (clk_i),
      .rst_ni      (rst_sync_n),
      .pulse_i     (time_pulse_i),
      .falling_i   (falling),
      .width_m1_i  (width_m1),
      .restart_i   (restart),
      .run_start_o (run_start),
      .run_active_o(run_active),
      .edge_o      (edge_event),
      .glitch_o    (glitch),
      .level_o     ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // ---------------------------------------------------------------------------------------
  // Edge timing and lock
  // ---------------------------------------------------------------------------------------
  window_t                  window_setting;
  window_t                  window_in_use;
  logic                     ev_ready;
  logic                     ev_in_window;
  logic         [     31:0] ev_period;
  local_time_t              ev_time;
  logic                     ref_valid;
  logic                     overdue;
  logic                     defer;
  local_time_t              expected_time;
  logic                     edge_lost;
  logic                     ev_take;
  logic         [RUN_W-1:0] lock_count;
  logic         [RUN_W-1:0] loss_count;
  logic                     resync;
  logic                     pe_valid;
  pulse_event_t             pulse_event;
  lock_state_e              state;
  logic                     holdover;
  logic         [RUN_W-1:0] good_run;
  logic         [RUN_W-1:0] misses;

  cedar_tsync_edge_timing u_edge_timing (
      .clk_i          (clk_i),
      .rst_ni         (rst_sync_n),
      .local_time_i   (local_time),
      .run_start_i    (run_start),
      .run_active_i   (run_active),
      .edge_i         (edge_event),
      .window_i       (window_setting),
      .ev_take_i      (ev_take),
      .pe_valid_i     (pe_valid),
      .pe_class_i     (pulse_event.class_id),
      .pe_run_time_i  (pulse_event.run_time),
      .ev_ready_o     (ev_ready),
      .ev_in_window_o (ev_in_window),
      .ev_period_o    (ev_period),
      .ev_time_o      (ev_time),
      .ref_valid_o    (ref_valid),
      .overdue_o      (overdue),
      .defer_o        (defer),
      .window_o       (window_in_use),
      .expected_time_o(expected_time),
      .edge_lost_o    (edge_lost)
  );

  cedar_tsync_lock u_lock (
      .clk_i          (clk_i),
      .rst_ni         (rst_sync_n),
      .ev_ready_i     (ev_ready),
      .ev_in_window_i (ev_in_window),
      .ev_period_i    (ev_period),
      .ev_time_i      (ev_time),
      .ref_valid_i    (ref_valid),
      .overdue_i      (overdue),
      .defer_i        (defer),
      .window_i       (window_in_use),
      .expected_time_i(expected_time),
      .ev_take_o      (ev_take),
      .lock_count_i   (lock_count),
      .loss_count_i   (loss_count),
      .resync_i       (resync),
      .pe_valid_o     (pe_valid),
      .pe_o           (pulse_event),
      .state_o        (state),
      .holdover_o     (holdover),
      .good_run_o     (good_run),
      .misses_o       (misses)
  );

  // ---------------------------------------------------------------------------------------
  // Mission time and records
  // ---------------------------------------------------------------------------------------
  logic          [31:0] seconds_next;
  logic                 load_pending;
  logic                 load_taken;
  logic          [31:0] seconds;
  logic                 loaded;
  logic          [31:0] step;
  mission_time_t        mission_time;

  cedar_tsync_mission_time #(
      .SUB_BITS  (SUB_BITS),
      .STEP_RESET(STEP_RESET)
  ) u_mission_time (
      .clk_i         (clk_i),
      .rst_ni        (rst_sync_n),
      .pe_valid_i    (pe_valid),
      .pe_class_i    (pulse_event.class_id),
      .pe_period_i   (pulse_event.period),
      .seconds_next_i(seconds_next),
      .load_pending_i(load_pending),
      .load_taken_o  (load_taken),
      .seconds_o     (seconds),
      .loaded_o      (loaded),
      .step_o        (step),
      .mission_time_o(mission_time)
  );

  pulse_info_t                                        last_pulse;
  logic                                               record_drop;
  logic                                               flush_req;
  logic                                               flush;
  logic                                               flush_done;
  logic                                               flush_pend;
  logic                                               rec_valid;
  logic                  [                      31:0] rec_word;
  logic                                               rec_first;
  logic                  [  cedar_pkg::REC_LEN_W-1:0] rec_len;
  cedar_pkg::timestamp_t                              rec_ts;
  logic                  [cedar_pkg::GAP_COUNT_W-1:0] rec_drops;
  logic                                               rec_ready;

  cedar_tsync_record u_record (
      .clk_i       (clk_i),
      .rst_ni      (rst_sync_n),
      .pe_valid_i  (pe_valid),
      .pe_i        (pulse_event),
      .seconds_i   (seconds),
      .loaded_i    (loaded),
      .last_o      (last_pulse),
      .drop_o      (record_drop),
      .flush_req_i (flush_req),
      .flush_o     (flush),
      .flush_done_i(flush_done),
      .flush_pend_o(flush_pend),
      .rec_valid_o (rec_valid),
      .rec_word_o  (rec_word),
      .rec_first_o (rec_first),
      .rec_len_o   (rec_len),
      .rec_ts_o    (rec_ts),
      .rec_drops_o (rec_drops),
      .rec_ready_i (rec_ready)
  );

  logic ring_full;
  logic block_exposed;
  logic block_irq;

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
      .timestamp_i    (timestamp),
      .strobe_i       (sample_strobe_i),
      .stream_start_i (1'b0),
      .stream_blocks_i(32'd0),
      .flush_req_i    (flush),
      .flush_done_o   (flush_done),
      .streaming_o    (),
      .ring_full_o    (ring_full),
      .block_exposed_o(block_exposed),
      .block_irq_o    (block_irq),
      .mem_req_o      (mem_req_o),
      .mem_rsp_i      (mem_rsp_i)
  );
  // verilator lint_on PINCONNECTEMPTY

  cedar_tsync_regs #(
      .CFG      (CFG),
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_regs (
      .clk_i         (clk_i),
      .rst_ni        (rst_sync_n),
      .reg_req_i     (reg_req_i),
      .reg_rsp_o     (reg_rsp_o),
      .falling_o     (falling),
      .pulse_irq_o   (pulse_irq_en),
      .width_m1_o    (width_m1),
      .restart_o     (restart),
      .window_o      (window_setting),
      .lock_count_o  (lock_count),
      .loss_count_o  (loss_count),
      .seconds_next_o(seconds_next),
      .load_pending_o(load_pending),
      .load_taken_i  (load_taken),
      .flush_o       (flush_req),
      .resync_o      (resync),
      .state_i       (state),
      .holdover_i    (holdover),
      .ref_valid_i   (ref_valid),
      .ring_full_i   (ring_full),
      .flush_pend_i  (flush_pend),
      .good_run_i    (good_run),
      .misses_i      (misses),
      .last_i        (last_pulse),
      .mission_time_i(mission_time),
      .step_i        (step),
      .good_i        (pe_valid && pulse_event.class_id == CLASS_GOOD),
      .early_i       (pe_valid && pulse_event.class_id == CLASS_EARLY),
      .missing_i     (pe_valid && pulse_event.class_id == CLASS_MISSING),
      .glitch_i      (glitch || edge_lost),
      .drop_i        (record_drop),
      .block_i       (block_exposed)
  );

  // ---------------------------------------------------------------------------------------
  // Interrupt: block exposed, or a pulse event when enabled
  // ---------------------------------------------------------------------------------------
  logic [7:0] pulse_irq_count_q;
  logic       irq_q;

  always_ff @(posedge clk_i or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      pulse_irq_count_q <= '0;
      irq_q             <= 1'b0;
    end else begin
      irq_q <= block_irq || (pulse_irq_count_q != '0);
      if (pe_valid && pulse_irq_en) begin
        pulse_irq_count_q <= CFG.irq_pulse_cycles;
      end else if (pulse_irq_count_q != '0) begin
        pulse_irq_count_q <= pulse_irq_count_q - 8'd1;
      end
    end
  end

  assign irq_o          = irq_q;
  assign mission_time_o = mission_time;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  // One record at a time on the word stream, each exactly four words long (a shadow count
  // kept only for these checks).
  logic [1:0] chk_word_q;
  always_ff @(posedge clk_i or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      chk_word_q <= '0;
    end else if (rec_valid && rec_ready) begin
      chk_word_q <= chk_word_q + 2'd1;
    end
  end
  assert property (@(posedge clk_i) disable iff (!rst_sync_n)
                   rec_valid |-> rec_first == (chk_word_q == '0))
  else $error("cedar_tsync: word stream record boundary out of place");
  assert property (@(posedge clk_i) disable iff (!rst_sync_n) !$isunknown(pe_valid))
  else $error("cedar_tsync: unknown pulse event");
  // Every pulse but an early one becomes the reference, so a window is always open after it.
  assert property (@(posedge clk_i) disable iff (!rst_sync_n)
                   pe_valid && pulse_event.class_id != CLASS_EARLY |=> ref_valid && !overdue)
  else $error("cedar_tsync: pulse event did not open a new window");
  // The interrupt follows a block exposure or an enabled pulse event.
  assert property (@(posedge clk_i) disable iff (!rst_sync_n) $rose(
      irq_o
  ) |-> $past(
      block_irq || pulse_irq_count_q != '0
  ))
  else $error("cedar_tsync: interrupt without a cause");

endmodule
