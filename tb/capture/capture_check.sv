// capture_check: one cedar_strobe_gen and cedar_sample_capture pair, wired as in the block's
// top, with a cycle reference written from the specification (Strobe, phase and timestamp;
// Slot schedule; The run flag) and a check of every output in the middle of every cycle.
module capture_check #(
    parameter cedar_pkg::cfg_t CFG = cedar_pkg::CFG_DEFAULT
) (
    input logic                                                   clk_i,
    // The pad reset, for the reference; the units see the synchronized reset below.
    input logic                                                   pad_rst_ni,
    input logic                                                   rst_ni,
    input logic                                                   run_i,
    input logic [cedar_pkg::MAX_CHANNELS*cedar_pkg::SAMPLE_W-1:0] bus_i
);

  localparam int unsigned CHANNELS = int'(CFG.channels);
  localparam int unsigned SLOTS = cedar_pkg::SLOTS_PER_DP;
  localparam int unsigned NDP = (CHANNELS + SLOTS - 1) / SLOTS;
  localparam int unsigned SAMPLE_W = cedar_pkg::SAMPLE_W;
  localparam int unsigned TS_W = cedar_pkg::TS_W;
  localparam int unsigned SEGMENT_W = 16;
  localparam longint unsigned PERIOD = 64'(cedar_pkg::STAGE_CYCLES);
  localparam longint unsigned STROBE_PHASE = PERIOD - 1;
  localparam longint unsigned MAX_REPORTED = 10;

  // ---------------------------------------------------------------------------------------
  // Units under test
  // ---------------------------------------------------------------------------------------
  logic                                          strobe;
  logic                  [cedar_pkg::SLOT_W-1:0] phase;
  cedar_pkg::timestamp_t                         timestamp;
  logic                                          in_tick;
  logic                  [cedar_pkg::SLOT_W-1:0] in_slot;
  cedar_pkg::timestamp_t                         in_ts;
  logic                                          in_run;
  logic                                          in_valid    [NDP];
  cedar_pkg::sample_t                            in_sample   [NDP];
  logic                                          capture;
  cedar_pkg::timestamp_t                         capture_ts;
  logic                                          capture_run;

  cedar_strobe_gen u_strobe_gen (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .strobe_o   (strobe),
      .phase_o    (phase),
      .timestamp_o(timestamp)
  );

  cedar_sample_capture #(
      .CFG(CFG)
  ) u_capture (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .strobe_i     (strobe),
      .timestamp_i  (timestamp),
      .run_i        (run_i),
      .sample_i     (bus_i[CHANNELS*SAMPLE_W-1:0]),
      .in_tick_o    (in_tick),
      .in_slot_o    (in_slot),
      .in_ts_o      (in_ts),
      .in_run_o     (in_run),
      .in_valid_o   (in_valid),
      .in_sample_o  (in_sample),
      .capture_o    (capture),
      .capture_ts_o (capture_ts),
      .capture_run_o(capture_run)
  );

  // ---------------------------------------------------------------------------------------
  // Reference, written from the specification
  // ---------------------------------------------------------------------------------------
  // Internal reset: falls with the pad reset, rises at the SYNC_STAGES-th rising edge after
  // the pad reset rises. The first cycle after that edge has phase 0.
  bit                 ref_in_reset = 1'b1;
  int unsigned        ref_release_edges = 0;
  // Cycles since reset release: the phase is its count modulo four.
  longint unsigned    ref_cycle = 0;
  // Timestamp of the next capture, kept wider than the design's 48 bits so that the wrap
  // at 2^48 is checked and not modelled.
  longint unsigned    ref_ts_next = 0;
  // The set of the last capture edge.
  bit                 ref_have_set = 1'b0;
  cedar_pkg::sample_t ref_set_word              [cedar_pkg::MAX_CHANNELS];
  longint unsigned    ref_set_ts = 0;
  bit                 ref_set_run = 1'b0;

  // Event counts: a test passes only with the events it needs counted.
  longint unsigned    errors = 0;
  longint unsigned    cycles_checked = 0;
  longint unsigned    reset_cycles_checked = 0;
  longint unsigned    strobes_checked = 0;
  longint unsigned    captures_checked = 0;
  longint unsigned    samples_checked = 0;
  longint unsigned    invalid_slots_checked = 0;
  longint unsigned    running_sets = 0;
  longint unsigned    releases = 0;
  // Pad resets asserted while the units ran, and of those, after the first capture edge.
  longint unsigned    resets_in_operation = 0;
  longint unsigned    resets_after_capture = 0;
  // Capture edges at which the timestamp carried out of the low, middle and high segment.
  longint unsigned    low_carries = 0;
  longint unsigned    mid_carries = 0;
  longint unsigned    wraps = 0;

  always @(posedge clk_i or negedge pad_rst_ni) begin
    if (!pad_rst_ni) begin
      if (!ref_in_reset) resets_in_operation++;
      if (!ref_in_reset && ref_have_set) resets_after_capture++;
      ref_in_reset      = 1'b1;
      ref_release_edges = 0;
      ref_cycle         = 0;
      ref_ts_next       = 0;
      ref_have_set      = 1'b0;
    end else if (ref_in_reset) begin
      ref_release_edges++;
      if (ref_release_edges == cedar_pkg::SYNC_STAGES) begin
        ref_in_reset = 1'b0;
        ref_cycle    = 0;
        releases++;
      end
    end else begin
      // The edge that ends a strobe cycle is the capture edge: all channels of the bus as
      // they were before this edge, the run flag, and the timestamp of this capture.
      if (ref_cycle % PERIOD == STROBE_PHASE) begin
        for (int channel = 0; channel < CHANNELS; channel++) begin
          ref_set_word[channel] = bus_i[channel*SAMPLE_W+:SAMPLE_W];
        end
        ref_set_ts   = ref_ts_next;
        ref_set_run  = run_i;
        ref_have_set = 1'b1;
        if (run_i) running_sets++;
        ref_ts_next++;
        if (ref_ts_next[SEGMENT_W-1:0] == '0) low_carries++;
        if (ref_ts_next[2*SEGMENT_W-1:0] == '0) mid_carries++;
        if (ref_ts_next[TS_W-1:0] == '0) wraps++;
      end
      ref_cycle++;
    end
  end

  function automatic void report(input string what, input logic [63:0] got,
                                 input logic [63:0] expected);
    errors++;
    if (errors <= MAX_REPORTED) begin
      $display("%t %m: %s: got 0x%0h, expected 0x%0h (cycle %0d after reset release)", $time, what,
               got, expected, ref_cycle);
    end
  endfunction

  // Compares every output with the reference for the current cycle. Called in the middle of
  // every cycle and by the bench just after an asynchronous reset assertion.
  task automatic check_now();
    int unsigned slot;
    int unsigned channel;
    if (ref_in_reset) begin
      reset_cycles_checked++;
      if (rst_ni !== 1'b0) report("internal reset not asserted", 64'(rst_ni), 64'(0));
      if (strobe !== 1'b0) report("strobe in reset", 64'(strobe), 64'(0));
      if (phase !== '0) report("phase in reset", 64'(phase), 64'(0));
      if (timestamp !== '0) report("timestamp in reset", 64'(timestamp), 64'(0));
      if (in_tick !== 1'b0) report("slot tick in reset", 64'(in_tick), 64'(0));
      if (capture !== 1'b0) report("capture report in reset", 64'(capture), 64'(0));
      for (int dp = 0; dp < NDP; dp++) begin
        if (in_valid[dp] !== 1'b0)
          report($sformatf("valid of datapath %0d in reset", dp), 64'(in_valid[dp]), 64'(0));
      end
      return;
    end
    cycles_checked++;
    slot = int'(ref_cycle % PERIOD);
    if (rst_ni !== 1'b1) report("internal reset not released", 64'(rst_ni), 64'(1));
    if (phase !== cedar_pkg::SLOT_W'(slot)) report("phase", 64'(phase), 64'(slot));
    if (strobe !== (64'(slot) == STROBE_PHASE)) begin
      report("sample strobe", 64'(strobe), 64'(64'(slot) == STROBE_PHASE));
    end
    if (strobe === 1'b1) strobes_checked++;
    if (timestamp !== ref_ts_next[TS_W-1:0]) begin
      report("timestamp of the next capture", 64'(timestamp), 64'(ref_ts_next[TS_W-1:0]));
    end
    if (!ref_have_set) begin
      // Before the first capture edge no slot is on the datapath inputs.
      if (in_tick !== 1'b0) report("slot tick before the first capture", 64'(in_tick), 64'(0));
      if (capture !== 1'b0) report("capture report before the first capture", 64'(capture), 64'(0));
      for (int dp = 0; dp < NDP; dp++) begin
        if (in_valid[dp] !== 1'b0)
          report($sformatf("valid of datapath %0d before a capture", dp), 64'(in_valid[dp]),
                 64'(0));
      end
      return;
    end
    // In the four cycles after a capture edge the datapaths see slots 0..3 of that set.
    if (in_tick !== 1'b1) report("slot tick", 64'(in_tick), 64'(1));
    if (in_slot !== cedar_pkg::SLOT_W'(slot)) report("slot index", 64'(in_slot), 64'(slot));
    if (in_ts !== ref_set_ts[TS_W-1:0]) report("set timestamp", 64'(in_ts), ref_set_ts);
    if (in_run !== ref_set_run) report("set run flag", 64'(in_run), 64'(ref_set_run));
    if (capture !== (slot == 0)) report("capture report", 64'(capture), 64'(slot == 0));
    if (slot == 0) begin
      captures_checked++;
      if (capture_ts !== ref_set_ts[TS_W-1:0]) begin
        report("capture report timestamp", 64'(capture_ts), ref_set_ts);
      end
      if (capture_run !== ref_set_run) begin
        report("capture report run flag", 64'(capture_run), 64'(ref_set_run));
      end
    end
    for (int dp = 0; dp < NDP; dp++) begin
      channel = dp * SLOTS + slot;
      if (in_valid[dp] !== (channel < CHANNELS)) begin
        report($sformatf("valid of datapath %0d slot %0d", dp, slot), 64'(in_valid[dp]),
               64'(channel < CHANNELS));
      end
      if (channel < CHANNELS) begin
        samples_checked++;
        if (in_sample[dp] !== ref_set_word[channel]) begin
          report($sformatf("sample of channel %0d", channel), 64'(in_sample[dp]),
                 64'(ref_set_word[channel]));
        end
      end else begin
        invalid_slots_checked++;
      end
    end
  endtask

  always @(negedge clk_i) check_now();

  // True in the cycle right after a capture edge, when the bench may preset the timestamp.
  function automatic bit after_capture_edge();
    return !ref_in_reset && ref_have_set && ref_cycle % PERIOD == 0;
  endfunction

  // Bench-side preset of the timestamp register, for reaching the segment carries in a short
  // test: the design has no preset port, so the value is deposited through a hierarchical
  // reference, in the cycle right after a capture edge (before the low segment is prepared).
  // The reference takes the same value as the timestamp of the next capture.
  task automatic preset_timestamp(input logic [TS_W-1:0] value);
    if (!after_capture_edge()) begin
      report("preset outside the cycle after a capture edge", ref_cycle, 0);
    end
    u_strobe_gen.timestamp_q = value;
    ref_ts_next = 64'(value);
  endtask

endmodule
