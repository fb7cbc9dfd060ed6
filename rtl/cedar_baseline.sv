// cedar_baseline: baseline tracker, the first stage of the channel datapath. For each of the
// four time-multiplexed channels it follows the DC level with a shift-only low-pass, freezes
// it during a pulse and a hold-off after it, re-seeds after long_pulse_limit samples beyond
// the guard, and outputs the polarity-corrected deviation.
// Four-cycle C-slow ring: subtract; compare and barrel shift; add; select.
module cedar_baseline #(
    parameter cedar_pkg::cfg_t CFG = cedar_pkg::CFG_DEFAULT
) (
    input logic clk_i,
    input logic rst_ni,
    // Sample and side-band, one slot per cycle.
    input logic tick_i,
    input logic valid_i,
    input logic [cedar_pkg::SLOT_W-1:0] slot_i,
    input cedar_pkg::sample_t sample_i,
    input logic run_i,
    input logic over_range_i,
    input logic apply_i,
    // Shadow channel configuration of each slot, copied when the apply marker arrives.
    input logic [cedar_pkg::SHIFT_W-1:0] shadow_shift_i[cedar_pkg::SLOTS_PER_DP],
    input cedar_pkg::sample_t shadow_guard_i[cedar_pkg::SLOTS_PER_DP],
    input logic [cedar_pkg::HOLDOFF_W-1:0] shadow_holdoff_i[cedar_pkg::SLOTS_PER_DP],
    input logic shadow_negative_i[cedar_pkg::SLOTS_PER_DP],
    // The same sample four cycles later, with its baseline-corrected value.
    output logic tick_o,
    output logic valid_o,
    output logic [cedar_pkg::SLOT_W-1:0] slot_o,
    output logic run_o,
    output logic over_range_o,
    output logic apply_o,
    output logic signed [cedar_pkg::DIFF_W-1:0] corrected_o
);

  localparam int unsigned SLOTS = cedar_pkg::SLOTS_PER_DP;
  localparam int unsigned SLOT_W = cedar_pkg::SLOT_W;
  localparam int unsigned RANKS = cedar_pkg::STAGE_CYCLES;
  localparam int unsigned FRAC_W = cedar_pkg::FRAC_W;
  localparam int unsigned SHIFT_W = cedar_pkg::SHIFT_W;
  localparam int unsigned HOLDOFF_W = cedar_pkg::HOLDOFF_W;
  // b: unsigned Q14.12.
  localparam int unsigned BASE_W = cedar_pkg::BASELINE_W;
  // dev = x - (b_use >> 12): signed integer.
  localparam int unsigned DEV_W = cedar_pkg::DIFF_W;
  // diff = (x << 12) - b_use: signed Q15.12.
  localparam int unsigned DIFF_W = BASE_W + 1;
  // b_use + (diff >>> S) before saturation.
  localparam int unsigned SUM_W = BASE_W + 2;
  // P ? -dev : dev before the clamp, one bit wider so the negation cannot overflow.
  localparam int unsigned POL_W = DEV_W + 1;
  localparam logic [FRAC_W-1:0] FRAC_ZERO = '0;
  localparam logic [BASE_W-1:0] BASE_MAX = '1;
  localparam logic signed [POL_W-1:0] CORR_MAX = POL_W'(cedar_pkg::SAMPLE_FULL_SCALE);
  localparam logic signed [POL_W-1:0] CORR_MIN = -CORR_MAX;
  // Consecutive samples beyond the guard: a DC step is frozen out for long_pulse_limit
  // samples, like a long pulse, and then re-seeds the tracker.
  localparam int unsigned OVER_W = $bits(CFG.long_pulse_limit);
  localparam logic [OVER_W-1:0] OVER_LAST = CFG.long_pulse_limit - OVER_W'(1);

  if (RANKS != 4) begin : gen_ranks_check
    $error("cedar_baseline: the recursion is split over exactly four cycles");
  end
  if (CFG.long_pulse_limit < 2) begin : gen_limit_check
    $error("cedar_baseline: CFG.long_pulse_limit must be 2..65535");
  end

  // -------------------------------------------------------------------------------------
  // Side-band: rank 1 is the stage's first register, rank RANKS its output. The ring closes
  // from rank RANKS back to the stage input, where the same slot's next sample arrives.
  // -------------------------------------------------------------------------------------
  cedar_pkg::stage_sideband_t sideband_in;
  cedar_pkg::stage_sideband_t sideband_q  [1:RANKS];

  always_comb begin
    sideband_in.tick       = tick_i;
    sideband_in.valid      = valid_i;
    sideband_in.slot       = slot_i;
    sideband_in.run        = run_i;
    sideband_in.over_range = over_range_i;
    sideband_in.apply      = apply_i;
  end

  cedar_dp_sideband #(
      .RANKS     (RANKS),
      .sideband_t(cedar_pkg::stage_sideband_t)
  ) u_sideband (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .sideband_i(sideband_in),
      .rank_o    (sideband_q)
  );

  // -------------------------------------------------------------------------------------
  // Active configuration per slot. The marked sample copies its slot's shadow values as it
  // enters rank 1; it and every later sample of the slot read them in cycles 2..4, every
  // earlier one has left the stage already (a slot's samples are four cycles apart).
  // -------------------------------------------------------------------------------------
  // Packed per-slot arrays, so assertions can take the history of one slot's copy.
  logic [SLOTS-1:0][SHIFT_W-1:0] active_shift_q;
  cedar_pkg::sample_t [SLOTS-1:0] active_guard_q;
  logic [SLOTS-1:0][HOLDOFF_W-1:0] active_holdoff_q;
  logic [SLOTS-1:0] active_negative_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        active_shift_q[slot]    <= cedar_pkg::CHAN_CFG_RESET.shift;
        active_guard_q[slot]    <= cedar_pkg::CHAN_CFG_RESET.guard;
        active_holdoff_q[slot]  <= cedar_pkg::CHAN_CFG_RESET.holdoff;
        active_negative_q[slot] <= cedar_pkg::CHAN_CFG_RESET.negative;
      end
    end else if (apply_i) begin
      active_shift_q[slot_i]    <= shadow_shift_i[slot_i];
      active_guard_q[slot_i]    <= shadow_guard_i[slot_i];
      active_holdoff_q[slot_i]  <= shadow_holdoff_i[slot_i];
      active_negative_q[slot_i] <= shadow_negative_i[slot_i];
    end
  end

  // Per-slot state, in rank RANKS: b, the seeded bit, the hold-off counter and the count of
  // consecutive samples beyond the guard.
  logic        [   BASE_W-1:0] base_q;
  logic                        seeded_q;
  logic        [HOLDOFF_W-1:0] hold_q;
  logic        [   OVER_W-1:0] over_q;
  logic signed [    DEV_W-1:0] corrected_q;

  // -------------------------------------------------------------------------------------
  // Cycle 1: subtract. b_use = seeded ? b : x << 12; dev and diff from it. Beside them, the
  // count a freezing sample leaves (over + 1; a cycle without a sample keeps it) and whether
  // it reaches long_pulse_limit. The count never exceeds the limit less one.
  // -------------------------------------------------------------------------------------
  logic        [   BASE_W-1:0] base_use;
  logic signed [    DEV_W-1:0] deviation;
  logic signed [   DIFF_W-1:0] difference;
  logic        [   OVER_W-1:0] over_step;
  logic                        over_last;

  always_comb begin
    // A cycle without a sample keeps the state as it is, so the first real sample seeds.
    if (seeded_q || !valid_i) begin
      base_use = base_q;
    end else begin
      base_use = {sample_i, FRAC_ZERO};
    end
    // Both operands are in 0..16383 (and 0..2^26-1): the differences are exact.
    deviation  = $signed({1'b0, sample_i}) - $signed({1'b0, base_use[BASE_W-1:FRAC_W]});
    difference = $signed({1'b0, sample_i, FRAC_ZERO}) - $signed({1'b0, base_use});
    over_step  = valid_i ? over_q + OVER_W'(1) : over_q;
    over_last  = over_q == OVER_LAST;
  end

  logic               [   BASE_W-1:0] r1_base_use_q;
  logic signed        [    DEV_W-1:0] r1_deviation_q;
  logic signed        [   DIFF_W-1:0] r1_difference_q;
  logic               [HOLDOFF_W-1:0] r1_hold_q;
  logic                               r1_seeded_q;
  cedar_pkg::sample_t                 r1_sample_q;
  logic               [   OVER_W-1:0] r1_over_step_q;
  logic                               r1_over_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r1_base_use_q   <= '0;
      r1_deviation_q  <= '0;
      r1_difference_q <= '0;
      r1_hold_q       <= '0;
      r1_seeded_q     <= 1'b0;
      r1_sample_q     <= '0;
      r1_over_step_q  <= '0;
      r1_over_last_q  <= 1'b0;
    end else begin
      r1_base_use_q   <= base_use;
      r1_deviation_q  <= deviation;
      r1_difference_q <= difference;
      r1_hold_q       <= hold_q;
      r1_seeded_q     <= seeded_q;
      r1_sample_q     <= sample_i;
      r1_over_step_q  <= over_step;
      r1_over_last_q  <= over_last;
    end
  end

  // -------------------------------------------------------------------------------------
  // Cycle 2: compare |dev| > G, barrel shift diff >>> S, polarity.
  // -------------------------------------------------------------------------------------
  logic               [SHIFT_W-1:0] shift_use;
  cedar_pkg::sample_t               guard_use;
  logic                             negative_use;
  logic                             above_guard;
  logic signed        [  POL_W-1:0] guard_sum;
  logic                             pulse;
  logic signed        [ DIFF_W-1:0] step;
  logic signed        [  POL_W-1:0] polarized;

  always_comb begin
    shift_use    = active_shift_q[sideband_q[1].slot];
    guard_use    = active_guard_q[sideband_q[1].slot];
    negative_use = active_negative_q[sideband_q[1].slot];
    // |dev| > G as dev > G or dev + G < 0, side by side: no negation ahead of a compare.
    above_guard  = r1_deviation_q > $signed({1'b0, guard_use});
    guard_sum    = POL_W'(r1_deviation_q) + $signed({2'b00, guard_use});
    pulse        = above_guard || guard_sum[POL_W-1];
    step         = r1_difference_q >>> shift_use;
    polarized    = negative_use ? -POL_W'(r1_deviation_q) : POL_W'(r1_deviation_q);
  end

  logic               [   BASE_W-1:0] r2_base_use_q;
  logic signed        [   DIFF_W-1:0] r2_step_q;
  logic                               r2_pulse_q;
  logic signed        [    POL_W-1:0] r2_polarized_q;
  logic               [HOLDOFF_W-1:0] r2_hold_q;
  logic                               r2_seeded_q;
  cedar_pkg::sample_t                 r2_sample_q;
  logic               [   OVER_W-1:0] r2_over_step_q;
  logic                               r2_over_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r2_base_use_q  <= '0;
      r2_step_q      <= '0;
      r2_pulse_q     <= 1'b0;
      r2_polarized_q <= '0;
      r2_hold_q      <= '0;
      r2_seeded_q    <= 1'b0;
      r2_sample_q    <= '0;
      r2_over_step_q <= '0;
      r2_over_last_q <= 1'b0;
    end else begin
      r2_base_use_q  <= r1_base_use_q;
      r2_step_q      <= step;
      r2_pulse_q     <= pulse;
      r2_polarized_q <= polarized;
      r2_hold_q      <= r1_hold_q;
      r2_seeded_q    <= r1_seeded_q;
      r2_sample_q    <= r1_sample_q;
      r2_over_step_q <= r1_over_step_q;
      r2_over_last_q <= r1_over_last_q;
    end
  end

  // -------------------------------------------------------------------------------------
  // Cycle 3: add b_use + (diff >>> S); clamp d. Beside the adder, the value b takes in every
  // branch that does not add: b_use, or x << 12 when the sample re-seeds.
  // -------------------------------------------------------------------------------------
  logic signed [ SUM_W-1:0] base_sum;
  logic signed [ DEV_W-1:0] corrected;
  logic                     reseed;
  logic        [BASE_W-1:0] base_keep;

  always_comb begin
    base_sum = $signed({2'b00, r2_base_use_q}) + SUM_W'(r2_step_q);
    reseed    = sideband_q[2].valid && r2_seeded_q && r2_pulse_q && r2_over_last_q;
    base_keep = reseed ? {r2_sample_q, FRAC_ZERO} : r2_base_use_q;
    if (r2_polarized_q > CORR_MAX) begin
      corrected = DEV_W'(CORR_MAX);
    end else if (r2_polarized_q < CORR_MIN) begin
      corrected = DEV_W'(CORR_MIN);
    end else begin
      corrected = DEV_W'(r2_polarized_q);
    end
  end

  logic        [   BASE_W-1:0] r3_base_keep_q;
  logic signed [    SUM_W-1:0] r3_base_sum_q;
  logic                        r3_pulse_q;
  logic                        r3_reseed_q;
  logic        [HOLDOFF_W-1:0] r3_hold_q;
  logic                        r3_seeded_q;
  logic        [   OVER_W-1:0] r3_over_step_q;
  logic signed [    DEV_W-1:0] r3_corrected_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r3_base_keep_q <= '0;
      r3_base_sum_q  <= '0;
      r3_pulse_q     <= 1'b0;
      r3_reseed_q    <= 1'b0;
      r3_hold_q      <= '0;
      r3_seeded_q    <= 1'b0;
      r3_over_step_q <= '0;
      r3_corrected_q <= '0;
    end else begin
      r3_base_keep_q <= base_keep;
      r3_base_sum_q  <= base_sum;
      r3_pulse_q     <= r2_pulse_q;
      r3_reseed_q    <= reseed;
      r3_hold_q      <= r2_hold_q;
      r3_seeded_q    <= r2_seeded_q;
      r3_over_step_q <= r2_over_step_q;
      r3_corrected_q <= corrected;
    end
  end

  // -------------------------------------------------------------------------------------
  // Cycle 4: saturate and select the next state.
  // -------------------------------------------------------------------------------------
  logic [HOLDOFF_W-1:0] holdoff_use;
  logic [   BASE_W-1:0] base_sat;
  logic [   BASE_W-1:0] base_next;
  logic [HOLDOFF_W-1:0] hold_next;
  logic [   OVER_W-1:0] over_next;
  logic                 seeded_next;

  always_comb begin
    holdoff_use = active_holdoff_q[sideband_q[3].slot];
    // The sum lies between b_use and x << 12, so this never acts; it keeps b from wrapping.
    if (r3_base_sum_q[SUM_W-1]) begin
      base_sat = '0;
    end else if (r3_base_sum_q[BASE_W]) begin
      base_sat = BASE_MAX;
    end else begin
      base_sat = r3_base_sum_q[BASE_W-1:0];
    end
    seeded_next = r3_seeded_q || sideband_q[3].valid;
    if (!sideband_q[3].valid) begin
      // No sample: b_use is b here, and the state is kept.
      base_next = r3_base_keep_q;
      hold_next = r3_hold_q;
      over_next = r3_over_step_q;
    end else if (!r3_seeded_q || r3_reseed_q) begin
      // The kept value is x << 12 here: the first sample seeds, and so does the sample that
      // makes long_pulse_limit consecutive samples beyond the guard.
      base_next = r3_base_keep_q;
      hold_next = '0;
      over_next = '0;
    end else if (r3_pulse_q) begin
      base_next = r3_base_keep_q;
      hold_next = holdoff_use;
      over_next = r3_over_step_q;
    end else if (r3_hold_q != '0) begin
      base_next = r3_base_keep_q;
      hold_next = r3_hold_q - HOLDOFF_W'(1);
      over_next = '0;
    end else begin
      base_next = base_sat;
      hold_next = '0;
      over_next = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q      <= '0;
      seeded_q    <= 1'b0;
      hold_q      <= '0;
      over_q      <= '0;
      corrected_q <= '0;
    end else begin
      base_q      <= base_next;
      seeded_q    <= seeded_next;
      hold_q      <= hold_next;
      over_q      <= over_next;
      corrected_q <= r3_corrected_q;
    end
  end

  assign tick_o       = sideband_q[RANKS].tick;
  assign valid_o      = sideband_q[RANKS].valid;
  assign slot_o       = sideband_q[RANKS].slot;
  assign run_o        = sideband_q[RANKS].run;
  assign over_range_o = sideband_q[RANKS].over_range;
  assign apply_o      = sideband_q[RANKS].apply;
  assign corrected_o  = corrected_q;

  // -------------------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------------------

  // Recursion alignment: the state entering with a sample is that slot's own, written four
  // cycles earlier.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tick_i && sideband_q[RANKS].tick |-> slot_i == sideband_q[RANKS].slot)
  else $error("cedar_baseline: ring misaligned, state returns to another slot");

  // The slot sequence steps by one modulo 4 in every cycle once slots are ticking.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sideband_q[2].tick |->
                   sideband_q[1].tick && sideband_q[1].slot == sideband_q[2].slot + SLOT_W'(1))
  else $error("cedar_baseline: slot sequence broken");

  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_switch_check
    // A slot's active configuration changes only as its marked sample enters the stage.
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$stable(
        {
          active_shift_q[slot],
          active_guard_q[slot],
          active_holdoff_q[slot],
          active_negative_q[slot]
        }
    ) |-> sideband_q[1].apply && sideband_q[1].slot == SLOT_W'(slot))
    else $error("cedar_baseline: configuration switched off a sample boundary");
  end

  // b' lies between b_use and x << 12: the saturation never acts.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !r3_base_sum_q[SUM_W-1] && !r3_base_sum_q[BASE_W])
  else $error("cedar_baseline: baseline sum out of range");

  // An unseeded channel has no hold-off running and no count beyond the guard.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !seeded_q |-> hold_q == '0 && over_q == '0)
  else $error("cedar_baseline: hold-off or guard count set on an unseeded channel");

  // The count of samples beyond the guard stays below long_pulse_limit: the sample that
  // would reach it re-seeds instead.
  assert property (@(posedge clk_i) disable iff (!rst_ni) over_q <= OVER_LAST)
  else $error("cedar_baseline: guard count reached long_pulse_limit");

  // A re-seed takes the sample itself, which entered three cycles before, as the new
  // baseline and clears both counters.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sideband_q[3].valid && r3_reseed_q |-> base_next == {$past(
      sample_i, 3
  ), FRAC_ZERO} && hold_next == '0 && over_next == '0)
  else $error("cedar_baseline: re-seed did not restart the tracker");

endmodule
