// cedar_peak_detect: per-channel pulse state machine on the second IIR section's output, the
// last stage of the channel datapath. Tracks the maximum of each pulse above threshold and
// emits its record. Four-cycle C-slow ring: compare with the maximum; compare with the
// threshold; state update; record rounding and gating.
module cedar_peak_detect #(
    parameter cedar_pkg::cfg_t CFG      = cedar_pkg::CFG_DEFAULT,
    parameter int unsigned     DP_INDEX = 0
) (
    input logic clk_i,
    input logic rst_ni,
    // Filter output v (Q15.12) and side-band, one slot per cycle.
    input logic tick_i,
    input logic valid_i,
    input logic [cedar_pkg::SLOT_W-1:0] slot_i,
    input logic signed [cedar_pkg::FILT_W-1:0] filtered_i,
    input cedar_pkg::timestamp_t ts_i,
    input logic run_i,
    input logic over_range_i,
    input logic apply_i,
    // Shadow threshold and enable bit of each slot, copied when the apply marker arrives.
    input cedar_pkg::sample_t shadow_threshold_i[cedar_pkg::SLOTS_PER_DP],
    input logic shadow_enable_i[cedar_pkg::SLOTS_PER_DP],
    // The same sample four cycles later, with the record it emits.
    output logic tick_o,
    output logic valid_o,
    output logic [cedar_pkg::SLOT_W-1:0] slot_o,
    output logic apply_o,
    output logic rec_valid_o,
    output cedar_pkg::record_t rec_o
);

  localparam int unsigned SLOTS = cedar_pkg::SLOTS_PER_DP;
  localparam int unsigned SLOT_W = cedar_pkg::SLOT_W;
  localparam int unsigned RANKS = cedar_pkg::STAGE_CYCLES;
  localparam int unsigned FRAC_W = cedar_pkg::FRAC_W;
  localparam int unsigned TS_W = cedar_pkg::TS_W;
  // v and max: signed Q15.12.
  localparam int unsigned FILT_W = cedar_pkg::FILT_W;
  localparam int unsigned LEN_W = 16;
  localparam int unsigned PEAK_W = cedar_pkg::PEAK_W;
  // max + 2 before the shift to Q14.10.
  localparam int unsigned ROUND_W = FILT_W + 1;
  localparam int unsigned ROUND_SHIFT = FRAC_W - cedar_pkg::PEAK_FRAC_W;
  localparam int unsigned DP_FIELD_W = cedar_pkg::CHANNEL_W - SLOT_W;
  localparam int unsigned TS_LOW_W = $bits(rec_o.ts_low);
  localparam logic [FRAC_W-1:0] FRAC_ZERO = '0;
  localparam logic [LEN_W-1:0] LEN_MAX = '1;
  localparam logic [LEN_W-1:0] LEN_FIRST = LEN_W'(1);
  localparam logic [LEN_W-1:0] LONG_LIMIT = CFG.long_pulse_limit;
  localparam logic signed [ROUND_W-1:0] ROUND_HALF = ROUND_W'(1) <<< (ROUND_SHIFT - 1);
  localparam logic [PEAK_W-1:0] PEAK_MAX = '1;
  localparam logic signed [ROUND_W-1:0] PEAK_MAX_WIDE = ROUND_W'(PEAK_MAX);
  // The smallest max whose rounded peak no longer fits the peak field.
  localparam logic signed [ROUND_W-1:0] PEAK_OVER_MIN =
      (ROUND_W'(1) <<< (PEAK_W + ROUND_SHIFT)) - ROUND_HALF;
  localparam logic [DP_FIELD_W-1:0] DP_FIELD = DP_FIELD_W'(DP_INDEX);

  // Slots that carry a channel below CFG.channels. The others never emit, whatever their
  // valid bit says.
  function automatic logic [SLOTS-1:0] present_slots();
    logic [SLOTS-1:0] present = '0;
    for (int slot = 0; slot < int'(SLOTS); slot++) begin
      present[slot] = (int'(DP_INDEX) * int'(SLOTS) + slot) < int'(CFG.channels);
    end
    return present;
  endfunction
  localparam logic [SLOTS-1:0] SLOT_PRESENT = present_slots();

  if (RANKS != 4) begin : gen_ranks_check
    $error("cedar_peak_detect: the recursion is split over exactly four cycles");
  end
  if (CFG.long_pulse_limit < 2) begin : gen_limit_check
    $error("cedar_peak_detect: CFG.long_pulse_limit must be 2..65535");
  end
  if (DP_INDEX >= cedar_pkg::MAX_DATAPATHS) begin : gen_index_check
    $error("cedar_peak_detect: DP_INDEX must be 0..3");
  end
  if (TS_LOW_W > TS_W) begin : gen_record_check
    $error("cedar_peak_detect: the record timestamp is wider than the timestamp");
  end

  typedef enum logic [1:0] {
    PEAK_IDLE  = 2'd0,
    PEAK_ARMED = 2'd1,
    PEAK_LONG  = 2'd2
  } peak_state_e;

  // -------------------------------------------------------------------------------------
  // Side-band: rank 1 is the stage's first register, rank RANKS its output. Each field goes
  // as far as its last use; the ring closes from rank RANKS back to the stage input.
  // -------------------------------------------------------------------------------------
  // The timestamp and over-range bit are last read by the state update in cycle 3, the run
  // bit by the record gating in cycle 4.
  localparam int unsigned UPDATE_RANKS = 2;
  localparam int unsigned RUN_RANKS = 3;

  typedef struct packed {
    logic              tick;
    logic              valid;
    logic [SLOT_W-1:0] slot;
    logic              apply;
  } sideband_t;

  typedef struct packed {
    cedar_pkg::timestamp_t ts;
    logic                  over_range;
  } update_sideband_t;

  sideband_t        sideband_in;
  sideband_t        sideband_q  [       1:RANKS];
  update_sideband_t update_in;
  update_sideband_t update_q    [1:UPDATE_RANKS];
  logic             run_q       [   1:RUN_RANKS];

  always_comb begin
    sideband_in.tick     = tick_i;
    sideband_in.valid    = valid_i;
    sideband_in.slot     = slot_i;
    sideband_in.apply    = apply_i;
    update_in.ts         = ts_i;
    update_in.over_range = over_range_i;
  end

  cedar_dp_sideband #(
      .RANKS     (RANKS),
      .sideband_t(sideband_t)
  ) u_sideband (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .sideband_i(sideband_in),
      .rank_o    (sideband_q)
  );

  cedar_dp_sideband #(
      .RANKS     (UPDATE_RANKS),
      .sideband_t(update_sideband_t)
  ) u_update_sideband (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .sideband_i(update_in),
      .rank_o    (update_q)
  );

  cedar_dp_sideband #(
      .RANKS     (RUN_RANKS),
      .sideband_t(logic)
  ) u_run_sideband (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .sideband_i(run_i),
      .rank_o    (run_q)
  );

  // -------------------------------------------------------------------------------------
  // Active threshold and enable bit per slot. The marked sample copies its slot's shadow
  // values as it enters rank 1 and reads them in cycles 2 and 4, as does every later sample
  // of the slot.
  // -------------------------------------------------------------------------------------
  // Packed per-slot arrays, so assertions can take the history of one slot's copy.
  cedar_pkg::sample_t [SLOTS-1:0] active_threshold_q;
  logic [SLOTS-1:0] active_enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        active_threshold_q[slot] <= cedar_pkg::COEF_RESET.threshold;
        active_enable_q[slot]    <= cedar_pkg::CHAN_CFG_RESET.enable;
      end
    end else if (apply_i) begin
      active_threshold_q[slot_i] <= shadow_threshold_i[slot_i];
      active_enable_q[slot_i]    <= shadow_enable_i[slot_i];
    end
  end

  // Per-slot state, in rank RANKS.
  peak_state_e                        state_q;
  logic signed           [FILT_W-1:0] max_q;
  cedar_pkg::timestamp_t              max_ts_q;
  logic                  [ LEN_W-1:0] len_q;
  logic                               ovr_q;

  // -------------------------------------------------------------------------------------
  // Cycle 1: v > max (the first maximum wins on ties); len + 1. The slot's threshold is
  // selected here so that cycle 2's compare starts from a register; the marked sample takes
  // the shadow value that its slot's active copy loads at the same edge.
  // -------------------------------------------------------------------------------------
  logic                               beats_max;
  logic                  [ LEN_W-1:0] len_inc;
  cedar_pkg::sample_t                 threshold_use;

  always_comb begin
    beats_max     = filtered_i > max_q;
    // A pulse leaves ARMED when len reaches the limit, so this saturation never acts.
    len_inc       = (len_q == LEN_MAX) ? LEN_MAX : len_q + LEN_W'(1);
    threshold_use = apply_i ? shadow_threshold_i[slot_i] : active_threshold_q[slot_i];
  end

  logic signed           [FILT_W-1:0] r1_filtered_q;
  peak_state_e                        r1_state_q;
  logic signed           [FILT_W-1:0] r1_max_q;
  cedar_pkg::timestamp_t              r1_max_ts_q;
  logic                  [ LEN_W-1:0] r1_len_q;
  logic                               r1_ovr_q;
  logic                               r1_beats_max_q;
  logic                  [ LEN_W-1:0] r1_len_inc_q;
  cedar_pkg::sample_t                 r1_threshold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r1_filtered_q  <= '0;
      r1_state_q     <= PEAK_IDLE;
      r1_max_q       <= '0;
      r1_max_ts_q    <= '0;
      r1_len_q       <= '0;
      r1_ovr_q       <= 1'b0;
      r1_beats_max_q <= 1'b0;
      r1_len_inc_q   <= '0;
      r1_threshold_q <= cedar_pkg::COEF_RESET.threshold;
    end else begin
      r1_filtered_q  <= filtered_i;
      r1_state_q     <= state_q;
      r1_max_q       <= max_q;
      r1_max_ts_q    <= max_ts_q;
      r1_len_q       <= len_q;
      r1_ovr_q       <= ovr_q;
      r1_beats_max_q <= beats_max;
      r1_len_inc_q   <= len_inc;
      r1_threshold_q <= threshold_use;
    end
  end

  // -------------------------------------------------------------------------------------
  // Cycle 2: above = v > thr << 12; len + 1 == long_pulse_limit.
  // -------------------------------------------------------------------------------------
  logic above;
  logic at_limit;

  always_comb begin
    above    = r1_filtered_q > $signed({1'b0, r1_threshold_q, FRAC_ZERO});
    at_limit = r1_len_inc_q == LONG_LIMIT;
  end

  logic signed           [FILT_W-1:0] r2_filtered_q;
  peak_state_e                        r2_state_q;
  logic signed           [FILT_W-1:0] r2_max_q;
  cedar_pkg::timestamp_t              r2_max_ts_q;
  logic                  [ LEN_W-1:0] r2_len_q;
  logic                               r2_ovr_q;
  logic                               r2_beats_max_q;
  logic                  [ LEN_W-1:0] r2_len_inc_q;
  logic                               r2_above_q;
  logic                               r2_at_limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r2_filtered_q  <= '0;
      r2_state_q     <= PEAK_IDLE;
      r2_max_q       <= '0;
      r2_max_ts_q    <= '0;
      r2_len_q       <= '0;
      r2_ovr_q       <= 1'b0;
      r2_beats_max_q <= 1'b0;
      r2_len_inc_q   <= '0;
      r2_above_q     <= 1'b0;
      r2_at_limit_q  <= 1'b0;
    end else begin
      r2_filtered_q  <= r1_filtered_q;
      r2_state_q     <= r1_state_q;
      r2_max_q       <= r1_max_q;
      r2_max_ts_q    <= r1_max_ts_q;
      r2_len_q       <= r1_len_q;
      r2_ovr_q       <= r1_ovr_q;
      r2_beats_max_q <= r1_beats_max_q;
      r2_len_inc_q   <= r1_len_inc_q;
      r2_above_q     <= above;
      r2_at_limit_q  <= at_limit;
    end
  end

  // -------------------------------------------------------------------------------------
  // Cycle 3: state update. EMIT in ARMED uses the values after the sample's update; the
  // falling sample does not change them.
  // -------------------------------------------------------------------------------------
  peak_state_e                        state_next;
  logic signed           [FILT_W-1:0] max_next;
  cedar_pkg::timestamp_t              max_ts_next;
  logic                  [ LEN_W-1:0] len_next;
  logic                               ovr_next;
  logic                               emit;
  logic                               emit_long;

  always_comb begin
    state_next  = r2_state_q;
    max_next    = r2_max_q;
    max_ts_next = r2_max_ts_q;
    len_next    = r2_len_q;
    ovr_next    = r2_ovr_q;
    emit        = 1'b0;
    emit_long   = 1'b0;
    // A cycle without a sample keeps the state as it is.
    if (sideband_q[2].valid) begin
      case (r2_state_q)
        PEAK_IDLE: begin
          if (r2_above_q) begin
            state_next  = PEAK_ARMED;
            max_next    = r2_filtered_q;
            max_ts_next = update_q[2].ts;
            len_next    = LEN_FIRST;
            ovr_next    = update_q[2].over_range;
          end
        end
        PEAK_ARMED: begin
          if (r2_above_q) begin
            len_next = r2_len_inc_q;
            ovr_next = r2_ovr_q || update_q[2].over_range;
            if (r2_beats_max_q) begin
              max_next    = r2_filtered_q;
              max_ts_next = update_q[2].ts;
            end
            if (r2_at_limit_q) begin
              emit       = 1'b1;
              emit_long  = 1'b1;
              state_next = PEAK_LONG;
            end
          end else begin
            emit       = 1'b1;
            state_next = PEAK_IDLE;
          end
        end
        PEAK_LONG: begin
          // No record for the tail of a long pulse.
          if (!r2_above_q) begin
            state_next = PEAK_IDLE;
          end
        end
        default: begin
          state_next = PEAK_IDLE;
        end
      endcase
    end
  end

  peak_state_e                        r3_state_q;
  logic signed           [FILT_W-1:0] r3_max_q;
  cedar_pkg::timestamp_t              r3_max_ts_q;
  logic                  [ LEN_W-1:0] r3_len_q;
  logic                               r3_ovr_q;
  logic                               r3_emit_q;
  logic                               r3_emit_long_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r3_state_q     <= PEAK_IDLE;
      r3_max_q       <= '0;
      r3_max_ts_q    <= '0;
      r3_len_q       <= '0;
      r3_ovr_q       <= 1'b0;
      r3_emit_q      <= 1'b0;
      r3_emit_long_q <= 1'b0;
    end else begin
      r3_state_q     <= state_next;
      r3_max_q       <= max_next;
      r3_max_ts_q    <= max_ts_next;
      r3_len_q       <= len_next;
      r3_ovr_q       <= ovr_next;
      r3_emit_q      <= emit;
      r3_emit_long_q <= emit_long;
    end
  end

  // -------------------------------------------------------------------------------------
  // Cycle 4: peak = min(2^24 - 1, (max + 2) >> 2); the record is emitted only for a sample
  // of a running period whose active configuration has the channel enabled, on a slot that
  // carries a channel. The clamps are decided from max itself, beside the rounding add:
  // (max + 2) >> 2 exceeds 2^24 - 1 exactly when max >= 2^26 - 2, and is 0 for max in
  // -2..-1, so a negative max clamps to 0 with the same result.
  // -------------------------------------------------------------------------------------
  logic signed [ROUND_W-1:0] max_rounded;
  logic                      peak_over;
  logic                      peak_under;
  logic        [ PEAK_W-1:0] peak;
  logic                      rec_valid;

  always_comb begin
    max_rounded = ROUND_W'(r3_max_q) + ROUND_HALF;
    peak_under  = r3_max_q < 0;
    peak_over   = ROUND_W'(r3_max_q) >= PEAK_OVER_MIN;
    if (peak_under) begin
      peak = '0;
    end else if (peak_over) begin
      peak = PEAK_MAX;
    end else begin
      peak = max_rounded[ROUND_SHIFT+:PEAK_W];
    end
    rec_valid = r3_emit_q && sideband_q[3].valid && run_q[3] && active_enable_q[sideband_q[3].slot]
        && SLOT_PRESENT[sideband_q[3].slot];
  end

  logic [PEAK_W-1:0] peak_q;
  logic              emit_long_q;
  logic              rec_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= PEAK_IDLE;
      max_q       <= '0;
      max_ts_q    <= '0;
      len_q       <= '0;
      ovr_q       <= 1'b0;
      peak_q      <= '0;
      emit_long_q <= 1'b0;
      rec_valid_q <= 1'b0;
    end else begin
      state_q     <= r3_state_q;
      max_q       <= r3_max_q;
      max_ts_q    <= r3_max_ts_q;
      len_q       <= r3_len_q;
      ovr_q       <= r3_ovr_q;
      peak_q      <= peak;
      emit_long_q <= r3_emit_long_q;
      rec_valid_q <= rec_valid;
    end
  end

  // The record is wired from rank RANKS: the emitting sample's state is the pulse's.
  always_comb begin
    rec_o                                   = '0;
    rec_o.ts_low                            = max_ts_q[TS_LOW_W-1:0];
    rec_o.channel                           = {DP_FIELD, sideband_q[RANKS].slot};
    rec_o.flags[cedar_pkg::FLAG_OVER_RANGE] = ovr_q;
    rec_o.flags[cedar_pkg::FLAG_LONG_PULSE] = emit_long_q;
    rec_o.peak                              = peak_q;
  end

  assign tick_o      = sideband_q[RANKS].tick;
  assign valid_o     = sideband_q[RANKS].valid;
  assign slot_o      = sideband_q[RANKS].slot;
  assign apply_o     = sideband_q[RANKS].apply;
  assign rec_valid_o = rec_valid_q;

  // -------------------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------------------

  // Recursion alignment: the state entering with a sample is that slot's own, written four
  // cycles earlier.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tick_i && sideband_q[RANKS].tick |-> slot_i == sideband_q[RANKS].slot)
  else $error("cedar_peak_detect: ring misaligned, state returns to another slot");

  // The slot sequence steps by one modulo 4 in every cycle once slots are ticking.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sideband_q[2].tick |->
                   sideband_q[1].tick && sideband_q[1].slot == sideband_q[2].slot + SLOT_W'(1))
  else $error("cedar_peak_detect: slot sequence broken");

  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_switch_check
    // A slot's active threshold and enable change only as its marked sample enters.
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$stable(
        {active_threshold_q[slot], active_enable_q[slot]}
    ) |-> sideband_q[1].apply && sideband_q[1].slot == SLOT_W'(slot))
    else $error("cedar_peak_detect: threshold or enable switched off a sample boundary");
  end

  // No record from a slot without a channel, or from a channel disabled for that sample.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rec_valid_o |-> valid_o && active_enable_q[slot_o] && SLOT_PRESENT[slot_o])
  else $error("cedar_peak_detect: record from an invalid or disabled slot");

  // A slot without a channel is never presented as valid.
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> SLOT_PRESENT[slot_i])
  else $error("cedar_peak_detect: valid sample on a slot without a channel");

  // The threshold compare uses the value active for the sample's slot.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   r1_threshold_q == active_threshold_q[sideband_q[1].slot])
  else $error("cedar_peak_detect: threshold differs from the active copy");

  // The upper clamp agrees with a compare of the rounded value against the field's range.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   peak_over == ((max_rounded >>> ROUND_SHIFT) > PEAK_MAX_WIDE))
  else $error("cedar_peak_detect: peak clamp decision wrong");

  // A long record leaves the channel in LONG, an ordinary one in IDLE.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rec_valid_o |-> state_q == (emit_long_q ? PEAK_LONG : PEAK_IDLE))
  else $error("cedar_peak_detect: record emitted from the wrong state");

  // The state is always a named one; an armed pulse is shorter than the long-pulse limit.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   state_q inside {PEAK_IDLE, PEAK_ARMED, PEAK_LONG})
  else $error("cedar_peak_detect: illegal state encoding");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   state_q == PEAK_ARMED |-> len_q != '0 && len_q < LONG_LIMIT)
  else $error("cedar_peak_detect: armed pulse length out of range");

endmodule
