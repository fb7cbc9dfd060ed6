// cedar_strobe_gen: sample-period timing. A phase counter 0..3 from reset release, the sample
// strobe in phase 3 and the 48-bit timestamp of the next capture, which steps at the rising
// edge that ends each strobe cycle (the capture edge).
module cedar_strobe_gen (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    output logic                                          strobe_o,
    output logic                  [cedar_pkg::SLOT_W-1:0] phase_o,
    output cedar_pkg::timestamp_t                         timestamp_o
);

  // One phase per cycle of the sample period, so a phase is as wide as a slot index.
  localparam int unsigned PHASE_W = cedar_pkg::SLOT_W;
  localparam logic [PHASE_W-1:0] PHASE_LOW_SEGMENT = PHASE_W'(0);
  localparam logic [PHASE_W-1:0] PHASE_MID_SEGMENT = PHASE_W'(1);
  localparam logic [PHASE_W-1:0] PHASE_HIGH_SEGMENT = PHASE_W'(2);
  localparam logic [PHASE_W-1:0] PHASE_STROBE = PHASE_W'(3);
  // The increment is prepared in three 16-bit segments, one per cycle before the strobe.
  localparam int unsigned SEGMENT_W = 16;
  localparam int unsigned LOW_LSB = 0;
  localparam int unsigned MID_LSB = SEGMENT_W;
  localparam int unsigned HIGH_LSB = 2 * SEGMENT_W;

  if (cedar_pkg::TS_W != 3 * SEGMENT_W) begin : gen_ts_width_check
    $error("cedar_strobe_gen: the timestamp must be three 16-bit segments");
  end
  if (cedar_pkg::STAGE_CYCLES != 4) begin : gen_period_check
    $error("cedar_strobe_gen: the sample period must be four cycles");
  end

  logic                  [PHASE_W-1:0] phase_q;
  logic                                strobe_q;
  cedar_pkg::timestamp_t               timestamp_q;
  // Timestamp plus one, built a segment per cycle; loaded at the capture edge.
  cedar_pkg::timestamp_t               timestamp_next_q;
  logic                                carry_low_q;
  logic                                carry_mid_q;

  // The phase is a modulo-4 count: its wrap is the start of the next sample period.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q  <= PHASE_LOW_SEGMENT;
      strobe_q <= 1'b0;
    end else begin
      phase_q  <= phase_q + PHASE_W'(1);
      strobe_q <= (phase_q == PHASE_STROBE - PHASE_W'(1));
    end
  end

  // Each segment adds the carry registered by the segment below one cycle earlier, so no
  // carry chain is longer than 16 bits. The count wraps after 2^48 periods (about 32 days).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timestamp_next_q <= '0;
      carry_low_q      <= 1'b0;
      carry_mid_q      <= 1'b0;
    end else begin
      unique case (phase_q)
        PHASE_LOW_SEGMENT: begin
          {carry_low_q, timestamp_next_q[LOW_LSB+:SEGMENT_W]} <=
              {1'b0, timestamp_q[LOW_LSB+:SEGMENT_W]} + (SEGMENT_W + 1)'(1);
        end
        PHASE_MID_SEGMENT: begin
          {carry_mid_q, timestamp_next_q[MID_LSB+:SEGMENT_W]} <=
              {1'b0, timestamp_q[MID_LSB+:SEGMENT_W]} + (SEGMENT_W + 1)'(carry_low_q);
        end
        PHASE_HIGH_SEGMENT: begin
          timestamp_next_q[HIGH_LSB+:SEGMENT_W] <=
              timestamp_q[HIGH_LSB+:SEGMENT_W] + SEGMENT_W'(carry_mid_q);
        end
        PHASE_STROBE: begin
          // The prepared value is complete; the capture edge loads it below.
        end
      endcase
    end
  end

  // All 48 bits step together at the capture edge.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timestamp_q <= '0;
    end else if (strobe_q) begin
      timestamp_q <= timestamp_next_q;
    end
  end

  assign strobe_o    = strobe_q;
  assign phase_o     = phase_q;
  assign timestamp_o = timestamp_q;

  // The strobe is the registered decode of phase 3.
  assert property (@(posedge clk_i) disable iff (!rst_ni) strobe_o == (phase_o == PHASE_STROBE))
  else $error("cedar_strobe_gen: strobe outside phase 3");

  // The phase advances by one every cycle.
  assert property (@(posedge clk_i) disable iff (!rst_ni) phase_o == $past(
      phase_o
  ) + PHASE_W'(1) || $past(
      !rst_ni
  ))
  else $error("cedar_strobe_gen: phase did not advance");

  // The timestamp steps by exactly one at each capture edge and holds otherwise.
  assert property (@(posedge clk_i) disable iff (!rst_ni) strobe_o |=> timestamp_o == $past(
      timestamp_o
  ) + cedar_pkg::TS_W'(1))
  else $error("cedar_strobe_gen: timestamp did not step by one at the capture edge");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !strobe_o |=> $stable(timestamp_o))
  else $error("cedar_strobe_gen: timestamp changed outside a capture edge");

endmodule
