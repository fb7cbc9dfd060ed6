// cedar_wave_self_trig: per-channel leading-edge discriminator on the raw sample of every row.
// A channel fires when armed and its sample crosses the level in its polarity, and re-arms
// only once the sample is back beyond the level by the hysteresis.
module cedar_wave_self_trig #(
    parameter  cedar_wave_pkg::wave_cfg_t CFG      = cedar_wave_pkg::WAVE_CFG_DEFAULT,
    localparam int unsigned               CHANNELS = int'(CFG.channels),
    localparam int unsigned               ROW_W    = CHANNELS * cedar_pkg::SAMPLE_W
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    // Cycle 1 of a row: the row is on row_i.
    input  logic                                       cycle1_i,
    input  logic                        [   ROW_W-1:0] row_i,
    input  cedar_wave_pkg::self_level_t                levels_i[CHANNELS],
    // Fires of the row, from cycle 2 until the next row's cycle 1.
    output logic                        [CHANNELS-1:0] fire_o
);

  localparam int unsigned SAMPLE_W = cedar_pkg::SAMPLE_W;

  logic [CHANNELS-1:0] armed_q;
  logic [CHANNELS-1:0] fire_q;
  logic [CHANNELS-1:0] crossing;
  logic [CHANNELS-1:0] rearm;

  // Two 14-bit comparisons per channel on registered inputs; the re-arm level was derived
  // when the level register was written.
  for (genvar channel = 0; channel < CHANNELS; channel++) begin : gen_channel
    logic [SAMPLE_W-1:0] sample;
    assign sample = row_i[channel*SAMPLE_W+:SAMPLE_W];
    assign crossing[channel] = levels_i[channel].negative ? (sample <= levels_i[channel].level) :
        (sample >= levels_i[channel].level);
    assign rearm[channel] = levels_i[channel].negative ? (sample > levels_i[channel].rearm) :
        (sample < levels_i[channel].rearm);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q <= '0;
      fire_q  <= '0;
    end else if (cycle1_i) begin
      fire_q  <= armed_q & crossing;
      armed_q <= (armed_q & ~crossing) | (~armed_q & rearm);
    end
  end

  assign fire_o = fire_q;

  // A channel fires only from the armed state, and is disarmed afterwards.
  assert property (@(posedge clk_i) disable iff (!rst_ni) cycle1_i |=> (fire_o & ~$past(
      armed_q
  )) == '0)
  else $error("cedar_wave_self_trig: fire without being armed");
  assert property (@(posedge clk_i) disable iff (!rst_ni) cycle1_i |=> (fire_o & armed_q) == '0)
  else $error("cedar_wave_self_trig: armed after a fire");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !cycle1_i |=> $stable(fire_o))
  else $error("cedar_wave_self_trig: fires changed outside cycle 1");

endmodule
