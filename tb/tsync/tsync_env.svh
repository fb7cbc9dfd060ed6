// tsync_env: the per-cycle monitor (mission time, register port, pulse events and interrupt
// against the C model), the time-pulse source with edges at any real-time offset, the block
// checks against the model's blocks with the latched local time of every real pulse measured
// against its true edge time, the block each CMD.flush closes, and the tests of the timestamp
// synchronizer bench.

typedef class tsync_env;

class tsync_checker extends cedar_block_checker;
  protected tsync_env env;

  function new(tsync_env owner);
    env = owner;
  endfunction

  virtual function void check_block(cedar_block blk);
    env.check_block(blk);
  endfunction
endclass

// One pulse event of the model, kept for the checks at the end of a test.
typedef struct {
  longint unsigned cycle;
  longint unsigned local_time;
  int unsigned     pulse_class;
  int unsigned     state;
  bit [31:0]       words[4];
  bit              dropped;
} tsync_event_t;

// One CMD.flush: its access cycle and the block it closes, the block open at the request
// (-1: none open, so it exposes nothing), with that block's exposure.
typedef struct {
  longint unsigned cycle;
  int              block;
  bit              exposed;
  longint unsigned exposed_cycle;
  int unsigned     events_during;  // pulse events after the request, up to the exposure
} tsync_flush_t;

class tsync_env;
  localparam tsync_cfg_t CFG = TB_CFG;
  localparam longint unsigned CYCLE_PS = 2500;
  localparam longint unsigned PERIOD = longint'(CFG.expected_period);
  localparam longint unsigned TOL = longint'(CFG.tolerance);
  localparam int unsigned QUIET_CYCLES = 48;  // after an event before register reads
  localparam int unsigned C_FIRST = 0, C_GOOD = 1, C_EARLY = 2, C_GEN = 3;
  localparam int unsigned S_SEARCH = 0, S_TRACK = 1, S_LOCKED = 2, S_HOLDOVER = 3;
  localparam logic [31:0] STATUS_WRITER_BITS = 32'h0000_00C0;  // ring full, flush pending
  localparam int unsigned STATUS_FLUSH_PENDING = 7;
  localparam int unsigned BLOCK_RECORDS = PAYLOAD_WORDS / RECORD_WORDS;  // 254 records
  // STATUS reads within this many cycles of a flush's request or of its block's exposure are
  // not held to the flush-pending level (the flag's own latency).
  localparam int unsigned FLUSH_FLAG_SLACK = 32;
  localparam int unsigned FLUSH_POLL_CYCLES = 20;

  virtual tsync_if vif;
  cedar_sram_model sram;
  cedar_block_consumer consumer;
  tsync_checker block_checker;
  tsync_reg_master regs;
  chandle model;
  chandle blocks;
  cedar_rng_pkg::cedar_rng rng;
  int unsigned seed;
  bit verbose;
  tsync_flush_t flushes[$];
  int unsigned padded_blocks;
  int unsigned full_blocks;
  longint unsigned status_cycle[$];  // STATUS reads: access cycle and the flush-pending bit
  bit status_flush[$];
  bit [31:0] record_seconds[$];  // word 0 of every record of the exposed blocks, in order
  // Record source: records the model gave it (not dropped) and words the writer took from it.
  longint unsigned records_held_total;
  longint unsigned words_taken;

  // ---- time base ----
  bit in_reset;
  longint cycle_signed;  // cycle that the next rising edge ends (negative: before cycle 0)
  longint unsigned cycle;  // cycles since reset release modelled so far
  longint unsigned t_e0_ps;  // time of the rising edge at which rst_n was released
  longint unsigned edges_total;
  longint unsigned watchdog_edges;
  int unsigned resets_done;

  // ---- pin source ----
  longint unsigned plan_time[$];
  bit plan_level[$];
  longint unsigned pin_time[$];  // transitions driven, with their levels
  bit pin_level[$];
  bit falling_mode;  // the bench's view of CTRL.falling, for the active-level lookup
  bit plan_busy;
  int unsigned plan_generation;  // a reset discards the plan and ends its driver

  // ---- events and checks ----
  tsync_event_t events[$];
  longint unsigned true_edge_ps[longint unsigned];  // true edge of each real event, by E
  int unsigned class_count[4];
  int unsigned dropped_events;
  longint unsigned last_event_cycle;
  bit last_event_loaded;
  bit last_event_counted;  // the last pulse event incremented the seconds count
  longint unsigned mt_prev;
  bit mt_prev_valid;
  longint unsigned mt_checked;
  int unsigned mt_backward_sets;
  int unsigned mt_wraps;  // counted wraps of the seconds count, 2^32 - 1 to 0
  longint unsigned mt_wrap_value;
  longint unsigned mt_hist[3];
  bit mt_resolve;
  longint unsigned mt_cand[3];
  bit mt_cand_valid;
  bit [31:0] mt_seconds_read;
  int unsigned reg_reads_checked;
  int unsigned reg_writes_checked;
  int unsigned slverr_checked;
  int unsigned blocks_checked;
  int unsigned records_checked;
  int unsigned accuracy_checked;
  longint worst_err_ps;  // largest |true edge - start of cycle E|
  longint min_err_ps;
  longint max_err_ps;
  // interrupt
  bit irq_prev;
  int unsigned irq_run;
  int unsigned irq_rises;
  longint unsigned last_exposed_cycle;
  bit pulse_irq_on;
  longint unsigned irq_due[$];  // pulse events that must see irq within 8 cycles
  int unsigned irq_pulse_seen;

  function new(virtual tsync_if tsync_vif, virtual cedar_mem_if port_vif, int unsigned test_seed);
    vif = tsync_vif;
    seed = test_seed;
    rng = new(64'h3C6E_F372_FE94_F82B ^ {32'h0, test_seed});
    sram = new(port_vif, test_seed * 7 + 3);
    sram.max_outstanding = 1;
    sram.set_grant(70, 6);
    consumer = new(sram, CFG.ctrl_base, CFG.ring_base, int'(CFG.ring_blocks), test_seed * 11 + 5);
    block_checker = new(this);
    consumer.block_check = block_checker;
    regs = new(tsync_vif, test_seed * 13 + 1);
    model = ctm_dpi_new(
        int'(CFG.filter_width),
        CFG.expected_period,
        CFG.tolerance,
        int'(CFG.lock_count),
        int'(CFG.loss_count),
        32 + TB_SUB_BITS,
        TB_EXPECTED_MIN,
        EXPECTED_MAX,
        TB_TOLERANCE_LIMIT - 1,
        int'(CFG.ring_blocks),
        int'(CFG.ring_base),
        int'(CFG.ctrl_base)
    );
    if (model == null) $fatal(1, "tb_tsync: the model refused the configuration");
    blocks = ctm_dpi_blocks(model);
    watchdog_edges = 2_000_000;
    verbose = $test$plusargs("verbose");
    padded_blocks = 0;
    full_blocks = 0;
    mt_wraps = 0;
    mt_wrap_value = 0;
    edges_total = 0;
    resets_done = 0;
    in_reset = 1'b1;
    cycle_signed = -3;
    cycle = 0;
    t_e0_ps = 0;
    falling_mode = 1'b0;
    plan_busy = 1'b0;
    plan_generation = 0;
    dropped_events = 0;
    mt_backward_sets = 0;
    mt_checked = 0;
    reg_reads_checked = 0;
    reg_writes_checked = 0;
    slverr_checked = 0;
    blocks_checked = 0;
    records_checked = 0;
    accuracy_checked = 0;
    worst_err_ps = 0;
    min_err_ps = 0;
    max_err_ps = 0;
    irq_rises = 0;
    irq_pulse_seen = 0;
    foreach (class_count[index]) class_count[index] = 0;
    clear_run_state();
  endfunction

  function int unsigned rand32();
    return rng.next32();
  endfunction

  function int unsigned rand_range(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return low + rand32() % (high - low + 1);
  endfunction

  function longint unsigned now_ps();
    return longint'($realtime * 1000.0 + 0.5);
  endfunction

  // Start of cycle c (cycle 0 begins at the second rising edge after the release edge).
  function longint unsigned cycle_start_ps(longint unsigned at_cycle);
    return t_e0_ps + (at_cycle + 2) * CYCLE_PS;
  endfunction

  function void clear_run_state();
    flushes.delete();
    status_cycle.delete();
    status_flush.delete();
    records_held_total = 0;
    words_taken = 0;
    last_event_cycle = 0;
    last_event_loaded = 1'b0;
    last_event_counted = 1'b0;
    mt_prev_valid = 1'b0;
    mt_resolve = 1'b0;
    mt_cand_valid = 1'b0;
    irq_prev = 1'b0;
    irq_run = 0;
    last_exposed_cycle = 0;
    pulse_irq_on = 1'b0;
    irq_due.delete();
    true_edge_ps.delete();
    falling_mode = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Start, reset
  // ---------------------------------------------------------------------------------------
  task start();
    // Power-on: the pad reset falls before the first clock edge, so every asynchronous reset
    // acts on the random initial state at once.
    vif.rst_n = 1'b1;
    #0.2;
    vif.rst_n = 1'b0;
    vif.time_pulse = 1'b0;
    vif.sample_strobe <= 1'b0;
    regs.drive_idle();
    sram.set_reset(1'b1);
    sram.start();
    consumer.start();
    fork
      run();
    join_none
  endtask

  // Reset asserted at a random point inside a cycle (asynchronous), released at a rising
  // edge after `cycles` cycles.
  task reset_block(int unsigned cycles);
    #(real'(rand_range(100, 2400)) / 1000.0);
    vif.rst_n = 1'b0;
    // The memory port falls with the asynchronous reset: the SRAM model must know before the
    // next edge.
    sram.set_reset(1'b1);
    repeat (cycles) @(posedge vif.clk_i);
    vif.rst_n <= 1'b1;
    @(posedge vif.clk_i);
    repeat (3) @(posedge vif.clk_i);
  endtask

  protected task run();
    forever begin
      @(posedge vif.clk_i);
      step();
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Per-cycle monitor: at each rising edge, the cycle that ends is checked and modelled.
  // ---------------------------------------------------------------------------------------
  protected function void step();
    int result;
    longint unsigned mt_dut;
    longint unsigned mt_model;
    bit source_busy;
    edges_total++;
    if (edges_total > watchdog_edges) begin
      $fatal(1, "tb_tsync: watchdog: test did not finish in %0d cycles", watchdog_edges);
    end
    if (vif.rst_n !== 1'b1) begin
      if (!in_reset) begin
        resets_done++;
        in_reset = 1'b1;
      end
      sram.set_reset(1'b1);
      consumer.reset();
      ctm_dpi_reset(model);
      clear_run_state();
      if (plan_time.size() != 0) plan_generation++;
      plan_time.delete();
      plan_level.delete();
      vif.time_pulse = 1'b0;
      cycle_signed = -3;
      cycle = 0;
      vif.sample_strobe <= 1'b0;
      return;
    end
    if (in_reset) begin
      // The first edge that sees rst_n high is the release edge (the bench releases rst_n by a
      // nonblocking write at an edge, so this edge is the one after it).
      in_reset = 1'b0;
      t_e0_ps = now_ps() - CYCLE_PS;
      cycle_signed = -2;
    end
    if (cycle_signed < 0) begin
      if (vif.rst_sync_n !== 1'b0) begin
        $fatal(1, "tb_tsync: internal reset released before cycle 0 (edge %0d)", cycle_signed);
      end
      check_reset_outputs();
      if (cycle_signed == -1) sram.set_reset(1'b0);
      cycle_signed++;
      vif.sample_strobe <= 1'b0;
      return;
    end
    if (vif.rst_sync_n !== 1'b1)
      $fatal(1, "tb_tsync: cycle %0d: internal reset not released", cycle);

    // Mission time of this cycle, against the model; never backwards outside a time set or
    // the counted wrap of the seconds count (Timestamp synchronizer, mission time: seconds:
    // a pulse that does not load increments it by one, 32 bits wrapping). Either shows two
    // cycles after the pulse event.
    mt_dut   = vif.mission_time;
    mt_model = ctm_dpi_mission_time(model);
    if ($isunknown(vif.mission_time) || mt_dut != mt_model) begin
      $fatal(1, "tb_tsync: cycle %0d: mission_time_o %h, model %h", cycle, vif.mission_time,
             mt_model);
    end
    if (mt_prev_valid && mt_dut < mt_prev) begin
      bit at_pulse = (cycle == last_event_cycle + 2);
      bit time_set = at_pulse && last_event_loaded;
      bit counted_wrap = at_pulse && last_event_counted && mt_prev[63:32] == 32'hFFFF_FFFF &&
          mt_dut[63:32] == 32'h0;
      if (!time_set && !counted_wrap) begin
        $fatal(1, "tb_tsync: cycle %0d: mission time went backwards (%h -> %h)", cycle, mt_prev,
               mt_dut);
      end
      if (time_set) begin
        mt_backward_sets++;
      end else begin
        mt_wraps++;
        mt_wrap_value = mt_dut;
        if (verbose) begin
          $display("tb_tsync: cycle %0d: mission time %h -> %h, the counted seconds wrap", cycle,
                   mt_prev, mt_dut);
        end
      end
    end
    mt_prev = mt_dut;
    mt_prev_valid = 1'b1;
    mt_checked++;
    mt_hist[0] = mt_hist[1];
    mt_hist[1] = mt_dut;

    monitor_registers();
    check_irq();

    // The record source holds one record from its pulse event until the writer takes the
    // record's last word, whether or not it offers it yet; a pulse event meanwhile drops its
    // record (Timestamp synchronizer, time-correlation record).
    source_busy = (records_held_total * RECORD_WORDS > words_taken);
    if (vif.rec_valid === 1'b1 && vif.rec_ready === 1'b1) words_taken++;
    result = ctm_dpi_step(model, vif.time_pulse === 1'b1, source_busy);
    if (result < 0) $fatal(1, "tb_tsync: model: %s", ctm_dpi_error(model));
    if (result == 1) on_event();
    if (words_taken > records_held_total * RECORD_WORDS) begin
      $fatal(1, "tb_tsync: cycle %0d: the writer took %0d record words, the model gave %0d records",
             cycle, words_taken, records_held_total);
    end
    if (mt_resolve) begin
      mt_cand[0] = mt_hist[0];
      mt_cand[1] = mt_hist[1];
      mt_cand[2] = ctm_dpi_mission_time(model);
      mt_cand_valid = 1'b0;
      for (int index = 0; index < 3; index++) begin
        if (mt_cand[index][63:32] == mt_seconds_read) mt_cand_valid = 1'b1;
      end
      if (!mt_cand_valid) begin
        $fatal(1, "tb_tsync: cycle %0d: MT_SECONDS read %0d, mission seconds %0d/%0d/%0d", cycle,
               mt_seconds_read, mt_cand[0][63:32], mt_cand[1][63:32], mt_cand[2][63:32]);
      end
      mt_resolve = 1'b0;
    end

    vif.sample_strobe <= ((cycle + 1) % 4 == 3);
    cycle++;
    cycle_signed++;
  endfunction

  protected function void check_reset_outputs();
    if (vif.irq !== 1'b0 || vif.mission_time !== '0) begin
      $fatal(1, "tb_tsync: in reset: irq_o %b, mission_time_o %h", vif.irq, vif.mission_time);
    end
  endfunction

  // A register access whose access phase ends in this cycle, against the model.
  protected function void monitor_registers();
    reg_req_t req = vif.reg_req;
    reg_rsp_t rsp = vif.reg_rsp;
    int unsigned addr;
    int expect_err;
    int unsigned want;
    if (!(req.sel === 1'b1 && req.enable === 1'b1 && rsp.ready === 1'b1)) return;
    addr = int'(req.addr[REG_ADDR_W-1:0]);
    if (req.write) begin
      expect_err = ctm_dpi_reg_write(model, addr, req.wdata);
      if (rsp.slverr !== 1'(expect_err)) begin
        $fatal(1, "tb_tsync: cycle %0d: write 0x%08h to register 0x%02h: slverr %b, model %0d",
               cycle, req.wdata, addr, rsp.slverr, expect_err);
      end
      if (expect_err == 0 && addr == int'(REG_CMD) && req.wdata[CMD_FLUSH]) begin
        // The flush closes the block open at its request (Timestamp synchronizer,
        // time-correlation record; Record path, memory and blocks: block writer, flush).
        tsync_flush_t flush;
        flush.cycle = cycle;
        flush.block = ctm_dpi_flush(model) != 0 ? int'(cbm_dpi_produced(blocks)) - 1 : -1;
        flush.exposed = 1'b0;
        flush.exposed_cycle = 0;
        flush.events_during = 0;
        flushes.push_back(flush);
        if (verbose) begin
          $display("tb_tsync: cycle %0d: CMD.flush (closes block %0d, %0d pending)", cycle,
                   flush.block, cbm_dpi_pending(blocks));
        end
      end
      if (expect_err == 0 && addr == int'(REG_CTRL)) begin
        falling_mode = req.wdata[CTRL_FALLING];
        pulse_irq_on = req.wdata[CTRL_PULSE_IRQ];
      end
      reg_writes_checked++;
    end else begin
      expect_err = ctm_dpi_reg_read(model, addr, want);
      if (rsp.slverr !== 1'(expect_err)) begin
        $fatal(1, "tb_tsync: cycle %0d: read of register 0x%02h: slverr %b, model %0d", cycle,
               addr, rsp.slverr, expect_err);
      end
      if (expect_err == 0) begin
        if (addr == int'(REG_MT_SECONDS)) begin
          mt_seconds_read = rsp.rdata;
          mt_resolve = 1'b1;
        end else if (addr == int'(REG_MT_FRACTION)) begin
          bit found = 1'b0;
          if (!mt_cand_valid) $fatal(1, "tb_tsync: MT_FRACTION read without MT_SECONDS");
          for (int index = 0; index < 3; index++) begin
            if (mt_cand[index][63:32] == mt_seconds_read && mt_cand[index][31:0] == rsp.rdata)
              found = 1'b1;
          end
          if (!found) begin
            $fatal(
                1,
                "tb_tsync: cycle %0d: MT_SECONDS/MT_FRACTION %0d/%h is not the mission time of the read cycle (%h %h %h)",
                cycle, mt_seconds_read, rsp.rdata, mt_cand[0], mt_cand[1], mt_cand[2]);
          end
        end else begin
          logic [31:0] mask = (addr == int'(REG_STATUS)) ? ~STATUS_WRITER_BITS : '1;
          if (addr == int'(REG_STATUS)) begin
            status_cycle.push_back(cycle);
            status_flush.push_back(rsp.rdata[STATUS_FLUSH_PENDING]);
          end
          if ($isunknown(rsp.rdata) || (rsp.rdata & mask) != (want & mask)) begin
            $fatal(1, "tb_tsync: cycle %0d: register 0x%02h reads 0x%08h, model 0x%08h", cycle,
                   addr, rsp.rdata, want);
          end
        end
      end
      reg_reads_checked++;
    end
    if (expect_err != 0) slverr_checked++;
  endfunction

  // irq_o rises only after a block exposure or, with CTRL.pulse_irq, a pulse event; every
  // pulse event with CTRL.pulse_irq sees it within eight cycles.
  protected function void check_irq();
    bit irq_now = vif.irq;
    if ($isunknown(vif.irq)) $fatal(1, "tb_tsync: cycle %0d: irq_o unknown", cycle);
    if (irq_now && !irq_prev) begin
      bit cause = (consumer.exposed > 0 && cycle <= last_exposed_cycle + 6);
      foreach (irq_due[index]) if (cycle > irq_due[index] && cycle <= irq_due[index] + 8) cause = 1;
      if (!cause) $fatal(1, "tb_tsync: cycle %0d: irq_o rose without a cause", cycle);
      irq_rises++;
    end
    if (irq_now) begin
      for (int index = irq_due.size() - 1; index >= 0; index--) begin
        if (cycle > irq_due[index]) begin
          irq_due.delete(index);
          irq_pulse_seen++;
        end
      end
      irq_run++;
    end else begin
      if (irq_run != 0 && irq_run < int'(CFG.irq_pulse_cycles)) begin
        $fatal(1, "tb_tsync: cycle %0d: irq_o high %0d cycles, shorter than %0d", cycle, irq_run,
               CFG.irq_pulse_cycles);
      end
      irq_run = 0;
    end
    foreach (irq_due[index]) begin
      if (cycle > irq_due[index] + 8) begin
        $fatal(1, "tb_tsync: cycle %0d: no irq_o after the pulse event of cycle %0d", cycle,
               irq_due[index]);
      end
    end
    irq_prev = irq_now;
  endfunction

  // A pulse event of the model in this cycle.
  protected function void on_event();
    tsync_event_t event_info;
    event_info.cycle = cycle;
    event_info.local_time = ctm_dpi_event_local_time(model);
    event_info.pulse_class = ctm_dpi_event_class(model);
    for (int index = 0; index < 4; index++)
    event_info.words[index] = ctm_dpi_event_word(model, index);
    event_info.state   = (event_info.words[2] >> 20) & 3;
    event_info.dropped = ctm_dpi_event_dropped(model) != 0;
    events.push_back(event_info);
    class_count[event_info.pulse_class]++;
    if (event_info.dropped) dropped_events++;
    last_event_cycle   = cycle;
    last_event_loaded  = event_info.words[2][24+4];
    last_event_counted = event_info.pulse_class != C_EARLY && !last_event_loaded;
    if (!event_info.dropped) records_held_total++;
    if (verbose) begin
      $display("tb_tsync: cycle %0d: pulse event, class %0d, seconds %08h, dropped %0b", cycle,
               event_info.pulse_class, event_info.words[0], event_info.dropped);
    end
    if (pulse_irq_on) irq_due.push_back(cycle);
    if (event_info.pulse_class != 3) begin
      longint unsigned edge_ps;
      if (!find_true_edge(event_info.local_time, edge_ps)) begin
        $fatal(1, "tb_tsync: cycle %0d: pulse event with no active pin edge before cycle %0d",
               cycle, event_info.local_time);
      end
      true_edge_ps[event_info.local_time] = edge_ps;
    end
  endfunction

  // The last transition to the active level at or before the end of cycle `at_cycle`.
  function bit find_true_edge(longint unsigned at_cycle, output longint unsigned edge_ps);
    longint unsigned limit = cycle_start_ps(at_cycle + 1);
    bit active = !falling_mode;
    for (int index = pin_time.size() - 1; index >= 0; index--) begin
      if (pin_time[index] <= limit && pin_level[index] == active) begin
        edge_ps = pin_time[index];
        return 1'b1;
      end
    end
    edge_ps = 0;
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Blocks: every word against the model; every real pulse's latched local time against
  // its true edge time.
  // ---------------------------------------------------------------------------------------
  function void check_block(cedar_block blk);
    int unsigned count = blk.words[2];
    bit padded = blk.words[3][BLK_FLAG_PADDED];
    last_exposed_cycle = cycle;
    ctm_dpi_block_exposed(model);
    // A block closes full (254 records, not padded) or padded at a close condition, with at
    // least one record (Record path, memory and blocks: block format).
    if (count == 0 || count > BLOCK_RECORDS || padded != (count < BLOCK_RECORDS)) begin
      $fatal(1, "tb_tsync: cycle %0d: block %0d holds %0d records with the padded flag %0b", cycle,
             blk.block_number, count, padded);
    end
    if (padded) padded_blocks++;
    else full_blocks++;
    // With flush_timeout 0 and runs far shorter than the span limit, the only close condition
    // is CMD.flush: a padded block is the one a flush closed, one block per flush.
    if (padded && CFG.flush_timeout == 0) check_flushed_block(blk);
    if (cbm_dpi_pending(blocks) == 0) begin
      $fatal(
          1,
          "tb_tsync: cycle %0d: block %0d exposed (%0d records, flags %0h, first record at local time %0d), the model expects none (%0d records open)",
          cycle, blk.block_number, blk.words[2], blk.words[3], {
          blk.words[HEADER_WORDS+2][15:0], blk.words[HEADER_WORDS+1],
          blk.words[HEADER_WORDS+2][17:16]}, cbm_dpi_open_records(blocks));
    end
    if (cbm_dpi_head_sequence(
            blocks
        ) != blk.block_number || cbm_dpi_head_address(
            blocks
        ) != blk.address) begin
      $fatal(1, "tb_tsync: block %0d at %06h, model expects block %0d at %06h", blk.block_number,
             blk.address, cbm_dpi_head_sequence(blocks), cbm_dpi_head_address(blocks));
    end
    for (int unsigned word = 0; word < BLOCK_WORDS; word++) begin
      int unsigned want = cbm_dpi_head_word(blocks, word);
      if (blk.words[word] != want) begin
        $fatal(1, "tb_tsync: block %0d word %0d (record %0d word %0d): 0x%08h, model 0x%08h",
               blk.block_number, word, (word - HEADER_WORDS) / 4, (word - HEADER_WORDS) % 4,
               blk.words[word], want);
      end
    end
    cbm_dpi_pop(blocks);
    blocks_checked++;
    if (verbose) begin
      $display("tb_tsync: cycle %0d: block %0d exposed, %0d records, flags %0h", cycle,
               blk.block_number, count, blk.words[3]);
    end
    for (int unsigned record = 0; record < count; record++) begin
      int unsigned base = HEADER_WORDS + 4 * record;
      bit [31:0] word2 = blk.words[base+2];
      longint unsigned local_time = {word2[15:0], blk.words[base+1], word2[17:16]};
      records_checked++;
      record_seconds.push_back(blk.words[base]);
      if (word2[24+2] == 1'b0) check_accuracy(local_time);
    end
  endfunction

  // A padded block against the flushes: it must be the block open at a flush's request.
  function void check_flushed_block(cedar_block blk);
    int found = -1;
    foreach (flushes[index]) if (flushes[index].block == int'(blk.block_number)) found = index;
    if (found < 0) begin
      string last = "no flush yet";
      if (flushes.size() > 0) begin
        tsync_flush_t flush = flushes[flushes.size()-1];
        last =
            $sformatf("the last flush, at cycle %0d, closed block %0d", flush.cycle, flush.block);
      end
      $fatal(
          1,
          "tb_tsync: cycle %0d: block %0d exposed padded with %0d records, closed by no flush (%s)",
          cycle, blk.block_number, blk.words[2], last);
    end
    if (flushes[found].exposed) begin
      $fatal(1, "tb_tsync: cycle %0d: block %0d exposed twice", cycle, blk.block_number);
    end
    flushes[found].exposed = 1'b1;
    flushes[found].exposed_cycle = cycle;
    foreach (events[index]) begin
      if (events[index].cycle > flushes[found].cycle) flushes[found].events_during++;
    end
    if (verbose) begin
      $display(
          "tb_tsync: cycle %0d: block %0d closed by the flush of cycle %0d, %0d pulse events since",
          cycle, blk.block_number, flushes[found].cycle, flushes[found].events_during);
    end
  endfunction

  function void check_accuracy(longint unsigned local_time);
    longint err_ps;
    if (!true_edge_ps.exists(local_time)) begin
      $fatal(1, "tb_tsync: a real pulse's record has local time %0d with no true edge known",
             local_time);
    end
    err_ps = longint'(true_edge_ps[local_time]) - longint'(cycle_start_ps(local_time));
    if (err_ps <= -longint'(CYCLE_PS) || err_ps >= longint'(CYCLE_PS)) begin
      $fatal(1, "tb_tsync: local time %0d starts %0d ps from the true edge (one cycle is %0d ps)",
             local_time, -err_ps, CYCLE_PS);
    end
    if (accuracy_checked == 0 || err_ps < min_err_ps) min_err_ps = err_ps;
    if (accuracy_checked == 0 || err_ps > max_err_ps) max_err_ps = err_ps;
    if ((err_ps < 0 ? -err_ps : err_ps) > worst_err_ps)
      worst_err_ps = err_ps < 0 ? -err_ps : err_ps;
    accuracy_checked++;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Time-pulse source
  // ---------------------------------------------------------------------------------------
  // The pin changes at an absolute time; offsets inside a cycle are 1 .. 2499 ps after its
  // start, so that no change coincides with a rising edge.
  function void plan_change(longint unsigned at_ps, bit level);
    int index = plan_time.size();
    if (at_ps <= now_ps() || at_ps > now_ps() + 64'd1_000_000_000_000) begin
      $fatal(1, "tb_tsync: pin change planned at %0d ps, now %0d ps", at_ps, now_ps());
    end
    while (index > 0 && plan_time[index-1] > at_ps) index--;
    plan_time.insert(index, at_ps);
    plan_level.insert(index, level);
  endfunction

  // An active pulse whose leading edge lies in cycle `at_cycle`, offset_ps into it, lasting
  // width_cycles cycles plus a random fraction.
  function void plan_pulse(longint unsigned at_cycle, int unsigned offset_ps,
                           longint unsigned width_cycles);
    longint unsigned lead = cycle_start_ps(at_cycle) + offset_ps;
    longint unsigned trail = lead + width_cycles * CYCLE_PS + rand_range(0, 2) * 100;
    bit active = !falling_mode;
    if (offset_ps == 0 || offset_ps >= CYCLE_PS) $fatal(1, "tb_tsync: bad pulse offset");
    if ((trail - t_e0_ps) % CYCLE_PS == 0) trail += 7;
    plan_change(lead, active);
    plan_change(trail, !active);
  endfunction

  function int unsigned random_offset();
    return rand_range(1, CYCLE_PS - 1);
  endfunction

  task run_plan();
    int unsigned generation = plan_generation;
    plan_busy = 1'b1;
    while (plan_time.size() > 0 && generation == plan_generation) begin
      longint unsigned at_ps = plan_time[0];
      bit level = plan_level[0];
      longint unsigned now = now_ps();
      if (at_ps < now) begin
        $fatal(1, "tb_tsync: pin change planned in the past (%0d < %0d ps)", at_ps, now);
      end
      #(real'(at_ps - now) / 1000.0);
      if (generation != plan_generation || plan_time.size() == 0) break;
      void'(plan_time.pop_front());
      void'(plan_level.pop_front());
      vif.time_pulse = level;
      pin_time.push_back(now_ps());
      pin_level.push_back(level);
    end
    plan_busy = 1'b0;
  endtask

  task start_plan();
    plan_busy = 1'b1;
    fork
      run_plan();
    join_none
  endtask

  task wait_cycles(longint unsigned count);
    repeat (count) @(posedge vif.clk_i);
  endtask

  task wait_until_cycle(longint unsigned at_cycle);
    while (cycle < at_cycle || in_reset) @(posedge vif.clk_i);
  endtask

  // Waits for the model's next pulse event and a quiet stretch after it.
  task wait_event(int unsigned quiet = QUIET_CYCLES);
    int unsigned seen = events.size();
    while (events.size() == seen) @(posedge vif.clk_i);
    wait_cycles(quiet);
  endtask

  // Reads every register (the monitor compares each with the model). At a quiet time only.
  task read_all();
    logic [31:0] data;
    for (int unsigned addr = 0; addr < 16'h16; addr++) begin
      bit expect_err = 1'b0;
      regs.read(REG_ADDR_W'(addr), data, expect_err);
    end
  endtask

  task write_reg(logic [7:0] addr, logic [31:0] data, bit expect_err = 1'b0);
    regs.write(addr, data, expect_err);
  endtask

  // ---------------------------------------------------------------------------------------
  // End of a test
  // ---------------------------------------------------------------------------------------
  task finish(bit need_records = 1'b1);
    longint unsigned deadline;
    // With a reference, generated pulses go on: flush in the quiet stretch after one.
    if (ctm_dpi_status(model) & 32'h20) wait_event();
    else wait_cycles(QUIET_CYCLES);
    write_reg(REG_CMD, 32'h1);
    deadline = cycle + 200_000;
    while (cbm_dpi_pending(
        blocks
    ) != 0) begin
      if (cycle > deadline) $fatal(1, "tb_tsync: blocks not exposed after the final flush");
      @(posedge vif.clk_i);
    end
    wait_cycles(200);
    if (cbm_dpi_open_records(blocks) != 0) begin
      $fatal(1, "tb_tsync: %0d records still open in the model after the final flush",
             cbm_dpi_open_records(blocks));
    end
    read_all();
    consumer.final_check();
    foreach (flushes[index]) begin
      if (flushes[index].block >= 0 && !flushes[index].exposed) begin
        $fatal(1, "tb_tsync: block %0d, closed by the flush of cycle %0d, was never exposed",
               flushes[index].block, flushes[index].cycle);
      end
    end
    if (mt_checked == 0) $fatal(1, "tb_tsync: no mission time checked");
    if (need_records && (records_checked == 0 || blocks_checked == 0)) begin
      $fatal(1, "tb_tsync: no record checked in a block");
    end
    $display(
        "tb_tsync: %0d cycles, %0d pulse events (first %0d, good %0d, early %0d, generated %0d, dropped %0d), %0d blocks, %0d records checked",
        cycle, events.size(), class_count[0], class_count[1], class_count[2], class_count[3],
        dropped_events, blocks_checked, records_checked);
    $display(
        "tb_tsync: %0d register reads and %0d writes checked (%0d slverr), %0d cycles of mission time checked, %0d time sets backwards",
        reg_reads_checked, reg_writes_checked, slverr_checked, mt_checked, mt_backward_sets);
    $display("tb_tsync: %0d flushes, %0d padded and %0d full blocks, %0d counted seconds wraps",
             flushes.size(), padded_blocks, full_blocks, mt_wraps);
    if (accuracy_checked > 0) begin
      $display(
          "tb_tsync: local time of %0d real pulses: true edge minus start of the latched cycle %0d .. %0d ps; worst error %0.4f cycles (target below 1)",
          accuracy_checked, min_err_ps, max_err_ps, real'(worst_err_ps) / real'(CYCLE_PS));
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------------------
  task run_test(string name);
    if (name == "model_selftest") begin
      int failures = ctm_dpi_selftest(1);
      if (failures != 0) $fatal(1, "tb_tsync: model self-test: %0d failures", failures);
      return;
    end
    start();
    reset_block(rand_range(2, 6));
    case (name)
      "regs": test_regs();
      "lock": test_lock();
      "accuracy": test_accuracy();
      "mix": test_mix(0);
      "mix_irq": test_mix(1);
      "seconds": test_seconds();
      "glitch": test_glitch();
      "falling": test_falling();
      "resync": test_resync();
      "drops": test_drops();
      "reset_op": test_reset_op();
      "long": test_long();
      "flush_pulse": test_flush_pulse();
      "flush_slow_grant": test_flush_slow_grant();
      "seconds_wrap": test_seconds_wrap();
      default: $fatal(1, "tb_tsync: unknown test %s", name);
    endcase
  endtask

  // ---- helpers of the pulse tests ----
  // Nominal start of slot k: a pulse train from cycle `base`, one slot per PERIOD.
  function longint unsigned slot_cycle(longint unsigned base, real slot, int jitter);
    return base + longint'(slot * real'(PERIOD)) + longint'(jitter);
  endfunction

  function int rand_jitter(int unsigned limit);
    return int'(rand_range(0, 2 * limit)) - int'(limit);
  endfunction

  // Waits for `count` model pulse events, reading every register after each (quiet time).
  task events_and_reads(int unsigned count, bit reads = 1'b1);
    repeat (count) begin
      wait_event();
      if (reads) read_all();
    end
  endtask

  // The model's events from index `first` on against a hand-written list of class and state.
  function void expect_sequence(int unsigned first, int unsigned classes[$], int unsigned states[$],
                                string what);
    if (events.size() < first + classes.size()) begin
      $fatal(1, "tb_tsync: %s: %0d pulse events, expected %0d", what, events.size() - first,
             classes.size());
    end
    foreach (classes[index]) begin
      tsync_event_t event_info = events[first+index];
      if (event_info.pulse_class != classes[index] || event_info.state != states[index]) begin
        $fatal(1, "tb_tsync: %s: event %0d (cycle %0d): class %0d state %0d, specified %0d %0d",
               what, index, event_info.cycle, event_info.pulse_class, event_info.state,
               classes[index], states[index]);
      end
    end
  endfunction

  // Lock and holdover with N = M = 3: acquire, lock, holdover through two misses, relock,
  // loss to SEARCH after three, generated pulses in SEARCH, reacquire, an early pulse and a
  // miss in TRACK, lock again. Every event's class and state against the specification's
  // table; STATUS and the rest of the map read after each.
  task test_lock();
    real slots[$] = '{0, 1, 2, 3, 4, 7, 8, 13, 13.5, 14, 16, 17, 18};
    int unsigned classes[$] = '{
        C_FIRST,
        C_GOOD,
        C_GOOD,
        C_GOOD,
        C_GOOD,
        C_GEN,
        C_GEN,
        C_GOOD,
        C_GOOD,
        C_GEN,
        C_GEN,
        C_GEN,
        C_GEN,
        C_FIRST,
        C_EARLY,
        C_GOOD,
        C_GEN,
        C_GOOD,
        C_GOOD,
        C_GOOD
    };
    int unsigned states[$] = '{
        S_TRACK,
        S_TRACK,
        S_TRACK,
        S_LOCKED,
        S_LOCKED,
        S_HOLDOVER,
        S_HOLDOVER,
        S_LOCKED,
        S_LOCKED,
        S_HOLDOVER,
        S_HOLDOVER,
        S_SEARCH,
        S_SEARCH,
        S_TRACK,
        S_TRACK,
        S_TRACK,
        S_TRACK,
        S_TRACK,
        S_TRACK,
        S_LOCKED
    };
    longint unsigned base = cycle + 500;
    watchdog_edges = 20 * PERIOD + 200_000;
    foreach (slots[index]) begin
      plan_pulse(slot_cycle(base, slots[index], rand_jitter(140)), random_offset(), rand_range(
                 CFG.filter_width + 2, 400));
    end
    start_plan();
    events_and_reads(classes.size());
    expect_sequence(0, classes, states, "lock");
    finish();
  endtask

  // Local time at random offsets: 60 pulses, every edge at a random point of its cycle, the
  // period drifting from 9,700 to 10,300 cycles and back with jitter of +-60 cycles.
  task test_accuracy();
    longint unsigned at_cycle = cycle + 300;
    watchdog_edges = 62 * (PERIOD + 400) + 200_000;
    for (int index = 0; index < 60; index++) begin
      real drift = 300.0 * $cos(real'(index) * 3.14159 / 15.0);
      if (index > 0) at_cycle += PERIOD + longint'(drift) + longint'(rand_jitter(60));
      plan_pulse(at_cycle, random_offset(), rand_range(CFG.filter_width + 1, 2000));
    end
    start_plan();
    events_and_reads(60);
    if (class_count[C_GOOD] < 55)
      $fatal(1, "tb_tsync: accuracy: only %0d good pulses", class_count[C_GOOD]);
    finish();
    if (accuracy_checked < 60)
      $fatal(1, "tb_tsync: accuracy: %0d pulses measured", accuracy_checked);
  endtask

  // Random mix: good, early, late inside and beyond the window, missing, double pulses and
  // glitches (between pulses and at the deadline), random settings written at any time
  // (EXPECTED, TOLERANCE, LOCK, FILTER_WIDTH, SECONDS_NEXT), optionally the pulse interrupt.
  task test_mix(bit pulse_irq);
    longint unsigned at_cycle = cycle + 300;
    longint unsigned last_real = at_cycle;
    int unsigned slots = 80;
    watchdog_edges = (slots + 4) * (PERIOD + 1000) + 200_000;
    if (pulse_irq) write_reg(REG_CTRL, 32'h2);
    for (int unsigned index = 0; index < slots; index++) begin
      int unsigned kind = (index == 0) ? 0 : rand32() % 100;
      longint unsigned next = at_cycle + PERIOD + longint'(rand_jitter(150));
      if (kind < 55) begin
        plan_pulse(at_cycle, random_offset(), rand_range(CFG.filter_width + 1, 3000));
      end else if (kind < 65) begin
        // early: a pulse well inside the period, then the regular one
        plan_pulse(at_cycle, random_offset(), rand_range(CFG.filter_width + 1, 500));
        plan_pulse(at_cycle + PERIOD / 5 + rand_range(0, PERIOD / 2), random_offset(), rand_range(
                   CFG.filter_width + 1, 500));
      end else if (kind < 72) begin
        // late inside the window: just before hi
        plan_pulse(at_cycle + TOL - rand_range(0, 60), random_offset(), rand_range(
                   CFG.filter_width + 1, 500));
      end else if (kind < 80) begin
        // late beyond the window: a generated pulse first, then this one is early
        plan_pulse(at_cycle + TOL + rand_range(5, 2000), random_offset(), rand_range(
                   CFG.filter_width + 1, 500));
      end else if (kind < 90) begin
        // missing
      end else begin
        // a glitch shorter than W, then the pulse
        plan_pulse(at_cycle - rand_range(200, 2000), random_offset(), rand_range(
                   0, CFG.filter_width - 2));
        plan_pulse(at_cycle, random_offset(), rand_range(CFG.filter_width + 1, 500));
      end
      at_cycle = next;
    end
    start_plan();
    fork
      begin
        // settings at random times (the model takes each at its access cycle)
        repeat (slots / 4) begin
          wait_cycles(rand_range(PERIOD / 2, 2 * PERIOD));
          case (rand32() % 5)
            0: write_reg(REG_SECONDS_NEXT, rand32() % 4 == 0 ? 32'd0 : rand32() % 100000);
            1: write_reg(REG_EXPECTED, PERIOD - 200 + rand_range(0, 400));
            2: write_reg(REG_TOLERANCE, rand_range(150, 600));
            3: write_reg(REG_LOCK, {16'h0, 8'(rand_range(1, 4)), 8'(rand_range(1, 4))});
            default: write_reg(REG_FILTER_WIDTH, rand_range(2, 20));
          endcase
        end
      end
    join_none
    while (plan_busy || cycle < at_cycle) wait_cycles(100);
    wait_cycles(2 * PERIOD);
    if (class_count[C_GOOD] == 0 || class_count[C_EARLY] == 0 || class_count[C_GEN] == 0) begin
      $fatal(1, "tb_tsync: mix: a class never seen (good %0d early %0d generated %0d)",
             class_count[C_GOOD], class_count[C_EARLY], class_count[C_GEN]);
    end
    if (pulse_irq && irq_pulse_seen == 0) $fatal(1, "tb_tsync: mix: no pulse interrupt seen");
    finish();
  endtask

  // Seconds: loaded well before a pulse, loaded between the pin edge and the pulse event
  // (write cycles swept from 6 before to 3 after the event), never loaded (increments), a
  // value below the running seconds (a time set backwards, the one allowed decrease).
  task test_seconds();
    longint unsigned at_cycle = cycle + 300;
    longint unsigned event_at;
    int unsigned value = 1000;
    watchdog_edges = 30 * (PERIOD + 200) + 200_000;
    write_reg(REG_FILTER_WIDTH, 16);
    for (int index = 0; index < 24; index++) begin
      plan_pulse(at_cycle + longint'(index) * PERIOD + longint'(rand_jitter(50)), random_offset(),
                 rand_range(20, 200));
    end
    start_plan();
    for (int index = 0; index < 24; index++) begin
      longint unsigned edge_cycle = pin_edge_cycle(index);
      event_at = edge_cycle + 16 + 4;
      case (index % 4)
        0: begin
          write_reg(REG_SECONDS_NEXT, value);
          value += 7;
        end
        1: ;  // not loaded: increments
        2: begin
          // late: the access cycle near the pulse event
          wait_until_cycle(event_at - 8 + index / 4);
          write_reg(REG_SECONDS_NEXT, value);
          value += 3;
        end
        default: begin
          if (index == 19) write_reg(REG_SECONDS_NEXT, 5);  // backwards
        end
      endcase
      wait_event();
      read_all();
    end
    if (mt_backward_sets == 0) $fatal(1, "tb_tsync: seconds: the time set backwards was not seen");
    begin
      int unsigned loaded = 0;
      int unsigned counted = 0;
      foreach (events[index]) begin
        if (events[index].words[2][24+4]) loaded++;
        else counted++;
      end
      if (loaded < 8 || counted < 8) begin
        $fatal(1, "tb_tsync: seconds: %0d loaded, %0d counted on", loaded, counted);
      end
      $display("tb_tsync: seconds: %0d pulses took a loaded value, %0d counted on", loaded,
               counted);
    end
    finish();
  endtask

  // Cycle of the pin's index-th active edge in the plan or already driven.
  function longint unsigned pin_edge_cycle(int index);
    int seen = 0;
    bit active = !falling_mode;
    foreach (pin_time[position]) begin
      if (pin_level[position] == active) begin
        if (seen == index) return (pin_time[position] - t_e0_ps) / CYCLE_PS - 2;
        seen++;
      end
    end
    foreach (plan_time[position]) begin
      if (plan_level[position] == active) begin
        if (seen == index) return (plan_time[position] - t_e0_ps) / CYCLE_PS - 2;
        seen++;
      end
    end
    $fatal(1, "tb_tsync: no planned edge %0d", index);
    return 0;
  endfunction

  // Glitch filter: runs of 1 .. W-1 cycles of either level (spikes, and dips inside a
  // pulse), pulses of about W cycles, a glitch straddling the deadline of a missing pulse,
  // FILTER_WIDTH changed between pulses.
  task test_glitch();
    longint unsigned at_cycle = cycle + 300;
    int unsigned width = 12;
    watchdog_edges = 40 * (PERIOD + 600) + 200_000;
    write_reg(REG_FILTER_WIDTH, width);
    for (int index = 0; index < 30; index++) begin
      longint unsigned pulse_at = at_cycle + longint'(index) * PERIOD + longint'(rand_jitter(40));
      case (index % 6)
        0, 1: plan_pulse(pulse_at, random_offset(), 300);
        2: begin
          // spikes before the pulse, then a pulse with dips shorter than W inside it
          for (int spike = 0; spike < 5; spike++) begin
            plan_pulse(pulse_at - 3000 + spike * 200, random_offset(), rand_range(0, width - 2));
          end
          plan_pulse(pulse_at, random_offset(), 100);
          plan_pulse(pulse_at + 102, random_offset(), 100);
        end
        3: plan_pulse(pulse_at, random_offset(), width - 1 + rand_range(0, 2));
        4: begin
          // missing, with a glitch starting in the last cycles of the window
          plan_pulse(pulse_at + TOL - rand_range(0, width), random_offset(), rand_range(0, width - 2
                     ));
        end
        default: plan_pulse(pulse_at, random_offset(), 50);
      endcase
    end
    start_plan();
    for (int index = 0; index < 29; index++) begin
      wait_until_cycle(at_cycle + longint'(index) * PERIOD + PERIOD / 2);
      if (index % 5 == 4) begin
        width = rand_range(4, 24);
        write_reg(REG_FILTER_WIDTH, width);
      end
      read_all();
    end
    wait_cycles(2 * PERIOD);
    begin
      int unsigned glitches;
      void'(ctm_dpi_reg_read(model, REG_CNT_GLITCH, glitches));
      if (events.size() < 20 || glitches < 20) begin
        $fatal(1, "tb_tsync: glitch: %0d events, %0d glitches", events.size(), glitches);
      end
      $display("tb_tsync: glitch: %0d glitches counted", glitches);
    end
    finish();
  endtask

  // Falling active edge: CTRL.falling set with the pin low (the change restarts the filter,
  // no edge), the pin raised, low-going pulses; then back to rising edges.
  task test_falling();
    longint unsigned at_cycle;
    watchdog_edges = 30 * (PERIOD + 600) + 200_000;
    write_reg(REG_CTRL, 32'h1);
    wait_cycles(50);
    plan_change(cycle_start_ps(cycle + 20) + random_offset(), 1'b1);
    at_cycle = cycle + 400;
    for (int index = 0; index < 10; index++) begin
      plan_pulse(at_cycle + longint'(index) * PERIOD + longint'(rand_jitter(80)), random_offset(),
                 rand_range(20, 500));
    end
    start_plan();
    events_and_reads(10);
    while (plan_busy) wait_cycles(10);
    wait_cycles(1000);
    write_reg(REG_CTRL, 32'h0);  // pin high: the restart takes the high level, no edge
    wait_cycles(100);
    plan_change(cycle_start_ps(cycle + 20) + random_offset(), 1'b0);
    at_cycle = cycle + 3000;
    for (int index = 0; index < 6; index++) begin
      plan_pulse(at_cycle + longint'(index) * PERIOD + longint'(rand_jitter(80)), random_offset(),
                 rand_range(20, 500));
    end
    start_plan();
    events_and_reads(6);
    if (events.size() < 16) $fatal(1, "tb_tsync: falling: %0d events", events.size());
    finish();
  endtask

  // CMD.resync in every state, with its access cycle swept around pulse events.
  task test_resync();
    longint unsigned at_cycle = cycle + 300;
    watchdog_edges = 40 * (PERIOD + 300) + 200_000;
    write_reg(REG_FILTER_WIDTH, 10);
    for (int index = 0; index < 36; index++) begin
      if (index % 9 == 5 || index % 9 == 6) continue;  // two missing pulses: holdover
      plan_pulse(at_cycle + longint'(index) * PERIOD + longint'(rand_jitter(60)), random_offset(),
                 rand_range(20, 300));
    end
    start_plan();
    for (int index = 0; index < 36; index++) begin
      longint unsigned event_at = at_cycle + longint'(index) * PERIOD + 10 + 4;
      if (index % 3 == 2) begin
        wait_until_cycle(event_at - 6 + (index / 3) % 8);
        write_reg(REG_CMD, 32'h2);
      end
      wait_event();
      read_all();
    end
    finish();
  endtask

  // Records dropped: blocks closed by CMD.flush until the ring is full and the consumer
  // holds it; the next record stays offered, later pulses are dropped (counted); after the
  // release the next record carries the drop count and the gap flag.
  task test_drops();
    longint unsigned at_cycle = cycle + 300;
    watchdog_edges = 20 * PERIOD + 400_000;
    consumer.hold  = 1'b1;
    for (int index = 0; index < 14; index++) begin
      plan_pulse(at_cycle + longint'(index) * PERIOD + longint'(rand_jitter(60)), random_offset(),
                 rand_range(20, 300));
    end
    start_plan();
    for (int index = 0; index < 14; index++) begin
      wait_event(200);
      if (index < int'(CFG.ring_blocks)) write_reg(REG_CMD, 32'h1);
      if (index == 10) begin
        consumer.hold = 1'b0;
      end
      read_all();
    end
    if (dropped_events == 0) $fatal(1, "tb_tsync: drops: no record dropped");
    finish();
  endtask

  // Reset in operation: asserted at random points (inside the filter's run, while blocks are
  // written under random grant), then the block runs again from cycle 0.
  task test_reset_op();
    watchdog_edges = 40 * (PERIOD + 300) + 400_000;
    for (int round = 0; round < 3; round++) begin
      longint unsigned at_cycle = cycle + 300;
      for (int index = 0; index < 8; index++) begin
        plan_pulse(at_cycle + longint'(index) * PERIOD + longint'(rand_jitter(60)), random_offset(),
                   rand_range(20, 300));
      end
      start_plan();
      wait_until_cycle(at_cycle + 5 * PERIOD + rand_range(0, PERIOD));
      if (round < 2) begin
        write_reg(REG_CMD, 32'h1);
        wait_cycles(rand_range(0, 1200));
        reset_block(rand_range(2, 20));
        wait_cycles(20);
      end
    end
    wait_cycles(3 * PERIOD);
    if (resets_done < 2) $fatal(1, "tb_tsync: reset_op: %0d resets in operation", resets_done);
    finish();
  endtask

  // Long run: 600 pulses with drift, jitter, an occasional missing or early pulse, random
  // grant; blocks full (254 records) and closed by flush; the ring wraps.
  task test_long();
    longint unsigned at_cycle = cycle + 300;
    watchdog_edges = 610 * (PERIOD + 400) + 400_000;
    sram.set_grant(75, 8);
    write_reg(REG_LOCK, 32'h0000_0804);
    for (int index = 0; index < 600; index++) begin
      int unsigned kind = rand32() % 100;
      real drift = 250.0 * $sin(real'(index) * 3.14159 / 90.0);
      if (kind < 3) begin
        // missing
      end else if (kind < 6) begin
        plan_pulse(at_cycle + PERIOD / 3, random_offset(), 100);
        plan_pulse(at_cycle, random_offset(), 100);
      end else begin
        plan_pulse(at_cycle, random_offset(), rand_range(20, 4000));
      end
      at_cycle += PERIOD + longint'(drift / 20.0) + longint'(rand_jitter(40));
    end
    start_plan();
    fork
      repeat (6) begin
        wait_cycles(rand_range(40 * PERIOD, 120 * PERIOD));
        write_reg(REG_CMD, 32'h1);
      end
    join_none
    while (plan_busy) wait_cycles(1000);
    wait_cycles(2 * PERIOD);
    if (blocks_checked < 4) $fatal(1, "tb_tsync: long: %0d blocks", blocks_checked);
    finish();
  endtask

  // ---- flushes near pulse events ----
  // Waits until the model has seen `count` pulse events since the test began, then a quiet
  // stretch.
  task wait_event_count(int unsigned count, int unsigned quiet = QUIET_CYCLES);
    while (events.size() < count) @(posedge vif.clk_i);
    wait_cycles(quiet);
  endtask

  // Cycle of the pulse event of the pin's index-th active edge (latency W + 4).
  function longint unsigned pulse_event_cycle(int index);
    return pin_edge_cycle(index) + longint'(CFG.filter_width) + 4;
  endfunction

  // CMD.flush; returns its index in the flush list.
  task flush_request(output int index);
    index = flushes.size();
    write_reg(REG_CMD, 32'h1);
    if (flushes.size() != index + 1) $fatal(1, "tb_tsync: the flush write was not seen");
  endtask

  // The end of a flush, with a cycle watchdog: the block open at its request exposed (none if
  // none was open) and STATUS.flush pending back at 0, within `limit` cycles of the request.
  task wait_flush_end(int index, longint unsigned limit);
    longint unsigned deadline = flushes[index].cycle + limit;
    logic [31:0] status;
    forever begin
      regs.read(REG_STATUS, status);
      if ((flushes[index].block < 0 || flushes[index].exposed) && !status[STATUS_FLUSH_PENDING])
        break;
      if (cycle > deadline) begin
        string state = "not exposed";
        if (flushes[index].exposed) state = "exposed";
        $fatal(
            1,
            "tb_tsync: cycle %0d: the flush of cycle %0d has not ended after %0d cycles (block %0d %s, STATUS.flush pending %0b)",
            cycle, flushes[index].cycle, limit, flushes[index].block, state,
            status[STATUS_FLUSH_PENDING]);
      end
      wait_cycles(FLUSH_POLL_CYCLES);
    end
  endtask

  // Flush `lead` cycles before the pulse event of the pin's edge `pulse`, with a block open.
  task flush_before(int pulse, longint unsigned lead, output int index);
    wait_until_cycle(pulse_event_cycle(pulse) - lead - 2);
    flush_request(index);
    if (flushes[index].block < 0) begin
      $fatal(1, "tb_tsync: cycle %0d: no block open at the flush before pulse %0d", cycle, pulse);
    end
  endtask

  // Every STATUS read against the flushes: flush pending from the request until the flushed
  // block is exposed, and clear outside every flush, FLUSH_FLAG_SLACK cycles allowed at each
  // end.
  function void check_flush_status();
    foreach (status_cycle[read]) begin
      longint unsigned at_cycle = status_cycle[read];
      bit busy = 1'b0;
      bit near = 1'b0;
      foreach (flushes[index]) begin
        tsync_flush_t flush = flushes[index];
        longint unsigned ends = flush.cycle;
        if (flush.block >= 0) ends = flush.exposed ? flush.exposed_cycle : cycle;
        if (at_cycle >= flush.cycle + FLUSH_FLAG_SLACK && at_cycle + FLUSH_FLAG_SLACK <= ends)
          busy = 1'b1;
        if (at_cycle >= flush.cycle && at_cycle <= ends + FLUSH_FLAG_SLACK) near = 1'b1;
      end
      if (busy && !status_flush[read]) begin
        $fatal(1, "tb_tsync: STATUS read at cycle %0d shows no flush pending during a flush",
               at_cycle);
      end
      if (!near && status_flush[read]) begin
        $fatal(1, "tb_tsync: STATUS read at cycle %0d shows a flush pending outside every flush",
               at_cycle);
      end
    end
  endfunction

  function int unsigned flushes_closing();
    int unsigned count = 0;
    foreach (flushes[index]) if (flushes[index].block >= 0) count++;
    return count;
  endfunction

  function int unsigned flushes_with_events();
    int unsigned count = 0;
    foreach (flushes[index])
    if (flushes[index].block >= 0 && flushes[index].events_during > 0) count++;
    return count;
  endfunction

  // Flush less than one block write (about 1025 cycles with grant high) before a pulse event:
  // the flushed block holds the records before the request, padded; the event's record
  // starts the next block, which no flush closes short. Five such flushes; one more whose
  // pulse event comes only after the flushed block's exposure, followed by a flush with
  // nothing open (it exposes nothing); then a block filled to 254 records. Grant always high.
  task test_flush_pulse();
    localparam int FILL_FROM = 12;
    int pulses = FILL_FROM + int'(BLOCK_RECORDS) + 3;
    longint unsigned at_cycle = cycle + 300;
    int index;
    watchdog_edges = (pulses + 4) * (PERIOD + 200) + 200_000;
    sram.set_grant(100, 1);
    for (int pulse = 0; pulse < pulses; pulse++) begin
      plan_pulse(at_cycle + longint'(pulse) * PERIOD + longint'(rand_jitter(100)), random_offset(),
                 rand_range(20, 300));
    end
    start_plan();
    for (int pulse = 0; pulse <= FILL_FROM; pulse++) begin
      if (pulse inside {2, 4, 6, 8, FILL_FROM}) begin
        flush_before(pulse, rand_range(20, 950), index);
        wait_flush_end(index, 4000);
      end else if (pulse == 10) begin
        flush_before(pulse, rand_range(1300, 1700), index);
        wait_flush_end(index, 4000);
        flush_request(index);
        if (flushes[index].block >= 0) $fatal(1, "tb_tsync: a block open at the second flush");
        wait_flush_end(index, 200);
      end
      wait_event_count(pulse + 1);
      read_all();
    end
    for (int pulse = FILL_FROM + 1; pulse < pulses; pulse++) begin
      wait_event_count(pulse + 1, 0);
      if (pulse % 64 == 0) begin
        wait_cycles(QUIET_CYCLES);
        read_all();
      end
    end
    if (full_blocks == 0) $fatal(1, "tb_tsync: flush_pulse: no block filled to 254 records");
    finish();
    check_flush_status();
    if (flushes_with_events() < 5) begin
      $fatal(1, "tb_tsync: flush_pulse: %0d flushes with a pulse event during the flushed block",
             flushes_with_events());
    end
    if (padded_blocks != flushes_closing()) begin
      $fatal(1, "tb_tsync: flush_pulse: %0d padded blocks for %0d flushes with a block open",
             padded_blocks, flushes_closing());
    end
  endtask

  // Flush shortly before a pulse event, with writing the flushed block outlasting a pulse
  // period: grant withheld for 1.2 .. 1.4 and for 2.2 .. 2.4 periods, then a slow random grant
  // (30 %, bursts up to 16 cycles) until the flush has ended and two periods more. The
  // record source holds the first later record; the records of pulse events while it is held
  // drop (counted, flagged on the next record). Each flush ends within a bound.
  task test_flush_slow_grant();
    int pulses = 24;
    longint unsigned at_cycle = cycle + 300;
    int index;
    watchdog_edges = (pulses + 4) * (PERIOD + 200) + 400_000;
    for (int pulse = 0; pulse < pulses; pulse++) begin
      plan_pulse(at_cycle + longint'(pulse) * PERIOD + longint'(rand_jitter(100)), random_offset(),
                 rand_range(20, 300));
    end
    start_plan();
    for (int pulse = 0; pulse < pulses; pulse++) begin
      if (pulse == 2 || pulse == 6) begin
        longint unsigned hold = (pulse == 2 ? 1 : 2) * PERIOD + rand_range(2000, 4000);
        flush_before(pulse, rand_range(100, 600), index);
        fork
          begin
            sram.withhold_until = 1'b1;
            wait_cycles(hold);
            sram.withhold_until = 1'b0;
          end
        join_none
        wait_flush_end(index, hold + 6000);
      end else if (pulse == 12) begin
        flush_before(pulse, rand_range(100, 600), index);
        sram.set_grant(30, 16);
        wait_flush_end(index, 8 * PERIOD);
        wait_cycles(2 * PERIOD);
        sram.set_grant(70, 6);
      end
      wait_event_count(pulse + 1);
      read_all();
    end
    finish();
    check_flush_status();
    foreach (flushes[flush]) begin
      if (flush < 3 && flushes[flush].exposed_cycle - flushes[flush].cycle <= PERIOD) begin
        $fatal(1, "tb_tsync: flush_slow_grant: the flush of cycle %0d ended within one period",
               flushes[flush].cycle);
      end
    end
    if (flushes_with_events() < 3 || dropped_events == 0) begin
      $fatal(1, "tb_tsync: flush_slow_grant: %0d flushes with a pulse event meanwhile, %0d drops",
             flushes_with_events(), dropped_events);
    end
    if (padded_blocks != flushes_closing()) begin
      $fatal(1, "tb_tsync: flush_slow_grant: %0d padded blocks for %0d flushes with a block open",
             padded_blocks, flushes_closing());
    end
  endtask

  // Seconds wrap: SECONDS_NEXT = 0xFFFFFFFE after reset, good pulses 30 cycles wide every
  // 10,000 +- 100 cycles from cycle 1,000: seconds 0xFFFFFFFE (loaded), 0xFFFFFFFF, then
  // counted on through the wrap to 0, 1, 2, ...; mission time {0, 0} two cycles after the
  // wrapping pulse's event.
  task test_seconds_wrap();
    int pulses = 6;
    longint unsigned at_cycle = 1000;
    watchdog_edges = (pulses + 3) * (PERIOD + 200) + 200_000;
    write_reg(REG_SECONDS_NEXT, 32'hFFFF_FFFE);
    for (int pulse = 0; pulse < pulses; pulse++) begin
      plan_pulse(at_cycle, random_offset(), 30);
      at_cycle += PERIOD + longint'(rand_jitter(100));
    end
    start_plan();
    for (int pulse = 0; pulse < pulses; pulse++) begin
      wait_event_count(pulse + 1);
      read_all();
    end
    foreach (events[index]) begin
      bit [31:0] seconds = 32'hFFFF_FFFE + 32'(index);
      int unsigned pulse_class = index == 0 ? C_FIRST : C_GOOD;
      if (events[index].words[0] != seconds || events[index].pulse_class != pulse_class ||
          events[index].words[2][24+4] != (index == 0)) begin
        $fatal(
            1,
            "tb_tsync: seconds_wrap: event %0d: seconds %08h class %0d flags %02h, specified %08h class %0d",
            index, events[index].words[0], events[index].pulse_class,
            events[index].words[2][31:24], seconds, pulse_class);
      end
    end
    if (mt_wraps != 1 || mt_wrap_value != 64'h0) begin
      $fatal(1, "tb_tsync: seconds_wrap: %0d counted wraps seen, mission time %h after it",
             mt_wraps, mt_wrap_value);
    end
    finish();
    // Generated pulses after the last one count on as well.
    foreach (record_seconds[index]) begin
      if (record_seconds[index] != 32'hFFFF_FFFE + 32'(index)) begin
        $fatal(1, "tb_tsync: seconds_wrap: record %0d carries seconds %08h, specified %08h", index,
               record_seconds[index], 32'hFFFF_FFFE + 32'(index));
      end
    end
    if (record_seconds.size() < pulses) begin
      $fatal(1, "tb_tsync: seconds_wrap: %0d records in blocks", record_seconds.size());
    end
  endtask

  // Register map: reset values, legal and refused writes at the range limits, read-only and
  // unmapped addresses, the write-only command register, a reset in operation.
  task test_regs();
    logic [31:0] data;
    wait_cycles(10);
    read_all();
    regs.read_expect(REG_ID_ADDR, {BLOCK_ID_MAGIC, BLOCK_TYPE_TSYNC, BLOCK_VERSION_1_0}, "ID");
    write_reg(REG_CTRL, 32'hFFFF_FFFC);
    write_reg(REG_CTRL, 32'h0000_0002);
    write_reg(REG_FILTER_WIDTH, 32'd0, 1'b1);
    write_reg(REG_FILTER_WIDTH, 32'h0001_0005, 1'b1);
    write_reg(REG_FILTER_WIDTH, 32'd65535);
    write_reg(REG_FILTER_WIDTH, 32'd1);
    write_reg(REG_EXPECTED, TB_EXPECTED_MIN - 1, 1'b1);
    write_reg(REG_EXPECTED, EXPECTED_MAX + 1, 1'b1);
    write_reg(REG_EXPECTED, EXPECTED_MAX);
    write_reg(REG_EXPECTED, TB_EXPECTED_MIN);
    write_reg(REG_TOLERANCE, TB_TOLERANCE_LIMIT, 1'b1);
    write_reg(REG_TOLERANCE, 32'd1 << TOLERANCE_W, 1'b1);
    write_reg(REG_TOLERANCE, TB_TOLERANCE_LIMIT - 1);
    write_reg(REG_TOLERANCE, 32'd0);
    write_reg(REG_LOCK, 32'h0000_0300, 1'b1);
    write_reg(REG_LOCK, 32'h0000_0003, 1'b1);
    write_reg(REG_LOCK, 32'hABCD_FFFF);
    write_reg(REG_LOCK, 32'h0000_0101);
    write_reg(REG_SECONDS_NEXT, 32'hDEAD_BEEF);
    read_all();
    for (int unsigned addr = 0; addr < 256; addr++) begin
      bit read_only = (addr == 0) || (addr >= 8 && addr < 16'h16);
      bit unmapped = addr >= 16'h16;
      if (unmapped && addr > 16'h20 && addr != 255 && rand32() % 8 != 0) continue;
      if (read_only || unmapped) write_reg(REG_ADDR_W'(addr), rand32(), 1'b1);
      if (unmapped) regs.read(REG_ADDR_W'(addr), data, 1'b1);
    end
    read_all();
    write_reg(REG_CMD, 32'h3);
    read_all();
    reset_block(3);
    read_all();
    if (slverr_checked < 20 || reg_writes_checked < 30)
      $fatal(1, "tb_tsync: register test saw too few accesses");
    finish(1'b0);
  endtask

endclass
