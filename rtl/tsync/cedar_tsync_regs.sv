// cedar_tsync_regs: register port of the timestamp synchronizer. Decodes in the setup cycle
// and answers in the first access cycle from registers; holds the settings, the window bundle,
// SECONDS_NEXT with its load pending flag, the latched read sets and the saturating counters.
module cedar_tsync_regs #(
    parameter cedar_tsync_pkg::tsync_cfg_t CFG       = cedar_tsync_pkg::TSYNC_CFG_DEFAULT,
    parameter type                         reg_req_t = cedar_pkg::reg_req_t,
    parameter type                         reg_rsp_t = cedar_pkg::reg_rsp_t
) (
    input  logic                                                          clk_i,
    input  logic                                                          rst_ni,
    input  reg_req_t                                                      reg_req_i,
    output reg_rsp_t                                                      reg_rsp_o,
    // Settings and commands.
    output logic                                                          falling_o,
    output logic                                                          pulse_irq_o,
    output logic                           [cedar_tsync_pkg::WIDTH_W-1:0] width_m1_o,
    output logic                                                          restart_o,
    output cedar_tsync_pkg::window_t                                      window_o,
    output logic                           [  cedar_tsync_pkg::RUN_W-1:0] lock_count_o,
    output logic                           [  cedar_tsync_pkg::RUN_W-1:0] loss_count_o,
    output logic                           [                        31:0] seconds_next_o,
    output logic                                                          load_pending_o,
    input  logic                                                          load_taken_i,
    output logic                                                          flush_o,
    output logic                                                          resync_o,
    // Status.
    input  cedar_tsync_pkg::lock_state_e                                  state_i,
    input  logic                                                          holdover_i,
    input  logic                                                          ref_valid_i,
    input  logic                                                          ring_full_i,
    input  logic                                                          flush_pend_i,
    input  logic                           [  cedar_tsync_pkg::RUN_W-1:0] good_run_i,
    input  logic                           [  cedar_tsync_pkg::RUN_W-1:0] misses_i,
    input  cedar_tsync_pkg::pulse_info_t                                  last_i,
    input  cedar_tsync_pkg::mission_time_t                                mission_time_i,
    input  logic                           [                        31:0] step_i,
    // Counter events.
    input  logic                                                          good_i,
    input  logic                                                          early_i,
    input  logic                                                          missing_i,
    input  logic                                                          glitch_i,
    input  logic                                                          drop_i,
    input  logic                                                          block_i
);

  import cedar_tsync_pkg::*;

  localparam logic [31:0] ID_VALUE = {
    cedar_pkg::BLOCK_ID_MAGIC, cedar_pkg::BLOCK_TYPE_TSYNC, cedar_pkg::BLOCK_VERSION_1_0
  };
  localparam logic [15:0] WIDTH_RESET = CFG.filter_width;
  localparam logic [31:0] EXPECTED_MIN = expected_min(CFG.fraction_sub_bits);
  localparam logic [31:0] TOLERANCE_LIMIT = tolerance_limit(CFG.fraction_sub_bits);

  // Counters, in register order from CNT_GOOD.
  typedef enum logic [2:0] {
    CNT_GOOD    = 3'd0,
    CNT_EARLY   = 3'd1,
    CNT_MISSING = 3'd2,
    CNT_GLITCH  = 3'd3,
    CNT_DROPPED = 3'd4,
    CNT_BLOCKS  = 3'd5
  } counter_e;
  localparam int unsigned COUNTERS = 6;

  if (REG_CNT_GOOD[2:0] != 3'd0) begin : gen_counter_base_check
    $error("cedar_tsync_regs: the counters must start at an address that is a multiple of 8");
  end

  // ---------------------------------------------------------------------------------------
  // Setup cycle: decode, check, read
  // ---------------------------------------------------------------------------------------
  logic    [            7:0] addr;
  logic    [           31:0] wdata;
  logic                      setup;
  logic                      mapped;
  logic                      read_only;
  logic                      bad_value;
  logic    [           31:0] read_data;
  logic    [           31:0] counter_q        [COUNTERS];
  logic                      falling_q;
  logic                      pulse_irq_q;
  logic    [    WIDTH_W-1:0] width_q;
  logic    [    WIDTH_W-1:0] width_m1_q;
  logic                      restart_q;
  logic    [           31:0] expected_q;
  logic    [TOLERANCE_W-1:0] tolerance_q;
  window_t                   window_q;
  logic                      window_update_q;
  logic    [      RUN_W-1:0] lock_count_q;
  logic    [      RUN_W-1:0] loss_count_q;
  logic    [           31:0] seconds_next_q;
  logic                      load_pending_q;
  logic                      flush_q;
  logic                      resync_q;
  // Read sets latched by a read of their first word.
  logic    [           31:0] lt_hi_latch_q;
  logic    [           31:0] period_latch_q;
  logic    [           31:0] seconds_latch_q;
  logic    [           31:0] fraction_latch_q;
  logic    [           31:0] status;
  logic                      latch_pulse;
  logic                      latch_time;

  assign addr  = reg_req_i.addr[cedar_pkg::REG_ADDR_W-1:0];
  assign wdata = reg_req_i.wdata;
  assign setup = reg_req_i.sel && !reg_req_i.enable;

  always_comb begin
    status        = '0;
    status[1:0]   = state_i;
    status[2]     = (state_i == LOCK_LOCKED) || (state_i == LOCK_HOLDOVER);
    status[3]     = holdover_i;
    status[4]     = load_pending_q;
    status[5]     = ref_valid_i;
    status[6]     = ring_full_i;
    status[7]     = flush_pend_i;
    status[15:8]  = last_i.word2.flags;
    status[23:16] = good_run_i;
    status[31:24] = misses_i;
  end

  always_comb begin
    mapped    = 1'b1;
    read_only = 1'b0;
    bad_value = 1'b0;
    read_data = '0;
    case (addr)
      cedar_pkg::REG_ID_ADDR: begin
        read_only = 1'b1;
        read_data = ID_VALUE;
      end
      REG_CTRL: read_data = 32'({pulse_irq_q, falling_q});
      REG_CMD: read_data = '0;
      REG_FILTER_WIDTH: begin
        read_data = 32'(width_q);
        bad_value = (wdata[31:WIDTH_W] != '0) || (wdata[WIDTH_W-1:0] == '0);
      end
      REG_EXPECTED: begin
        read_data = expected_q;
        bad_value = (wdata < EXPECTED_MIN) || (wdata > EXPECTED_MAX);
      end
      REG_TOLERANCE: begin
        read_data = 32'(tolerance_q);
        bad_value = (wdata >= TOLERANCE_LIMIT);
      end
      REG_LOCK: begin
        read_data = 32'({loss_count_q, lock_count_q});
        bad_value = (wdata[RUN_W-1:0] == '0) || (wdata[2*RUN_W-1:RUN_W] == '0);
      end
      REG_SECONDS_NEXT: read_data = seconds_next_q;
      REG_STATUS: begin
        read_only = 1'b1;
        read_data = status;
      end
      REG_PULSE_LT_LO: begin
        read_only = 1'b1;
        read_data = last_i.ts_low;
      end
      REG_PULSE_LT_HI: begin
        read_only = 1'b1;
        read_data = lt_hi_latch_q;
      end
      REG_PULSE_PERIOD: begin
        read_only = 1'b1;
        read_data = period_latch_q;
      end
      REG_PULSE_SECONDS: begin
        read_only = 1'b1;
        read_data = seconds_latch_q;
      end
      REG_MT_SECONDS: begin
        read_only = 1'b1;
        read_data = mission_time_i.seconds;
      end
      REG_MT_FRACTION: begin
        read_only = 1'b1;
        read_data = fraction_latch_q;
      end
      REG_STEP: begin
        read_only = 1'b1;
        read_data = step_i;
      end
      REG_CNT_GOOD, REG_CNT_EARLY, REG_CNT_MISSING, REG_CNT_GLITCH, REG_CNT_DROPPED,
          REG_CNT_BLOCKS: begin
        read_only = 1'b1;
        // The counters sit at 0x10..0x15: the low address bits index them.
        read_data = counter_q[addr[2:0]];
      end
      default: mapped = 1'b0;
    endcase
  end

  logic write;

  cedar_reg_slave_rsp #(
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_rsp (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .reg_req_i  (reg_req_i),
      .mapped_i   (mapped),
      .read_only_i(read_only),
      .bad_value_i(bad_value),
      .read_data_i(read_data),
      .write_o    (write),
      .reg_rsp_o  (reg_rsp_o)
  );

  // A read of a set's first word latches the rest of the set in the same cycle.
  assign latch_pulse = setup && !reg_req_i.write && (addr == REG_PULSE_LT_LO);
  assign latch_time  = setup && !reg_req_i.write && (addr == REG_MT_SECONDS);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lt_hi_latch_q    <= '0;
      period_latch_q   <= '0;
      seconds_latch_q  <= '0;
      fraction_latch_q <= '0;
    end else begin
      if (latch_pulse) begin
        lt_hi_latch_q   <= 32'({last_i.word2.phase, last_i.word2.ts_high});
        period_latch_q  <= last_i.period;
        seconds_latch_q <= last_i.seconds;
      end
      if (latch_time) begin
        fraction_latch_q <= mission_time_i.fraction;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Access cycle: the write takes effect at its end; request fields are held stable
  // ---------------------------------------------------------------------------------------
  logic write_seconds;
  assign write_seconds = write && (addr == REG_SECONDS_NEXT);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      falling_q      <= 1'b0;
      pulse_irq_q    <= 1'b0;
      width_q        <= WIDTH_RESET;
      width_m1_q     <= WIDTH_RESET - WIDTH_W'(1);
      restart_q      <= 1'b0;
      expected_q     <= CFG.expected_period;
      tolerance_q    <= CFG.tolerance[TOLERANCE_W-1:0];
      lock_count_q   <= CFG.lock_count;
      loss_count_q   <= CFG.loss_count;
      seconds_next_q <= '0;
      flush_q        <= 1'b0;
      resync_q       <= 1'b0;
    end else begin
      restart_q <= write && (addr == REG_CTRL) && (wdata[CTRL_FALLING] != falling_q);
      flush_q   <= write && (addr == REG_CMD) && wdata[CMD_FLUSH];
      resync_q  <= write && (addr == REG_CMD) && wdata[CMD_RESYNC];
      if (write) begin
        case (addr)
          REG_CTRL: begin
            falling_q   <= wdata[CTRL_FALLING];
            pulse_irq_q <= wdata[CTRL_PULSE_IRQ];
          end
          REG_FILTER_WIDTH: begin
            width_q    <= wdata[WIDTH_W-1:0];
            width_m1_q <= wdata[WIDTH_W-1:0] - WIDTH_W'(1);
          end
          REG_EXPECTED: expected_q <= wdata;
          REG_TOLERANCE: tolerance_q <= wdata[TOLERANCE_W-1:0];
          REG_LOCK: begin
            lock_count_q <= wdata[RUN_W-1:0];
            loss_count_q <= wdata[2*RUN_W-1:RUN_W];
          end
          REG_SECONDS_NEXT: seconds_next_q <= wdata;
          default: begin
          end
        endcase
      end
    end
  end

  // A write in the cycle of a pulse's load keeps the new value pending for the next pulse.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_pending_q <= 1'b0;
    end else if (write_seconds) begin
      load_pending_q <= 1'b1;
    end else if (load_taken_i) begin
      load_pending_q <= 1'b0;
    end
  end

  // The window bundle changes as a whole, one cycle after EXPECTED or TOLERANCE.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_update_q <= 1'b0;
      window_q <= '{
          expected: CFG.expected_period,
          lo: CFG.expected_period - CFG.tolerance,
          hi: CFG.expected_period + CFG.tolerance
      };
    end else begin
      window_update_q <= write && ((addr == REG_EXPECTED) || (addr == REG_TOLERANCE));
      if (window_update_q) begin
        window_q <= '{
            expected: expected_q,
            lo: expected_q - 32'(tolerance_q),
            hi: expected_q + 32'(tolerance_q)
        };
      end
    end
  end

  assign falling_o      = falling_q;
  assign pulse_irq_o    = pulse_irq_q;
  assign width_m1_o     = width_m1_q;
  assign restart_o      = restart_q;
  assign window_o       = window_q;
  assign lock_count_o   = lock_count_q;
  assign loss_count_o   = loss_count_q;
  assign seconds_next_o = seconds_next_q;
  assign load_pending_o = load_pending_q;
  assign flush_o        = flush_q;
  assign resync_o       = resync_q;

  // ---------------------------------------------------------------------------------------
  // Counters: 32 bits, saturating
  // ---------------------------------------------------------------------------------------
  logic increment[COUNTERS];

  assign increment[CNT_GOOD]    = good_i;
  assign increment[CNT_EARLY]   = early_i;
  assign increment[CNT_MISSING] = missing_i;
  assign increment[CNT_GLITCH]  = glitch_i;
  assign increment[CNT_DROPPED] = drop_i;
  assign increment[CNT_BLOCKS]  = block_i;

  for (genvar counter = 0; counter < COUNTERS; counter++) begin : gen_counter
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        counter_q[counter] <= '0;
      end else if (increment[counter] && counter_q[counter] != '1) begin
        counter_q[counter] <= counter_q[counter] + 32'd1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {reg_req_i.sel, reg_req_i.enable}
  ))
  else $error("cedar_tsync_regs: unknown select or enable");
  // The settings always hold legal values, and the window bundle is always consistent.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   width_q != '0 && width_m1_q == width_q - WIDTH_W'(1) &&
                   lock_count_q != '0 && loss_count_q != '0 &&
                   expected_q >= EXPECTED_MIN && expected_q <= EXPECTED_MAX)
  else $error("cedar_tsync_regs: setting out of range");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   window_q.lo == window_q.expected - (window_q.hi - window_q.expected))
  else $error("cedar_tsync_regs: window bundle inconsistent");

endmodule
