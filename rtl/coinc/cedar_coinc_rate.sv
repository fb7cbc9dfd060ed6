// cedar_coinc_rate: counters. Per-channel hits and per-term triggers of the current rate gate,
// copied together with the gate's length and sequence number into the latched set when the
// next gate's first period arrives; live counts of triggers, dropped records and blocks.
module cedar_coinc_rate #(
    parameter  cedar_coinc_pkg::coinc_cfg_t CFG      = cedar_coinc_pkg::COINC_CFG_DEFAULT,
    localparam int unsigned                 CHANNELS = int'(CFG.channels),
    localparam int unsigned                 TERMS    = cedar_coinc_pkg::TERMS,
    localparam int unsigned                 COUNT_W  = cedar_coinc_pkg::COUNT_W
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // Stage 4 results of one period.
    // verilator lint_off UNUSEDSIGNAL  // the counters need no timestamp
    input  cedar_coinc_pkg::period_t                  period_i,
    // verilator lint_on UNUSEDSIGNAL
    // verilator lint_off UNUSEDSIGNAL  // bits of absent channels are always zero
    input  cedar_coinc_pkg::chan_mask_t               hits_i,
    // verilator lint_on UNUSEDSIGNAL
    input  cedar_coinc_pkg::term_mask_t               triggered_i,
    input  logic                                      drop_i,
    input  logic                                      block_i,
    // Latched set.
    output logic                        [COUNT_W-1:0] hits_o        [CHANNELS],
    output logic                        [COUNT_W-1:0] term_count_o  [   TERMS],
    output logic                        [COUNT_W-1:0] gate_seq_o,
    output logic                        [COUNT_W-1:0] gate_periods_o,
    // Live counters.
    output logic                        [COUNT_W-1:0] triggers_o,
    output logic                        [COUNT_W-1:0] dropped_o,
    output logic                        [COUNT_W-1:0] blocks_o
);

  localparam logic [COUNT_W-1:0] ONE = 1;

  // Saturating increment by one or zero.
  function automatic logic [COUNT_W-1:0] sat_add(input logic [COUNT_W-1:0] count,
                                                 input logic increment);
    logic [COUNT_W:0] sum;
    sum = {1'b0, count} + (COUNT_W + 1)'(increment);
    return sum[COUNT_W] ? count : sum[COUNT_W-1:0];
  endfunction

  logic               gate_open_q;
  logic               latch;
  logic [COUNT_W-1:0] hits_q        [CHANNELS];
  logic [COUNT_W-1:0] hits_lat_q    [CHANNELS];
  logic [COUNT_W-1:0] terms_q       [   TERMS];
  logic [COUNT_W-1:0] terms_lat_q   [   TERMS];
  logic [COUNT_W-1:0] periods_q;
  logic [COUNT_W-1:0] periods_lat_q;
  logic [COUNT_W-1:0] gate_seq_q;

  // The period before reset release belongs to no gate: the first start latches nothing.
  assign latch = period_i.valid && period_i.gate_start && gate_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gate_open_q   <= 1'b0;
      periods_q     <= '0;
      periods_lat_q <= '0;
      gate_seq_q    <= '0;
    end else begin
      if (period_i.valid) begin
        gate_open_q <= 1'b1;
        periods_q   <= period_i.gate_start ? ONE : sat_add(periods_q, 1'b1);
      end
      if (latch) begin
        periods_lat_q <= periods_q;
        gate_seq_q    <= sat_add(gate_seq_q, 1'b1);
      end
    end
  end

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : gen_hits
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hits_q[channel]     <= '0;
        hits_lat_q[channel] <= '0;
      end else begin
        if (period_i.valid) begin
          hits_q[channel] <= period_i.gate_start ? COUNT_W'(hits_i[channel]) :
              sat_add(hits_q[channel], hits_i[channel]);
        end
        if (latch) begin
          hits_lat_q[channel] <= hits_q[channel];
        end
      end
    end
    assign hits_o[channel] = hits_lat_q[channel];
  end

  for (genvar term = 0; term < TERMS; term++) begin : gen_terms
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        terms_q[term]     <= '0;
        terms_lat_q[term] <= '0;
      end else begin
        if (period_i.valid) begin
          terms_q[term] <= period_i.gate_start ? COUNT_W'(triggered_i[term]) :
              sat_add(terms_q[term], triggered_i[term]);
        end
        if (latch) begin
          terms_lat_q[term] <= terms_q[term];
        end
      end
    end
    assign term_count_o[term] = terms_lat_q[term];
  end

  assign gate_seq_o     = gate_seq_q;
  assign gate_periods_o = periods_lat_q;

  // ---------------------------------------------------------------------------------------
  // Live counters
  // ---------------------------------------------------------------------------------------
  logic [COUNT_W-1:0] triggers_q;
  logic [COUNT_W-1:0] dropped_q;
  logic [COUNT_W-1:0] blocks_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      triggers_q <= '0;
      dropped_q  <= '0;
      blocks_q   <= '0;
    end else begin
      triggers_q <= sat_add(triggers_q, period_i.valid && (triggered_i != '0));
      dropped_q  <= sat_add(dropped_q, drop_i);
      blocks_q   <= sat_add(blocks_q, block_i);
    end
  end

  assign triggers_o = triggers_q;
  assign dropped_o  = dropped_q;
  assign blocks_o   = blocks_q;

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  // The latched set changes only in one cycle, and always together with the sequence number
  // (a copy of the set and of the latch, kept only for this check).
  localparam int unsigned SET_W = (CHANNELS + TERMS + 1) * COUNT_W;
  logic [SET_W-1:0] chk_set;
  logic [SET_W-1:0] chk_set_q;
  logic             chk_latch_q;
  always_comb begin
    chk_set = SET_W'(periods_lat_q);
    for (int channel = 0; channel < CHANNELS; channel++) begin
      chk_set[(channel+1)*COUNT_W+:COUNT_W] = hits_lat_q[channel];
    end
    for (int term = 0; term < TERMS; term++) begin
      chk_set[(CHANNELS+term+1)*COUNT_W+:COUNT_W] = terms_lat_q[term];
    end
  end
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_set_q   <= '0;
      chk_latch_q <= 1'b0;
    end else begin
      chk_set_q   <= chk_set;
      chk_latch_q <= latch;
    end
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni) chk_latch_q || chk_set == chk_set_q)
  else $error("cedar_coinc_rate: latched counters changed outside a gate end");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   latch && gate_seq_q != '1 |=> gate_seq_o == $past(
      gate_seq_o
  ) + ONE)
  else $error("cedar_coinc_rate: latched set published without a new sequence number");
  // A gate's counts never exceed its length.
  for (genvar channel = 0; channel < CHANNELS; channel++) begin : gen_hit_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) hits_q[channel] <= periods_q)
    else $error("cedar_coinc_rate: more hits than periods in a gate");
  end
  for (genvar term = 0; term < TERMS; term++) begin : gen_term_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) terms_q[term] <= periods_q)
    else $error("cedar_coinc_rate: more triggers than periods in a gate");
  end

endmodule
