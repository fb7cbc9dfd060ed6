// fv_channel_dp_dut: cedar_channel_dp as datapath 0 of four channels, read without its
// assertions. Shows the harness each slot's shadow set, the apply marker and slot at every
// stage input, every stage's active copies, packed per slot, and the marker leaving the last
// stage.
`default_nettype none

module fv_channel_dp_dut
  import cedar_pkg::*;
#(
    // {k1, k2, threshold, enable, negative, shift, guard, holdoff}
    localparam int unsigned SET_W = 2 * COEF_W + 2 * SAMPLE_W + 2 + SHIFT_W + HOLDOFF_W,
    // {shift, guard, holdoff, negative} of the baseline tracker
    localparam int unsigned BASE_W = SHIFT_W + SAMPLE_W + HOLDOFF_W + 1,
    // {threshold, enable} of the peak detector
    localparam int unsigned PEAK_SET_W = SAMPLE_W + 1
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic                                          in_valid_i,
    input  logic                                          in_tick_i,
    input  logic       [      SLOT_W-1:0]                 in_slot_i,
    input  sample_t                                       in_sample_i,
    input  timestamp_t                                    in_ts_i,
    input  logic                                          in_run_i,
    input  logic                                          bank_wr_valid_i,
    input  bank_wr_t                                      bank_wr_i,
    output logic       [SLOTS_PER_DP-1:0]                 bank_busy_o,
    output logic       [SLOTS_PER_DP-1:0][     SET_W-1:0] shadow_o,
    // Marker and slot entering the baseline tracker, IIR 1, IIR 2 and the peak detector.
    output logic       [             3:0]                 stage_apply_o,
    output logic       [             3:0][    SLOT_W-1:0] stage_slot_o,
    output logic       [SLOTS_PER_DP-1:0][    BASE_W-1:0] base_active_o,
    output logic       [SLOTS_PER_DP-1:0][    COEF_W-1:0] k1_active_o,
    output logic       [SLOTS_PER_DP-1:0][    COEF_W-1:0] k2_active_o,
    output logic       [SLOTS_PER_DP-1:0][PEAK_SET_W-1:0] peak_active_o,
    // The marker and slot leaving the last stage.
    output logic                                          exit_apply_o,
    output logic       [      SLOT_W-1:0]                 exit_slot_o
);

  // The switch does not depend on the channel count; four channels fill every slot.
  function automatic cfg_t formal_cfg();
    cfg_t cfg = CFG_DEFAULT;
    cfg.channels = 5'd4;
    return cfg;
  endfunction
  localparam cfg_t CFG = formal_cfg();

  // verilator lint_off PINCONNECTEMPTY  // the harness checks the switch, not the samples
  cedar_channel_dp #(
      .CFG     (CFG),
      .DP_INDEX(0)
  ) u_dp (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .in_valid_i         (in_valid_i),
      .in_tick_i          (in_tick_i),
      .in_slot_i          (in_slot_i),
      .in_sample_i        (in_sample_i),
      .in_ts_i            (in_ts_i),
      .in_run_i           (in_run_i),
      .bank_wr_valid_i    (bank_wr_valid_i),
      .bank_wr_i          (bank_wr_i),
      .bank_busy_o        (bank_busy_o),
      .bank_applied_o     (),
      .bank_applied_slot_o(),
      .bank_applied_ts_o  (),
      .out_tick_o         (),
      .out_slot_o         (exit_slot_o),
      .out_valid_o        (),
      .rec_valid_o        (),
      .rec_o              ()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign exit_apply_o  = u_dp.peak_tick && u_dp.peak_apply;
  assign stage_apply_o = {u_dp.section2_apply, u_dp.section1_apply, u_dp.base_apply, u_dp.apply};
  assign stage_slot_o  = {u_dp.section2_slot, u_dp.section1_slot, u_dp.base_slot, in_slot_i};

  for (genvar slot = 0; slot < SLOTS_PER_DP; slot++) begin : gen_slot
    assign shadow_o[slot] = {
      u_dp.shadow_k1_q[slot],
      u_dp.shadow_k2_q[slot],
      u_dp.shadow_threshold_q[slot],
      u_dp.shadow_enable_q[slot],
      u_dp.shadow_negative_q[slot],
      u_dp.shadow_shift_q[slot],
      u_dp.shadow_guard_q[slot],
      u_dp.shadow_holdoff_q[slot]
    };
    assign base_active_o[slot] = {
      u_dp.u_baseline.active_shift_q[slot],
      u_dp.u_baseline.active_guard_q[slot],
      u_dp.u_baseline.active_holdoff_q[slot],
      u_dp.u_baseline.active_negative_q[slot]
    };
    assign k1_active_o[slot] = u_dp.u_section1.active_coef_q[slot];
    assign k2_active_o[slot] = u_dp.u_section2.active_coef_q[slot];
    assign peak_active_o[slot] = {
      u_dp.u_peak_detect.active_threshold_q[slot], u_dp.u_peak_detect.active_enable_q[slot]
    };
  end

endmodule

`default_nettype wire
