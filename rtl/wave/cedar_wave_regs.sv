// cedar_wave_regs: register port of the waveform-window capture block. Decodes in the setup
// cycle and answers in the first access cycle from registers; holds the settings, the
// self-trigger levels and the saturating status counters.
module cedar_wave_regs #(
    parameter  cedar_wave_pkg::wave_cfg_t CFG       = cedar_wave_pkg::WAVE_CFG_DEFAULT,
    parameter  type                       reg_req_t = cedar_pkg::reg_req_t,
    parameter  type                       reg_rsp_t = cedar_pkg::reg_rsp_t,
    localparam int unsigned               CHANNELS  = int'(CFG.channels)
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  reg_req_t                          reg_req_i,
    output reg_rsp_t                          reg_rsp_o,
    // Settings and actions.
    output cedar_wave_pkg::settings_t         settings_o,
    output cedar_wave_pkg::self_level_t       levels_o    [CHANNELS],
    output logic                              sw_trig_o,
    output logic                              flush_o,
    // Status.
    input  cedar_wave_pkg::ring_state_e       ring_state_i[       2],
    input  logic                              armed_i,
    input  logic                              rd_busy_i,
    input  logic                              ring_full_i,
    input  logic                              flush_pend_i,
    // Counter events.
    input  logic                              accept_i,
    input  logic                        [1:0] lost_i,
    input  logic                              short_i,
    input  logic                              dead_i,
    input  logic                              trace_i,
    input  logic                              drop_i,
    input  logic                              block_i
);

  import cedar_wave_pkg::*;

  localparam int unsigned SAMPLE_W = cedar_pkg::SAMPLE_W;
  localparam int unsigned MAXCH = cedar_pkg::MAX_CHANNELS;
  localparam logic [MAXCH-1:0] PRESENT = MAXCH'((32'd1 << CHANNELS) - 1);
  localparam logic [SAMPLE_W-1:0] FULL_SCALE = cedar_pkg::SAMPLE_FULL_SCALE;
  localparam logic [31:0] ID_VALUE = {
    cedar_pkg::BLOCK_ID_MAGIC, cedar_pkg::BLOCK_TYPE_WAVE, cedar_pkg::BLOCK_VERSION_1_0
  };

  // Counters, in register order from ACCEPTED.
  typedef enum logic [2:0] {
    CNT_ACCEPTED = 3'd0,
    CNT_LOST     = 3'd1,
    CNT_SHORT    = 3'd2,
    CNT_TRACES   = 3'd3,
    CNT_DROPPED  = 3'd4,
    CNT_DEAD     = 3'd5,
    CNT_BLOCKS   = 3'd6
  } counter_e;
  localparam int unsigned COUNTERS = 7;

  if (REG_ACCEPTED[2:0] != 3'd0) begin : gen_counter_base_check
    $error("cedar_wave_regs: the counters must start at an address that is a multiple of 8");
  end

  // ---------------------------------------------------------------------------------------
  // Setup cycle: decode, check, read
  // ---------------------------------------------------------------------------------------
  logic        [          7:0] addr;
  logic        [         31:0] wdata;
  logic                        mapped;
  logic                        read_only;
  logic                        bad_value;
  logic        [         31:0] read_data;
  logic        [         31:0] counter_q   [COUNTERS];
  logic        [          2:0] ctrl_q;
  logic        [    PRE_W-1:0] pre_q;
  logic        [    WIN_W-1:0] win_q;
  logic        [    WIN_W-1:0] post_q;
  logic        [LATENCY_W-1:0] latency_q;
  logic        [    MAXCH-1:0] chan_mask_q;
  logic        [    MAXCH-1:0] self_mask_q;
  self_level_t                 level_q     [CHANNELS];
  logic        [    WIN_W-1:0] wr_win;
  logic        [    PRE_W-1:0] wr_pre;

  assign addr  = reg_req_i.addr[cedar_pkg::REG_ADDR_W-1:0];
  assign wdata = reg_req_i.wdata;
  // verilator lint_off UNUSEDSIGNAL  // the zero fields are ignored on write
  window_reg_t     wr_window;
  self_level_reg_t wr_self_level;
  // verilator lint_on UNUSEDSIGNAL
  assign wr_window     = wdata;
  assign wr_self_level = wdata;
  assign wr_win        = wr_window.rows;
  assign wr_pre        = wr_window.pre_rows;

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
      REG_CTRL: read_data = 32'(ctrl_q);
      REG_CMD: read_data = '0;
      REG_WINDOW: begin
        read_data = window_reg_t'{zero_high: '0, rows: win_q, zero_low: '0, pre_rows: pre_q};
        bad_value = (wr_win == '0) || (wr_win > WIN_MAX) || (WIN_W'(wr_pre) >= wr_win);
      end
      REG_CHAN_MASK: read_data = 32'(chan_mask_q);
      REG_EXT_LATENCY: begin
        read_data = 32'(latency_q);
        bad_value = (wdata[31:LATENCY_W] != '0);
      end
      REG_SELF_MASK: read_data = 32'(self_mask_q);
      REG_STATUS: begin
        read_only = 1'b1;
        read_data = {
          24'd0, flush_pend_i, ring_full_i, rd_busy_i, armed_i, ring_state_i[1], ring_state_i[0]
        };
      end
      REG_ACCEPTED, REG_LOST, REG_SHORT, REG_TRACES, REG_DROPPED, REG_DEAD, REG_BLOCKS: begin
        read_only = 1'b1;
        // The counters sit at 0x08..0x0E: the low address bits index them without a subtraction.
        read_data = counter_q[addr[2:0]];
      end
      default: begin
        mapped = 1'b0;
        for (int channel = 0; channel < CHANNELS; channel++) begin
          if (addr == REG_SELF_LEVEL + 8'(channel)) begin
            mapped = 1'b1;
            read_data = self_level_reg_t'{
                negative: level_q[channel].negative,
                zero_high: 1'b0,
                hyst: level_q[channel].hyst,
                zero_low: '0,
                level: level_q[channel].level
            };
          end
        end
      end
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

  // ---------------------------------------------------------------------------------------
  // Access cycle: the write takes effect at its end; request fields are held stable
  // ---------------------------------------------------------------------------------------

  // The re-arm level of a self-trigger write, clamped to the code range.
  logic [SAMPLE_W-1:0] wr_level;
  logic [SAMPLE_W-1:0] wr_hyst;
  logic [  SAMPLE_W:0] level_plus;
  logic [SAMPLE_W-1:0] wr_rearm;

  assign wr_level   = wr_self_level.level;
  assign wr_hyst    = wr_self_level.hyst;
  assign level_plus = {1'b0, wr_level} + {1'b0, wr_hyst};
  always_comb begin
    if (wr_self_level.negative) begin
      wr_rearm = level_plus[SAMPLE_W] ? FULL_SCALE : level_plus[SAMPLE_W-1:0];
    end else begin
      wr_rearm = (wr_level > wr_hyst) ? wr_level - wr_hyst : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q      <= '0;
      pre_q       <= PRE_RESET;
      win_q       <= WIN_RESET;
      post_q      <= WIN_RESET - WIN_W'(PRE_RESET);
      latency_q   <= '0;
      chan_mask_q <= PRESENT;
      self_mask_q <= '0;
      for (int channel = 0; channel < CHANNELS; channel++) begin
        level_q[channel].negative <= 1'b0;
        level_q[channel].level    <= LEVEL_RESET;
        level_q[channel].hyst     <= HYST_RESET;
        level_q[channel].rearm    <= LEVEL_RESET - HYST_RESET;
      end
    end else if (write) begin
      case (addr)
        REG_CTRL: ctrl_q <= wdata[2:0];
        REG_WINDOW: begin
          pre_q  <= wr_pre;
          win_q  <= wr_win;
          post_q <= wr_win - WIN_W'(wr_pre);
        end
        REG_CHAN_MASK: chan_mask_q <= wdata[MAXCH-1:0] & PRESENT;
        REG_EXT_LATENCY: latency_q <= wdata[LATENCY_W-1:0];
        REG_SELF_MASK: self_mask_q <= wdata[MAXCH-1:0] & PRESENT;
        default: begin
          for (int channel = 0; channel < CHANNELS; channel++) begin
            if (addr == REG_SELF_LEVEL + 8'(channel)) begin
              level_q[channel].negative <= wr_self_level.negative;
              level_q[channel].level    <= wr_level;
              level_q[channel].hyst     <= wr_hyst;
              level_q[channel].rearm    <= wr_rearm;
            end
          end
        end
      endcase
    end
  end

  assign sw_trig_o = write && (addr == REG_CMD) && wdata[CMD_SW_TRIGGER] && ctrl_q[CTRL_SW_EN];
  assign flush_o = write && (addr == REG_CMD) && wdata[CMD_FLUSH];

  assign settings_o.enables = ctrl_q;
  assign settings_o.pre = pre_q;
  assign settings_o.win = win_q;
  assign settings_o.post = post_q;
  assign settings_o.latency = latency_q;
  assign settings_o.chan_mask = chan_mask_q;
  assign settings_o.self_mask = self_mask_q;
  for (genvar channel = 0; channel < CHANNELS; channel++) begin : gen_levels
    assign levels_o[channel] = level_q[channel];
  end

  // ---------------------------------------------------------------------------------------
  // Counters: 32 bits, saturating
  // ---------------------------------------------------------------------------------------
  logic [1:0] increment[COUNTERS];

  assign increment[CNT_ACCEPTED] = 2'(accept_i);
  assign increment[CNT_LOST]     = lost_i;
  assign increment[CNT_SHORT]    = 2'(short_i);
  assign increment[CNT_TRACES]   = 2'(trace_i);
  assign increment[CNT_DROPPED]  = 2'(drop_i);
  assign increment[CNT_DEAD]     = 2'(dead_i);
  assign increment[CNT_BLOCKS]   = 2'(block_i);

  for (genvar counter = 0; counter < COUNTERS; counter++) begin : gen_counter
    logic [32:0] sum;
    assign sum = {1'b0, counter_q[counter]} + 33'(increment[counter]);
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        counter_q[counter] <= '0;
      end else if (increment[counter] != '0) begin
        counter_q[counter] <= sum[32] ? '1 : sum[31:0];
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {reg_req_i.sel, reg_req_i.enable}
  ))
  else $error("cedar_wave_regs: unknown select or enable");
  // The window settings are always a legal window.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   win_q != '0 && win_q <= WIN_MAX && WIN_W'(pre_q) < win_q &&
                   post_q == win_q - WIN_W'(pre_q))
  else $error("cedar_wave_regs: window settings out of range");

endmodule
