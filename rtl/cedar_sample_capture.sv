// cedar_sample_capture: registers every channel word and the run flag at the capture edge and
// feeds each channel datapath one sample per cycle in slot order: slot 0 straight from the
// bus at the capture edge, slots 1..3 from the capture register at the three following edges.
module cedar_sample_capture #(
    parameter cedar_pkg::cfg_t CFG = cedar_pkg::CFG_DEFAULT,
    localparam int unsigned     NDP = (int'(CFG.channels) + cedar_pkg::SLOTS_PER_DP - 1)
                                      / cedar_pkg::SLOTS_PER_DP
) (
    input  logic                                                         clk_i,
    input  logic                                                         rst_ni,
    input  logic                                                         strobe_i,
    input  cedar_pkg::timestamp_t                                        timestamp_i,
    input  logic                                                         run_i,
    input  logic                  [CFG.channels*cedar_pkg::SAMPLE_W-1:0] sample_i,
    // Datapath input registers, common to all datapaths.
    output logic                                                         in_tick_o,
    output logic                  [               cedar_pkg::SLOT_W-1:0] in_slot_o,
    output cedar_pkg::timestamp_t                                        in_ts_o,
    output logic                                                         in_run_o,
    // Datapath input registers, one per datapath.
    output logic                                                         in_valid_o   [NDP],
    output cedar_pkg::sample_t                                           in_sample_o  [NDP],
    // Capture report for the command controller.
    output logic                                                         capture_o,
    output cedar_pkg::timestamp_t                                        capture_ts_o,
    output logic                                                         capture_run_o
);

  localparam int unsigned SLOTS = cedar_pkg::SLOTS_PER_DP;
  localparam int unsigned SLOT_W = cedar_pkg::SLOT_W;
  localparam int unsigned SAMPLE_W = cedar_pkg::SAMPLE_W;
  localparam logic [SLOT_W-1:0] SLOT_FIRST = '0;
  localparam logic [SLOT_W-1:0] SLOT_LAST = SLOT_W'(SLOTS - 1);

  if (int'(CFG.channels) < 1 || int'(CFG.channels) > cedar_pkg::MAX_CHANNELS) begin : gen_channels_check
    $error("cedar_sample_capture: CFG.channels must be 1..16");
  end

  // Set by the first capture edge: from then on a slot is presented in every cycle.
  logic                               in_tick_q;
  logic                  [SLOT_W-1:0] in_slot_q;
  // Timestamp and run flag of the captured set; they serve the datapaths and the report.
  cedar_pkg::timestamp_t              capture_ts_q;
  logic                               capture_run_q;
  logic                               capture_q;
  logic                  [SLOT_W-1:0] next_slot;

  // The strobe marks the capture edge; the three edges after it present slots 1..3.
  assign next_slot = strobe_i ? SLOT_FIRST : in_slot_q + SLOT_W'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_tick_q     <= 1'b0;
      in_slot_q     <= SLOT_LAST;
      capture_ts_q  <= '0;
      capture_run_q <= 1'b0;
      capture_q     <= 1'b0;
    end else begin
      capture_q <= strobe_i;
      if (strobe_i || in_tick_q) begin
        in_tick_q <= 1'b1;
        in_slot_q <= next_slot;
      end
      if (strobe_i) begin
        capture_ts_q  <= timestamp_i;
        capture_run_q <= run_i;
      end
    end
  end

  for (genvar dp = 0; dp < NDP; dp++) begin : gen_dp

    // The datapath's four words on the bus; a slot past CFG.channels reads as zero.
    cedar_pkg::sample_t bus_word    [  SLOTS];
    // Capture register of slots 1..3; slot 0 is registered by the input register itself.
    cedar_pkg::sample_t held_q      [SLOTS-1];
    cedar_pkg::sample_t in_sample_q;
    logic               in_valid_q;
    cedar_pkg::sample_t next_sample;
    logic               next_valid;

    for (genvar slot = 0; slot < SLOTS; slot++) begin : gen_word
      localparam int unsigned CHANNEL = dp * SLOTS + slot;
      if (CHANNEL < CFG.channels) begin : gen_present
        assign bus_word[slot] = sample_i[CHANNEL*SAMPLE_W+:SAMPLE_W];
      end else begin : gen_absent
        assign bus_word[slot] = '0;
      end
    end

    always_comb begin
      next_sample = bus_word[SLOT_FIRST];
      for (int slot = 1; slot < SLOTS; slot++) begin
        if (next_slot == SLOT_W'(slot)) begin
          next_sample = held_q[slot-1];
        end
      end
      next_valid = (dp * SLOTS + int'(next_slot)) < int'(CFG.channels);
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int slot = 1; slot < SLOTS; slot++) begin
          held_q[slot-1] <= '0;
        end
        in_sample_q <= '0;
        in_valid_q  <= 1'b0;
      end else begin
        if (strobe_i) begin
          for (int slot = 1; slot < SLOTS; slot++) begin
            held_q[slot-1] <= bus_word[slot];
          end
        end
        if (strobe_i || in_tick_q) begin
          in_sample_q <= next_sample;
          in_valid_q  <= next_valid;
        end
      end
    end

    assign in_sample_o[dp] = in_sample_q;
    assign in_valid_o[dp]  = in_valid_q;

    // A valid slot is only ever presented once slots are ticking.
    assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_o[dp] |-> in_tick_o)
    else $error("cedar_sample_capture: valid slot before the first capture");

    // Slot 0 of every existing datapath carries a channel.
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     in_tick_o && in_slot_o == SLOT_FIRST |-> in_valid_o[dp])
    else $error("cedar_sample_capture: slot 0 of a datapath marked invalid");

  end

  assign in_tick_o     = in_tick_q;
  assign in_slot_o     = in_slot_q;
  assign in_ts_o       = capture_ts_q;
  assign in_run_o      = capture_run_q;
  assign capture_o     = capture_q;
  assign capture_ts_o  = capture_ts_q;
  assign capture_run_o = capture_run_q;

  // Once ticking, the strobe comes exactly when slot 3 is on the input: the slot schedule and
  // the sample period stay aligned.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   in_tick_o |-> strobe_i == (in_slot_o == SLOT_LAST))
  else $error("cedar_sample_capture: strobe out of step with the slot schedule");

  // The capture report pulses in the cycle that presents slot 0 of the new set.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   capture_o == (in_tick_o && in_slot_o == SLOT_FIRST))
  else $error("cedar_sample_capture: capture report out of step with slot 0");

  // Slots tick in every cycle after the first capture.
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_tick_o |=> in_tick_o)
  else $error("cedar_sample_capture: slot tick stopped");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   in_tick_o && !strobe_i |=> in_slot_o == $past(
      in_slot_o
  ) + SLOT_W'(1))
  else $error("cedar_sample_capture: slot sequence broken");

endmodule
