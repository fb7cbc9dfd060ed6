// cedar_iir_section: one-pole low-pass y += k * (u - y) of the channel datapath, for the four
// time-multiplexed channels. Four-cycle C-slow ring: subtract; the two 28 x 8 partial
// products; their sum with the rounding constant, shifted; add with saturation.
module cedar_iir_section #(
    // Active coefficient of every slot after reset (k1 in section 1, k2 in section 2).
    parameter logic [cedar_pkg::COEF_W-1:0] RESET_COEF = cedar_pkg::COEF_RESET.k1
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    // Section input u (Q15.12) and side-band, one slot per cycle.
    input  logic                                tick_i,
    input  logic                                valid_i,
    input  logic        [cedar_pkg::SLOT_W-1:0] slot_i,
    input  logic signed [cedar_pkg::FILT_W-1:0] filter_in_i,
    input  logic                                run_i,
    input  logic                                over_range_i,
    input  logic                                apply_i,
    // Shadow coefficient k_code of each slot, copied when the apply marker arrives.
    input  logic        [cedar_pkg::COEF_W-1:0] shadow_coef_i[cedar_pkg::SLOTS_PER_DP],
    // The same sample four cycles later, with the section output y'.
    output logic                                tick_o,
    output logic                                valid_o,
    output logic        [cedar_pkg::SLOT_W-1:0] slot_o,
    output logic signed [cedar_pkg::FILT_W-1:0] filter_out_o,
    output logic                                run_o,
    output logic                                over_range_o,
    output logic                                apply_o
);

  localparam int unsigned SLOTS = cedar_pkg::SLOTS_PER_DP;
  localparam int unsigned SLOT_W = cedar_pkg::SLOT_W;
  localparam int unsigned RANKS = cedar_pkg::STAGE_CYCLES;
  localparam int unsigned COEF_W = cedar_pkg::COEF_W;
  // y and u: signed Q15.12.
  localparam int unsigned FILT_W = cedar_pkg::FILT_W;
  // e = u - y: signed, exact.
  localparam int unsigned ERR_W = FILT_W + 1;
  // The 16-bit coefficient is multiplied in two 8-bit halves.
  localparam int unsigned HALF_W = COEF_W / 2;
  // e * k[7:0] and e * k[15:8]: signed, exact (|e| < 2^27, each half < 2^8).
  localparam int unsigned PART_W = ERR_W + HALF_W;
  // p = e * k_code: signed, exact.
  localparam int unsigned PROD_W = ERR_W + COEF_W;
  // delta = (p + 2^15) >>> 16.
  localparam int unsigned DELTA_W = PROD_W - COEF_W;
  // y + delta before saturation.
  localparam int unsigned SUM_W = FILT_W + 2;
  localparam logic signed [PROD_W-1:0] ROUND_HALF = PROD_W'(1) <<< (COEF_W - 1);
  localparam logic signed [FILT_W-1:0] FILT_MAX = {1'b0, {(FILT_W - 1) {1'b1}}};
  localparam logic signed [FILT_W-1:0] FILT_MIN = {1'b1, {(FILT_W - 1) {1'b0}}};

  if (RANKS != 4) begin : gen_ranks_check
    $error("cedar_iir_section: the recursion is split over exactly four cycles");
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
  // Active coefficient per slot. The marked sample copies its slot's shadow value as it
  // enters rank 1; it and every later sample of the slot use the new value, every earlier
  // one has left the first cycle already (a slot's samples are four cycles apart).
  // -------------------------------------------------------------------------------------
  // A packed per-slot array, so assertions can take the history of one slot's copy.
  logic [SLOTS-1:0][COEF_W-1:0] active_coef_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        active_coef_q[slot] <= RESET_COEF;
      end
    end else if (apply_i) begin
      active_coef_q[slot_i] <= shadow_coef_i[slot_i];
    end
  end

  // Per-slot state y, in rank RANKS.
  logic signed [FILT_W-1:0] filter_q;

  // -------------------------------------------------------------------------------------
  // Cycle 1: e = u - y. The slot's coefficient is selected here, beside the subtract, so the
  // multiply in cycle 2 starts straight from registers; the marked sample takes the shadow
  // value that its slot's active copy loads at the same edge. A cycle without a sample
  // multiplies by zero, so delta is zero and cycle 4 keeps the state with no multiplexer
  // behind its adder (k_code = 0 freezes the section).
  // -------------------------------------------------------------------------------------
  logic signed [ ERR_W-1:0] error;
  logic        [COEF_W-1:0] coef_use;

  assign error = ERR_W'(filter_in_i) - ERR_W'(filter_q);

  always_comb begin
    if (!valid_i) begin
      coef_use = '0;
    end else if (apply_i) begin
      coef_use = shadow_coef_i[slot_i];
    end else begin
      coef_use = active_coef_q[slot_i];
    end
  end

  logic signed [ ERR_W-1:0] r1_error_q;
  logic signed [FILT_W-1:0] r1_filter_q;
  logic        [COEF_W-1:0] r1_coef_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r1_error_q  <= '0;
      r1_filter_q <= '0;
      r1_coef_q   <= '0;
    end else begin
      r1_error_q  <= error;
      r1_filter_q <= filter_q;
      r1_coef_q   <= coef_use;
    end
  end

  // -------------------------------------------------------------------------------------
  // Cycle 2: the two partial products e * k[7:0] and e * k[15:8].
  // -------------------------------------------------------------------------------------
  // Each coefficient half as a non-negative signed operand, so the products are signed.
  logic signed [  HALF_W:0] coef_low;
  logic signed [  HALF_W:0] coef_high;
  logic signed [PART_W-1:0] part_low;
  logic signed [PART_W-1:0] part_high;

  always_comb begin
    coef_low  = $signed({1'b0, r1_coef_q[HALF_W-1:0]});
    coef_high = $signed({1'b0, r1_coef_q[COEF_W-1:HALF_W]});
    part_low  = PART_W'(r1_error_q) * PART_W'(coef_low);
    part_high = PART_W'(r1_error_q) * PART_W'(coef_high);
  end

  logic signed [PART_W-1:0] r2_part_low_q;
  logic signed [PART_W-1:0] r2_part_high_q;
  logic signed [FILT_W-1:0] r2_filter_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r2_part_low_q  <= '0;
      r2_part_high_q <= '0;
      r2_filter_q    <= '0;
    end else begin
      r2_part_low_q  <= part_low;
      r2_part_high_q <= part_high;
      r2_filter_q    <= r1_filter_q;
    end
  end

  // -------------------------------------------------------------------------------------
  // Cycle 3: p + 2^15 = e*k[7:0] + (e*k[15:8] << 8) + 2^15; delta is its top 28 bits.
  // -------------------------------------------------------------------------------------
  logic signed [ PROD_W-1:0] product_rounded;
  logic signed [DELTA_W-1:0] delta;

  always_comb begin
    // Exact in 44 bits: |p| < 2^43 - 2^15.
    product_rounded = PROD_W'(r2_part_low_q) + (PROD_W'(r2_part_high_q) <<< HALF_W) + ROUND_HALF;
    delta           = DELTA_W'(product_rounded >>> COEF_W);
  end

  logic signed [DELTA_W-1:0] r3_delta_q;
  logic signed [ FILT_W-1:0] r3_filter_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r3_delta_q  <= '0;
      r3_filter_q <= '0;
    end else begin
      r3_delta_q  <= delta;
      r3_filter_q <= r2_filter_q;
    end
  end

  // -------------------------------------------------------------------------------------
  // Cycle 4: y' = sat_27(y + delta). The sum overflows 27 bits exactly when its top three
  // bits differ; the sign bit picks the rail. Only that test and one multiplexer follow the
  // adder.
  // -------------------------------------------------------------------------------------
  logic signed [ SUM_W-1:0] filter_sum;
  logic                     sum_overflow;
  logic signed [FILT_W-1:0] filter_next;

  always_comb begin
    filter_sum   = SUM_W'(r3_filter_q) + SUM_W'(r3_delta_q);
    sum_overflow = !(filter_sum[SUM_W-1:FILT_W-1] inside {'0, '1});
    if (sum_overflow) begin
      filter_next = filter_sum[SUM_W-1] ? FILT_MIN : FILT_MAX;
    end else begin
      filter_next = FILT_W'(filter_sum);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filter_q <= '0;
    end else begin
      filter_q <= filter_next;
    end
  end

  assign tick_o       = sideband_q[RANKS].tick;
  assign valid_o      = sideband_q[RANKS].valid;
  assign slot_o       = sideband_q[RANKS].slot;
  assign filter_out_o = filter_q;
  assign run_o        = sideband_q[RANKS].run;
  assign over_range_o = sideband_q[RANKS].over_range;
  assign apply_o      = sideband_q[RANKS].apply;

  // -------------------------------------------------------------------------------------
  // Assertions
  // -------------------------------------------------------------------------------------

  // Recursion alignment: the state entering with a sample is that slot's own, written four
  // cycles earlier.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tick_i && sideband_q[RANKS].tick |-> slot_i == sideband_q[RANKS].slot)
  else $error("cedar_iir_section: ring misaligned, state returns to another slot");

  // The slot sequence steps by one modulo 4 in every cycle once slots are ticking.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sideband_q[2].tick |->
                   sideband_q[1].tick && sideband_q[1].slot == sideband_q[2].slot + SLOT_W'(1))
  else $error("cedar_iir_section: slot sequence broken");

  for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_switch_check
    // A slot's active coefficient changes only as its marked sample enters the stage.
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$stable(
        active_coef_q[slot]
    ) |-> sideband_q[1].apply && sideband_q[1].slot == SLOT_W'(slot))
    else $error("cedar_iir_section: coefficient switched off a sample boundary");
  end

  // With 0 <= k < 1, y' lies between y and u: the saturation never acts.
  assert property (@(posedge clk_i) disable iff (!rst_ni) !sum_overflow)
  else $error("cedar_iir_section: filter sum out of range");

  // The overflow test agrees with a plain range compare of the sum.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sum_overflow == (filter_sum > SUM_W'(FILT_MAX) || filter_sum < SUM_W'(FILT_MIN)))
  else $error("cedar_iir_section: saturation test wrong");

  // A cycle without a sample keeps the slot's state.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !sideband_q[3].valid |-> filter_next == r3_filter_q)
  else $error("cedar_iir_section: state changed without a sample");

  // A sample is multiplied by the coefficient active for its slot, a gap by zero.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   r1_coef_q == (sideband_q[1].valid ? active_coef_q[sideband_q[1].slot] : '0))
  else $error("cedar_iir_section: multiply coefficient differs from the active copy");

endmodule
