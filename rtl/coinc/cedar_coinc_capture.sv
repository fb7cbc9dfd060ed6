// cedar_coinc_capture: registers the sample bus at the capture edge (as cedar_sample_capture
// does), keeps the 48-bit timestamp by the timestamp rule and starts one period token per
// capture, carrying the set's timestamp and whether it starts a rate gate.
module cedar_coinc_capture #(
    parameter  cedar_coinc_pkg::coinc_cfg_t CFG      = cedar_coinc_pkg::COINC_CFG_DEFAULT,
    localparam int unsigned                 SAMPLE_W = cedar_pkg::SAMPLE_W,
    localparam int unsigned                 BUS_W    = int'(CFG.channels) * SAMPLE_W
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 strobe_i,
    input  logic                     [BUS_W-1:0] sample_i,
    // High in a strobe cycle whose capture starts a rate gate.
    input  logic                                 gate_start_i,
    output logic                     [BUS_W-1:0] samples_o,
    output cedar_coinc_pkg::period_t             period_o,
    // Timestamp of the next capture; all 48 bits step at once, at the capture edge.
    output cedar_pkg::timestamp_t                next_ts_o
);

  localparam int unsigned HALF_W = cedar_pkg::TS_W / 2;

  logic                     [ BUS_W-1:0] samples_q;
  cedar_coinc_pkg::period_t              period_q;
  cedar_pkg::timestamp_t                 next_ts_q;
  // next_ts_q + 1, prepared in the two cycles after each capture in 24-bit halves with a
  // registered carry, so no 48-bit carry chain sits in one cycle.
  logic                     [HALF_W-1:0] inc_lo_q;
  logic                     [HALF_W-1:0] inc_hi_q;
  logic                                  inc_carry_q;
  logic                                  prep_hi_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      samples_q   <= '0;
      period_q    <= '0;
      next_ts_q   <= '0;
      inc_lo_q    <= HALF_W'(1);
      inc_hi_q    <= '0;
      inc_carry_q <= 1'b0;
      prep_hi_q   <= 1'b0;
    end else begin
      period_q.valid <= strobe_i;
      prep_hi_q      <= period_q.valid;
      if (strobe_i) begin
        samples_q           <= sample_i;
        period_q.gate_start <= gate_start_i;
        period_q.ts         <= next_ts_q;
        next_ts_q           <= {inc_hi_q, inc_lo_q};
      end
      if (period_q.valid) begin
        inc_lo_q    <= next_ts_q[HALF_W-1:0] + HALF_W'(1);
        inc_carry_q <= &next_ts_q[HALF_W-1:0];
      end
      if (prep_hi_q) begin
        inc_hi_q <= next_ts_q[cedar_pkg::TS_W-1:HALF_W] + HALF_W'(inc_carry_q);
      end
    end
  end

  assign samples_o = samples_q;
  assign period_o  = period_q;
  assign next_ts_o = next_ts_q;

  // The one-in-four rule: the increment is ready two cycles after a capture, and every stage
  // of the pipeline takes one cycle of the four.
  assert property (@(posedge clk_i) disable iff (!rst_ni) strobe_i |=> !strobe_i [* 3])
  else $error("cedar_coinc_capture: strobes less than four cycles apart");

  // The token is one cycle wide and follows the capture edge.
  assert property (@(posedge clk_i) disable iff (!rst_ni) period_o.valid == $past(strobe_i))
  else $error("cedar_coinc_capture: period token out of step with the capture");

  // Consecutive sets have consecutive timestamps.
  assert property (@(posedge clk_i) disable iff (!rst_ni) strobe_i |=> next_ts_o == $past(
      next_ts_o
  ) + cedar_pkg::TS_W'(1))
  else $error("cedar_coinc_capture: timestamp did not step by one");

  assert property (@(posedge clk_i) disable iff (!rst_ni) period_o.valid |-> period_o.ts + 1'b1 == next_ts_o)
  else $error("cedar_coinc_capture: token timestamp is not the captured set's");

endmodule
