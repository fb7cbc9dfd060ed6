// cedar_cov_dp: cover points of a channel datapath (test plan, cover points), bound into every
// cedar_channel_dp: a bank switch entering each stage, running samples at both rails,
// over-range and long-pulse records, records on all four slots of one sample period, and a
// reset while the datapath runs.
module cedar_cov_dp (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               in_valid_i,
    input logic               in_run_i,
    input cedar_pkg::sample_t in_sample_i,
    input logic               rec_valid_i,
    input cedar_pkg::record_t rec_i,
    input logic               switch_baseline_i,
    input logic               switch_section1_i,
    input logic               switch_section2_i,
    input logic               switch_peak_i
);
  import cedar_pkg::*;

  logic [SLOT_W-1:0] rec_slot;
  logic              running_seen_q;

  assign rec_slot = rec_i.channel[SLOT_W-1:0];

  initial running_seen_q = 1'b0;
  always @(posedge clk_i) begin
    running_seen_q <= rst_ni && in_valid_i && in_run_i;
  end

  cov_coef_switch_baseline :
  cover property (@(posedge clk_i) disable iff (!rst_ni) switch_baseline_i);
  cov_coef_switch_iir1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) switch_section1_i);
  cov_coef_switch_iir2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) switch_section2_i);
  cov_coef_switch_peak :
  cover property (@(posedge clk_i) disable iff (!rst_ni) switch_peak_i);

  cov_over_range_zero :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && in_run_i && in_sample_i == '0);
  cov_over_range_full_scale :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      in_valid_i && in_run_i && in_sample_i == SAMPLE_FULL_SCALE);
  cov_over_range_record :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      rec_valid_i && rec_i.flags[FLAG_OVER_RANGE]);
  cov_long_pulse_record :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      rec_valid_i && rec_i.flags[FLAG_LONG_PULSE]);
  // Slots leave the datapath one per cycle in order, so four records on consecutive cycles
  // for slots 0 to 3 come from one sample period.
  cov_simultaneous_four_slots :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      rec_valid_i && rec_slot == 2'd0 ##1 rec_valid_i && rec_slot == 2'd1
      ##1 rec_valid_i && rec_slot == 2'd2 ##1 rec_valid_i && rec_slot == 2'd3);
  cov_dp_reset_running :
  cover property (@(posedge clk_i) !rst_ni && running_seen_q);
endmodule

bind cedar_channel_dp cedar_cov_dp u_cov_dp (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .in_valid_i       (in_valid_i),
    .in_run_i         (in_run_i),
    .in_sample_i      (in_sample_i),
    .rec_valid_i      (rec_valid_o),
    .rec_i            (rec_o),
    .switch_baseline_i(apply && in_valid_i),
    .switch_section1_i(base_apply && base_valid),
    .switch_section2_i(section1_apply && section1_valid),
    .switch_peak_i    (section2_apply && section2_valid)
);
