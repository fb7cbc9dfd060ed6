// cedar_wave_capture: takes a row of all channels' samples, trigger_i and the row latch of the
// settings at each capture edge; keeps the 48-bit timestamp of the timestamp rule; marks the
// three cycles of the row pipeline and prepares the external trigger row's timestamp n - L.
module cedar_wave_capture #(
    parameter  cedar_wave_pkg::wave_cfg_t CFG   = cedar_wave_pkg::WAVE_CFG_DEFAULT,
    localparam int unsigned               ROW_W = int'(CFG.channels) * cedar_pkg::SAMPLE_W
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  strobe_i,
    input  logic                      [ROW_W-1:0] sample_i,
    input  logic                                  trigger_i,
    input  cedar_wave_pkg::settings_t             settings_i,
    // Row n, its timestamp, trigger_i and the settings, held from the capture edge to the next.
    output logic                      [ROW_W-1:0] row_o,
    output cedar_pkg::timestamp_t                 row_ts_o,
    output logic                                  ext_o,
    output cedar_wave_pkg::settings_t             settings_o,
    // Row pipeline: cycle 1 (row write), cycle 2 (resolution), cycle 3 (decision).
    output logic                                  cycle1_o,
    output logic                                  cycle2_o,
    output logic                                  cycle3_o,
    // n - L, valid from cycle 3 of the row.
    output cedar_pkg::timestamp_t                 ext_ts_o,
    // Timestamp of the next capture, for the block writer.
    output cedar_pkg::timestamp_t                 next_ts_o
);

  localparam int unsigned TS_W = cedar_pkg::TS_W;
  // The 48-bit additions are split in two halves of one cycle each.
  localparam int unsigned HALF_W = TS_W / 2;

  if (int'(CFG.channels) < 1 || int'(CFG.channels) > cedar_pkg::MAX_CHANNELS) begin : gen_channels_check
    $error("cedar_wave_capture: CFG.channels must be 1..16");
  end

  logic                      [ROW_W-1:0] row_q;
  cedar_pkg::timestamp_t                 row_ts_q;
  logic                                  ext_q;
  cedar_wave_pkg::settings_t             settings_q;
  logic                                  cycle1_q;
  logic                                  cycle2_q;
  logic                                  cycle3_q;
  // Timestamp of the next capture and its successor, built a half per cycle after a capture.
  cedar_pkg::timestamp_t                 next_ts_q;
  cedar_pkg::timestamp_t                 next_plus_q;
  logic                                  plus_carry_q;
  cedar_pkg::timestamp_t                 ext_ts_q;
  logic                                  ext_borrow_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_q      <= '0;
      row_ts_q   <= '0;
      ext_q      <= 1'b0;
      settings_q <= '0;
      next_ts_q  <= '0;
    end else if (strobe_i) begin
      row_q      <= sample_i;
      row_ts_q   <= next_ts_q;
      ext_q      <= trigger_i;
      settings_q <= settings_i;
      next_ts_q  <= next_plus_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle1_q <= 1'b0;
      cycle2_q <= 1'b0;
      cycle3_q <= 1'b0;
    end else begin
      cycle1_q <= strobe_i;
      cycle2_q <= cycle1_q;
      cycle3_q <= cycle2_q;
    end
  end

  // The increment and the subtraction each take cycles 1 and 2, a half per cycle; the strobe
  // comes four cycles apart, so both are complete before they are used.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_plus_q  <= TS_W'(1);
      plus_carry_q <= 1'b0;
      ext_ts_q     <= '0;
      ext_borrow_q <= 1'b0;
    end else if (cycle1_q) begin
      {plus_carry_q, next_plus_q[HALF_W-1:0]} <= {1'b0, next_ts_q[HALF_W-1:0]} + (HALF_W + 1)'(1);
      {ext_borrow_q, ext_ts_q[HALF_W-1:0]} <= {1'b0, row_ts_q[HALF_W-1:0]} -
          (HALF_W + 1)'(settings_q.latency);
    end else if (cycle2_q) begin
      next_plus_q[TS_W-1:HALF_W] <= next_ts_q[TS_W-1:HALF_W] + HALF_W'(plus_carry_q);
      ext_ts_q[TS_W-1:HALF_W]    <= row_ts_q[TS_W-1:HALF_W] - HALF_W'(ext_borrow_q);
    end
  end

  assign row_o      = row_q;
  assign row_ts_o   = row_ts_q;
  assign ext_o      = ext_q;
  assign settings_o = settings_q;
  assign cycle1_o   = cycle1_q;
  assign cycle2_o   = cycle2_q;
  assign cycle3_o   = cycle3_q;
  assign ext_ts_o   = ext_ts_q;
  assign next_ts_o  = next_ts_q;

  // The one-in-four rule: the row pipeline needs three cycles between capture edges.
  assert property (@(posedge clk_i) disable iff (!rst_ni) strobe_i |=> !strobe_i [* 3])
  else $error("cedar_wave_capture: sample strobe closer than four cycles");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(strobe_i))
  else $error("cedar_wave_capture: unknown strobe");
  assert property (@(posedge clk_i) disable iff (!rst_ni) strobe_i |-> !$isunknown(trigger_i))
  else $error("cedar_wave_capture: unknown trigger at a capture edge");
  // The timestamp steps by one at each capture edge and holds otherwise.
  assert property (@(posedge clk_i) disable iff (!rst_ni) strobe_i |=> next_ts_o == $past(
      next_ts_o
  ) + TS_W'(1))
  else $error("cedar_wave_capture: timestamp did not step by one");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !strobe_i |=> $stable(next_ts_o))
  else $error("cedar_wave_capture: timestamp changed outside a capture edge");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cycle3_o |-> ext_ts_o == row_ts_o - TS_W'(settings_o.latency))
  else $error("cedar_wave_capture: external trigger timestamp wrong at the decision");

endmodule
