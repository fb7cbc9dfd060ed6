// cedar_tsync_divider: sequential restoring divider for the fraction step, floor(2^(32+F) /
// period) for a period above 2^F cycles: one quotient bit per cycle, 32 iterations, each a
// 33-bit subtract and select.
module cedar_tsync_divider #(
    parameter int unsigned SUB_BITS = 26
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        start_i,
    input  logic [31:0] period_i,
    output logic        busy_o,
    output logic        done_o,
    output logic [31:0] quotient_o
);

  localparam int unsigned ITER_W = $clog2(cedar_tsync_pkg::DIV_ITERATIONS + 1);
  localparam logic [ITER_W-1:0] ITERATIONS = ITER_W'(cedar_tsync_pkg::DIV_ITERATIONS);
  // The dividend 2^(32+F) over 32 quotient bits: the partial remainder of its upper bits is
  // 2^F, below any legal divisor, so the quotient bits above 31 are zero.
  localparam logic [31:0] REMAINDER_START = 32'd1 << SUB_BITS;

  logic [ITER_W-1:0] left_q;
  logic [      31:0] divisor_q;
  logic [      31:0] remainder_q;
  logic [      31:0] quotient_q;
  logic              done_q;
  logic [      33:0] trial;

  // The remainder stays below the divisor, so twice it fits 33 bits.
  assign trial = {1'b0, remainder_q, 1'b0} - {2'b00, divisor_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_q      <= '0;
      divisor_q   <= '0;
      remainder_q <= '0;
      quotient_q  <= '0;
      done_q      <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (start_i) begin
        left_q      <= ITERATIONS;
        divisor_q   <= period_i;
        remainder_q <= REMAINDER_START;
        quotient_q  <= '0;
      end else if (left_q != '0) begin
        left_q <= left_q - ITER_W'(1);
        done_q <= (left_q == ITER_W'(1));
        if (!trial[33]) begin
          remainder_q <= trial[31:0];
          quotient_q  <= {quotient_q[30:0], 1'b1};
        end else begin
          remainder_q <= {remainder_q[30:0], 1'b0};
          quotient_q  <= {quotient_q[30:0], 1'b0};
        end
      end
    end
  end

  assign busy_o     = (left_q != '0);
  assign done_o     = done_q;
  assign quotient_o = quotient_q;

  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_o)
  else $error("cedar_tsync_divider: started while busy");
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> period_i > REMAINDER_START)
  else $error("cedar_tsync_divider: divisor at or below 2^F");
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_o && !trial[33] |-> !trial[32])
  else $error("cedar_tsync_divider: difference above the divisor");
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy_o |-> remainder_q < divisor_q)
  else $error("cedar_tsync_divider: partial remainder not below the divisor");
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |=> busy_o [* 32] ##1 done_o)
  else $error("cedar_tsync_divider: division did not take 32 iterations");

endmodule
