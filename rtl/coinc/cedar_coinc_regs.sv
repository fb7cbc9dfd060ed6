// cedar_coinc_regs: register port of the coincidence trigger. Decodes in the setup cycle and
// answers in the first access cycle from registers; holds the shadow settings, runs the
// rate-gate timer and loads the active settings, all together, when a rate gate starts.
module cedar_coinc_regs #(
    parameter  cedar_coinc_pkg::coinc_cfg_t CFG       = cedar_coinc_pkg::COINC_CFG_DEFAULT,
    parameter  type                         reg_req_t = cedar_pkg::reg_req_t,
    parameter  type                         reg_rsp_t = cedar_pkg::reg_rsp_t,
    localparam int unsigned                 CHANNELS  = int'(CFG.channels),
    localparam int unsigned                 TERMS     = cedar_coinc_pkg::TERMS,
    localparam int unsigned                 COUNT_W   = cedar_coinc_pkg::COUNT_W
) (
    input  logic                                                         clk_i,
    input  logic                                                         rst_ni,
    input  reg_req_t                                                     reg_req_i,
    output reg_rsp_t                                                     reg_rsp_o,
    input  logic                                                         strobe_i,
    // High in a strobe cycle whose capture starts a rate gate.
    output logic                                                         gate_start_o,
    // Active settings, loaded at the capture edge of a gate's first period.
    output cedar_coinc_pkg::disc_set_t                                   disc_o        [CHANNELS],
    output logic                       [cedar_coinc_pkg::GATE_CNT_W-1:0] gate_left_o   [CHANNELS],
    output cedar_coinc_pkg::term_set_t                                   terms_o       [   TERMS],
    output logic                                                         flush_o,
    // Status and counters.
    input  logic                                                         ring_full_i,
    input  logic                                                         flush_busy_i,
    input  logic                                                         empty_i,
    input  logic                       [                    COUNT_W-1:0] hits_i        [CHANNELS],
    input  logic                       [                    COUNT_W-1:0] term_count_i  [   TERMS],
    input  logic                       [                    COUNT_W-1:0] gate_seq_i,
    input  logic                       [                    COUNT_W-1:0] gate_periods_i,
    input  logic                       [                    COUNT_W-1:0] triggers_i,
    input  logic                       [                    COUNT_W-1:0] dropped_i,
    input  logic                       [                    COUNT_W-1:0] blocks_i
);

  import cedar_coinc_pkg::*;

  localparam int unsigned MAXCH = MAX_CHANNELS;
  localparam logic [COUNT_W-1:0] ONE = 1;
  localparam chan_mask_t PRESENT = MAXCH'((32'd1 << CHANNELS) - 1);
  localparam logic [31:0] ID_VALUE = {
    cedar_pkg::BLOCK_ID_MAGIC, cedar_pkg::BLOCK_TYPE_COINC, cedar_pkg::BLOCK_VERSION_1_0
  };
  // Address regions: bits 7:4 of the register address.
  localparam logic [3:0] REGION_MISC = 4'h0;
  localparam logic [3:0] REGION_TERM = REG_TERM_BASE[7:4];
  localparam logic [3:0] REGION_TERM_COUNT = REG_TERM_COUNT_BASE[7:4];
  localparam logic [3:0] REGION_CH_LEVEL = REG_CH_LEVEL_BASE[7:4];
  localparam logic [3:0] REGION_CH_GATE = REG_CH_GATE_BASE[7:4];
  localparam logic [3:0] REGION_CH_HITS = REG_CH_HITS_BASE[7:4];

  if (CHANNELS < 1 || CHANNELS > MAXCH) begin : gen_channels_check
    $error("cedar_coinc_regs: CFG.channels must be 1..16");
  end

  // ---------------------------------------------------------------------------------------
  // Shadow settings: written by the port, read back at once
  // ---------------------------------------------------------------------------------------
  logic      [COUNT_W-1:0] rate_gate_q;
  term_set_t               term_q      [TERMS];
  ch_level_t               level_q     [MAXCH];
  logic      [ GATE_W-1:0] gate_q      [MAXCH];
  // Counters widened to 16 entries, absent channels reading zero, so the read index is the
  // address's low bits.
  logic      [COUNT_W-1:0] hits_all    [MAXCH];

  for (genvar channel = 0; channel < MAXCH; channel++) begin : gen_hits_all
    if (channel < CHANNELS) begin : gen_present
      assign hits_all[channel] = hits_i[channel];
    end else begin : gen_absent
      assign hits_all[channel] = '0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Setup cycle: decode, check, read
  // ---------------------------------------------------------------------------------------
  logic [       7:0] addr;
  logic [       3:0] region;
  logic [       3:0] index;
  logic [      31:0] wdata;
  logic              mapped;
  logic              read_only;
  logic              bad_value;
  logic [      31:0] read_data;
  logic [TERM_W-1:0] term_index;
  logic [       1:0] term_field;
  logic [MULT_W-1:0] wr_mult;
  logic [GATE_W-1:0] wr_gate;
  logic              channel_present;

  assign addr            = reg_req_i.addr[cedar_pkg::REG_ADDR_W-1:0];
  assign region          = addr[7:4];
  assign index           = addr[3:0];
  assign wdata           = reg_req_i.wdata;
  assign term_index      = addr[3:2];
  assign term_field      = addr[1:0];
  assign wr_mult         = wdata[CTRL_MULT_LSB+:MULT_W];
  assign wr_gate         = wdata[GATE_W-1:0];
  assign channel_present = (32'(index) < CHANNELS);

  always_comb begin
    mapped    = 1'b1;
    read_only = 1'b0;
    bad_value = 1'b0;
    read_data = '0;
    case (region)
      REGION_MISC: begin
        case (addr)
          REG_ID: begin
            read_only = 1'b1;
            read_data = ID_VALUE;
          end
          REG_CMD: read_data = '0;
          REG_RATE_GATE: begin
            read_data = rate_gate_q;
            bad_value = (wdata == '0);
          end
          REG_STATUS: begin
            read_only = 1'b1;
            read_data[STATUS_RING_FULL_BIT] = ring_full_i;
            read_data[STATUS_FLUSH_BIT] = flush_busy_i;
            read_data[STATUS_EMPTY_BIT] = empty_i;
          end
          REG_GATE_SEQ: begin
            read_only = 1'b1;
            read_data = gate_seq_i;
          end
          REG_GATE_PERIODS: begin
            read_only = 1'b1;
            read_data = gate_periods_i;
          end
          REG_TRIGGERS: begin
            read_only = 1'b1;
            read_data = triggers_i;
          end
          REG_DROPPED: begin
            read_only = 1'b1;
            read_data = dropped_i;
          end
          REG_BLOCKS: begin
            read_only = 1'b1;
            read_data = blocks_i;
          end
          default: mapped = 1'b0;
        endcase
      end
      REGION_TERM: begin
        case (term_field)
          TERM_REQUIRE: read_data = 32'(term_q[term_index].require);
          TERM_VETO: read_data = 32'(term_q[term_index].veto);
          TERM_CTRL: begin
            read_data[CTRL_ENABLE_BIT] = term_q[term_index].enable;
            read_data[CTRL_MULT_LSB+:MULT_W] = term_q[term_index].mult;
            bad_value = (wr_mult == '0) || (wr_mult > MULT_MAX);
          end
          TERM_PRESCALE: begin
            read_data = 32'(term_q[term_index].prescale);
            bad_value = (wdata[PRESCALE_W-1:0] == '0);
          end
          default: mapped = 1'b0;
        endcase
      end
      REGION_TERM_COUNT: begin
        read_only = 1'b1;
        mapped    = (index[3:2] == 2'd0);
        read_data = term_count_i[index[1:0]];
      end
      REGION_CH_LEVEL: begin
        mapped = channel_present;
        read_data[LEVEL_NEG_BIT] = level_q[index].negative;
        read_data[LEVEL_HYST_LSB+:SAMPLE_W] = level_q[index].hyst;
        read_data[SAMPLE_W-1:0] = level_q[index].level;
      end
      REGION_CH_GATE: begin
        mapped    = channel_present;
        read_data = 32'(gate_q[index]);
        bad_value = (wr_gate == '0) || (wr_gate > GATE_MAX);
      end
      REGION_CH_HITS: begin
        mapped    = channel_present;
        read_only = 1'b1;
        read_data = hits_all[index];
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

  // ---------------------------------------------------------------------------------------
  // Access cycle: the write takes effect at its end; request fields are held stable
  // ---------------------------------------------------------------------------------------
  logic restart_wr;
  assign restart_wr = write && (addr == REG_CMD) && wdata[CMD_RESTART_BIT];
  assign flush_o    = write && (addr == REG_CMD) && wdata[CMD_FLUSH_BIT];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rate_gate_q <= RATE_GATE_RESET;
      for (int term = 0; term < TERMS; term++) begin
        term_q[term] <= TERM_RESET;
      end
      for (int channel = 0; channel < MAXCH; channel++) begin
        level_q[channel] <= CH_LEVEL_RESET;
        gate_q[channel]  <= CH_GATE_RESET;
      end
    end else if (write) begin
      case (region)
        REGION_MISC: begin
          if (addr == REG_RATE_GATE) begin
            rate_gate_q <= wdata;
          end
        end
        REGION_TERM: begin
          case (term_field)
            TERM_REQUIRE: term_q[term_index].require <= wdata[MAXCH-1:0] & PRESENT;
            TERM_VETO: term_q[term_index].veto <= wdata[MAXCH-1:0] & PRESENT;
            TERM_CTRL: begin
              term_q[term_index].enable <= wdata[CTRL_ENABLE_BIT];
              term_q[term_index].mult   <= wr_mult;
            end
            TERM_PRESCALE: term_q[term_index].prescale <= wdata[PRESCALE_W-1:0];
            default: ;
          endcase
        end
        REGION_CH_LEVEL: begin
          level_q[index].negative <= wdata[LEVEL_NEG_BIT];
          level_q[index].hyst     <= wdata[LEVEL_HYST_LSB+:SAMPLE_W];
          level_q[index].level    <= wdata[SAMPLE_W-1:0];
        end
        REGION_CH_GATE: gate_q[index] <= wr_gate;
        default: ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------------------
  // Rate-gate timer and active settings
  // ---------------------------------------------------------------------------------------
  // Periods of the current gate still to come after the one last captured; zero after reset,
  // so the first capture starts the first gate.
  logic [COUNT_W-1:0] gate_left_q;
  logic               restart_q;
  logic               load;

  assign gate_start_o = (gate_left_q == '0) || restart_q;
  assign load         = strobe_i && gate_start_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gate_left_q <= '0;
      restart_q   <= 1'b0;
    end else begin
      if (strobe_i) begin
        gate_left_q <= gate_start_o ? rate_gate_q - ONE : gate_left_q - ONE;
      end
      // A restart written at a capture edge waits for the next one.
      if (restart_wr) begin
        restart_q <= 1'b1;
      end else if (strobe_i) begin
        restart_q <= 1'b0;
      end
    end
  end

  // The re-arm level is prepared from the shadow in the strobe cycle, clamped to the codes.
  disc_set_t                  disc_q         [CHANNELS];
  logic      [GATE_CNT_W-1:0] gate_left_set_q[CHANNELS];
  term_set_t                  term_act_q     [   TERMS];

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : gen_channel_set
    logic [  SAMPLE_W:0] level_plus;
    logic [SAMPLE_W-1:0] rearm;
    assign level_plus = {1'b0, level_q[channel].level} + {1'b0, level_q[channel].hyst};
    always_comb begin
      if (level_q[channel].negative) begin
        rearm = level_plus[SAMPLE_W] ? SAMPLE_MAX : level_plus[SAMPLE_W-1:0];
      end else if (level_q[channel].level > level_q[channel].hyst) begin
        rearm = level_q[channel].level - level_q[channel].hyst;
      end else begin
        rearm = '0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        disc_q[channel].negative <= CH_LEVEL_RESET.negative;
        disc_q[channel].level    <= CH_LEVEL_RESET.level;
        disc_q[channel].rearm    <= CH_LEVEL_RESET.level - CH_LEVEL_RESET.hyst;
        gate_left_set_q[channel] <= GATE_CNT_W'(CH_GATE_RESET - GATE_W'(1));
      end else if (load) begin
        disc_q[channel].negative <= level_q[channel].negative;
        disc_q[channel].level    <= level_q[channel].level;
        disc_q[channel].rearm    <= rearm;
        gate_left_set_q[channel] <= GATE_CNT_W'(gate_q[channel] - GATE_W'(1));
      end
    end

    assign disc_o[channel]      = disc_q[channel];
    assign gate_left_o[channel] = gate_left_set_q[channel];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int term = 0; term < TERMS; term++) begin
        term_act_q[term] <= TERM_RESET;
      end
    end else if (load) begin
      for (int term = 0; term < TERMS; term++) begin
        term_act_q[term] <= term_q[term];
      end
    end
  end

  for (genvar term = 0; term < TERMS; term++) begin : gen_term_out
    assign terms_o[term] = term_act_q[term];
  end

  // ---------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {reg_req_i.sel, reg_req_i.enable}
  ))
  else $error("cedar_coinc_regs: unknown select or enable");
  // The active set changes only at the capture edge of a gate's first period (a copy of the
  // active set and of the load, kept only for this check; reset counts as a load).
  logic [CHANNELS*($bits(disc_set_t)+GATE_CNT_W)+TERMS*$bits(term_set_t)-1:0] chk_active;
  logic [CHANNELS*($bits(disc_set_t)+GATE_CNT_W)+TERMS*$bits(term_set_t)-1:0] chk_active_q;
  logic chk_load_q;
  always_comb begin
    chk_active = '0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      chk_active[channel*($bits(disc_set_t)+GATE_CNT_W)+:$bits(disc_set_t)+GATE_CNT_W] = {
          disc_q[channel], gate_left_set_q[channel]};
    end
    for (int term = 0; term < TERMS; term++) begin
      chk_active[CHANNELS*($bits(disc_set_t)+GATE_CNT_W)+
                 term*$bits(term_set_t)+:$bits(term_set_t)] = term_act_q[term];
    end
  end
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_active_q <= '0;
      chk_load_q   <= 1'b1;
    end else begin
      chk_active_q <= chk_active;
      chk_load_q   <= load;
    end
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni) chk_load_q || chk_active == chk_active_q)
  else $error("cedar_coinc_regs: active settings changed inside a rate gate");
  // Every setting in range.
  for (genvar term = 0; term < TERMS; term++) begin : gen_term_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     term_q[term].mult >= MULT_W'(1) && term_q[term].mult <= MULT_MAX &&
                     term_q[term].prescale != '0 && (term_q[term].require & ~PRESENT) == '0 &&
                     (term_q[term].veto & ~PRESENT) == '0)
    else $error("cedar_coinc_regs: term setting out of range");
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni) rate_gate_q != '0)
  else $error("cedar_coinc_regs: rate gate of zero periods");

endmodule
