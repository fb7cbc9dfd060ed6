// cedar_tsync_timebase: the block's local time {n, p} by the timestamp rule: n counts capture
// edges of the sample strobe since reset release (the timestamp of the next capture), p the
// cycles since the last capture edge. The successor of n is prepared in two halves.
module cedar_tsync_timebase (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         strobe_i,
    output cedar_tsync_pkg::local_time_t local_time_o,
    output cedar_pkg::timestamp_t        timestamp_o
);

  localparam int unsigned TS_W = cedar_pkg::TS_W;
  localparam int unsigned HALF_W = TS_W / 2;
  localparam int unsigned PHASE_W = cedar_tsync_pkg::PHASE_W;
  localparam logic [PHASE_W-1:0] PHASE_STROBE = PHASE_W'(3);

  logic                  [PHASE_W-1:0] phase_q;
  cedar_pkg::timestamp_t               count_q;
  cedar_pkg::timestamp_t               count_next_q;
  logic                                half_carry_q;
  logic                                after1_q;
  logic                                after2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q  <= '0;
      count_q  <= '0;
      after1_q <= 1'b0;
      after2_q <= 1'b0;
    end else begin
      phase_q  <= strobe_i ? '0 : phase_q + PHASE_W'(1);
      after1_q <= strobe_i;
      after2_q <= after1_q;
      if (strobe_i) begin
        count_q <= count_next_q;
      end
    end
  end

  // n + 1 in two 24-bit halves in the two cycles after a capture edge; the strobe comes four
  // cycles apart, so the successor is complete before the next capture edge loads it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_next_q <= TS_W'(1);
      half_carry_q <= 1'b0;
    end else if (after1_q) begin
      {half_carry_q, count_next_q[HALF_W-1:0]} <= {1'b0, count_q[HALF_W-1:0]} + (HALF_W + 1)'(1);
    end else if (after2_q) begin
      count_next_q[TS_W-1:HALF_W] <= count_q[TS_W-1:HALF_W] + HALF_W'(half_carry_q);
    end
  end

  assign local_time_o = {count_q, phase_q};
  assign timestamp_o  = count_q;

  // {n, p} is a cycle count only with a strobe in phase 3 exactly, as cedar_daq's is.
  assert property (@(posedge clk_i) disable iff (!rst_ni) strobe_i == (phase_q == PHASE_STROBE))
  else $error("cedar_tsync_timebase: sample strobe not one cycle in four from the fourth cycle");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(strobe_i))
  else $error("cedar_tsync_timebase: unknown strobe");
  // The local time advances by one cycle every cycle.
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) |-> local_time_o == $past(
      local_time_o
  ) + cedar_tsync_pkg::LT_W'(1))
  else $error("cedar_tsync_timebase: local time did not advance by one cycle");

endmodule
