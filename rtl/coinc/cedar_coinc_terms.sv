// cedar_coinc_terms: the four trigger terms. Stage 3 counts the gated channels of each
// require mask (first popcount stage) and looks for a gated veto channel; stage 4 compares
// the count with M, takes the rising edge of the condition and applies the prescale.
module cedar_coinc_terms #(
    localparam int unsigned TERMS  = cedar_coinc_pkg::TERMS,
    localparam int unsigned MULT_W = cedar_coinc_pkg::MULT_W
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  cedar_coinc_pkg::period_t    period_i,
    input  cedar_coinc_pkg::chan_mask_t hits_i,
    input  cedar_coinc_pkg::chan_mask_t gated_i,
    input  cedar_coinc_pkg::term_set_t  terms_i    [TERMS],
    output cedar_coinc_pkg::period_t    period_o,
    output cedar_coinc_pkg::chan_mask_t hits_o,
    output cedar_coinc_pkg::chan_mask_t gated_o,
    output cedar_coinc_pkg::term_mask_t fired_o,
    output cedar_coinc_pkg::term_mask_t triggered_o
);

  // ---------------------------------------------------------------------------------------
  // Stage 3: group counts and veto
  // ---------------------------------------------------------------------------------------
  cedar_coinc_pkg::period_t                period3_q;
  cedar_coinc_pkg::chan_mask_t             hits3_q;
  cedar_coinc_pkg::chan_mask_t             gated3_q;
  logic                        [TERMS-1:0] veto3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      period3_q <= '0;
      hits3_q   <= '0;
      gated3_q  <= '0;
      veto3_q   <= '0;
    end else begin
      period3_q.valid <= period_i.valid;
      if (period_i.valid) begin
        period3_q.gate_start <= period_i.gate_start;
        period3_q.ts         <= period_i.ts;
        hits3_q              <= hits_i;
        gated3_q             <= gated_i;
        for (int term = 0; term < TERMS; term++) begin
          veto3_q[term] <= (gated_i & terms_i[term].veto) != '0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage 4: multiplicity, rising edge, prescale
  // ---------------------------------------------------------------------------------------
  cedar_coinc_pkg::period_t                period4_q;
  cedar_coinc_pkg::chan_mask_t             hits4_q;
  cedar_coinc_pkg::chan_mask_t             gated4_q;
  logic                        [TERMS-1:0] cond;
  logic                        [TERMS-1:0] cond_prev_q;
  logic                        [TERMS-1:0] fire;

  for (genvar term = 0; term < TERMS; term++) begin : gen_term
    logic [MULT_W-1:0] count;

    cedar_coinc_popcount u_popcount (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .enable_i(period_i.valid),
        .bits_i  (gated_i & terms_i[term].require),
        .count_o (count)
    );

    assign cond[term] = terms_i[term].enable && !veto3_q[term] && (count >= terms_i[term].mult);
    assign fire[term] = cond[term] && !cond_prev_q[term];

    cedar_coinc_prescale u_prescale (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .valid_i    (period3_q.valid),
        .fire_i     (fire[term]),
        .prescale_i (terms_i[term].prescale),
        .fired_o    (fired_o[term]),
        .triggered_o(triggered_o[term])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      period4_q   <= '0;
      hits4_q     <= '0;
      gated4_q    <= '0;
      cond_prev_q <= '0;
    end else begin
      period4_q.valid <= period3_q.valid;
      if (period3_q.valid) begin
        period4_q.gate_start <= period3_q.gate_start;
        period4_q.ts         <= period3_q.ts;
        hits4_q              <= hits3_q;
        gated4_q             <= gated3_q;
        cond_prev_q          <= cond;
      end
    end
  end

  assign period_o = period4_q;
  assign hits_o   = hits4_q;
  assign gated_o  = gated4_q;

  // A term fires once per rising condition: never in two consecutive periods, and only with
  // its condition true.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   period3_q.valid |-> (fire & fired_o) == '0)
  else $error("cedar_coinc_terms: a term fired in two consecutive periods");
  assert property (@(posedge clk_i) disable iff (!rst_ni) period4_q.valid |-> (fired_o & ~cond_prev_q) == '0)
  else $error("cedar_coinc_terms: a term fired without its condition");

endmodule
