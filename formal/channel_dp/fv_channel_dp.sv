// fv_channel_dp: formal harness of the coefficient switch of the channel datapath. Free
// samples and shadow-bank writes, the capture schedule assumed, reset at any time.
`default_nettype none

module fv_channel_dp
  import cedar_pkg::*;
#(
    // The check this run proves (0: busy shadow bank and switch instants, 1: no mix) and its
    // slot: one check of one slot per run keeps each proof small.
    parameter int unsigned CHECK = 0,
    parameter int unsigned SLOT  = 0
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    in_valid_i,
    input logic                    in_tick_i,
    input logic       [SLOT_W-1:0] in_slot_i,
    input sample_t                 in_sample_i,
    input timestamp_t              in_ts_i,
    input logic                    in_run_i,
    input logic                    bank_wr_valid_i,
    input bank_wr_t                bank_wr_i
);

  localparam int unsigned SLOTS = SLOTS_PER_DP;
  localparam int unsigned SET_W = 2 * COEF_W + 2 * SAMPLE_W + 2 + SHIFT_W + HOLDOFF_W;
  localparam int unsigned BASE_W = SHIFT_W + SAMPLE_W + HOLDOFF_W + 1;
  localparam int unsigned PEAK_SET_W = SAMPLE_W + 1;
  localparam int unsigned STAGES = 4;

  // A shadow set as the wrapper packs it.
  typedef struct packed {
    logic [COEF_W-1:0]    k1;
    logic [COEF_W-1:0]    k2;
    sample_t              threshold;
    logic                 enable;
    logic                 negative;
    logic [SHIFT_W-1:0]   shift;
    sample_t              guard;
    logic [HOLDOFF_W-1:0] holdoff;
  } set_t;

  logic [ SLOTS-1:0]                 busy;
  set_t [ SLOTS-1:0]                 shadow;
  logic [STAGES-1:0]                 stage_apply;
  logic [STAGES-1:0][    SLOT_W-1:0] stage_slot;
  logic [ SLOTS-1:0][    BASE_W-1:0] base_active;
  logic [ SLOTS-1:0][    COEF_W-1:0] k1_active;
  logic [ SLOTS-1:0][    COEF_W-1:0] k2_active;
  logic [ SLOTS-1:0][PEAK_SET_W-1:0] peak_active;
  logic                              exit_apply;
  logic [SLOT_W-1:0]                 exit_slot;

  fv_channel_dp_dut u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_valid_i     (in_valid_i),
      .in_tick_i      (in_tick_i),
      .in_slot_i      (in_slot_i),
      .in_sample_i    (in_sample_i),
      .in_ts_i        (in_ts_i),
      .in_run_i       (in_run_i),
      .bank_wr_valid_i(bank_wr_valid_i),
      .bank_wr_i      (bank_wr_i),
      .bank_busy_o    (busy),
      .shadow_o       (shadow),
      .stage_apply_o  (stage_apply),
      .stage_slot_o   (stage_slot),
      .base_active_o  (base_active),
      .k1_active_o    (k1_active),
      .k2_active_o    (k2_active),
      .peak_active_o  (peak_active),
      .exit_apply_o   (exit_apply),
      .exit_slot_o    (exit_slot)
  );

  // Reset in the first cycle; later resets may come at any time.
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end
  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
  end

  // The sample capture's schedule: after reset slots start at 0, then one slot per cycle
  // in order, without a stop. Bank writes name a channel of this datapath; whether the bank
  // is busy is left free (the datapath refuses such a write).
  logic              ticking_q;
  logic [SLOT_W-1:0] slot_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ticking_q <= 1'b0;
      slot_q    <= '0;
    end else begin
      ticking_q <= ticking_q || in_tick_i;
      slot_q    <= in_slot_i;
    end
  end
  always_comb begin
    if (rst_ni) begin
      if (ticking_q) begin
        assume (in_tick_i && in_slot_i == slot_q + SLOT_W'(1));
      end else if (in_tick_i) begin
        assume (in_slot_i == '0);
      end
      if (bank_wr_valid_i) begin
        assume (bank_wr_i.channel[CHANNEL_W-1:SLOT_W] == '0);
      end
    end
  end

  // History for the checks: last cycle's values, valid after one cycle out of reset.
  logic                              seen_q;
  logic [ SLOTS-1:0]                 busy_q;
  set_t [ SLOTS-1:0]                 shadow_q;
  logic [STAGES-1:0]                 stage_apply_q;
  logic [STAGES-1:0][    SLOT_W-1:0] stage_slot_q;
  logic [ SLOTS-1:0][    BASE_W-1:0] base_active_q;
  logic [ SLOTS-1:0][    COEF_W-1:0] k1_active_q;
  logic [ SLOTS-1:0][    COEF_W-1:0] k2_active_q;
  logic [ SLOTS-1:0][PEAK_SET_W-1:0] peak_active_q;
  // The shadow set each slot's switching sample took as it entered the datapath.
  set_t [ SLOTS-1:0]                 taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= 1'b0;
    end else begin
      seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    busy_q        <= busy;
    shadow_q      <= shadow;
    stage_apply_q <= stage_apply;
    stage_slot_q  <= stage_slot;
    base_active_q <= base_active;
    k1_active_q   <= k1_active;
    k2_active_q   <= k2_active;
    peak_active_q <= peak_active;
  end

  // Whether a stage took a slot's marker at the last edge.
  logic [STAGES-1:0][SLOTS-1:0] marked;
  always_comb begin
    for (int stage = 0; stage < STAGES; stage++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        marked[stage][slot] = stage_apply_q[stage] && stage_slot_q[stage] == SLOT_W'(slot);
      end
    end
  end

  // Check 0: the shadow bank holds over a busy cycle, and each stage's active copy changes
  // only as the slot's marker enters that stage. Check 1: as the marker leaves the last
  // stage, every stage's copy holds the shadow set, so no sample runs on a mix of two sets.
  set_t active_set;
  assign active_set = '{
          k1: k1_active[SLOT],
          k2: k2_active[SLOT],
          threshold: peak_active[SLOT][PEAK_SET_W-1:1],
          enable: peak_active[SLOT][0],
          negative: base_active[SLOT][0],
          shift: base_active[SLOT][BASE_W-1-:SHIFT_W],
          guard: base_active[SLOT][HOLDOFF_W+1+:SAMPLE_W],
          holdoff: base_active[SLOT][1+:HOLDOFF_W]
      };

  always_comb begin
    if (rst_ni && seen_q) begin
      if (CHECK == 0) begin
        assert (!busy_q[SLOT] || shadow[SLOT] == shadow_q[SLOT]);
        assert (base_active[SLOT] == base_active_q[SLOT] || marked[0][SLOT]);
        assert (k1_active[SLOT] == k1_active_q[SLOT] || marked[1][SLOT]);
        assert (k2_active[SLOT] == k2_active_q[SLOT] || marked[2][SLOT]);
        assert (peak_active[SLOT] == peak_active_q[SLOT] || marked[3][SLOT]);
      end else begin
        assert (!(exit_apply && exit_slot == SLOT_W'(SLOT)) || active_set == shadow[SLOT]);
      end
    end
  end

endmodule

`default_nettype wire
