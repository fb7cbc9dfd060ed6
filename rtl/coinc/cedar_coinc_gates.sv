// cedar_coinc_gates: the hit gate of every channel. A hit opens (or restarts) a gate of G
// sample periods, the hit's own included; a channel is gated while its gate is open.
// Stage 2 of the pipeline.
module cedar_coinc_gates #(
    parameter  cedar_coinc_pkg::coinc_cfg_t CFG        = cedar_coinc_pkg::COINC_CFG_DEFAULT,
    localparam int unsigned                 CHANNELS   = int'(CFG.channels),
    localparam int unsigned                 GATE_CNT_W = cedar_coinc_pkg::GATE_CNT_W
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  cedar_coinc_pkg::period_t                     period_i,
    input  cedar_coinc_pkg::chan_mask_t                  hits_i,
    // G - 1 of every channel, from the active settings.
    input  logic                        [GATE_CNT_W-1:0] gate_left_i[CHANNELS],
    output cedar_coinc_pkg::period_t                     period_o,
    output cedar_coinc_pkg::chan_mask_t                  hits_o,
    output cedar_coinc_pkg::chan_mask_t                  gated_o
);

  localparam cedar_coinc_pkg::chan_mask_t PRESENT =
      cedar_coinc_pkg::MAX_CHANNELS'((32'd1 << CHANNELS) - 1);

  logic                        [CHANNELS-1:0] gated;
  // The channels' results widened to the 16-bit mask, absent channels zero.
  cedar_coinc_pkg::chan_mask_t                gated_mask;
  always_comb begin
    gated_mask = '0;
    gated_mask[CHANNELS-1:0] = gated;
  end

  cedar_coinc_pkg::period_t                     period_q;
  cedar_coinc_pkg::chan_mask_t                  hits_q;
  cedar_coinc_pkg::chan_mask_t                  gated_q;
  // Periods of the open gate still to come after the current one.
  logic                        [GATE_CNT_W-1:0] left_q   [CHANNELS];

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : gen_channel
    assign gated[channel] = hits_i[channel] || (left_q[channel] != '0);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        left_q[channel] <= '0;
      end else if (period_i.valid) begin
        if (hits_i[channel]) begin
          left_q[channel] <= gate_left_i[channel];
        end else if (left_q[channel] != '0) begin
          left_q[channel] <= left_q[channel] - GATE_CNT_W'(1);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      period_q <= '0;
      hits_q   <= '0;
      gated_q  <= '0;
    end else begin
      period_q.valid <= period_i.valid;
      if (period_i.valid) begin
        period_q.gate_start <= period_i.gate_start;
        period_q.ts         <= period_i.ts;
        hits_q              <= hits_i;
        gated_q             <= gated_mask;
      end
    end
  end

  assign period_o = period_q;
  assign hits_o   = hits_q;
  assign gated_o  = gated_q;

  // A hit is always gated in its own period; absent channels are never gated.
  assert property (@(posedge clk_i) disable iff (!rst_ni) (hits_o & ~gated_o) == '0)
  else $error("cedar_coinc_gates: a hit outside its gate");
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gated_o & ~PRESENT) == '0)
  else $error("cedar_coinc_gates: absent channel gated");

endmodule
