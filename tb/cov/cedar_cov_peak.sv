// cedar_cov_peak: cover points of the peak detector (test plan, cover points), bound into every
// cedar_peak_detect: each state transition, and a coefficient switch arriving while the
// switching slot is inside a pulse, on each slot.
module cedar_cov_peak (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         update_i,
    input logic [cedar_pkg::SLOT_W-1:0] slot_i,
    input logic                         apply_i,
    input logic                         idle_i,
    input logic                         armed_i,
    input logic                         long_i,
    input logic                         next_idle_i,
    input logic                         next_armed_i,
    input logic                         next_long_i
);
  logic switch_in_pulse;

  assign switch_in_pulse = update_i && apply_i && armed_i;

  cov_peak_idle_armed :
  cover property (@(posedge clk_i) disable iff (!rst_ni) update_i && idle_i && next_armed_i);
  cov_peak_armed_idle :
  cover property (@(posedge clk_i) disable iff (!rst_ni) update_i && armed_i && next_idle_i);
  cov_peak_armed_long :
  cover property (@(posedge clk_i) disable iff (!rst_ni) update_i && armed_i && next_long_i);
  cov_peak_long_idle :
  cover property (@(posedge clk_i) disable iff (!rst_ni) update_i && long_i && next_idle_i);

  cov_coef_switch_in_pulse_slot0 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) switch_in_pulse && slot_i == 2'd0);
  cov_coef_switch_in_pulse_slot1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) switch_in_pulse && slot_i == 2'd1);
  cov_coef_switch_in_pulse_slot2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) switch_in_pulse && slot_i == 2'd2);
  cov_coef_switch_in_pulse_slot3 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) switch_in_pulse && slot_i == 2'd3);
endmodule

// The state update of cycle 3 sees a sample's slot state before (r2) and after (next) it.
bind cedar_peak_detect cedar_cov_peak u_cov_peak (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .update_i    (sideband_q[2].valid),
    .slot_i      (sideband_q[2].slot),
    .apply_i     (sideband_q[2].apply),
    .idle_i      (r2_state_q == PEAK_IDLE),
    .armed_i     (r2_state_q == PEAK_ARMED),
    .long_i      (r2_state_q == PEAK_LONG),
    .next_idle_i (state_next == PEAK_IDLE),
    .next_armed_i(state_next == PEAK_ARMED),
    .next_long_i (state_next == PEAK_LONG)
);
