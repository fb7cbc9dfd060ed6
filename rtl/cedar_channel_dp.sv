// cedar_channel_dp: one shared channel datapath serving four channels by time division, one
// sample per cycle in slot order, never stalling. Baseline tracker, IIR sections 1 and 2 and
// peak detector, each a four-cycle C-slow ring, joined feed-forward; the shadow coefficient
// banks of the four channels and the switch that applies a write at a sample boundary.
module cedar_channel_dp #(
    parameter cedar_pkg::cfg_t CFG      = cedar_pkg::CFG_DEFAULT,
    parameter int unsigned     DP_INDEX = 0
) (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    // Input register, loaded by the sample capture.
    input  logic                                                in_valid_i,
    input  logic                                                in_tick_i,
    input  logic                  [      cedar_pkg::SLOT_W-1:0] in_slot_i,
    input  cedar_pkg::sample_t                                  in_sample_i,
    input  cedar_pkg::timestamp_t                               in_ts_i,
    input  logic                                                in_run_i,
    // Shadow-bank writes from the command controller.
    input  logic                                                bank_wr_valid_i,
    input  cedar_pkg::bank_wr_t                                 bank_wr_i,
    output logic                  [cedar_pkg::SLOTS_PER_DP-1:0] bank_busy_o,
    output logic                                                bank_applied_o,
    output logic                  [      cedar_pkg::SLOT_W-1:0] bank_applied_slot_o,
    output cedar_pkg::timestamp_t                               bank_applied_ts_o,
    // The sample leaving the last stage, and its record.
    output logic                                                out_tick_o,
    output logic                  [      cedar_pkg::SLOT_W-1:0] out_slot_o,
    output logic                                                out_valid_o,
    output logic                                                rec_valid_o,
    output cedar_pkg::record_t                                  rec_o
);

  localparam int unsigned SLOTS = cedar_pkg::SLOTS_PER_DP;
  localparam int unsigned SLOT_W = cedar_pkg::SLOT_W;
  localparam int unsigned FRAC_W = cedar_pkg::FRAC_W;
  localparam int unsigned DP_FIELD_W = cedar_pkg::CHANNEL_W - SLOT_W;
  localparam logic [FRAC_W-1:0] FRAC_ZERO = '0;
  // Baseline, IIR 1, IIR 2, peak detector.
  localparam int unsigned STAGES = 4;
  // Cycles from a sample on the input register to its result on out_* and rec_*.
  localparam int unsigned LATENCY = STAGES * cedar_pkg::STAGE_CYCLES;
  // Record flag bits the datapath may set; the gap flag is the record merge's.
  localparam logic [3:0] FLAGS_EMITTED = (4'(1) << cedar_pkg::FLAG_OVER_RANGE)
                                         | (4'(1) << cedar_pkg::FLAG_LONG_PULSE);

  // Slots that carry a channel below CFG.channels.
  function automatic logic [SLOTS-1:0] present_slots();
    logic [SLOTS-1:0] present = '0;
    for (int slot = 0; slot < int'(SLOTS); slot++) begin
      present[slot] = (int'(DP_INDEX) * int'(SLOTS) + slot) < int'(CFG.channels);
    end
    return present;
  endfunction
  localparam logic [SLOTS-1:0] SLOT_PRESENT = present_slots();

  if (int'(CFG.channels) < 1 || int'(CFG.channels) > cedar_pkg::MAX_CHANNELS) begin : gen_channels_check
    $error("cedar_channel_dp: CFG.channels must be 1..16");
  end
  if (DP_INDEX * SLOTS >= CFG.channels) begin : gen_index_check
    $error("cedar_channel_dp: DP_INDEX serves no channel below CFG.channels");
  end
  if (LATENCY > cedar_pkg::DP_LATENCY) begin : gen_latency_check
    $error("cedar_channel_dp: latency exceeds DP_LATENCY");
  end

  // -------------------------------------------------------------------------------------
  // Shadow banks, one per slot, and the switch.
  // -------------------------------------------------------------------------------------
  logic                  [   cedar_pkg::COEF_W-1:0] shadow_k1_q         [SLOTS];
  logic                  [   cedar_pkg::COEF_W-1:0] shadow_k2_q         [SLOTS];
  cedar_pkg::sample_t                               shadow_threshold_q  [SLOTS];
  logic                                             shadow_enable_q     [SLOTS];
  logic                                             shadow_negative_q   [SLOTS];
  logic                  [  cedar_pkg::SHIFT_W-1:0] shadow_shift_q      [SLOTS];
  cedar_pkg::sample_t                               shadow_guard_q      [SLOTS];
  logic                  [cedar_pkg::HOLDOFF_W-1:0] shadow_holdoff_q    [SLOTS];

  // A bank is pending from the accepted write until its switching sample enters, and busy
  // until that sample has left the last stage: every stage has copied the shadow by then.
  logic                  [               SLOTS-1:0] pending_q;
  logic                  [               SLOTS-1:0] busy_q;
  logic                                             bank_applied_q;
  logic                  [              SLOT_W-1:0] bank_applied_slot_q;
  cedar_pkg::timestamp_t                            bank_applied_ts_q;

  logic                  [              SLOT_W-1:0] wr_slot;
  logic                                             wr_accept;
  logic                                             apply;
  logic                                             over_range;

  // The peak detector's side-band output: the marked sample leaving the last stage.
  logic                                             peak_tick;
  logic                  [              SLOT_W-1:0] peak_slot;
  logic                                             peak_apply;

  assign wr_slot    = bank_wr_i.channel[SLOT_W-1:0];
  // A write while busy breaks the protocol; it is refused so no in-flight sample sees a mix.
  // A slot without a channel takes no write, so its bank stays at its reset value and
  // synthesis removes it. The reserved fields of the channel configuration are not stored.
  assign wr_accept  = bank_wr_valid_i && SLOT_PRESENT[wr_slot] && !busy_q[wr_slot];
  // The switching sample: the first of the channel on the input after the accepting edge.
  assign apply      = in_tick_i && pending_q[in_slot_i];
  // A raw code at either rail is over-range; it is processed as it is.
  assign over_range = (in_sample_i == '0) || (in_sample_i == cedar_pkg::SAMPLE_FULL_SCALE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        shadow_k1_q[slot]        <= cedar_pkg::COEF_RESET.k1;
        shadow_k2_q[slot]        <= cedar_pkg::COEF_RESET.k2;
        shadow_threshold_q[slot] <= cedar_pkg::COEF_RESET.threshold;
        shadow_enable_q[slot]    <= cedar_pkg::CHAN_CFG_RESET.enable;
        shadow_negative_q[slot]  <= cedar_pkg::CHAN_CFG_RESET.negative;
        shadow_shift_q[slot]     <= cedar_pkg::CHAN_CFG_RESET.shift;
        shadow_guard_q[slot]     <= cedar_pkg::CHAN_CFG_RESET.guard;
        shadow_holdoff_q[slot]   <= cedar_pkg::CHAN_CFG_RESET.holdoff;
      end
    end else if (wr_accept) begin
      if (bank_wr_i.bank == cedar_pkg::BANK_COEF) begin
        shadow_k1_q[wr_slot]        <= bank_wr_i.coef.k1;
        shadow_k2_q[wr_slot]        <= bank_wr_i.coef.k2;
        shadow_threshold_q[wr_slot] <= bank_wr_i.coef.threshold;
      end else begin
        shadow_enable_q[wr_slot]   <= bank_wr_i.cfg.enable;
        shadow_negative_q[wr_slot] <= bank_wr_i.cfg.negative;
        shadow_shift_q[wr_slot]    <= bank_wr_i.cfg.shift;
        shadow_guard_q[wr_slot]    <= bank_wr_i.cfg.guard;
        shadow_holdoff_q[wr_slot]  <= bank_wr_i.cfg.holdoff;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      busy_q    <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (wr_accept && wr_slot == SLOT_W'(slot)) begin
          pending_q[slot] <= 1'b1;
          busy_q[slot]    <= 1'b1;
        end else begin
          if (apply && in_slot_i == SLOT_W'(slot)) begin
            pending_q[slot] <= 1'b0;
          end
          if (peak_tick && peak_apply && peak_slot == SLOT_W'(slot)) begin
            busy_q[slot] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_applied_q      <= 1'b0;
      bank_applied_slot_q <= '0;
      bank_applied_ts_q   <= '0;
    end else begin
      bank_applied_q <= apply;
      if (apply) begin
        bank_applied_slot_q <= in_slot_i;
        bank_applied_ts_q   <= in_ts_i;
      end
    end
  end

  assign bank_busy_o         = busy_q;
  assign bank_applied_o      = bank_applied_q;
  assign bank_applied_slot_o = bank_applied_slot_q;
  assign bank_applied_ts_o   = bank_applied_ts_q;

  // -------------------------------------------------------------------------------------
  // Stages
  // -------------------------------------------------------------------------------------
  logic                                base_tick;
  logic                                base_valid;
  logic        [           SLOT_W-1:0] base_slot;
  logic                                base_run;
  logic                                base_over_range;
  logic                                base_apply;
  logic signed [cedar_pkg::DIFF_W-1:0] base_corrected;

  cedar_baseline #(
      .CFG(CFG)
  ) u_baseline (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .tick_i           (in_tick_i),
      .valid_i          (in_valid_i),
      .slot_i           (in_slot_i),
      .sample_i         (in_sample_i),
      .run_i            (in_run_i),
      .over_range_i     (over_range),
      .apply_i          (apply),
      .shadow_shift_i   (shadow_shift_q),
      .shadow_guard_i   (shadow_guard_q),
      .shadow_holdoff_i (shadow_holdoff_q),
      .shadow_negative_i(shadow_negative_q),
      .tick_o           (base_tick),
      .valid_o          (base_valid),
      .slot_o           (base_slot),
      .run_o            (base_run),
      .over_range_o     (base_over_range),
      .apply_o          (base_apply),
      .corrected_o      (base_corrected)
  );

  // Section 1 takes u = d << 12.
  logic signed [cedar_pkg::FILT_W-1:0] section1_in;
  assign section1_in = $signed({base_corrected, FRAC_ZERO});

  logic                                section1_tick;
  logic                                section1_valid;
  logic        [           SLOT_W-1:0] section1_slot;
  logic signed [cedar_pkg::FILT_W-1:0] section1_out;
  logic                                section1_run;
  logic                                section1_over_range;
  logic                                section1_apply;

  cedar_iir_section #(
      .RESET_COEF(cedar_pkg::COEF_RESET.k1)
  ) u_section1 (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .tick_i       (base_tick),
      .valid_i      (base_valid),
      .slot_i       (base_slot),
      .filter_in_i  (section1_in),
      .run_i        (base_run),
      .over_range_i (base_over_range),
      .apply_i      (base_apply),
      .shadow_coef_i(shadow_k1_q),
      .tick_o       (section1_tick),
      .valid_o      (section1_valid),
      .slot_o       (section1_slot),
      .filter_out_o (section1_out),
      .run_o        (section1_run),
      .over_range_o (section1_over_range),
      .apply_o      (section1_apply)
  );

  // Section 2 takes u = y1, not truncated.
  logic                                section2_tick;
  logic                                section2_valid;
  logic        [           SLOT_W-1:0] section2_slot;
  logic signed [cedar_pkg::FILT_W-1:0] section2_out;
  logic                                section2_run;
  logic                                section2_over_range;
  logic                                section2_apply;

  cedar_iir_section #(
      .RESET_COEF(cedar_pkg::COEF_RESET.k2)
  ) u_section2 (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .tick_i       (section1_tick),
      .valid_i      (section1_valid),
      .slot_i       (section1_slot),
      .filter_in_i  (section1_out),
      .run_i        (section1_run),
      .over_range_i (section1_over_range),
      .apply_i      (section1_apply),
      .shadow_coef_i(shadow_k2_q),
      .tick_o       (section2_tick),
      .valid_o      (section2_valid),
      .slot_o       (section2_slot),
      .filter_out_o (section2_out),
      .run_o        (section2_run),
      .over_range_o (section2_over_range),
      .apply_o      (section2_apply)
  );

  // -------------------------------------------------------------------------------------
  // Timestamps by sample set. The four samples of a set enter in consecutive cycles from
  // slot 0 with one timestamp, and baseline and IIR sections are twelve cycles, three sets,
  // long. So the sample entering the peak detector belongs to the set three sets before the
  // one on the input, and a history of one register per set replaces twelve per cycle.
  // set_ts_q[0] is loaded in every cycle, so it holds the input set's timestamp from that
  // set's first cycle on; the older entries shift as a new set starts.
  // -------------------------------------------------------------------------------------
  // Baseline and the two IIR sections lie between the input and the peak detector.
  localparam int unsigned STAGES_BEFORE_PEAK = 3;
  localparam int unsigned SETS_TO_PEAK = STAGES_BEFORE_PEAK * cedar_pkg::STAGE_CYCLES / SLOTS;
  localparam logic [SLOT_W-1:0] SLOT_FIRST = '0;

  cedar_pkg::timestamp_t set_ts_q[SETS_TO_PEAK+1];
  cedar_pkg::timestamp_t peak_ts;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int age = 0; age <= SETS_TO_PEAK; age++) begin
        set_ts_q[age] <= '0;
      end
    end else if (in_tick_i) begin
      set_ts_q[0] <= in_ts_i;
      if (in_slot_i == SLOT_FIRST) begin
        for (int age = 1; age <= SETS_TO_PEAK; age++) begin
          set_ts_q[age] <= set_ts_q[age-1];
        end
      end
    end
  end

  // In the first cycle of a set, set_ts_q[0] still holds the set before it.
  assign peak_ts = (in_slot_i == SLOT_FIRST) ? set_ts_q[SETS_TO_PEAK-1] : set_ts_q[SETS_TO_PEAK];

  logic               peak_valid;
  logic               peak_rec_valid;
  cedar_pkg::record_t peak_rec;

  cedar_peak_detect #(
      .CFG     (CFG),
      .DP_INDEX(DP_INDEX)
  ) u_peak_detect (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .tick_i            (section2_tick),
      .valid_i           (section2_valid),
      .slot_i            (section2_slot),
      .filtered_i        (section2_out),
      .ts_i              (peak_ts),
      .run_i             (section2_run),
      .over_range_i      (section2_over_range),
      .apply_i           (section2_apply),
      .shadow_threshold_i(shadow_threshold_q),
      .shadow_enable_i   (shadow_enable_q),
      .tick_o            (peak_tick),
      .valid_o           (peak_valid),
      .slot_o            (peak_slot),
      .apply_o           (peak_apply),
      .rec_valid_o       (peak_rec_valid),
      .rec_o             (peak_rec)
  );

  assign out_tick_o  = peak_tick;
  assign out_slot_o  = peak_slot;
  assign out_valid_o = peak_valid;
  assign rec_valid_o = peak_rec_valid;
  assign rec_o       = peak_rec;

  // -------------------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------------------

  // The controller presents a write only for a channel of this datapath whose bank is idle.
  assert property (@(posedge clk_i) disable iff (!rst_ni) bank_wr_valid_i |-> !bank_busy_o[wr_slot])
  else $error("cedar_channel_dp: bank write presented while the bank is busy");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   bank_wr_valid_i |-> bank_wr_i.channel[cedar_pkg::CHANNEL_W-1:SLOT_W]
                   == DP_FIELD_W'(DP_INDEX) && int'(bank_wr_i.channel) < int'(CFG.channels))
  else $error("cedar_channel_dp: bank write for a channel this datapath does not serve");

  // verilator lint_off TICKCOUNT  // checks span the 16-cycle latency: a 16-deep history
  // Fixed latency: what leaves the last stage is what entered LATENCY cycles before.
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_tick_o |-> $past(
      in_tick_i, LATENCY
  ) && out_slot_o == $past(
      in_slot_i, LATENCY
  ) && out_valid_o == $past(
      in_valid_i, LATENCY
  ))
  else $error("cedar_channel_dp: output does not match the input LATENCY cycles before");

  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_slot_check
    // Every slot presented leaves the last stage exactly LATENCY cycles later.
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     in_tick_i && in_slot_i == SLOT_W'(slot)
                     |-> ##LATENCY out_tick_o && out_slot_o == SLOT_W'(slot))
    else $error("cedar_channel_dp: slot did not leave after LATENCY cycles");

    // Busy falls only as the switching sample leaves the last stage.
    assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(
        busy_q[slot]
    ) |-> $past(
        peak_tick && peak_apply && peak_slot == SLOT_W'(slot)
    ))
    else $error("cedar_channel_dp: bank busy dropped before the switch drained");
  end

  // The switching sample is a real sample of a channel this datapath serves.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   apply |-> in_valid_i && SLOT_PRESENT[in_slot_i])
  else $error("cedar_channel_dp: apply marker on a slot without a channel");

  // The applied report follows the switching sample by one cycle, with its slot and time.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   apply |=> bank_applied_o && bank_applied_slot_o == $past(
      in_slot_i
  ) && bank_applied_ts_o == $past(
      in_ts_i
  ))
  else $error("cedar_channel_dp: bank_applied_o does not report the switching sample");

  assert property (@(posedge clk_i) disable iff (!rst_ni) bank_applied_o |-> $past(apply))
  else $error("cedar_channel_dp: bank_applied_o without a switching sample");

  // Each slot's shadow set, packed at module level so that the history of one slot can be
  // taken (Verilator 5.052 shares $stable's sampled value between generate iterations for
  // a signal declared inside the loop).
  typedef struct packed {
    logic [cedar_pkg::COEF_W-1:0]    k1;
    logic [cedar_pkg::COEF_W-1:0]    k2;
    cedar_pkg::sample_t              threshold;
    logic                            enable;
    logic                            negative;
    logic [cedar_pkg::SHIFT_W-1:0]   shift;
    cedar_pkg::sample_t              guard;
    logic [cedar_pkg::HOLDOFF_W-1:0] holdoff;
  } shadow_set_t;
  shadow_set_t [SLOTS-1:0] shadow_set;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_bank_check
    // No sample ever sees a mix: a bank's shadow values hold while it is busy, so every
    // stage copies the same set as the marker passes.
    assign shadow_set[slot] = '{
            k1: shadow_k1_q[slot],
            k2: shadow_k2_q[slot],
            threshold: shadow_threshold_q[slot],
            enable: shadow_enable_q[slot],
            negative: shadow_negative_q[slot],
            shift: shadow_shift_q[slot],
            guard: shadow_guard_q[slot],
            holdoff: shadow_holdoff_q[slot]
        };
    assert property (@(posedge clk_i) disable iff (!rst_ni) busy_q[slot] |=> $stable(
        shadow_set[slot]
    ))
    else $error("cedar_channel_dp: shadow bank changed while a switch was in flight");

    // A slot without a channel never becomes busy.
    if (!SLOT_PRESENT[slot]) begin : gen_absent
      assert property (@(posedge clk_i) disable iff (!rst_ni) !busy_q[slot])
      else $error("cedar_channel_dp: bank of a slot without a channel went busy");
    end
  end

  // A marker is only ever issued for a pending bank, and leaves while that bank is busy.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   peak_tick && peak_apply |-> busy_q[peak_slot] && !pending_q[peak_slot])
  else $error("cedar_channel_dp: apply marker without a busy bank");

  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_q == (pending_q & busy_q))
  else $error("cedar_channel_dp: bank pending but not busy");

  // The input follows the capture schedule that the timestamp history relies on: slots
  // start at 0 after reset, step by one every cycle, and a set's samples share one
  // timestamp. (The history is taken only across cycles out of reset.)
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_tick_i && !$past(
      in_tick_i && rst_ni
  ) |-> in_slot_i == SLOT_FIRST)
  else $error("cedar_channel_dp: slots did not start at slot 0");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      in_tick_i && rst_ni
  ) |-> in_tick_i && in_slot_i == $past(
      in_slot_i
  ) + SLOT_W'(1))
  else $error("cedar_channel_dp: slot schedule broken on the input");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      in_tick_i && rst_ni
  ) && in_slot_i != SLOT_FIRST |-> in_ts_i == $past(
      in_ts_i
  ))
  else $error("cedar_channel_dp: timestamp changed inside a sample set");

  // Stages are whole sets long: the slot entering the peak detector is the input's slot.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   section2_tick |-> in_tick_i && section2_slot == in_slot_i)
  else $error("cedar_channel_dp: peak detector input out of step with the input slot");

  // The marker crosses every stage with its sample.
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_tick_o |-> peak_apply == $past(
      apply, LATENCY
  ))
  else $error("cedar_channel_dp: apply marker lost or delayed in the stages");

  // Records only for valid slots of running periods, for a channel below CFG.channels, with
  // the gap flag and bit 3 clear.
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_valid_o |-> out_valid_o && $past(
      in_valid_i, LATENCY
  ) && $past(
      in_run_i, LATENCY
  ) && rec_o.channel == {DP_FIELD_W'(DP_INDEX), out_slot_o} &&
      int'(rec_o.channel) < int'(CFG.channels) && (rec_o.flags & ~FLAGS_EMITTED) == '0)
  else $error("cedar_channel_dp: record from an invalid slot, a stopped period or bad fields");
  // verilator lint_on TICKCOUNT

  // Each slot's active copies across the four stages, in the order of its shadow set. The
  // check reads the stages' registers by hierarchical name, which a synthesis that keeps the
  // hierarchy (the layout flow's) refuses, so it is left out of synthesis.
`ifndef SYNTHESIS
  shadow_set_t [SLOTS-1:0] active_set;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_mix_check
    assign active_set[slot] = '{
            k1: u_section1.active_coef_q[slot],
            k2: u_section2.active_coef_q[slot],
            threshold: u_peak_detect.active_threshold_q[slot],
            enable: u_peak_detect.active_enable_q[slot],
            negative: u_baseline.active_negative_q[slot],
            shift: u_baseline.active_shift_q[slot],
            guard: u_baseline.active_guard_q[slot],
            holdoff: u_baseline.active_holdoff_q[slot]
        };
    // As the switching sample leaves the last stage, every stage's active copy of its slot
    // holds the bank's shadow set: no sample of the channel runs on a mix of two sets.
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     peak_tick && peak_apply && peak_slot == SLOT_W'(slot)
                     |-> active_set[slot] == shadow_set[slot])
    else $error("cedar_channel_dp: stages hold a mix of coefficient sets after a switch");
  end
`endif

endmodule
