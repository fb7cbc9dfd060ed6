// cedar_coinc_disc: leading-edge discriminator of every channel on the raw captured sample:
// a hit when an armed channel crosses its level in the set polarity; re-armed once the
// sample is back past the level by the hysteresis. Stage 1 of the pipeline.
module cedar_coinc_disc #(
    parameter  cedar_coinc_pkg::coinc_cfg_t CFG      = cedar_coinc_pkg::COINC_CFG_DEFAULT,
    localparam int unsigned                 CHANNELS = int'(CFG.channels),
    localparam int unsigned                 SAMPLE_W = cedar_pkg::SAMPLE_W
) (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  cedar_coinc_pkg::period_t                            period_i,
    input  logic                        [CHANNELS*SAMPLE_W-1:0] samples_i,
    input  cedar_coinc_pkg::disc_set_t                          disc_i   [CHANNELS],
    output cedar_coinc_pkg::period_t                            period_o,
    output cedar_coinc_pkg::chan_mask_t                         hits_o
);

  localparam cedar_coinc_pkg::chan_mask_t PRESENT =
      cedar_coinc_pkg::MAX_CHANNELS'((32'd1 << CHANNELS) - 1);

  logic                        [CHANNELS-1:0] hit;
  // The channels' results widened to the 16-bit mask, absent channels zero.
  cedar_coinc_pkg::chan_mask_t                hit_mask;
  always_comb begin
    hit_mask = '0;
    hit_mask[CHANNELS-1:0] = hit;
  end

  cedar_coinc_pkg::period_t                   period_q;
  cedar_coinc_pkg::chan_mask_t                hits_q;
  logic                        [CHANNELS-1:0] armed_q;

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : gen_channel
    logic [SAMPLE_W-1:0] sample;
    logic                crossing;
    logic                rearm;

    assign sample = samples_i[channel*SAMPLE_W+:SAMPLE_W];
    // A clamped re-arm level of 0 (positive) or full scale (negative) never re-arms.
    assign crossing  = disc_i[channel].negative ? (sample <= disc_i[channel].level)
                                             : (sample >= disc_i[channel].level);
    assign rearm  = disc_i[channel].negative ? (sample > disc_i[channel].rearm)
                                             : (sample < disc_i[channel].rearm);
    assign hit[channel] = armed_q[channel] && crossing;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        armed_q[channel] <= 1'b0;
      end else if (period_i.valid) begin
        armed_q[channel] <= armed_q[channel] ? !crossing : rearm;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      period_q <= '0;
      hits_q   <= '0;
    end else begin
      period_q.valid <= period_i.valid;
      if (period_i.valid) begin
        period_q.gate_start <= period_i.gate_start;
        period_q.ts         <= period_i.ts;
        hits_q              <= hit_mask;
      end
    end
  end

  assign period_o = period_q;
  assign hits_o   = hits_q;

  // A hit disarms its channel: no channel hits in two periods in a row (hits_q still holds
  // the previous period's hits when the next token arrives).
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   period_i.valid |-> (hit_mask & hits_q) == '0)
  else $error("cedar_coinc_disc: a channel hit in two consecutive periods");
  assert property (@(posedge clk_i) disable iff (!rst_ni) (hits_o & ~PRESENT) == '0)
  else $error("cedar_coinc_disc: hit on an absent channel");

endmodule
