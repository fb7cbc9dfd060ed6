// cedar_daq_checks: bench assertions on the cedar-daq pins, bound into the top: memory-port
// protocol, interrupts only after the write they announce was granted, strobe cadence and the
// SPI pins' idle states; counts the controller's bank writes that found the datapath's bank
// busy. Also the bench's preset hook: deposits a value into a status counter of the command
// controller or into the record merge's pending gap count.
module cedar_daq_checks #(
    parameter cedar_pkg::cfg_t CFG = cedar_pkg::CFG_DEFAULT
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             reply_irq_o,
    input logic                             block_irq_o,
    input logic                             sample_strobe_o,
    input logic                             mem_req_o,
    input logic                             mem_we_o,
    input logic [cedar_pkg::MEM_ADDR_W-1:0] mem_addr_o,
    input logic [cedar_pkg::MEM_DATA_W-1:0] mem_wdata_o,
    input logic                             mem_gnt_i,
    input logic                             spi_sclk_o,
    input logic                             spi_cs_no,
    input logic                             spi_sdio_oe_o
);
  localparam logic [cedar_pkg::MEM_ADDR_W-1:0] ProducerAddr =
      CFG.ctrl_base + cedar_pkg::PRODUCER_OFFSET;

  logic accepted;
  logic reply_header_granted_q;
  logic producer_granted_q;
  logic reply_irq_q;
  logic block_irq_q;

  assign accepted = mem_req_o && mem_gnt_i;

  // An interrupt edge consumes the grant it announces, so each edge needs a fresh one.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reply_header_granted_q <= 1'b0;
      producer_granted_q <= 1'b0;
      reply_irq_q <= 1'b0;
      block_irq_q <= 1'b0;
    end else begin
      reply_irq_q <= reply_irq_o;
      block_irq_q <= block_irq_o;
      if (accepted && mem_we_o && mem_addr_o == CFG.reply_base) reply_header_granted_q <= 1'b1;
      else if (reply_irq_o && !reply_irq_q) reply_header_granted_q <= 1'b0;
      if (accepted && mem_we_o && mem_addr_o == ProducerAddr) producer_granted_q <= 1'b1;
      else if (block_irq_o && !block_irq_q) producer_granted_q <= 1'b0;
    end
  end

  // Memory port: known request, fields held until the grant, req never withdrawn.
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(mem_req_o))
  else $error("mem_req_o unknown");
  assert property (@(posedge clk_i) disable iff (!rst_ni) mem_req_o |-> !$isunknown(
      {mem_we_o, mem_addr_o}
  ))
  else $error("mem_we_o or mem_addr_o unknown with mem_req_o");
  assert property (@(posedge clk_i) disable iff (!rst_ni) mem_req_o && mem_we_o |-> !$isunknown(
      mem_wdata_o
  ))
  else $error("mem_wdata_o unknown on a write request");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mem_req_o && !mem_gnt_i |=> mem_req_o && $stable(
      mem_we_o
  ) && $stable(
      mem_addr_o
  ) && $stable(
      mem_wdata_o
  ))
  else $error("memory request changed or withdrawn before its grant");

  // Interrupts follow the granted write they announce, and last irq_pulse_cycles at least.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reply_irq_o && !reply_irq_q |-> reply_header_granted_q)
  else $error("reply_irq_o rose without a granted reply-header write before it");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      block_irq_o && !block_irq_q |-> producer_granted_q)
  else $error("block_irq_o rose without a granted producer-index write before it");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reply_irq_o && !reply_irq_q |-> reply_irq_o [* CFG.irq_pulse_cycles])
  else $error("reply_irq_o pulse shorter than irq_pulse_cycles");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      block_irq_o && !block_irq_q |-> block_irq_o [* CFG.irq_pulse_cycles])
  else $error("block_irq_o pulse shorter than irq_pulse_cycles");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {reply_irq_o, block_irq_o, sample_strobe_o}
  ))
  else $error("interrupt or strobe output unknown");

  // Strobe: high one cycle in four.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      sample_strobe_o |=> !sample_strobe_o [* 3] ##1 sample_strobe_o)
  else $error("sample_strobe_o is not high exactly one cycle in four");

  // SPI: SCLK idles low and SDIO is released outside the chip-select window.
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {spi_sclk_o, spi_cs_no, spi_sdio_oe_o}
  ))
  else $error("SPI pin unknown");
  assert property (@(posedge clk_i) disable iff (!rst_ni) spi_cs_no |-> !spi_sclk_o)
  else $error("spi_sclk_o high outside a frame");
  assert property (@(posedge clk_i) disable iff (!rst_ni) spi_cs_no |-> !spi_sdio_oe_o)
  else $error("spi_sdio_oe_o high outside a frame");

  // Bank writes due while the bank is busy: the controller enters its bank wait with the
  // datapath's own busy bit of the channel high (taken from the datapath, not from the
  // controller's input, so the count stands whatever the controller sees).
  localparam int unsigned NDP = (int'(CFG.channels) + cedar_pkg::SLOTS_PER_DP - 1) /
      cedar_pkg::SLOTS_PER_DP;
  logic [cedar_pkg::MAX_CHANNELS-1:0] dp_busy;
  logic bank_wait_q;
  logic bank_wait;
  logic [cedar_pkg::CHANNEL_W-1:0] bank_channel;
  logic [cedar_pkg::SLOTS_PER_DP-1:0] dp_busy_vec[NDP];

  for (genvar dp = 0; dp < NDP; dp++) begin : gen_busy
    assign dp_busy_vec[dp] = gen_dp[dp].u_dp.bank_busy_o;
  end

  always_comb begin
    dp_busy = '0;
    for (int dp = 0; dp < int'(NDP); dp++) begin
      dp_busy[dp*cedar_pkg::SLOTS_PER_DP+:cedar_pkg::SLOTS_PER_DP] = dp_busy_vec[dp];
    end
  end

  assign bank_wait = u_cmd_ctrl.state_q.name() == "S_BANK_WAIT";
  assign bank_channel = u_cmd_ctrl.bank_wr_q.channel;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_wait_q <= 1'b0;
    end else begin
      bank_wait_q <= bank_wait;
      if (bank_wait && !bank_wait_q) top_tb_pkg::bank_waits++;
      if (bank_wait && !bank_wait_q && dp_busy[bank_channel]) top_tb_pkg::bank_waits_busy++;
      if (bank_wait && dp_busy[bank_channel]) top_tb_pkg::bank_wait_busy_cycles++;
    end
  end

  bit gap_window = 1'b0;
  bit gap_window_ends = 1'b0;
  int unsigned gap_window_cycles = 0;

  // The edge that counts the first drop after a gap preset saturates the count; assertions
  // come back on before the next edge.
  always @(posedge clk_i) begin
    if (gap_window) begin
      gap_window_cycles++;
      if (u_merge.drop_inc_o != '0) begin
        gap_window = 1'b0;
        gap_window_ends = 1'b1;
        top_tb_pkg::assert_off_cycles = gap_window_cycles;
      end
    end
  end

  always @(negedge clk_i) begin
    if (gap_window_ends) begin
      gap_window_ends = 1'b0;
      $asserton;
    end
  end

  // Deposits a value between clock edges; the register's next update starts from it. The
  // 48-bit sample counter is two segments with a registered carry: the carry is cleared so
  // that the preset is the whole value. No assertion watches the status counters, so none is
  // turned off around their presets. The record merge checks that its drops equal the gap
  // counts pushed plus the pending one until a count saturates; a gap preset breaks that sum,
  // so assertions are off from the preset until the first drop after it has saturated the
  // count (the merge's check then stands down, as after any saturation): gap_window_cycles.
  task automatic preset(input top_tb_pkg::preset_t request, output longint unsigned previous);
    case (request.target)
      top_tb_pkg::PRESET_SAMPLES: begin
        previous = 64'({u_cmd_ctrl.samples_high_q, u_cmd_ctrl.samples_low_q});
        {u_cmd_ctrl.samples_high_q, u_cmd_ctrl.samples_low_q} = request.value[cedar_pkg::TS_W-1:0];
        u_cmd_ctrl.samples_carry_q = 1'b0;
      end
      top_tb_pkg::PRESET_RECORDS: begin
        previous = 64'(u_cmd_ctrl.records_q);
        u_cmd_ctrl.records_q = request.value[31:0];
      end
      top_tb_pkg::PRESET_DROPS: begin
        previous = 64'(u_cmd_ctrl.drops_q);
        u_cmd_ctrl.drops_q = request.value[31:0];
      end
      top_tb_pkg::PRESET_BLOCKS: begin
        previous = 64'(u_cmd_ctrl.blocks_q);
        u_cmd_ctrl.blocks_q = request.value[31:0];
      end
      top_tb_pkg::PRESET_CMD_ERRORS: begin
        previous = 64'(u_cmd_ctrl.cmd_errors_q);
        u_cmd_ctrl.cmd_errors_q = request.value[31:0];
      end
      top_tb_pkg::PRESET_OVERRUNS: begin
        previous = 64'(u_cmd_ctrl.overruns_q);
        u_cmd_ctrl.overruns_q = request.value[31:0];
      end
      top_tb_pkg::PRESET_PROTO_ERRORS: begin
        previous = 64'(u_cmd_ctrl.proto_errors_q);
        u_cmd_ctrl.proto_errors_q = request.value[31:0];
      end
      default: begin
        // Only while drops are pending, so that the next accepted record carries the gap.
        previous = 64'(u_merge.pending_gap_q);
        if (previous != 0) begin
          $assertoff;
          u_merge.pending_gap_q = request.value[cedar_pkg::GAP_COUNT_W-1:0];
          gap_window = 1'b1;
          gap_window_cycles = 0;
        end
      end
    endcase
  endtask
endmodule
