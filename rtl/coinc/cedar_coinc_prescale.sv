// cedar_coinc_prescale: one-in-N prescaler of one term. A countdown, 0 after reset: a firing
// at 0 passes and reloads N - 1; any other firing is suppressed and counts down. The first
// firing after reset passes, then every N-th.
module cedar_coinc_prescale #(
    localparam int unsigned PRESCALE_W = cedar_coinc_pkg::PRESCALE_W
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  valid_i,
    input  logic                  fire_i,
    input  logic [PRESCALE_W-1:0] prescale_i,
    output logic                  fired_o,
    output logic                  triggered_o
);

  logic [PRESCALE_W-1:0] countdown_q;
  // countdown_q == 0, kept as a register so the pass is one gate after the firing.
  logic                  zero_q;
  logic                  fired_q;
  logic                  triggered_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      countdown_q <= '0;
      zero_q      <= 1'b1;
      fired_q     <= 1'b0;
      triggered_q <= 1'b0;
    end else if (valid_i) begin
      fired_q     <= fire_i;
      triggered_q <= fire_i && zero_q;
      if (fire_i) begin
        if (zero_q) begin
          countdown_q <= prescale_i - PRESCALE_W'(1);
          zero_q      <= (prescale_i == PRESCALE_W'(1));
        end else begin
          countdown_q <= countdown_q - PRESCALE_W'(1);
          zero_q      <= (countdown_q == PRESCALE_W'(1));
        end
      end
    end
  end

  assign fired_o     = fired_q;
  assign triggered_o = triggered_q;

  assert property (@(posedge clk_i) disable iff (!rst_ni) zero_q == (countdown_q == '0))
  else $error("cedar_coinc_prescale: zero flag out of step with the countdown");
  assert property (@(posedge clk_i) disable iff (!rst_ni) triggered_o |-> fired_o)
  else $error("cedar_coinc_prescale: trigger without a firing");
  assert property (@(posedge clk_i) disable iff (!rst_ni) prescale_i != '0)
  else $error("cedar_coinc_prescale: prescale of zero");

endmodule
