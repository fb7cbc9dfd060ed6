// tb_cmd: unit test of cedar_cmd_ctrl with the SRAM model, a real cedar_spi_master and the
// three SPI part models, a register-file slave on the register master port, and bench models
// of the datapath banks, the capture report, the block writer, the record merge and the
// counter events. Expected replies and side effects come from
// the C command model over DPI-C; the bench checks the memory traffic, pins and handshakes.
// Plusargs: +seed=N,
// +test=basic|errors|refusals|bank_busy|doorbell|counters|reset|random|wrap|reg|all,
// +commands=N (random test length).
module tb_cmd;
  timeunit 1ns; timeprecision 1ps;
  import cedar_pkg::*;
  import cedar_spi_pkg::*;
  import cedar_tb_pkg::*;
  import cedar_reg_pkg::*;

  // The bench's configuration: 13 channels (a partly used last datapath), fast SCLK, the
  // memory areas away from their defaults, fewer outstanding reads than the maximum.
  function automatic cfg_t bench_cfg();
    cfg_t cfg = CFG_DEFAULT;
    cfg.channels = 5'd13;
    cfg.sclk_div = 16'd8;
    cfg.mailbox_base = 24'h00_0140;
    cfg.reply_base = 24'h00_01A0;
    cfg.ctrl_base = 24'h00_01C0;
    cfg.ring_base = 24'h00_0400;
    cfg.irq_pulse_cycles = 8'd12;
    cfg.max_reads = 3'd3;
    return cfg;
  endfunction

  localparam cfg_t CFG = bench_cfg();
  localparam int unsigned NDP = (int'(CFG.channels) + SLOTS_PER_DP - 1) / SLOTS_PER_DP;
  localparam realtime CLK_PERIOD = 2.5ns;
  localparam longint unsigned WATCHDOG_CYCLES = 30_000_000;
  localparam int unsigned REPLY_TIMEOUT = 20_000;
  localparam int unsigned STREAM_BLOCK_CYCLES = 2000;
  // A command never takes longer than this in the bench (longest: stop with a long drain, or
  // a bank write behind a long busy).
  localparam int unsigned COMMAND_MARGIN = 1500;

  // C command model (model/dpi/cedar_cmd_dpi.c).
  import "DPI-C" function void cedar_cmd_dpi_init(
    input int unsigned  channels,
    input byte unsigned presel_adc,
    input byte unsigned presel_clk,
    input byte unsigned presel_dac
  );
  import "DPI-C" function void cedar_cmd_dpi_reset();
  import "DPI-C" function void cedar_cmd_dpi_count(
    input int unsigned     counter,
    input longint unsigned amount
  );
  import "DPI-C" function longint unsigned cedar_cmd_dpi_counter(input int unsigned counter);
  import "DPI-C" function void cedar_cmd_dpi_set_flags(
    input int unsigned streaming,
    input int unsigned ring_full
  );
  import "DPI-C" function int unsigned cedar_cmd_dpi_running();
  import "DPI-C" function void cedar_cmd_dpi_set_mailbox(
    input int unsigned index,
    input int unsigned word
  );
  import "DPI-C" function void cedar_cmd_dpi_set_reg(
    input int unsigned outcome,
    input int unsigned rdata
  );
  import "DPI-C" function int unsigned cedar_cmd_dpi_decode(
    input longint unsigned ts_run,
    input longint unsigned ts_stop,
    input longint unsigned ts_apply,
    input byte unsigned    spi_rdata
  );
  import "DPI-C" function int unsigned cedar_cmd_dpi_reply_words();
  import "DPI-C" function int unsigned cedar_cmd_dpi_reply(input int unsigned index);
  import "DPI-C" function int unsigned cedar_cmd_dpi_effect();
  import "DPI-C" function int unsigned cedar_cmd_dpi_field(input int unsigned field);
  import "DPI-C" function void cedar_cmd_dpi_commit();
  import "DPI-C" function int unsigned cedar_cmd_dpi_status_word(input int unsigned index);

  // Counter and effect numbering of the model (its header).
  localparam int unsigned CNT_SAMPLES = 0;
  localparam int unsigned CNT_RECORDS = 1;
  localparam int unsigned CNT_DROPS = 2;
  localparam int unsigned CNT_BLOCKS = 3;
  localparam int unsigned CNT_OVERRUNS = 5;
  localparam int unsigned CNT_PROTO = 6;
  localparam int unsigned FX_NONE = 0;
  localparam int unsigned FX_BANK_COEF = 1;
  localparam int unsigned FX_BANK_CHAN = 2;
  localparam int unsigned FX_SPI = 3;
  localparam int unsigned FX_RUN = 4;
  localparam int unsigned FX_STOP = 5;
  localparam int unsigned FX_STREAM = 6;
  localparam int unsigned FX_REG = 7;
  localparam int unsigned REG_OK = 0;
  localparam int unsigned REG_SLVERR = 1;
  localparam int unsigned REG_TIMEOUT = 2;
  localparam int unsigned FIELD_CHANNEL = 0;
  localparam int unsigned FIELD_K1 = 1;
  localparam int unsigned FIELD_K2 = 2;
  localparam int unsigned FIELD_THRESHOLD = 3;
  localparam int unsigned FIELD_CHAN_CFG = 4;
  localparam int unsigned FIELD_SPI_FRAME = 5;
  localparam int unsigned FIELD_STREAM_BLOCKS = 6;
  localparam int unsigned FIELD_REG_WRITE = 7;
  localparam int unsigned FIELD_REG_ADDR = 8;
  localparam int unsigned FIELD_REG_WDATA = 9;
  // Fields of chan_cfg_t the bank takes (the reserved bits are ignored).
  localparam logic [31:0] CHAN_CFG_FIELDS = 32'hFF3F_FFF3;

  logic clk = 1'b0;
  longint unsigned cycle_count = 0;

  always #(CLK_PERIOD / 2) clk = ~clk;

  always @(posedge clk) begin
    cycle_count++;
    if (cycle_count > WATCHDOG_CYCLES)
      $fatal(1, "watchdog: test hung after %0d cycles", cycle_count);
  end

  // ---------------------------------------------------------------------------------------
  // Design and its surroundings
  // ---------------------------------------------------------------------------------------
  cmd_env_if #(.NDP(NDP)) env_if (.clk_i(clk));
  cedar_mem_if mem_if (.clk_i(clk));
  cedar_spi_if spi_if (.clk_i(clk));
  cedar_reg_if reg_if (.clk_i(clk));

  mem_req_t mem_req;
  mem_rsp_t mem_rsp;
  reg_req_t reg_req;
  reg_rsp_t reg_rsp;
  logic doorbell_sync;
  logic sdio_sync;

  assign mem_if.req = mem_req.req;
  assign mem_if.we = mem_req.we;
  assign mem_if.addr = mem_req.addr;
  assign mem_if.wdata = mem_req.wdata;
  assign mem_rsp.gnt = mem_if.gnt;
  assign mem_rsp.rvalid = mem_if.rvalid;
  assign mem_rsp.rdata = mem_if.rdata;
  assign reg_if.sel = reg_req.sel;
  assign reg_if.enable = reg_req.enable;
  assign reg_if.write = reg_req.write;
  assign reg_if.addr = reg_req.addr;
  assign reg_if.wdata = reg_req.wdata;
  assign reg_rsp.ready = reg_if.ready;
  assign reg_rsp.rdata = reg_if.rdata;
  assign reg_rsp.slverr = reg_if.slverr;

  // The doorbell pin reaches the controller through the top's synchronizer.
  cedar_sync #(
      .STAGES     (SYNC_STAGES),
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) doorbell_synchronizer (
      .clk_i (clk),
      .rst_ni(env_if.rst_n),
      .data_i(env_if.doorbell),
      .data_o(doorbell_sync)
  );

  cedar_cmd_ctrl #(
      .CFG  (CFG),
      .req_t(mem_req_t),
      .rsp_t(mem_rsp_t)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (env_if.rst_n),
      .mem_req_o        (mem_req),
      .mem_rsp_i        (mem_rsp),
      .reg_req_o        (reg_req),
      .reg_rsp_i        (reg_rsp),
      .doorbell_i       (doorbell_sync),
      .reply_irq_o      (env_if.reply_irq),
      .spi_start_o      (env_if.spi_start),
      .spi_frame_o      (env_if.spi_frame),
      .spi_busy_i       (env_if.spi_busy),
      .spi_done_i       (env_if.spi_done),
      .spi_rdata_i      (env_if.spi_rdata),
      .bank_wr_valid_o  (env_if.bank_wr_valid),
      .bank_wr_o        (env_if.bank_wr),
      .bank_busy_i      (env_if.bank_busy),
      .bank_applied_i   (env_if.bank_applied),
      .bank_applied_ts_i(env_if.bank_applied_ts),
      .run_o            (env_if.run),
      .capture_i        (env_if.capture),
      .capture_ts_i     (env_if.capture_ts),
      .capture_run_i    (env_if.capture_run),
      .stream_start_o   (env_if.stream_start),
      .stream_blocks_o  (env_if.stream_blocks),
      .streaming_i      (env_if.streaming),
      .flush_req_o      (env_if.flush_req),
      .flush_done_i     (env_if.flush_done),
      .ring_full_i      (env_if.ring_full),
      .merge_empty_i    (env_if.merge_empty),
      .sample_done_i    (env_if.sample_done),
      .rec_emitted_i    (env_if.rec_emitted),
      .drop_inc_i       (env_if.drop_inc),
      .block_exposed_i  (env_if.block_exposed),
      .proto_err_i      (env_if.proto_err)
  );

  cedar_spi_master #(
      .CFG(CFG)
  ) spi_master (
      .clk_i      (clk),
      .rst_ni     (env_if.rst_n),
      .start_i    (env_if.spi_start),
      .frame_i    (env_if.spi_frame),
      .busy_o     (env_if.spi_busy),
      .done_o     (env_if.spi_done),
      .rdata_o    (env_if.spi_rdata),
      .sclk_o     (spi_if.sclk),
      .cs_no      (spi_if.cs_n),
      .sdio_o     (spi_if.sdio_m),
      .sdio_oe_o  (spi_if.sdio_oe),
      .sdio_sync_i(sdio_sync)
  );

  cedar_sync #(
      .STAGES     (SYNC_STAGES),
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) sdio_synchronizer (
      .clk_i (clk),
      .rst_ni(env_if.rst_n),
      .data_i(spi_if.sdio_s),
      .data_o(sdio_sync)
  );

  // ---------------------------------------------------------------------------------------
  // Bench models of the chip around the controller, one step per cycle at the falling edge
  // (the design's registered outputs are settled; inputs driven here are taken at the next
  // rising edge, as from registers).
  // ---------------------------------------------------------------------------------------
  typedef struct {
    longint unsigned cycle;
    int unsigned     dp;
    bank_wr_t        wr;
    longint unsigned applied_cycle;
    timestamp_t      ts;
  } bank_ev_t;

  typedef struct {
    longint unsigned cycle;
    logic [23:0]     frame;
  } spi_ev_t;

  // The model's status words 1 .. 9 after one cycle's counter events (index 0 is word 1).
  typedef struct {
    longint unsigned                               cycle;
    logic [STATUS_REPLY_WORDS-1:0][MEM_DATA_W-1:0] words;
  } status_hist_t;
  localparam int unsigned STATUS_HIST_MAX = 100_000;

  typedef struct {
    longint unsigned cycle;
    logic [31:0]     blocks;
  } stream_ev_t;

  typedef struct {
    longint unsigned cycle;
    longint unsigned last_merge_busy;  // last cycle merge_empty was low before the request
    longint unsigned done_cycle;
  } flush_ev_t;

  typedef struct {
    longint unsigned cycle;
    bit              value;
  } run_ev_t;

  typedef struct {
    longint unsigned edge_cycle;    // the cycle whose closing edge latched run
    longint unsigned report_cycle;  // capture_i high
    timestamp_t      ts;
    bit              run;
  } cap_ev_t;

  class cmd_env;
    virtual cmd_env_if #(NDP) vif;
    virtual cedar_spi_if spi_vif;
    virtual cedar_mem_if mem_vif;
    virtual cedar_reg_if reg_vif;
    longint unsigned cycle;
    bit in_reset;
    // knobs
    bit events_on;
    bit samples_full;  // every datapath reports a sample every cycle
    bit hist_on;  // a command's window is open: keep status history
    // Idle with every datapath reporting a sample each cycle and nothing else; the samples
    // are counted into the model in one step when the mode ends (no command runs meanwhile).
    bit idle_samples;
    longint unsigned idle_count;
    int unsigned drain_min;
    int unsigned drain_max;
    bit ring_full_level;
    // logs
    bank_ev_t bank_log[$];
    spi_ev_t spi_log[$];
    stream_ev_t stream_log[$];
    flush_ev_t flush_log[$];
    run_ev_t run_log[$];
    cap_ev_t cap_log[$];
    longint unsigned irq_log[$];
    longint unsigned rvalid_log[$];
    longint unsigned pin_active_cycles;
    longint unsigned proto_events;
    status_hist_t status_hist[$];
    // model state
    timestamp_t ts;
    int unsigned phase;
    bit report_pending;
    timestamp_t report_ts;
    bit report_run;
    bit last_run;
    bit busy[NDP][SLOTS_PER_DP];
    bit busy_rise[NDP][SLOTS_PER_DP];
    int unsigned apply_left[NDP][SLOTS_PER_DP];
    int unsigned drain_left[NDP][SLOTS_PER_DP];
    int pending_ev[NDP][SLOTS_PER_DP];
    bit streaming;
    longint unsigned stream_end;
    bit flush_pending;
    longint unsigned flush_done_at;
    longint unsigned merge_busy_end;
    longint unsigned last_merge_busy;
    bit last_irq;
    longint unsigned irq_rise_cycle;

    function new(virtual cmd_env_if #(NDP) env_vif, virtual cedar_spi_if spi_pins,
                 virtual cedar_mem_if mem_port, virtual cedar_reg_if reg_port);
      vif = env_vif;
      spi_vif = spi_pins;
      mem_vif = mem_port;
      reg_vif = reg_port;
      cycle = 0;
      drain_min = 4;
      drain_max = 40;
      events_on = 1'b0;
      samples_full = 1'b0;
      hist_on = 1'b0;
      idle_samples = 1'b0;
      idle_count = 0;
      ring_full_level = 1'b0;
      in_reset = 1'b1;
      clear_state();
    endfunction

    function void fail(string msg);
      $fatal(1, "cycle %0d: %s", cycle, msg);
    endfunction

    // The state of every unit after reset.
    function void clear_state();
      ts = {16'($urandom), 32'hFFFF_FF00 | 32'($urandom_range(0, 255))};
      phase = 0;
      report_pending = 1'b0;
      last_run = 1'b0;
      foreach (busy[dp, slot]) begin
        busy[dp][slot] = 1'b0;
        busy_rise[dp][slot] = 1'b0;
        apply_left[dp][slot] = 0;
        drain_left[dp][slot] = 0;
        pending_ev[dp][slot] = -1;
      end
      streaming = 1'b0;
      flush_pending = 1'b0;
      merge_busy_end = 0;
      last_merge_busy = 0;
      last_irq = 1'b0;
    endfunction

    function void drive_idle();
      vif.bank_busy = '0;
      vif.bank_applied = '0;
      vif.bank_applied_ts = '0;
      vif.capture = 1'b0;
      vif.capture_ts = '0;
      vif.capture_run = 1'b0;
      vif.streaming = 1'b0;
      vif.flush_done = 1'b0;
      vif.ring_full = 1'b0;
      vif.merge_empty = 1'b1;
      vif.sample_done = '0;
      vif.rec_emitted = '0;
      vif.drop_inc = '0;
      vif.block_exposed = 1'b0;
      vif.proto_err = 1'b0;
    endfunction

    task run();
      drive_idle();
      fork
        forever begin
          @(negedge vif.clk_i);
          step();
        end
      join_none
    endtask

    // A drain of the record path: merge_empty low for a random time from now.
    function void start_drain();
      longint unsigned busy_end = cycle + longint'($urandom_range(drain_min, drain_max));
      if (busy_end > merge_busy_end) merge_busy_end = busy_end;
    endfunction

    function int unsigned remaining_stream();
      if (!streaming) return 0;
      if (stream_end == '1) return '1;
      return int'(stream_end - cycle);
    endfunction

    function bit any_busy();
      foreach (busy[dp, slot]) if (busy[dp][slot] || busy_rise[dp][slot]) return 1'b1;
      return 1'b0;
    endfunction

    local function void step();
      int unsigned writes;
      cycle++;
      if (vif.rst_n !== 1'b1 || in_reset) begin
        if (vif.rst_n === 1'b0) begin
          if (vif.reply_irq !== 1'b0 || vif.run !== 1'b0 || vif.spi_start !== 1'b0 ||
              vif.bank_wr_valid !== '0 || vif.stream_start !== 1'b0 || vif.flush_req !== 1'b0)
            fail("controller outputs not at their reset values during reset");
          if (spi_vif.cs_n !== 1'b1 || spi_vif.sclk !== 1'b0 || spi_vif.sdio_oe !== 1'b0)
            fail("SPI pins not idle during reset");
          if (reg_vif.sel !== 1'b0 || reg_vif.enable !== 1'b0)
            fail("register port not idle during reset");
        end
        clear_state();
        drive_idle();
        return;
      end
      if (idle_samples) begin
        if (vif.reply_irq !== 1'b0 || vif.spi_start !== 1'b0 || vif.bank_wr_valid !== '0 ||
            vif.stream_start !== 1'b0 || vif.flush_req !== 1'b0)
          fail("controller active while idle");
        vif.sample_done = '1;
        vif.rec_emitted = '0;
        vif.drop_inc = '0;
        vif.block_exposed = 1'b0;
        vif.proto_err = 1'b0;
        idle_count += longint'(NDP);
        return;
      end
      if ($isunknown(
              {
                vif.reply_irq,
                vif.run,
                vif.spi_start,
                vif.bank_wr_valid,
                vif.stream_start,
                vif.flush_req
              }
          ))
        fail("unknown controller output");

      // SPI pins: any activity is counted, so that a command without a frame can be checked.
      if (spi_vif.cs_n !== 1'b1 || spi_vif.sclk !== 1'b0 || spi_vif.sdio_oe !== 1'b0)
        pin_active_cycles++;

      // Read responses: the last one of a command bounds when it can execute.
      if (mem_vif.rvalid === 1'b1) rvalid_log.push_back(cycle);

      // Run flag.
      if (vif.run !== last_run) begin
        run_log.push_back('{cycle: cycle, value: vif.run});
        if (!vif.run) start_drain();
        last_run = vif.run;
      end

      // Capture: the edge that closes a phase-3 cycle latches run; reported the cycle after.
      vif.capture = 1'b0;
      if (report_pending) begin
        vif.capture = 1'b1;
        vif.capture_ts = report_ts;
        vif.capture_run = report_run;
        cap_log.push_back('{edge_cycle: cycle - 1, report_cycle: cycle, ts: report_ts,
                          run: report_run});
        report_pending = 1'b0;
      end
      if (phase == SLOTS_PER_DP - 1) begin
        report_pending = 1'b1;
        report_ts = ts;
        report_run = vif.run;
        ts = ts + 1'b1;
      end
      phase = (phase + 1) % SLOTS_PER_DP;

      // Banks: report the switching sample, stay busy while it drains; then take this
      // cycle's write, which shows as busy from the next cycle on.
      vif.bank_applied = '0;
      for (int unsigned dp = 0; dp < NDP; dp++) begin
        for (int unsigned slot = 0; slot < SLOTS_PER_DP; slot++) begin
          if (busy[dp][slot] && apply_left[dp][slot] > 0) begin
            apply_left[dp][slot]--;
            if (apply_left[dp][slot] == 0) begin
              if (vif.bank_applied[dp]) fail("bench: two applied reports on one datapath");
              vif.bank_applied[dp] = 1'b1;
              vif.bank_applied_ts[dp] = ts + timestamp_t'(slot);
              bank_log[pending_ev[dp][slot]].applied_cycle = cycle;
              bank_log[pending_ev[dp][slot]].ts = ts + timestamp_t'(slot);
            end
          end else if (busy[dp][slot] && drain_left[dp][slot] > 0) begin
            drain_left[dp][slot]--;
          end else if (busy[dp][slot]) begin
            busy[dp][slot] = 1'b0;
          end
          if (busy_rise[dp][slot]) begin
            busy_rise[dp][slot] = 1'b0;
            busy[dp][slot] = 1'b1;
          end
        end
      end

      writes = 0;
      for (int unsigned dp = 0; dp < NDP; dp++) begin
        if (vif.bank_wr_valid[dp]) begin
          bank_ev_t event_entry;
          int unsigned slot = int'(vif.bank_wr.channel) % SLOTS_PER_DP;
          writes++;
          if (int'(vif.bank_wr.channel) / SLOTS_PER_DP != dp)
            fail($sformatf("bank write for channel %0d on datapath %0d", vif.bank_wr.channel, dp));
          if (vif.bank_wr.channel >= CFG.channels)
            fail($sformatf(
                 "bank write for channel %0d, not below %0d", vif.bank_wr.channel, CFG.channels));
          if (busy[dp][slot] || busy_rise[dp][slot])
            fail($sformatf("bank write to channel %0d while its bank is busy", vif.bank_wr.channel
                 ));
          event_entry = '{cycle: cycle, dp: dp, wr: vif.bank_wr, applied_cycle: 0, ts: 0};
          bank_log.push_back(event_entry);
          pending_ev[dp][slot] = bank_log.size() - 1;
          busy_rise[dp][slot]  = 1'b1;
          apply_left[dp][slot] = $urandom_range(1, 6);
          drain_left[dp][slot] = $urandom_range(drain_min, drain_max);
        end
      end
      if (writes > 1) fail("bank writes to more than one datapath in one cycle");
      foreach (busy[dp, slot]) vif.bank_busy[dp][slot] = busy[dp][slot];

      // SPI start.
      if (vif.spi_start) begin
        spi_log.push_back('{cycle: cycle, frame: vif.spi_frame});
        if (vif.spi_busy) fail("SPI start while the master is busy");
      end

      // Block writer: stream mode and flush.
      if (vif.stream_start) begin
        stream_log.push_back('{cycle: cycle, blocks: vif.stream_blocks});
        if (streaming) fail("stream start while streaming");
        streaming = 1'b1;
        stream_end = vif.stream_blocks == 0 ? '1 :
            cycle + longint'(vif.stream_blocks) * STREAM_BLOCK_CYCLES;
      end
      if (streaming && stream_end != '1 && cycle >= stream_end) streaming = 1'b0;
      vif.flush_done = 1'b0;
      if (flush_pending && cycle >= flush_done_at) begin
        vif.flush_done = 1'b1;
        flush_pending = 1'b0;
        streaming = 1'b0;
        flush_log[$].done_cycle = cycle;
      end
      if (vif.flush_req) begin
        if (flush_pending) fail("flush request while a flush is pending");
        flush_log.push_back('{cycle: cycle, last_merge_busy: last_merge_busy, done_cycle: 0});
        flush_pending = 1'b1;
        flush_done_at = cycle + longint'($urandom_range(1, 40));
      end
      vif.streaming   = streaming;
      vif.ring_full   = ring_full_level;

      // Record merge.
      vif.merge_empty = cycle >= merge_busy_end;
      if (!vif.merge_empty) last_merge_busy = cycle;

      // Counter events, counted into the model as the controller will see them.
      if (events_on) begin
        logic [NDP-1:0] samples = samples_full ? '1 : NDP'($urandom);
        logic [NDP-1:0] records = $urandom_range(0, 3) == 0 ? NDP'($urandom) : '0;
        logic [2:0] drops = $urandom_range(0, 7) == 0 ? 3'($urandom) : 3'd0;
        logic block = $urandom_range(0, 15) == 0;
        logic proto = $urandom_range(0, 511) == 0;
        vif.sample_done = samples;
        vif.rec_emitted = records;
        vif.drop_inc = drops;
        vif.block_exposed = block;
        vif.proto_err = proto;
        cedar_cmd_dpi_count(CNT_SAMPLES, longint'($countones(samples)));
        cedar_cmd_dpi_count(CNT_RECORDS, longint'($countones(records)));
        cedar_cmd_dpi_count(CNT_DROPS, longint'(drops));
        cedar_cmd_dpi_count(CNT_BLOCKS, longint'(block));
        cedar_cmd_dpi_count(CNT_PROTO, longint'(proto));
        if (proto) proto_events++;
      end else begin
        vif.sample_done = '0;
        vif.rec_emitted = '0;
        vif.drop_inc = '0;
        vif.block_exposed = 1'b0;
        vif.proto_err = 1'b0;
      end

      // Reply interrupt: one pulse of irq_pulse_cycles per reply.
      if (vif.reply_irq && !last_irq) begin
        irq_log.push_back(cycle);
        irq_rise_cycle = cycle;
      end
      if (!vif.reply_irq && last_irq && cycle - irq_rise_cycle != longint'(CFG.irq_pulse_cycles))
        fail($sformatf(
             "reply_irq_o high for %0d cycles, expected %0d",
             cycle - irq_rise_cycle,
             CFG.irq_pulse_cycles
             ));
      last_irq = vif.reply_irq;

      // What a status snapshot taken now would show, once the events above are counted.
      if (hist_on) begin
        status_hist_t entry;
        entry.cycle = cycle;
        for (int unsigned index = 0; index < STATUS_REPLY_WORDS; index++)
        entry.words[index] = cedar_cmd_dpi_status_word(index + 1);
        status_hist.push_back(entry);
        if (status_hist.size() > STATUS_HIST_MAX) void'(status_hist.pop_front());
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------------------
  // Commands and their checks
  // ---------------------------------------------------------------------------------------
  typedef logic [31:0] word_t;
  typedef word_t mailbox_t[MAILBOX_WORDS];

  // Log positions at one moment: a command's window lies between two marks.
  typedef struct {
    int unsigned     writes;
    int unsigned     reads;
    int unsigned     banks;
    int unsigned     spis;
    int unsigned     frames;
    int unsigned     streams;
    int unsigned     flushes;
    int unsigned     runs;
    int unsigned     caps;
    int unsigned     irqs;
    int unsigned     rvalids;
    int unsigned     xfers;
    longint unsigned pin_active;
    longint unsigned cycle;
  } marks_t;

  typedef struct {
    mailbox_t     words;
    byte unsigned spi_rdata;    // part register the frame reads, from the part model
    bit           streaming;
    bit           ring_full;
    bit           was_running;
  } cmd_t;

  class cmd_tester;
    cmd_env                   env;
    cedar_sram_model          sram;
    cedar_reg_slave_model     slave;
    cedar_spi_bus             bus;
    virtual cmd_env_if #(NDP) vif;
    bit                       ringing;
    int unsigned              commands_checked;
    int unsigned              status_seen[bit                                     [7:0]];
    int unsigned              opcode_seen[bit                                     [7:0]];
    int unsigned              overruns_made;
    int unsigned              resets_made;
    int unsigned              held_commands;
    int unsigned              last_status;  // status of the last command checked
    int unsigned              reg_transfers;
    int unsigned              reg_timeouts;
    int unsigned              reg_slverrs;
    bit                       verbose;
    // Doorbell timing: the bench cycle of the clock edge that first sees the doorbell high,
    // a cycle to wait for before ringing (0: none), and the bench cycle whose model counts a
    // status reply's sample count equals.
    longint unsigned          last_ring_cycle;
    longint unsigned          ring_target;
    longint unsigned          last_snap_cycle;

    function new(virtual cmd_env_if #(NDP) env_vif, virtual cedar_mem_if mem_vif,
                 virtual cedar_spi_if spi_vif, virtual cedar_reg_if reg_vif, int unsigned seed);
      vif = env_vif;
      env = new(env_vif, spi_vif, mem_vif, reg_vif);
      slave = new("reg slave", reg_vif, BLOCK_TYPE_WAVE, seed * 7 + 3);
      sram = new(mem_vif, seed * 3 + 1);
      sram.max_outstanding = int'(CFG.max_reads);
      bus = new(
          spi_vif,
          CFG.presel_adc,
          CFG.presel_clk,
          CFG.presel_dac,
          int'(CFG.sclk_div) / 2,
          seed * 5 + 2
      );
    endfunction

    function void fail(string msg);
      $fatal(1, "cycle %0d: %s", env.cycle, msg);
    endfunction

    function marks_t mark();
      marks_t marks;
      marks.writes = sram.write_log.size();
      marks.reads = sram.read_log.size();
      marks.banks = env.bank_log.size();
      marks.spis = env.spi_log.size();
      marks.frames = bus.frames.size();
      marks.streams = env.stream_log.size();
      marks.flushes = env.flush_log.size();
      marks.runs = env.run_log.size();
      marks.caps = env.cap_log.size();
      marks.irqs = env.irq_log.size();
      marks.rvalids = env.rvalid_log.size();
      marks.xfers = slave.log.size();
      marks.pin_active = env.pin_active_cycles;
      marks.cycle = env.cycle;
      return marks;
    endfunction

    task automatic cycles(int unsigned count);
      repeat (count) @(negedge vif.clk_i);
    endtask

    // ---- building commands ----
    function word_t cmd_word(bit [7:0] sync, bit [7:0] tag, bit [7:0] args, bit [7:0] opcode);
      return {sync, tag, args, opcode};
    endfunction

    function mailbox_t make(bit [7:0] opcode, word_t args[$], int length = -1);
      mailbox_t words;
      foreach (words[index]) words[index] = $urandom;
      words[0] =
          cmd_word(CMD_SYNC, 8'($urandom), length < 0 ? 8'(args.size()) : 8'(length), opcode);
      foreach (args[index]) if (index + 1 < MAILBOX_WORDS) words[index+1] = args[index];
      return words;
    endfunction

    function word_t spi_arg(int unsigned part_index, bit rw, bit [6:0] addr, bit [7:0] data);
      word_t upper = word_t'($urandom) & 32'hFF00_0000;  // ignored bits
      return upper | {8'h00, bus.parts[part_index].presel, rw, addr, data};
    endfunction

    // Argument word 1 of a register access, garbage in the bits the controller ignores:
    // any register (good = 0) or only an access the slave accepts (good = 1).
    function word_t reg_arg(bit write, bit good);
      bit [7:0] addr;
      int unsigned pick = $urandom_range(0, 9);
      if (good && write) begin
        addr = pick < 5 ? 8'($urandom_range(cedar_reg_slave_model::RW_LOW_FIRST,
                                            cedar_reg_slave_model::RW_LOW_LAST)) :
            8'($urandom_range(cedar_reg_slave_model::RW_HIGH_FIRST,
                              cedar_reg_slave_model::RW_HIGH_LAST));
      end else begin
        case (pick)
          0: addr = 8'h00;
          1, 2, 3: addr = 8'($urandom_range(1, 15));
          4: addr = 8'($urandom_range(16, 19));
          5, 6: addr = 8'($urandom_range(32, 39));
          default: begin
            addr = 8'($urandom);
            if (good && !slave.mapped(addr)) addr = 8'h00;
          end
        endcase
      end
      return {write, 19'($urandom), 4'($urandom), addr};
    endfunction

    function word_t reg_word(bit write, bit [3:0] block, bit [7:0] addr);
      return {write, 19'($urandom), block, addr};
    endfunction

    function mailbox_t random_good();
      int unsigned kind = $urandom_range(0, 6);
      word_t args[$];
      case (kind)
        0: begin
          repeat ($urandom_range(0, MAX_ARGS)) args.push_back($urandom);
          return make(OP_ECHO, args);
        end
        1: return make(OP_STATUS, args);
        2: begin
          args.push_back(spi_arg($urandom_range(0, 2), 1'($urandom), 7'($urandom), 8'($urandom)));
          return make(OP_SPI, args);
        end
        3: begin
          args.push_back($urandom_range(0, CFG.channels - 1));
          repeat (3) args.push_back($urandom);
          return make(OP_COEF, args);
        end
        4: begin
          args.push_back($urandom_range(0, CFG.channels - 1));
          args.push_back($urandom);
          return make(OP_CHAN_CFG, args);
        end
        5: begin
          args.push_back(reg_arg(1'($urandom), 1'b1));
          args.push_back($urandom);
          return make(OP_REG, args);
        end
        default: begin
          repeat ($urandom_range(1, 3)) args.push_back($urandom);
          return make(OP_ECHO, args);
        end
      endcase
    endfunction

    // ---- the doorbell pin ----
    task automatic ring();
      ringing = 1'b1;
      @(posedge vif.clk_i);
      while (env.cycle < ring_target) @(posedge vif.clk_i);
      ring_target = 0;
      last_ring_cycle = env.cycle;
      #(CLK_PERIOD * (0.1 + 0.8 * ($urandom_range(0, 100) / 100.0)));
      vif.doorbell = 1'b1;
      cycles($urandom_range(4, 8));
      #(CLK_PERIOD * 0.3);
      vif.doorbell = 1'b0;
      cycles($urandom_range(4, 6));
      ringing = 1'b0;
    endtask

    // ---- one command ----
    function void load(mailbox_t words);
      foreach (words[index]) sram.write_word(CFG.mailbox_base + cedar_addr_t'(index), words[index]);
    endfunction

    function cmd_t prepare(mailbox_t words);
      cmd_t cmd;
      cedar_spi_part_model part = bus.part_for(words[1][23:16]);
      cmd.words = words;
      cmd.spi_rdata = part == null ? 8'h00 : part.reg_value(int'(words[1][14:8]));
      cmd.streaming = env.streaming;
      cmd.ring_full = env.ring_full_level;
      cmd.was_running = env.last_run;
      load(words);
      return cmd;
    endfunction

    // Model prediction without the environment's timestamps (status and effect only).
    function int unsigned predict(mailbox_t words, bit streaming, output int unsigned effect);
      int unsigned status;
      foreach (words[index]) cedar_cmd_dpi_set_mailbox(index, words[index]);
      cedar_cmd_dpi_set_flags(streaming, env.ring_full_level);
      status = cedar_cmd_dpi_decode(0, 0, 0, 0);
      effect = cedar_cmd_dpi_effect();
      return status;
    endfunction

    task automatic wait_reply(int unsigned irq_index);
      int unsigned waited = 0;
      while (env.irq_log.size() <= irq_index) begin
        @(negedge vif.clk_i);
        waited++;
        if (waited > REPLY_TIMEOUT) fail("no reply interrupt");
      end
    endtask

    // The run/stop timestamp: the first capture report after the run flag changed with the
    // new value; if it did not change (run while running, stop while stopped), one of the
    // first two periods reported after the command's last read response.
    function void period_ts(bit value, marks_t from, marks_t to, longint unsigned fetch_cycle,
                            timestamp_t dut_ts, output timestamp_t ts,
                            output longint unsigned edge_cycle);
      longint unsigned change = 0;
      bit changed = 1'b0;
      int unsigned candidates = 0;
      ts = '1;
      edge_cycle = 0;
      for (int unsigned index = from.runs; index < to.runs; index++) begin
        if (env.run_log[index].value == value) begin
          change  = env.run_log[index].cycle;
          changed = 1'b1;
        end
      end
      for (int unsigned index = from.caps; index < env.cap_log.size(); index++) begin
        cap_ev_t cap = env.cap_log[index];
        if (changed) begin
          if (cap.run == value && cap.edge_cycle >= change) begin
            ts = cap.ts;
            edge_cycle = cap.edge_cycle;
            return;
          end
        end else if (cap.report_cycle > fetch_cycle) begin
          // The controller needs a few cycles from the last read response to execution, so
          // the first or the second period reported after that response.
          if (cap.run != value) continue;
          if (candidates == 0 || cap.ts == dut_ts) begin
            ts = cap.ts;
            edge_cycle = cap.edge_cycle;
          end
          candidates++;
          if (cap.ts == dut_ts || candidates >= 2) return;
        end
      end
    endfunction

    // A status reply: the controller takes its snapshot at some cycle of the command, while
    // counter events go on. Each counter (the 48-bit sample count as one, the protocol-error
    // count with its sticky state bit) must equal the model's value after some cycle of the
    // command's window; the other state bits are the model's at the reply.
    function void check_status(string what, logic [MEM_DATA_W-1:0] payload[REPLY_WORDS],
                               marks_t from, marks_t to);
      localparam int unsigned GROUPS = 7;
      localparam logic [MEM_DATA_W-1:0] PROTO_BIT = MEM_DATA_W'(1) << STATE_PROTOCOL_ERROR;
      bit found[GROUPS];
      int unsigned entries = 0;
      logic [MEM_DATA_W-1:0] expected_state = cedar_cmd_dpi_reply(STATUS_REPLY_WORDS);
      foreach (found[group]) found[group] = 1'b0;
      if ((payload[STATUS_REPLY_WORDS] & ~PROTO_BIT) != (expected_state & ~PROTO_BIT))
        fail($sformatf(
             "%s: state word %08h, expected %08h (bit %0d aside)",
             what,
             payload[STATUS_REPLY_WORDS],
             expected_state,
             STATE_PROTOCOL_ERROR
             ));
      foreach (env.status_hist[entry]) begin
        status_hist_t hist = env.status_hist[entry];
        if (hist.cycle + 1 < from.cycle || hist.cycle > to.cycle) continue;
        entries++;
        if (payload[1] == hist.words[0] && payload[2] == hist.words[1]) begin
          if (!found[0]) last_snap_cycle = hist.cycle;
          found[0] = 1'b1;
        end
        for (int unsigned index = 3; index <= 7; index++)
        if (payload[index] == hist.words[index-1]) found[index-2] = 1'b1;
        if (payload[8] == hist.words[7] &&
            (payload[STATUS_REPLY_WORDS] & PROTO_BIT) == (hist.words[8] & PROTO_BIT))
          found[6] = 1'b1;
      end
      if (entries == 0) fail({what, ": bench error: no counter history for the command"});
      foreach (found[group]) begin
        if (!found[group]) begin
          int unsigned  first = group == 0 ? 1 : group + 2;
          status_hist_t last = env.status_hist[$];
          fail($sformatf(
               "%s: status word %0d is %08h, never the model's value during the command (%08h at its end)",
               what,
               first,
               payload[first],
               last.words[first-1]
               ));
        end
      end
    endfunction

    // Checks one command's reply, memory traffic, side effects and interrupt between two
    // marks, against the C model; commits the model state.
    function void check(cmd_t cmd, marks_t from, marks_t to);
      word_t words[MAILBOX_WORDS] = cmd.words;
      int unsigned status;
      int unsigned effect;
      int unsigned reply_words;
      cedar_mem_access_t writes[$];
      cedar_mem_access_t header;
      word_t payload[REPLY_WORDS];
      bit payload_seen[REPLY_WORDS];
      longint unsigned fetch_cycle = 0;
      int unsigned args = 0;
      bit read_seen[MAILBOX_WORDS];
      timestamp_t ts_run = 0;
      timestamp_t ts_stop = 0;
      timestamp_t ts_apply = 0;
      timestamp_t dut_ts;
      longint unsigned stop_edge = 0;
      longint unsigned edge_cycle;
      string what = $sformatf("command %08h", words[0]);
      bit is_status;

      // Memory writes of this command: payload, then the header last.
      for (int unsigned index = from.writes; index < to.writes; index++)
      writes.push_back(sram.write_log[index]);
      if (writes.size() == 0) fail({what, ": no reply written"});
      header = writes[$];
      if (header.addr != CFG.reply_base)
        fail($sformatf(
             "%s: last write to %06h, not the reply header at %06h",
             what,
             header.addr,
             CFG.reply_base
             ));
      foreach (payload_seen[index]) payload_seen[index] = 1'b0;
      for (int unsigned index = 0; index + 1 < writes.size(); index++) begin
        int unsigned offset = int'(writes[index].addr - CFG.reply_base);
        if (writes[index].addr < CFG.reply_base + 1 || offset >= REPLY_WORDS)
          fail($sformatf("%s: write to %06h outside the reply payload", what, writes[index].addr));
        if (payload_seen[offset]) fail($sformatf("%s: reply word %0d written twice", what, offset));
        payload_seen[offset] = 1'b1;
        payload[offset] = writes[index].data;
      end

      // Mailbox reads: inside the mailbox, the command word first.
      foreach (read_seen[index]) read_seen[index] = 1'b0;
      for (int unsigned index = from.reads; index < to.reads; index++) begin
        cedar_mem_access_t access = sram.read_log[index];
        int unsigned offset = int'(access.addr - CFG.mailbox_base);
        if (access.addr < CFG.mailbox_base || offset >= MAILBOX_WORDS)
          fail($sformatf("%s: read of %06h outside the mailbox", what, access.addr));
        if (index == from.reads && offset != 0)
          fail({what, ": first read is not the command word"});
        read_seen[offset] = 1'b1;
      end
      if (to.reads == from.reads) fail({what, ": command word never read"});
      if (to.rvalids == from.rvalids) fail({what, ": no read response"});
      fetch_cycle = env.rvalid_log[to.rvalids-1];

      // Environment values for the model.
      dut_ts = {payload_seen[2] ? payload[2][15:0] : 16'h0, payload_seen[1] ? payload[1] : 32'h0};
      if (to.banks - from.banks == 1) ts_apply = env.bank_log[from.banks].ts;
      period_ts(1'b1, from, to, fetch_cycle, dut_ts, ts_run, edge_cycle);
      period_ts(1'b0, from, to, fetch_cycle, dut_ts, ts_stop, stop_edge);

      // The register port's answer, as the slave logged the command's transfer.
      if (to.xfers - from.xfers == 1) begin
        cedar_reg_xfer_t xfer = slave.log[from.xfers];
        cedar_cmd_dpi_set_reg(!xfer.completed ? REG_TIMEOUT : xfer.slverr ? REG_SLVERR : REG_OK,
                              xfer.rdata);
      end else begin
        cedar_cmd_dpi_set_reg(REG_OK, 0);
      end
      foreach (words[index]) cedar_cmd_dpi_set_mailbox(index, words[index]);
      cedar_cmd_dpi_set_flags(cmd.streaming, cmd.ring_full);
      status = cedar_cmd_dpi_decode(ts_run, ts_stop, ts_apply, cmd.spi_rdata);
      effect = cedar_cmd_dpi_effect();
      reply_words = cedar_cmd_dpi_reply_words();
      is_status = status == ST_OK && words[0][7:0] == OP_STATUS;
      what = $sformatf("%s (status %02h, effect %0d)", what, status, effect);

      if (header.data != cedar_cmd_dpi_reply(0))
        fail($sformatf(
             "%s: reply header %08h, expected %08h", what, header.data, cedar_cmd_dpi_reply(0)));
      for (int unsigned index = 1; index < REPLY_WORDS; index++) begin
        if (payload_seen[index] != (index < reply_words))
          fail($sformatf(
               "%s: reply word %0d %s",
               what,
               index,
               payload_seen[index] ? "written beyond the reply length" : "not written"
               ));
        if (is_status && index < reply_words) continue;  // checked against the history below
        if (index < reply_words && payload[index] != cedar_cmd_dpi_reply(index))
          fail($sformatf(
               "%s: reply word %0d is %08h, expected %08h",
               what,
               index,
               payload[index],
               cedar_cmd_dpi_reply(
                   index
               )
               ));
      end
      if (is_status) check_status(what, payload, from, to);
      if (status <= ST_ERR_ARGS && status != ST_OK) begin
        // An error reply: nothing beyond the mailbox was touched (checked above).
      end else begin
        args = int'(words[0][15:8]);
        for (int unsigned index = 0; index <= args; index++)
        if (!read_seen[index]) fail($sformatf("%s: mailbox word %0d never read", what, index));
      end

      // Interrupt: one pulse, after the header write was granted.
      if (to.irqs - from.irqs != 1)
        fail($sformatf("%s: %0d reply interrupts", what, to.irqs - from.irqs));
      if (env.irq_log[from.irqs] < header.cycle || env.irq_log[from.irqs] > header.cycle + 4)
        fail($sformatf(
             "%s: reply_irq_o at cycle %0d, header granted at %0d",
             what,
             env.irq_log[from.irqs],
             header.cycle
             ));

      // Side effects.
      if ((to.banks - from.banks) != ((effect == FX_BANK_COEF || effect == FX_BANK_CHAN) ? 1 : 0))
        fail($sformatf("%s: %0d bank writes", what, to.banks - from.banks));
      if (effect == FX_BANK_COEF || effect == FX_BANK_CHAN) begin
        bank_ev_t bank = env.bank_log[from.banks];
        if (int'(bank.wr.channel) != cedar_cmd_dpi_field(FIELD_CHANNEL))
          fail($sformatf(
               "%s: bank write to channel %0d, expected %0d",
               what,
               bank.wr.channel,
               cedar_cmd_dpi_field(
                   FIELD_CHANNEL
               )
               ));
        if (effect == FX_BANK_COEF &&
            (bank.wr.bank != BANK_COEF || bank.wr.coef.k1 != 16'(cedar_cmd_dpi_field(
                FIELD_K1
            )) || bank.wr.coef.k2 != 16'(cedar_cmd_dpi_field(
                FIELD_K2
            )) || bank.wr.coef.threshold != 14'(cedar_cmd_dpi_field(
                FIELD_THRESHOLD
            ))))
          fail($sformatf(
               "%s: coefficient write bank %0d k1 %04h k2 %04h thr %04h, expected %04h %04h %04h",
               what,
               bank.wr.bank,
               bank.wr.coef.k1,
               bank.wr.coef.k2,
               bank.wr.coef.threshold,
               cedar_cmd_dpi_field(
                   FIELD_K1
               ),
               cedar_cmd_dpi_field(
                   FIELD_K2
               ),
               cedar_cmd_dpi_field(
                   FIELD_THRESHOLD
               )
               ));
        if (effect == FX_BANK_CHAN &&
            (bank.wr.bank != BANK_CHAN ||
             (32'(bank.wr.cfg) & CHAN_CFG_FIELDS) != cedar_cmd_dpi_field(
                FIELD_CHAN_CFG
            )))
          fail($sformatf(
               "%s: channel-configuration write bank %0d cfg %08h, expected %08h",
               what,
               bank.wr.bank,
               32'(bank.wr.cfg) & CHAN_CFG_FIELDS,
               cedar_cmd_dpi_field(
                   FIELD_CHAN_CFG
               )
               ));
        if (bank.applied_cycle == 0 || header.cycle <= bank.applied_cycle)
          fail({what, ": replied before the bank reported the switch"});
      end
      if ((to.spis - from.spis) != (effect == FX_SPI ? 1 : 0) ||
          (to.frames - from.frames) != (effect == FX_SPI ? 1 : 0))
        fail($sformatf(
             "%s: %0d SPI starts and %0d frames on the pins",
             what,
             to.spis - from.spis,
             to.frames - from.frames
             ));
      if (effect == FX_SPI) begin
        spi_frame_t frame = bus.frames[from.frames];
        logic [23:0] expected = 24'(cedar_cmd_dpi_field(FIELD_SPI_FRAME));
        if (env.spi_log[from.spis].frame != expected)
          fail($sformatf(
               "%s: SPI frame %06h, expected %06h", what, env.spi_log[from.spis].frame, expected));
        if (!frame.ok || frame.presel != expected[23:16] || frame.rw != expected[15] ||
            frame.addr != expected[14:8] || (!expected[15] && frame.data != expected[7:0]))
          fail($sformatf(
               "%s: frame on the pins presel %02h rw %b reg %02h data %02h ok %b",
               what,
               frame.presel,
               frame.rw,
               frame.addr,
               frame.data,
               frame.ok
               ));
        if (header.cycle <= frame.end_cycle) fail({what, ": replied before the frame ended"});
      end else if (to.pin_active != from.pin_active) begin
        fail($sformatf("%s: SPI pins active for %0d cycles", what, to.pin_active - from.pin_active
             ));
      end
      if ((to.xfers - from.xfers) != (effect == FX_REG ? 1 : 0))
        fail($sformatf("%s: %0d register transfers", what, to.xfers - from.xfers));
      if (effect == FX_REG) check_xfer(what, slave.log[from.xfers], header.cycle);
      if ((to.streams - from.streams) != (effect == FX_STREAM ? 1 : 0))
        fail($sformatf("%s: %0d stream starts", what, to.streams - from.streams));
      if (effect == FX_STREAM && env.stream_log[from.streams].blocks != cedar_cmd_dpi_field(
              FIELD_STREAM_BLOCKS
          ))
        fail($sformatf(
             "%s: stream of %0d blocks, expected %0d",
             what,
             env.stream_log[from.streams].blocks,
             cedar_cmd_dpi_field(
                 FIELD_STREAM_BLOCKS
             )
             ));
      if ((to.flushes - from.flushes) != (effect == FX_STOP ? 1 : 0))
        fail($sformatf("%s: %0d flush requests", what, to.flushes - from.flushes));
      if (effect == FX_STOP) begin
        flush_ev_t flush = env.flush_log[from.flushes];
        if (stop_edge == 0) fail({what, ": no stopped period reported before the reply"});
        if (flush.cycle < stop_edge + DP_LATENCY)
          fail($sformatf(
               "%s: flush at cycle %0d, first stopped period latched at %0d (drain %0d)",
               what,
               flush.cycle,
               stop_edge,
               DP_LATENCY
               ));
        if (flush.cycle <= flush.last_merge_busy)
          fail($sformatf(
               "%s: flush at cycle %0d while the merge was not empty (cycle %0d)",
               what,
               flush.cycle,
               flush.last_merge_busy
               ));
        if (flush.done_cycle == 0 || header.cycle <= flush.done_cycle)
          fail({what, ": replied before flush_done"});
      end
      if (effect == FX_RUN || effect == FX_STOP) begin
        if (to.runs - from.runs > 1) fail({what, ": run flag changed more than once"});
        if (env.last_run != (effect == FX_RUN)) fail({what, ": run flag not as commanded"});
      end else if (to.runs != from.runs) begin
        fail({what, ": run flag changed"});
      end

      if (verbose)
        $display(
            "cycle %0d: command %08h: status %02h effect %0d, %0d reply words, irq at %0d",
            env.cycle,
            words[0],
            status,
            effect,
            reply_words,
            env.irq_log[from.irqs]
        );
      cedar_cmd_dpi_commit();
      last_status = status;
      commands_checked++;
      status_seen[8'(status)]++;
      opcode_seen[words[0][7:0]]++;
    endfunction

    // The register transfer of a 0x09 command: the request fields from its arguments, held
    // (the slave checks that); answered in the access cycle the slave chose if that is one of
    // the first REG_TIMEOUT_CYCLES, otherwise abandoned after exactly that many; the reply
    // after the transfer ended.
    function void check_xfer(string what, cedar_reg_xfer_t xfer, longint unsigned header_cycle);
      if (xfer.write != cedar_cmd_dpi_field(
              FIELD_REG_WRITE
          ) || xfer.addr != 12'(cedar_cmd_dpi_field(
              FIELD_REG_ADDR
          )) || (xfer.write && xfer.wdata != cedar_cmd_dpi_field(
              FIELD_REG_WDATA
          )))
        fail($sformatf(
             "%s: register transfer %s %03h data %08h, expected %s %03h data %08h",
             what,
             xfer.write ? "write" : "read",
             xfer.addr,
             xfer.wdata,
             cedar_cmd_dpi_field(
                 FIELD_REG_WRITE
             ) ? "write" : "read",
             cedar_cmd_dpi_field(
                 FIELD_REG_ADDR
             ),
             cedar_cmd_dpi_field(
                 FIELD_REG_WDATA
             )
             ));
      if (xfer.ready_at != 0 && xfer.ready_at <= REG_TIMEOUT_CYCLES) begin
        if (!xfer.completed || xfer.access_cycles != xfer.ready_at)
          fail($sformatf(
               "%s: slave answered in access cycle %0d, transfer %s after %0d access cycles",
               what,
               xfer.ready_at,
               xfer.completed ? "ended" : "abandoned",
               xfer.access_cycles
               ));
      end else if (xfer.completed || xfer.access_cycles != REG_TIMEOUT_CYCLES) begin
        fail($sformatf(
             "%s: no answer in time, transfer %s after %0d access cycles (timeout %0d)",
             what,
             xfer.completed ? "completed" : "abandoned",
             xfer.access_cycles,
             REG_TIMEOUT_CYCLES
             ));
      end
      if (header_cycle <= xfer.end_cycle) fail({what, ": replied before the transfer ended"});
      reg_transfers++;
      if (!xfer.completed) reg_timeouts++;
      else if (xfer.slverr) reg_slverrs++;
    endfunction

    // One command from doorbell to checked reply.
    task automatic command(mailbox_t words, output int unsigned status);
      cmd_t cmd;
      marks_t from;
      marks_t to;
      int unsigned effect;
      // The block writer must not end a stream while the command runs.
      if (env.streaming && env.remaining_stream() < COMMAND_MARGIN) begin
        while (env.streaming) @(negedge vif.clk_i);
      end
      while (vif.reply_irq || ringing) @(negedge vif.clk_i);
      cycles($urandom_range(1, 6));
      cmd = prepare(words);
      status = predict(words, cmd.streaming, effect);
      if (effect == FX_STOP) env.start_drain();
      env.status_hist.delete();
      env.hist_on = 1'b1;
      from = mark();
      ring();
      wait_reply(from.irqs);
      to = mark();
      check(cmd, from, to);
      // The outcome of a register access is known only once its transfer has ended.
      status = last_status;
      env.hist_on = 1'b0;
    endtask

    task automatic good(mailbox_t words);
      int unsigned status;
      command(words, status);
      if (status != ST_OK) fail($sformatf("test error: command %08h not good", words[0]));
    endtask

    task automatic any(mailbox_t words);
      int unsigned status;
      command(words, status);
    endtask

    task automatic expect_status(mailbox_t words, int unsigned expected);
      int unsigned status;
      command(words, status);
      if (status != expected)
        fail($sformatf("test error: command %08h gave %02h, meant %02h", words[0], status, expected
             ));
    endtask

    // ---- reset in operation ----
    task automatic apply_reset(int unsigned hold_cycles);
      bus.enable(1'b0);
      sram.set_reset(1'b1);
      slave.set_reset(1'b1);
      env.in_reset = 1'b1;
      #(CLK_PERIOD * 0.35);
      vif.rst_n = 1'b0;
      while (ringing) @(negedge vif.clk_i);
      vif.doorbell = 1'b0;
      cycles(hold_cycles);
      #(CLK_PERIOD * 0.2);
      vif.rst_n = 1'b1;
      cycles(2);
      cedar_cmd_dpi_reset();
      env.in_reset = 1'b0;
      sram.set_reset(1'b0);
      slave.set_reset(1'b0);
      bus.enable(1'b1);
      resets_made++;
    endtask

    task automatic start();
      vif.rst_n = 1'b0;
      vif.doorbell = 1'b0;
      ringing = 1'b0;
      cedar_cmd_dpi_init(CFG.channels, CFG.presel_adc, CFG.presel_clk, CFG.presel_dac);
      sram.set_grant(70, 5);
      sram.set_read_latency(1, 6);
      sram.fill_random(CFG.mailbox_base, MAILBOX_WORDS + REPLY_WORDS);
      sram.set_reset(1'b1);
      slave.set_reset(1'b1);
      sram.start();
      slave.start();
      bus.run();
      env.run();
      cycles(5);
      #(CLK_PERIOD * 0.3);
      vif.rst_n = 1'b1;
      cycles(2);
      env.in_reset = 1'b0;
      sram.set_reset(1'b0);
      slave.set_reset(1'b0);
      bus.enable(1'b1);
      cycles(3);
    endtask

    // ---- tests ----
    task automatic test_basic();
      word_t args[$];
      $display("test basic: every opcode with good arguments");
      for (int unsigned count = 0; count <= MAX_ARGS; count++) begin
        args.delete();
        repeat (count) args.push_back($urandom);
        good(make(OP_ECHO, args));
      end
      args.delete();
      good(make(OP_STATUS, args));
      for (int unsigned part_index = 0; part_index < SPI_PARTS; part_index++) begin
        bit [6:0] addr = 7'($urandom);
        args = '{spi_arg(part_index, 1'b0, addr, 8'($urandom))};
        good(make(OP_SPI, args));
        args = '{spi_arg(part_index, 1'b1, addr, 8'($urandom))};
        good(make(OP_SPI, args));
        args = '{spi_arg(part_index, 1'b1, 7'($urandom), 8'($urandom))};
        good(make(OP_SPI, args));
      end
      for (int unsigned channel = 0; channel < CFG.channels; channel += 4) begin
        args = '{channel, $urandom, $urandom, $urandom};
        good(make(OP_COEF, args));
        args = '{channel, $urandom};
        good(make(OP_CHAN_CFG, args));
      end
      args = '{CFG.channels - 1, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF};
      good(make(OP_COEF, args));
      args = '{CFG.channels - 1, 32'hFFFF_FFFF};
      good(make(OP_CHAN_CFG, args));
      args.delete();
      good(make(OP_RUN, args));
      good(make(OP_STATUS, args));
      good(make(OP_RUN, args));
      args = '{1, 2, 3};
      good(make(OP_ECHO, args));
      args.delete();
      good(make(OP_STOP, args));
      good(make(OP_STOP, args));
      args = '{32'd0};
      good(make(OP_STREAM, args));
      args.delete();
      good(make(OP_STATUS, args));
      good(make(OP_STOP, args));
      args = '{32'd1};
      good(make(OP_STREAM, args));
      args.delete();
      good(make(OP_STOP, args));
      good(make(OP_STATUS, args));
    endtask

    task automatic test_errors();
      bit [7:0] opcodes[$];
      word_t args[$];
      mailbox_t words;
      $display("test errors: unassigned opcodes, bad sync, length too long or wrong");
      for (int unsigned opcode = 0; opcode < 256; opcode++)
        if (opcode == 0 || opcode > OP_REG) opcodes.push_back(8'(opcode));
      opcodes.shuffle();
      if (opcodes.size() != 247) fail("test error: not 247 unassigned opcodes");
      foreach (opcodes[index]) begin
        args.delete();
        repeat ($urandom_range(0, MAX_ARGS)) args.push_back($urandom);
        expect_status(make(opcodes[index], args), ST_ERR_OPCODE);
        good(random_good());
      end
      // Bad sync marker, on good and bad commands.
      for (int unsigned count = 0; count < 24; count++) begin
        bit [7:0] sync;
        case (count)
          0: sync = 8'h00;
          1: sync = 8'hFF;
          2: sync = 8'h5A;
          3: sync = 8'hA4;
          4: sync = 8'hA7;
          5: sync = 8'h25;
          default: begin
            sync = 8'($urandom);
            if (sync == CMD_SYNC) sync = 8'hA6;
          end
        endcase
        words = count % 2 == 0 ? random_good() : make(8'($urandom), args, $urandom_range(0, 255));
        words[0][31:24] = sync;
        expect_status(words, ST_ERR_SYNC);
        good(random_good());
      end
      // Length beyond the mailbox: 16, 255 and a sample between, with any opcode.
      for (int unsigned count = 0; count < 24; count++) begin
        int unsigned length = count == 0 ? 16 : count == 1 ? 255 : $urandom_range(16, 255);
        words = make(count < 8 ? 8'(count + 1) : 8'($urandom), args, length);
        expect_status(words, ST_ERR_LENGTH);
        good(random_good());
      end
      // Length not what the opcode takes: every wrong length for every fixed-length opcode.
      for (int unsigned opcode = OP_STREAM; opcode <= OP_REG; opcode++) begin
        for (int unsigned length = 0; length <= MAX_ARGS; length++) begin
          args.delete();
          if (length == cmd_args(8'(opcode))) continue;
          expect_status(make(8'(opcode), args, length), ST_ERR_ARGS);
          if ($urandom_range(0, 2) == 0) good(random_good());
        end
        good(random_good());
      end
    endtask

    function int unsigned cmd_args(bit [7:0] opcode);
      case (opcode)
        OP_STREAM: return ARGS_STREAM;
        OP_SPI: return ARGS_SPI;
        OP_COEF: return ARGS_COEF;
        OP_RUN: return ARGS_RUN;
        OP_STOP: return ARGS_STOP;
        OP_STATUS: return ARGS_STATUS;
        OP_CHAN_CFG: return ARGS_CHAN_CFG;
        OP_REG: return ARGS_REG;
        default: return 0;
      endcase
    endfunction

    task automatic test_refusals();
      word_t args[$];
      bit [7:0] presels[$] = '{8'h00, 8'hFF, 8'h81, 8'h83, 8'h86, 8'h7F};
      word_t channels[$] = '{
          CFG.channels,
          32'd14,
          32'd15,
          32'd16,
          32'h0000_0010,
          32'h0001_0003,
          32'h8000_0000,
          32'hFFFF_FFFF
      };
      $display("test refusals: device, channel, busy");
      repeat (10) begin
        bit [7:0] presel = 8'($urandom);
        if (presel != CFG.presel_adc && presel != CFG.presel_clk && presel != CFG.presel_dac)
          presels.push_back(presel);
      end
      foreach (presels[index]) begin
        args = '{(word_t'($urandom) & 32'hFF00_FFFF) | {8'h00, presels[index], 16'h0000}};
        expect_status(make(OP_SPI, args), ST_REFUSED_DEVICE);
        good(random_good());
      end
      foreach (channels[index]) begin
        args = '{channels[index], $urandom, $urandom, $urandom};
        expect_status(make(OP_COEF, args), ST_REFUSED_CHANNEL);
        args = '{channels[index], $urandom};
        expect_status(make(OP_CHAN_CFG, args), ST_REFUSED_CHANNEL);
        good(random_good());
      end
      // Run while streaming, stream while streaming, stream while running.
      args = '{32'd0};
      good(make(OP_STREAM, args));
      args.delete();
      expect_status(make(OP_RUN, args), ST_REFUSED_BUSY);
      args = '{32'd0};
      expect_status(make(OP_STREAM, args), ST_REFUSED_BUSY);
      args.delete();
      good(make(OP_STATUS, args));
      good(make(OP_STOP, args));
      good(make(OP_RUN, args));
      args = '{32'd2};
      expect_status(make(OP_STREAM, args), ST_REFUSED_BUSY);
      args.delete();
      good(make(OP_STATUS, args));
      good(make(OP_STOP, args));
      args = '{32'd3};
      good(make(OP_STREAM, args));
      args.delete();
      expect_status(make(OP_RUN, args), ST_REFUSED_BUSY);
      good(make(OP_STOP, args));
      good(make(OP_STATUS, args));
    endtask

    // A bank write to a channel whose previous write has not drained waits; it is not lost.
    task automatic test_bank_busy();
      word_t args[$];
      $display("test bank_busy: writes held while the channel's bank is busy");
      env.drain_min = 150;
      env.drain_max = 500;
      for (int unsigned round = 0; round < 12; round++) begin
        int unsigned channel = $urandom_range(0, CFG.channels - 1);
        args = '{channel, $urandom, $urandom, $urandom};
        good(make(OP_COEF, args));
        if (!env.any_busy()) fail("test error: bank not busy after a write");
        if (round % 2 == 0) args = '{channel, $urandom, $urandom, $urandom};
        else args = '{channel, $urandom};
        good(make(round % 2 == 0 ? OP_COEF : OP_CHAN_CFG, args));
        // Another channel of the same datapath is free at once.
        args = '{
            (channel / SLOTS_PER_DP) * SLOTS_PER_DP + ((channel + 1) % SLOTS_PER_DP),
            $urandom,
            $urandom,
            $urandom
        };
        if (args[0] < CFG.channels) good(make(OP_COEF, args));
      end
      env.drain_min = 4;
      env.drain_max = 40;
    endtask

    // A doorbell during execution is held and runs next; further ones count as overruns.
    task automatic test_doorbell();
      word_t args[$];
      $display("test doorbell: held doorbell and overruns");
      for (int unsigned round = 0; round < 6; round++) begin
        cmd_t first;
        cmd_t second;
        marks_t from;
        marks_t middle;
        marks_t to;
        int unsigned effect;
        int unsigned extra = round % 3;  // overruns this round
        mailbox_t words_a;
        mailbox_t words_b;
        while (vif.reply_irq || ringing) @(negedge vif.clk_i);
        cycles(3);
        if (round % 2 == 0) begin
          args = '{spi_arg($urandom_range(0, 2), 1'b1, 7'($urandom), 8'($urandom))};
          words_a = make(OP_SPI, args);
        end else begin
          args.delete();
          words_a = make(OP_STOP, args);
        end
        args.delete();
        repeat ($urandom_range(0, MAX_ARGS)) args.push_back($urandom);
        words_b = make(OP_ECHO, args);
        first   = prepare(words_a);
        void'(predict(words_a, first.streaming, effect));
        if (effect == FX_STOP) begin
          env.drain_min = 400;
          env.drain_max = 600;
          env.start_drain();
        end
        env.status_hist.delete();
        env.hist_on = 1'b1;
        from = mark();
        ring();
        // The first command has fetched its mailbox once its frame or its drain is under way.
        if (round % 2 == 0) while (vif.spi_start !== 1'b1) @(negedge vif.clk_i);
        else cycles(60);
        if (env.irq_log.size() != from.irqs) fail("test error: first command already replied");
        second = prepare(words_b);
        ring();
        repeat (extra) ring();
        if (env.irq_log.size() != from.irqs) fail("test error: first command replied too early");
        wait_reply(from.irqs);
        middle = mark();
        check(first, from, middle);
        wait_reply(middle.irqs);
        to = mark();
        check(second, middle, to);
        env.hist_on = 1'b0;
        cedar_cmd_dpi_count(CNT_OVERRUNS, extra);
        overruns_made += extra;
        held_commands++;
        env.drain_min = 4;
        env.drain_max = 40;
        args.delete();
        if (round % 2 == 1) good(make(OP_STATUS, args));
      end
      args.delete();
      good(make(OP_STATUS, args));
    endtask

    // Status counters against known event counts (quiet while the status command runs).
    task automatic status_quiet();
      word_t args[$];
      env.events_on = 1'b0;
      cycles(4);
      good(make(OP_STATUS, args));
    endtask

    task automatic test_counters();
      word_t args[$];
      $display("test counters: status after known events");
      status_quiet();
      for (int unsigned round = 0; round < 12; round++) begin
        env.events_on = 1'b1;
        env.ring_full_level = 1'($urandom);
        cycles($urandom_range(10, 3000));
        status_quiet();
        // Errors and refusals count as command errors.
        if (round % 3 == 0) begin
          args.delete();
          any(make(8'($urandom_range(OP_REG + 1, 255)), args));
          args = '{CFG.channels + 2, 1, 2, 3};
          any(make(OP_COEF, args));
        end
        if (round % 4 == 1) begin
          env.events_on = 1'b1;
          args.delete();
          good(make(OP_RUN, args));
          status_quiet();
          env.events_on = 1'b1;
          good(make(OP_STOP, args));
        end
        status_quiet();
      end
      env.ring_full_level = 1'b0;
      if (env.proto_events == 0) begin
        // Make sure the sticky protocol bit is seen at least once.
        @(negedge vif.clk_i);
        vif.proto_err = 1'b1;
        cedar_cmd_dpi_count(CNT_PROTO, 1);
        env.proto_events++;
        @(negedge vif.clk_i);
        vif.proto_err = 1'b0;
      end
      status_quiet();
    endtask

    // Reset at a random point of a random command; the next doorbell works from reset state.
    task automatic test_reset();
      word_t args[$];
      $display("test reset: reset in operation");
      for (int unsigned round = 0; round < 12; round++) begin
        mailbox_t words;
        int unsigned effect;
        env.events_on = 1'b1;
        case (round % 4)
          0: words = random_good();
          1: begin
            args.delete();
            words = make(OP_RUN, args);
          end
          2: begin
            args  = '{spi_arg($urandom_range(0, 2), 1'($urandom), 7'($urandom), 8'($urandom))};
            words = make(OP_SPI, args);
          end
          default: begin
            args  = '{32'd0};
            words = make(OP_STREAM, args);
          end
        endcase
        while (vif.reply_irq || ringing) @(negedge vif.clk_i);
        void'(prepare(words));
        fork
          ring();
        join_none
        cycles($urandom_range(1, 300));
        apply_reset($urandom_range(1, 10));
        env.events_on = 1'b0;
        cycles($urandom_range(0, 20));
        args.delete();
        good(make(OP_STATUS, args));
        good(random_good());
      end
    endtask

    // The 48-bit sample counter across the carry from its low segment (bits 23:0): every
    // datapath reports a sample every cycle, so a status reply's count names the cycle of its
    // snapshot. With grant always high and a fixed read latency the doorbell-to-snapshot time
    // is steady; it is measured, and one status command is rung so that its snapshot falls
    // on the carry, the others back to back around it.
    task automatic test_wrap();
      localparam longint unsigned SEGMENT = 64'd1 << 24;
      localparam longint unsigned APPROACH = 64'd8000;
      localparam int unsigned CALIBRATIONS = 3;
      word_t args[$];
      longint unsigned start_count;
      longint unsigned latency;
      longint unsigned cross_cycle;
      longint unsigned now_cycle;
      longint unsigned now_count;
      int unsigned commands = 0;
      $display("test wrap: sample counter across bit 24");
      sram.set_grant(100, 1);
      sram.set_read_latency(2, 2);
      env.events_on = 1'b1;
      env.samples_full = 1'b1;
      env.idle_count = 0;
      env.idle_samples = 1'b1;
      while (cedar_cmd_dpi_counter(
          CNT_SAMPLES
      ) + env.idle_count + APPROACH < SEGMENT)
        #(CLK_PERIOD * 1000);
      @(negedge vif.clk_i);
      env.idle_samples = 1'b0;
      cedar_cmd_dpi_count(CNT_SAMPLES, env.idle_count);
      start_count = cedar_cmd_dpi_counter(CNT_SAMPLES);
      for (int unsigned index = 0; index < CALIBRATIONS; index++) begin
        good(make(OP_STATUS, args));
        commands++;
        if (index > 0 && last_snap_cycle - last_ring_cycle != latency)
          fail($sformatf(
               "test error: doorbell-to-snapshot time %0d, then %0d cycles",
               latency,
               last_snap_cycle - last_ring_cycle
               ));
        latency = last_snap_cycle - last_ring_cycle;
      end
      // The first bench cycle whose count reaches the segment carries into bits 47:24.
      now_cycle = env.cycle;
      now_count = cedar_cmd_dpi_counter(CNT_SAMPLES);
      if (now_count >= SEGMENT) fail("test error: carry passed during the calibration");
      cross_cycle = now_cycle + (SEGMENT - now_count + longint'(NDP) - 1) / longint'(NDP);
      if (cross_cycle < now_cycle + latency + 100) fail("test error: carry too close");
      ring_target = cross_cycle - latency;
      good(make(OP_STATUS, args));
      commands++;
      $display("test wrap: status snapshot %0d cycles after the carry (doorbell to snapshot %0d)",
               longint'(last_snap_cycle) - longint'(cross_cycle), latency);
      if (last_snap_cycle + 1 < cross_cycle || last_snap_cycle > cross_cycle + 1)
        fail($sformatf(
             "test error: the snapshot missed the carry by %0d cycles",
             longint'(last_snap_cycle) - longint'(cross_cycle)
             ));
      while (cedar_cmd_dpi_counter(
          CNT_SAMPLES
      ) < SEGMENT + APPROACH) begin
        good(make(OP_STATUS, args));
        commands++;
      end
      env.events_on = 1'b0;
      env.samples_full = 1'b0;
      cycles(4);
      good(make(OP_STATUS, args));
      $display("test wrap: %0d status commands from %0d to %0d samples", commands + 1, start_count,
               cedar_cmd_dpi_counter(CNT_SAMPLES));
    endtask

    task automatic test_random(int unsigned count);
      word_t args[$];
      $display("test random: %0d mixed commands", count);
      for (int unsigned index = 0; index < count; index++) begin
        int unsigned kind = $urandom_range(0, 99);
        mailbox_t words;
        env.events_on = $urandom_range(0, 3) != 0;
        if (index % 25 == 0) begin
          sram.set_grant($urandom_range(20, 100), $urandom_range(1, 12));
          sram.set_read_latency(1, $urandom_range(1, 10));
        end
        if ($urandom_range(0, 9) == 0) env.ring_full_level = 1'($urandom);
        if (index % 25 == 0) random_slave();
        if ($urandom_range(0, 7) == 0) begin
          env.drain_min = 50;
          env.drain_max = 400;
        end else begin
          env.drain_min = 4;
          env.drain_max = 40;
        end
        args.delete();
        if (kind < 40) begin
          words = random_good();
        end else if (kind < 48) begin
          words = make(OP_RUN, args);
        end else if (kind < 56) begin
          words = make(OP_STOP, args);
        end else if (kind < 62) begin
          args  = '{$urandom_range(0, 3)};
          words = make(OP_STREAM, args);
        end else if (kind < 70) begin
          env.events_on = 1'b0;
          cycles(4);
          words = make(OP_STATUS, args);
        end else if (kind < 76) begin
          repeat ($urandom_range(0, MAX_ARGS)) args.push_back($urandom);
          words = make(8'($urandom_range(OP_REG + 1, 255)), args);
        end else if (kind < 80) begin
          words = random_good();
          words[0][31:24] = 8'($urandom_range(0, 255)) ^ 8'h01;
        end else if (kind < 84) begin
          words = random_good();
          words[0][15:8] = 8'($urandom_range(16, 255));
        end else if (kind < 88) begin
          words = make(8'($urandom_range(2, 8)), args, $urandom_range(0, MAX_ARGS));
        end else if (kind < 92) begin
          args = '{$urandom_range(CFG.channels, 40), $urandom, $urandom, $urandom};
          words = make($urandom_range(0, 1) ? OP_COEF : OP_CHAN_CFG, args,
                       $urandom_range(0, 1) ? 4 : 2);
        end else if (kind < 96) begin
          if ($urandom_range(0, 1) == 0) begin
            args  = '{{8'h00, 8'($urandom_range(0, 127)), 16'($urandom)}};
            words = make(OP_SPI, args);
          end else begin
            args  = '{reg_arg(1'($urandom), 1'b0), $urandom};
            words = make(OP_REG, args);
          end
        end else begin
          words = random_good();
          while (vif.reply_irq || ringing) @(negedge vif.clk_i);
          void'(prepare(words));
          fork
            ring();
          join_none
          cycles($urandom_range(1, 200));
          apply_reset($urandom_range(1, 6));
          if (verbose) $display("cycle %0d: reset", env.cycle);
          continue;
        end
        any(words);
      end
      env.events_on = 1'b0;
      env.drain_min = 4;
      env.drain_max = 40;
      slave_default();
      args.delete();
      cycles(4);
      good(make(OP_STATUS, args));
    endtask

    // The slave's timing for a stretch of random commands: short waits mostly, sometimes
    // waits around the timeout, no answer at all, or a late answer.
    function void random_slave();
      int unsigned pick = $urandom_range(0, 9);
      slave_default();
      case (pick)
        0: slave.never_answer = 1'b1;
        1: begin
          slave.wait_min = REG_TIMEOUT_CYCLES - 3;
          slave.wait_max = REG_TIMEOUT_CYCLES + 2;
          slave.late_ready_delay = $urandom_range(1, 4);
        end
        2, 3: slave.wait_max = 12;
        default: slave.wait_max = $urandom_range(0, 3);
      endcase
    endfunction

    function void slave_default();
      slave.wait_min = 0;
      slave.wait_max = 3;
      slave.never_answer = 1'b0;
      slave.late_ready_delay = 0;
    endfunction

    // Register access: reads and writes with the slave answering in any access cycle up to
    // the timeout, slave errors (read-only and unmapped registers), no answer (timeout) with
    // the next commands working, a late ready after the timeout ignored, and reset during a
    // transfer.
    task automatic test_reg();
      word_t args[$];
      int unsigned late_before;
      $display("test reg: register access");
      slave_default();
      args = '{reg_word(1'b0, 4'($urandom), 8'h00), $urandom};
      good(make(OP_REG, args));
      // Write then read back, waiting 0 .. 11 access cycles.
      for (int unsigned round = 0; round < 24; round++) begin
        word_t data = $urandom;
        word_t arg = reg_arg(1'b1, 1'b1);
        slave.wait_min = round % 12;
        slave.wait_max = round % 12;
        args = '{arg, data};
        good(make(OP_REG, args));
        if (slave.value(arg[7:0]) != data) fail("test error: write did not reach the register");
        args = '{reg_word(1'b0, 4'($urandom), arg[7:0]), $urandom};
        good(make(OP_REG, args));
        if ($urandom_range(0, 3) == 0) good(random_good());
      end
      slave_default();
      // Slave errors: writes to read-only registers, any access to unmapped ones; nothing
      // changes.
      for (int unsigned round = 0; round < 16; round++) begin
        bit [7:0] addr;
        bit write = round % 4 != 3;
        word_t keep;
        if (round % 2 == 0 && write) addr = round % 8 == 0 ? 8'h00 : 8'($urandom_range(16, 19));
        else begin
          do addr = 8'($urandom); while (slave.mapped(addr));
        end
        keep = slave.value(addr);
        args = '{reg_word(write, 4'($urandom), addr), $urandom};
        expect_status(make(OP_REG, args), ST_REG_SLVERR);
        if (slave.value(addr) != keep) fail("a refused write changed the register");
        good(random_good());
      end
      // The timeout's edge: ready in the last access cycle counts, one later does not.
      for (int unsigned round = 0; round < 4; round++) begin
        slave.wait_min = REG_TIMEOUT_CYCLES - 1 + round % 2;
        slave.wait_max = slave.wait_min;
        args = '{reg_arg(1'($urandom), 1'b1), $urandom};
        expect_status(make(OP_REG, args), round % 2 == 0 ? ST_OK : ST_REG_TIMEOUT);
        slave_default();
        good(random_good());
      end
      // No answer: timeout, then the controller and the port work as before.
      slave.never_answer = 1'b1;
      for (int unsigned round = 0; round < 4; round++) begin
        args = '{reg_arg(1'($urandom), 1'b0), $urandom};
        expect_status(make(OP_REG, args), ST_REG_TIMEOUT);
      end
      slave_default();
      args = '{reg_word(1'b0, 4'h0, 8'h00), $urandom};
      good(make(OP_REG, args));
      good(random_good());
      // A ready after the timeout: ignored; the next transfer is answered normally.
      late_before = slave.late_readies;
      for (int unsigned round = 0; round < 6; round++) begin
        slave.wait_min = REG_TIMEOUT_CYCLES + 4;
        slave.wait_max = REG_TIMEOUT_CYCLES + 40;
        slave.late_ready_delay = 1 + round % 3;
        args = '{reg_arg(1'($urandom), 1'b1), $urandom};
        expect_status(make(OP_REG, args), ST_REG_TIMEOUT);
        slave_default();
        args = '{reg_arg(1'($urandom), 1'b1), $urandom};
        good(make(OP_REG, args));
      end
      if (slave.late_readies - late_before != 6) fail("test error: late readies not given");
      // Reset while a transfer waits for ready.
      for (int unsigned round = 0; round < 4; round++) begin
        mailbox_t words;
        int unsigned xfers = slave.log.size();
        slave.never_answer = 1'b1;
        args = '{reg_arg(1'($urandom), 1'b0), $urandom};
        words = make(OP_REG, args);
        while (vif.reply_irq || ringing) @(negedge vif.clk_i);
        void'(prepare(words));
        fork
          ring();
        join_none
        while (!slave.busy()) @(negedge vif.clk_i);
        cycles($urandom_range(1, REG_TIMEOUT_CYCLES - 8));
        apply_reset($urandom_range(1, 6));
        if (slave.log.size() != xfers) fail("test error: transfer ended before the reset");
        slave_default();
        args = '{reg_arg(1'($urandom), 1'b1), $urandom};
        good(make(OP_REG, args));
        good(random_good());
      end
      $display("test reg: %0d transfers (%0d slave errors, %0d timeouts, %0d late readies ignored)",
               reg_transfers, reg_slverrs, reg_timeouts, slave.late_readies);
    endtask

    function void summary();
      string line = "";
      $display("tb_cmd: %0d commands checked, %0d held doorbells, %0d overruns, %0d resets",
               commands_checked, held_commands, overruns_made, resets_made);
      foreach (status_seen[code]) line = {line, $sformatf(" %02h:%0d", code, status_seen[code])};
      $display("tb_cmd: status codes seen:%s", line);
      line = "";
      foreach (opcode_seen[code])
      if (code <= OP_REG) line = {line, $sformatf(" %02h:%0d", code, opcode_seen[code])};
      $display("tb_cmd: assigned opcodes seen:%s; %0d opcode values in all", line,
               opcode_seen.size());
      $display(
          "tb_cmd: SPI frames %0d, bank writes %0d, memory reads %0d writes %0d, grant withheld %0d cycles, reads outstanding at most %0d",
          bus.frames.size(), env.bank_log.size(), sram.read_count, sram.write_count,
          sram.withheld_cycles, sram.max_outstanding_seen);
      $display(
          "tb_cmd: register transfers %0d (slave errors %0d, timeouts %0d), late readies ignored %0d",
          reg_transfers, reg_slverrs, reg_timeouts, slave.late_readies);
      if (bus.error_count() != 0) fail("SPI bus errors");
    endfunction

    // Cover points of the full run: every opcode and every status code.
    function void check_coverage();
      for (int unsigned opcode = OP_ECHO; opcode <= OP_REG; opcode++)
      if (!opcode_seen.exists(8'(opcode))) fail($sformatf("opcode %02h never checked", opcode));
      for (int unsigned code = ST_OK; code <= ST_REG_TIMEOUT; code++)
      if (!status_seen.exists(8'(code))) fail($sformatf("status %02h never checked", code));
    endfunction
  endclass

  cmd_tester tester;

  initial begin
    int unsigned seed = 1;
    int unsigned count = 300;
    string test = "all";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("test=%s", test));
    void'($value$plusargs("commands=%d", count));
    void'($urandom(seed));
    $display("tb_cmd: seed %0d, test %s", seed, test);
    tester = new(env_if, mem_if, spi_if, reg_if, seed);
    tester.verbose = $test$plusargs("verbose");
    tester.start();
    case (test)
      "basic": tester.test_basic();
      "errors": tester.test_errors();
      "refusals": tester.test_refusals();
      "bank_busy": tester.test_bank_busy();
      "doorbell": tester.test_doorbell();
      "counters": tester.test_counters();
      "reset": tester.test_reset();
      "random": tester.test_random(count);
      "wrap": tester.test_wrap();
      "reg": tester.test_reg();
      "all": begin
        tester.test_basic();
        tester.test_errors();
        tester.test_refusals();
        tester.test_bank_busy();
        tester.test_doorbell();
        tester.test_counters();
        tester.test_reset();
        tester.test_reg();
        tester.test_random(count);
        tester.check_coverage();
      end
      default: $fatal(1, "unknown test %s", test);
    endcase
    tester.summary();
    $display("TEST PASSED");
    $finish;
  end

endmodule
