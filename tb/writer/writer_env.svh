// writer_env: record sources per datapath, the expected record stream in emission order,
// drop attribution at the three drop points (merge FIFO full, staging full, record too old at
// the record feed), block checks against the C block packer model, and the writer tests.

// One record as a datapath emitted it.
typedef struct {
  logic [31:0]     word0;
  logic [31:0]     word1;
  longint unsigned ts_full;
  longint unsigned arrival;  // cycle in which the merge saw it
  int unsigned     key;      // datapath * 4 + slot: the channel
} wr_rec_t;

// One record accepted into staging, as written there.
typedef struct {
  logic [31:0]     word0;
  logic [31:0]     word1;
  longint unsigned ts_full;
  longint unsigned accept;       // cycle of the staging write
  longint unsigned prev_accept;  // cycle of the staging write before it
  int unsigned     skipped;      // emitted records missing just before it, in stream order
  bit              popped;       // the record feed took it from the staging head
  longint unsigned t_check;      // T_now of its age check: the cycle before the pop
  bit              aged;         // its age then was RECORD_AGE_LIMIT or more: dropped
} wr_staged_t;

typedef class writer_env;

class writer_checker extends cedar_block_checker;
  protected writer_env env;

  function new(writer_env owner);
    env = owner;
  endfunction

  virtual function void check_block(cedar_block blk);
    env.check_block(blk);
  endfunction
endclass

class writer_env;
  localparam int unsigned NDP = WRITER_NDP;
  localparam cfg_t CFG = WRITER_CFG;
  localparam int unsigned SLOTS = SLOTS_PER_DP;
  localparam logic [31:0] GAP_BIT = 32'h1 << (24 + FLAG_GAP);
  localparam int unsigned BLOCK_CYCLES = BLOCK_WORDS + 1;  // payload, header, producer index
  // Long enough for a stream to fill the largest ring twice over.
  localparam longint unsigned WATCHDOG_CYCLES = 400_000 + 4 * BLOCK_CYCLES * WRITER_CFG.ring_blocks;
  // Tolerance, in cycles, on when a flush timeout takes effect (record path latency).
  localparam longint unsigned TIMEOUT_SLACK = 64;
  localparam int unsigned POLL_SLACK = 16;
  localparam int unsigned DROPS_MAX = 16'hFFFF;

  virtual writer_if #(WRITER_NDP) vif;
  cedar_sram_model sram;
  cedar_block_consumer consumer;
  cedar_mem_master cmd_master;
  writer_checker block_checker;
  chandle model;

  // ---- source knobs ----
  bit sources_on;
  bit per_slot;  // 1: any slot may carry a record; 0: at most one per datapath and period
  int unsigned rec_permille;  // chance per datapath and period (or per slot when per_slot)
  bit [NDP-1:0] dp_mask;
  int unsigned burst_periods;  // periods left in which the burst datapaths emit in every slot
  bit [NDP-1:0] burst_mask;
  int unsigned simul_periods;  // periods left in which every datapath emits in every slot
  // Every simul_every periods (0: never) a period with a record on every channel, simul_bursts
  // times.
  int unsigned simul_every;
  int unsigned simul_bursts;
  int unsigned skip_every;  // datapath 1 plans no record in one period of every skip_every
  int unsigned ts_lag_max;  // a record's maximum precedes its emission by up to this
  int unsigned ts_lag_min;  // and by at least this
  longint unsigned ts_start;  // timestamp at reset release
  bit garbage_in_reset;  // random datapath and control inputs while in reset
  // Drop attribution: 1 where drops happen at the merge FIFOs (counted in time order), 0
  // where they happen at a full staging buffer (stream order).
  bit merge_mode;
  bit check_rate;  // every block must take one word per cycle
  // Both drop points drop in one burst, so which point dropped a record is unknown: the gap
  // flags are taken as written to staging, and a block's drop count is checked to be at least
  // its number of gap-flagged records and, over all blocks, to equal the records missing.
  bit loose_gaps;
  // Blocks close by the flush timeout with exactly the records of their window (grant high).
  bit timeout_exact;
  int single_dp;  // one record from this datapath in the next cycle (-1: none)
  // At the next capture edge the time base is set to ts_set_value (a jump).
  bit ts_set_pending;
  longint unsigned ts_set_value;
  bit span_close;  // the open block is to close by the span limit
  longint unsigned span_pad_cycle;  // first cycle its first pad word was on the port
  // A flush request driven in exactly this cycle (0: none), for flushes timed to the cycle.
  longint unsigned flush_at;
  // Cycle of the flush request that ends the current stream (0: none). A stream block whose
  // first payload word enters the request register after that cycle was not in progress when
  // the flush came: the specification gives no such block.
  longint unsigned stream_flush_cycle;

  // ---- state ----
  longint unsigned cycle;
  bit in_reset;
  int unsigned phase_cur;
  bit tick_cur;
  bit strobe_cur;
  longint unsigned ts_cur;
  int unsigned serial;
  int unsigned planned_slot[NDP];
  bit burst_active;
  bit simul_active;
  longint unsigned period_count;
  bit flush_now;
  bit stream_now;
  int unsigned stream_count;
  wr_rec_t period_buf[$];
  wr_rec_t expected[$];
  wr_staged_t staged[$];
  int unsigned unpopped_at;  // index in staged of the first record the feed has not popped
  bit pop_aged;  // the feed popped a record too old in this cycle
  bit verbose_pops;  // print every staging pop with its age
  longint unsigned missing_arrival[$];
  longint unsigned ts_hist[$];
  longint unsigned hist_base;
  longint unsigned last_accept;
  bit flush_pending;
  longint unsigned flush_req_cycle;
  int unsigned exposed_pulses;
  longint unsigned exposed_pulse_cycle;
  int unsigned irq_run;
  cedar_rng_pkg::cedar_rng rng;
  // Cycle in which the writer first presented its latest write to each address on its own
  // memory-master port. The request register drives that port, so the word was placed into
  // the register in the cycle before. The memory port may show it later: the arbiter does
  // not switch away from a command-controller request that waits for its grant.
  longint unsigned writer_issue[cedar_addr_t];
  bit writer_waiting;

  // ---- statistics ----
  longint unsigned emitted;
  longint unsigned accepted;
  longint unsigned missing;
  longint unsigned status_drops;  // merge drops (the merge's drop_inc_o)
  longint unsigned record_drops;  // every drop (the feed's drop_inc_o: records dropped)
  longint unsigned feed_drops;  // records the feed dropped as too old
  longint unsigned saturation_loss;  // drops beyond a saturated 16-bit count
  int unsigned aged_gap_records;  // records dropped too old that carried a gap count
  // Ages at the check of records just at and just under the limit.
  int unsigned aged_at_limit;
  int unsigned passed_under_limit;
  // Drops counted in or after the cycle of the last staging write: the next record accepted
  // would carry them, so no header holds them yet.
  longint unsigned drops_after_accept;
  longint unsigned header_drops;
  int unsigned drop_runs;
  int unsigned blocks_checked;
  int unsigned event_blocks;
  int unsigned stream_blocks;
  int unsigned padded_blocks;
  int unsigned timeout_blocks;
  int unsigned span_blocks;
  // Event blocks whose first record lies before a wrap of the time base's low half.
  int unsigned wrap_blocks;
  int unsigned flush_dones;
  longint unsigned flush_done_cycle;
  int unsigned resets_done;
  int unsigned late_stream_blocks;  // stream blocks begun after the flush that ended the stream
  longint unsigned stream_first_load;  // last stream block: cycle its first word was loaded
  longint unsigned stream_exposed_cycle;  // last stream block: producer-index grant cycle
  longint unsigned stream_load_log[$];  // every stream block: cycle its first word was loaded
  longint unsigned stream_expose_log[$];  // every stream block: producer-index grant cycle
  int unsigned block_cycles[$];  // first payload grant to producer-index grant, per block
  longint unsigned first_payload_log[$];  // grant cycle of every block's first payload word
  int unsigned block_start_level[$];  // records in staging as each block's first word is issued
  longint unsigned exposed_log[$];  // producer-index grant cycle of every block
  int unsigned max_staged;

  function new(virtual writer_if #(WRITER_NDP) writer_vif, virtual cedar_mem_if port_vif,
               virtual cedar_mem_if cmd_vif, int unsigned seed);
    vif = writer_vif;
    rng = new(64'h6A09_E667_F3BC_C908 ^ {32'h0, seed});
    sram = new(port_vif, seed * 7 + 3);
    sram.max_outstanding = int'(CFG.max_reads);
    consumer = new(sram, CFG.ctrl_base, CFG.ring_base, int'(CFG.ring_blocks), seed * 11 + 5);
    block_checker = new(this);
    consumer.block_check = block_checker;
    cmd_master = new("cmd_master", cmd_vif, sram, seed * 13 + 7);
    // The command controller's areas: mailbox and reply (its own), and a preset area.
    cmd_master.set_regions(CFG.mailbox_base, 32, 24'h00_0100, 64);
    cmd_master.write_pct = 50;
    cmd_master.req_pct = 5;
    model = cbm_dpi_new(int'(CFG.ring_blocks), int'(CFG.ring_base), int'(CFG.ctrl_base));
    sources_on = 1'b0;
    per_slot = 1'b0;
    rec_permille = 0;
    dp_mask = '1;
    burst_periods = 0;
    burst_mask = '0;
    simul_periods = 0;
    simul_every = 0;
    simul_bursts = 0;
    skip_every = 0;
    period_count = 0;
    ts_lag_max = 40;
    ts_lag_min = 0;
    ts_start = 0;
    garbage_in_reset = 1'b0;
    merge_mode = 1'b0;
    check_rate = 1'b0;
    timeout_exact = 1'b0;
    loose_gaps = 1'b0;
    single_dp = -1;
    ts_set_pending = 1'b0;
    ts_set_value = 0;
    span_close = 1'b0;
    span_pad_cycle = 0;
    verbose_pops = 1'b0;
    cycle = 0;
    in_reset = 1'b1;
    serial = 0;
    hist_base = 1;
    flush_now = 1'b0;
    stream_now = 1'b0;
    stream_count = 0;
    emitted = 0;
    accepted = 0;
    resets_done = 0;
    flush_dones = 0;
    flush_done_cycle = 0;
    late_stream_blocks = 0;
    stream_first_load = 0;
    stream_exposed_cycle = 0;
    flush_at = 0;
    stream_flush_cycle = 0;
    blocks_checked = 0;
    event_blocks = 0;
    stream_blocks = 0;
    padded_blocks = 0;
    timeout_blocks = 0;
    span_blocks = 0;
    wrap_blocks = 0;
    drop_runs = 0;
    max_staged = 0;
    clear_state();
  endfunction

  function int unsigned rand32();
    return rng.next32();
  endfunction

  function int unsigned rand_range(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return low + rand32() % (high - low + 1);
  endfunction

  // State lost with a reset of the design.
  function void clear_state();
    phase_cur = SLOTS - 1;
    tick_cur = 1'b0;
    strobe_cur = 1'b0;
    ts_cur = ts_start;
    burst_active = 1'b0;
    simul_active = 1'b0;
    period_buf.delete();
    expected.delete();
    staged.delete();
    unpopped_at = 0;
    missing_arrival.delete();
    last_accept = cycle;
    writer_waiting = 1'b0;
    flush_pending = 1'b0;
    flush_at = 0;
    stream_flush_cycle = 0;
    exposed_pulses = 0;
    exposed_pulse_cycle = 0;
    irq_run = 0;
    missing = 0;
    status_drops = 0;
    record_drops = 0;
    feed_drops = 0;
    saturation_loss = 0;
    aged_gap_records = 0;
    drops_after_accept = 0;
    header_drops = 0;
    foreach (planned_slot[dp]) planned_slot[dp] = SLOTS;
  endfunction

  function longint unsigned ts_at(longint unsigned at_cycle);
    if (at_cycle < hist_base || at_cycle - hist_base >= ts_hist.size()) return 0;
    return ts_hist[at_cycle-hist_base];
  endfunction

  // ---------------------------------------------------------------------------------------
  // Per-cycle driver and monitor
  // ---------------------------------------------------------------------------------------
  task start();
    vif.rst_n <= 1'b0;
    drive_idle();
    sram.set_reset(1'b1);
    cmd_master.set_reset(1'b1);
    sram.start();
    consumer.start();
    cmd_master.start();
    fork
      run();
    join_none
  endtask

  protected task run();
    forever begin
      @(posedge vif.clk_i);
      step();
    end
  endtask

  protected function void drive_idle();
    for (int dp = 0; dp < NDP; dp++) begin
      vif.dp_rec_valid[dp] <= garbage_in_reset ? rand32() % 2 == 1 : 1'b0;
      vif.dp_rec[dp] <= garbage_in_reset ? {rand32(), rand32()} : '0;
    end
    vif.tick <= garbage_in_reset ? rand32() % 2 == 1 : 1'b0;
    vif.slot <= garbage_in_reset ? SLOT_W'(rand32()) : '0;
    vif.timestamp <= TS_W'(ts_start);
    vif.strobe <= garbage_in_reset ? rand32() % 2 == 1 : 1'b0;
    vif.stream_start <= garbage_in_reset ? rand32() % 2 == 1 : 1'b0;
    vif.stream_blocks <= garbage_in_reset ? rand32() : '0;
    vif.flush_req <= garbage_in_reset ? rand32() % 2 == 1 : 1'b0;
  endfunction

  // At each rising edge: check what the cycle that ends showed, then drive the next cycle.
  protected function void step();
    int unsigned phase_next;
    cycle++;
    ts_hist.push_back(ts_cur);
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "tb_writer: watchdog: test did not finish");
    if (in_reset) begin
      drive_idle();
      return;
    end
    if (vif.proto_err !== 1'b0) $fatal(1, "tb_writer: cycle %0d: protocol error flagged", cycle);
    if ($isunknown(
            vif.stg_wr_valid
        ) || $isunknown(
            vif.flush_done
        ) || $isunknown(
            vif.drop_inc
        ) || $isunknown(
            vif.merge_drop_inc
        ) || $isunknown(
            vif.stg_pop
        )) begin
      $fatal(1, "tb_writer: cycle %0d: unknown record-path output", cycle);
    end
    status_drops += longint'(vif.merge_drop_inc);
    record_drops += longint'(vif.drop_inc);
    if (vif.stg_wr_valid) drops_after_accept = longint'(vif.merge_drop_inc);
    else drops_after_accept += longint'(vif.merge_drop_inc);
    watch_writer_request();
    if (vif.stg_wr_valid) on_accept(vif.stg_wr_data);
    pop_aged = 1'b0;
    if (vif.stg_pop) on_pop();
    // records dropped = the merge's drops of the cycle plus one for a feed drop, which is the
    // pop of a record too old.
    if (int'(vif.drop_inc) != int'(vif.merge_drop_inc) + int'(pop_aged)) begin
      $fatal(1, "tb_writer: cycle %0d: records dropped %0d, merge drops %0d, feed pop %b", cycle,
             vif.drop_inc, vif.merge_drop_inc, vif.stg_pop);
    end
    if (vif.flush_done) on_flush_done();
    check_exposure_outputs();
    if (tick_cur && phase_cur == SLOTS - 1) close_period();

    // Next cycle: phase and slot, timestamp (steps at the edge that ends a strobe cycle).
    phase_next = (phase_cur + 1) % SLOTS;
    if (strobe_cur) begin
      ts_cur = ts_set_pending ? ts_set_value : ts_cur + 1;
      ts_set_pending = 1'b0;
    end
    strobe_cur = (phase_next == SLOTS - 1);
    tick_cur   = 1'b1;
    phase_cur  = phase_next;
    if (phase_next == 0) start_period();
    for (int dp = 0; dp < NDP; dp++) begin
      bit emit = 1'b0;
      if (dp * SLOTS + int'(phase_next) >= int'(CFG.channels)) begin
        // A slot past the last channel carries nothing.
        emit = 1'b0;
      end else if (single_dp == dp) begin
        emit = 1'b1;
        single_dp = -1;
      end else if (sources_on && dp_mask[dp]) begin
        if (simul_active || (burst_active && burst_mask[dp])) emit = 1'b1;
        else if (per_slot) emit = (rand32() % 1000) < rec_permille;
        else emit = (planned_slot[dp] == phase_next);
      end
      if (emit) begin
        vif.dp_rec_valid[dp] <= 1'b1;
        vif.dp_rec[dp] <= new_record(dp, phase_next);
      end else begin
        vif.dp_rec_valid[dp] <= 1'b0;
        vif.dp_rec[dp] <= '0;
      end
    end
    vif.tick <= 1'b1;
    vif.slot <= SLOT_W'(phase_next);
    vif.timestamp <= TS_W'(ts_cur);
    vif.strobe <= strobe_cur;
    // What is driven now is the input of the next cycle.
    if (flush_at != 0 && cycle + 1 == flush_at) begin
      flush_pending = 1'b1;
      flush_req_cycle = cycle;
      flush_now = 1'b1;
      flush_at = 0;
    end
    vif.flush_req <= flush_now;
    vif.stream_start <= stream_now;
    vif.stream_blocks <= stream_count;
    flush_now  = 1'b0;
    stream_now = 1'b0;
  endfunction

  protected function void start_period();
    burst_active = burst_periods > 0;
    if (burst_periods > 0) burst_periods--;
    simul_active = simul_periods > 0;
    if (simul_periods > 0) simul_periods--;
    period_count++;
    if (simul_every != 0 && simul_bursts > 0 && period_count % simul_every == 0) begin
      simul_active = 1'b1;
      simul_bursts--;
    end
    for (int dp = 0; dp < NDP; dp++) begin
      int valid_slots = int'(CFG.channels) - dp * SLOTS;
      if (valid_slots > SLOTS) valid_slots = SLOTS;
      planned_slot[dp] = (rand32() % 1000 < rec_permille) ? rand32() % valid_slots : SLOTS;
    end
    if (skip_every != 0 && NDP > 1 && period_count % skip_every == 0) planned_slot[1] = SLOTS;
  endfunction

  // A record for the next cycle: unique peak field (a serial number), random over-range and
  // long-pulse flags, maximum shortly before now.
  protected function record_t new_record(int dp, int unsigned slot);
    record_t rec;
    wr_rec_t entry;
    longint unsigned lag = ts_lag_min + rand32() % (ts_lag_max - ts_lag_min + 1);
    if (lag > ts_cur) lag = ts_cur;
    rec = '0;
    rec.channel = CHANNEL_W'(dp * SLOTS + slot);
    rec.flags[FLAG_OVER_RANGE] = rand32() % 8 == 0;
    rec.flags[FLAG_LONG_PULSE] = rand32() % 16 == 0;
    rec.peak = PEAK_W'(serial);
    serial++;
    entry.ts_full = (ts_cur - lag) & 48'hFFFF_FFFF_FFFF;
    rec.ts_low = entry.ts_full[31:0];
    entry.word0 = rec[31:0];
    entry.word1 = rec[63:32];
    entry.arrival = cycle + 1;
    entry.key = dp * SLOTS + slot;
    period_buf.push_back(entry);
    emitted++;
    return rec;
  endfunction

  // The writer's memory-master request: a write presented in a cycle that does not continue
  // a request still waiting for its grant is a new one.
  protected function void watch_writer_request();
    if ($isunknown(vif.wr_request.req))
      $fatal(1, "tb_writer: cycle %0d: writer request unknown", cycle);
    if (vif.wr_request.req) begin
      if (!writer_waiting && vif.wr_request.we) begin
        writer_issue[vif.wr_request.addr] = cycle;
        // Records still in staging when a block's first payload word is issued.
        if (vif.wr_request.addr[9:0] == 10'(HEADER_WORDS))
          block_start_level.push_back(staged.size() - unpopped_at);
      end
      writer_waiting = !vif.wr_gnt;
    end else begin
      writer_waiting = 1'b0;
    end
  endfunction

  // Cycle in which the writer placed its latest write to addr into its request register.
  function longint unsigned writer_load_cycle(cedar_addr_t addr);
    if (!writer_issue.exists(addr)) begin
      $fatal(1, "tb_writer: cycle %0d: no write to %06h issued by the writer", cycle, addr);
    end
    return writer_issue[addr] - 1;
  endfunction

  // The period's last slot has passed: its records join the stream in channel order.
  protected function void close_period();
    period_buf.sort with (item.key);
    foreach (period_buf[index]) expected.push_back(period_buf[index]);
    period_buf.delete();
  endfunction

  // A staging write: it must be the next expected record or a later one; the ones passed
  // over were dropped.
  protected function void on_accept(record_t rec);
    logic [31:0] word0;
    logic [31:0] word1;
    int found;
    wr_staged_t entry;
    word0 = rec[31:0];
    word1 = rec[63:32];
    if ($isunknown(rec))
      $fatal(1, "tb_writer: cycle %0d: unknown record written to staging", cycle);
    found = -1;
    foreach (expected[index]) begin
      if (expected[index].word0 === (word0 & ~GAP_BIT) && expected[index].word1 === word1) begin
        found = index;
        break;
      end
    end
    if (found < 0) begin
      $fatal(
          1,
          "tb_writer: cycle %0d: staging write %08h %08h is no emitted record still due (out of order, duplicated or corrupted); next due %08h %08h",
          cycle, word0, word1, expected.size() > 0 ? expected[0].word0 : 0,
          expected.size() > 0 ? expected[0].word1 : 0);
    end
    for (int index = 0; index < found; index++) begin
      wr_rec_t lost = expected.pop_front();
      missing++;
      if (merge_mode) missing_arrival.push_back(lost.arrival);
    end
    if (found > 0) drop_runs++;
    entry.word0 = word0;
    entry.word1 = word1;
    entry.ts_full = expected[0].ts_full;
    entry.accept = cycle;
    entry.prev_accept = last_accept;
    entry.skipped = found;
    entry.popped = 1'b0;
    entry.t_check = 0;
    entry.aged = 1'b0;
    void'(expected.pop_front());
    staged.push_back(entry);
    if (staged.size() > max_staged) max_staged = staged.size();
    last_accept = cycle;
    accepted++;
  endfunction

  // The feed pops the staging head: its age was checked in the cycle before, against T_now of
  // that cycle (Record path, record feed).
  protected function void on_pop();
    logic [31:0] age;
    if (unpopped_at >= staged.size()) begin
      $fatal(1, "tb_writer: cycle %0d: staging popped with no record staged", cycle);
    end
    staged[unpopped_at].popped = 1'b1;
    staged[unpopped_at].t_check = ts_at(cycle - 1);
    age = 32'(staged[unpopped_at].t_check) - staged[unpopped_at].word1;
    staged[unpopped_at].aged = age >= RECORD_AGE_LIMIT;
    pop_aged = staged[unpopped_at].aged;
    if (verbose_pops)
      $display(
          "tb_writer: cycle %0d: pop %08h ts %012h age %0d (limit %0d)",
          cycle,
          staged[unpopped_at].word0,
          staged[unpopped_at].ts_full,
          age,
          RECORD_AGE_LIMIT
      );
    if (age >= RECORD_AGE_LIMIT) begin
      feed_drops++;
      if (age <= RECORD_AGE_LIMIT + 1) aged_at_limit++;
    end else if (age + 2 >= RECORD_AGE_LIMIT) begin
      passed_under_limit++;
    end
    unpopped_at++;
  endfunction

  // Records staged that the feed has not dropped (those not popped yet count as passing).
  function int unsigned passing_staged();
    int unsigned count = 0;
    foreach (staged[index]) if (!(staged[index].popped && staged[index].aged)) count++;
    return count;
  endfunction

  protected function wr_staged_t take_staged();
    wr_staged_t entry = staged.pop_front();
    if (unpopped_at == 0) begin
      $fatal(1, "tb_writer: cycle %0d: record %08h in a block before the feed popped it", cycle,
             entry.word0);
    end
    unpopped_at--;
    return entry;
  endfunction

  // Records the feed dropped at the head of what is staged go to the model (they are carried
  // by the next record that passes).
  protected function void drain_aged();
    while (staged.size() > 0 && staged[0].popped && staged[0].aged) feed_record(take_staged());
  endfunction

  // block_exposed_o pulses once per block after its producer-index write was granted;
  // block_irq_o rises with it and stays high irq_pulse_cycles cycles.
  protected function void check_exposure_outputs();
    if ($isunknown(vif.block_exposed) || $isunknown(vif.block_irq)) begin
      $fatal(1, "tb_writer: cycle %0d: unknown exposure output", cycle);
    end
    if (vif.block_exposed) begin
      exposed_pulses++;
      exposed_pulse_cycle = cycle;
      if (exposed_pulses != consumer.exposed) begin
        $fatal(
            1,
            "tb_writer: cycle %0d: block_exposed_o pulse %0d with %0d producer-index writes granted",
            cycle, exposed_pulses, consumer.exposed);
      end
    end
    if (vif.block_irq) begin
      if (irq_run == 0 && (exposed_pulses == 0 || cycle > exposed_pulse_cycle + 2)) begin
        $fatal(1, "tb_writer: cycle %0d: block_irq_o rose without a block exposed", cycle);
      end
      irq_run++;
    end else if (irq_run != 0) begin
      if (irq_run != int'(CFG.irq_pulse_cycles)) begin
        $fatal(1, "tb_writer: cycle %0d: block_irq_o high %0d cycles, expected %0d", cycle,
               irq_run, CFG.irq_pulse_cycles);
      end
      irq_run = 0;
    end
  endfunction

  protected function void on_flush_done();
    flush_dones++;
    flush_done_cycle = cycle;
    if (!flush_pending)
      $fatal(1, "tb_writer: cycle %0d: flush done with no flush requested", cycle);
    drain_aged();
    if (staged.size() != 0) begin
      $fatal(1, "tb_writer: cycle %0d: flush done with %0d staged records not exposed", cycle,
             staged.size());
    end
    if (cbm_dpi_open_records(model) != 0 || cbm_dpi_pending(model) != 0) begin
      $fatal(1, "tb_writer: cycle %0d: flush done before the expected blocks were exposed", cycle);
    end
    if (vif.streaming !== 1'b0)
      $fatal(1, "tb_writer: cycle %0d: flush done while streaming", cycle);
    flush_pending = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Block checks
  // ---------------------------------------------------------------------------------------
  // Gap of a staged record: the drops counted since the staging write before it.
  protected function int unsigned gap_of(wr_staged_t entry);
    int unsigned gap = 0;
    if (!merge_mode) return entry.skipped;
    // Merge FIFO drops happen when the record arrives: all drops before this staging write
    // must be known.
    foreach (expected[index]) begin
      if (expected[index].arrival < entry.accept) begin
        $fatal(1, "tb_writer: cycle %0d: record %08h still unresolved when its gap is needed",
               cycle, expected[index].word0);
      end
    end
    foreach (missing_arrival[index]) begin
      if (missing_arrival[index] >= entry.prev_accept && missing_arrival[index] < entry.accept)
        gap++;
    end
    return gap;
  endfunction

  protected function void feed_record(wr_staged_t entry);
    int unsigned raw_gap = loose_gaps ? int'(entry.word0[24+FLAG_GAP]) : gap_of(entry);
    // The merge's pending gap count, the feed's pending count and rec_drops saturate at 16 bits:
    // drops beyond that reach no header.
    int unsigned gap = (raw_gap > DROPS_MAX) ? DROPS_MAX : raw_gap;
    int unsigned carry = cbm_dpi_age_carry(model);
    int unsigned carried = carry + gap + (entry.aged ? 1 : 0);
    saturation_loss += longint'(raw_gap - gap);
    if (entry.aged && gap != 0) aged_gap_records++;
    if (carried > DROPS_MAX) saturation_loss += longint'(carried - DROPS_MAX);
    if (entry.word0[24+FLAG_GAP] !== (gap != 0)) begin
      $display("tb_writer: accept %0d, previous accept %0d", entry.accept, entry.prev_accept);
      foreach (missing_arrival[index])
      $display("tb_writer: drop of a record that arrived at %0d", missing_arrival[index]);
      $fatal(
          1,
          "tb_writer: record %08h %08h: gap flag %0b at the staging write, expected %0b (%0d drops before it)",
          entry.word0, entry.word1, entry.word0[24+FLAG_GAP], gap != 0, gap);
    end
    // The model's feed decides drop or pass from the same check time; a passing record's
    // rebuilt timestamp must be its true one.
    if (cbm_dpi_feed_record(
            model, entry.word0 & ~GAP_BIT, entry.word1, entry.t_check, gap
        ) != int'(entry.aged)) begin
      $fatal(1, "tb_writer: record %08h %08h: model and bench disagree on its age", entry.word0,
             entry.word1);
    end
    if (!entry.aged && cbm_dpi_full_timestamp(entry.t_check, entry.word1) != entry.ts_full) begin
      $fatal(1, "tb_writer: record %08h %08h: timestamp rebuilt at %012h is %012h, true %012h",
             entry.word0, entry.word1, entry.t_check, cbm_dpi_full_timestamp(
             entry.t_check, entry.word1), entry.ts_full);
    end
  endfunction

  function void check_block(cedar_block blk);
    int unsigned cycles;
    if (blk.words[HDR_MAGIC][7:0] == BLOCK_TYPE_STREAM) begin
      check_stream(blk);
    end else begin
      check_event(blk);
    end
    compare_block(blk);
    first_payload_log.push_back(blk.first_payload.cycle);
    exposed_log.push_back(blk.exposed_cycle);
    cycles = int'(blk.exposed_cycle - blk.first_payload.cycle + 1);
    block_cycles.push_back(cycles);
    if (check_rate && cycles != BLOCK_CYCLES) begin
      $fatal(
          1,
          "tb_writer: block %0d took %0d cycles from its first payload word to its exposure, expected %0d (one word per cycle)",
          blk.block_number, cycles, BLOCK_CYCLES);
    end
  endfunction

  protected function void check_event(cedar_block blk);
    int unsigned count = blk.words[HDR_COUNT];
    int unsigned records;
    longint unsigned first_load;
    longint unsigned deadline;
    longint unsigned pad_cycle;
    event_blocks++;
    // The block opens when the writer takes its first record: the cycle it places the first
    // payload word into its request register. Its timeout and padding are timed on the
    // writer's own port, where the first word shows one cycle after that load.
    first_load = writer_load_cycle(blk.address + cedar_addr_t'(HEADER_WORDS));
    deadline   = first_load + 1 + longint'(CFG.flush_timeout) * SLOTS;
    pad_cycle  = 0;
    if (count < RECORDS_PER_BLOCK) begin
      // Padding starts when the block closes.
      pad_cycle = writer_load_cycle(blk.address + cedar_addr_t'(HEADER_WORDS + 2 * count)) + 1;
    end
    drain_aged();
    if (count == RECORDS_PER_BLOCK) begin
      records = RECORDS_PER_BLOCK;
    end else if (flush_pending && count == passing_staged()) begin
      // A flush takes every record still in staging and closes the block as soon as staging
      // is empty: right after the later of its request and the last record's grant (or
      // earlier, by the flush timeout).
      longint unsigned last_grant = (count == 0) ? 0 :
          sram.last_write[blk.address+cedar_addr_t'(HEADER_WORDS+2*count-1)].cycle;
      longint unsigned close_due = (flush_req_cycle + 2 > last_grant) ? flush_req_cycle + 2 :
          last_grant;
      if (pad_cycle > close_due + 2 * SLOTS) begin
        $fatal(
            1,
            "tb_writer: block %0d: flush requested at cycle %0d, last record granted at %0d, padding only from cycle %0d",
            blk.block_number, flush_req_cycle, last_grant, pad_cycle);
      end
      records = count;
    end else if (span_close || (staged.size() > 0 && ts_at(
            pad_cycle + 2 * SLOTS
        ) >= staged[0].ts_full + longint'(BLOCK_SPAN_LIMIT))) begin
      // The time base reached the span limit of the block's first record.
      records = count;
      span_close = 1'b0;
      span_blocks++;
      span_pad_cycle = pad_cycle;
    end else begin
      // Closed by the flush timeout (also while a flush waits behind records still staged).
      int unsigned low = 0;
      int unsigned high = 0;
      if (CFG.flush_timeout == 0) begin
        $fatal(1, "tb_writer: block %0d closed with %0d records and no flush", blk.block_number,
               count);
      end
      foreach (staged[index]) begin
        if (staged[index].popped && staged[index].aged) continue;
        if (timeout_exact && staged[index].accept + TIMEOUT_SLACK < deadline) low++;
        if (staged[index].accept <= deadline + TIMEOUT_SLACK) high++;
      end
      if (low > RECORDS_PER_BLOCK) low = RECORDS_PER_BLOCK;
      // The block closes at the deadline, or later under withheld grant.
      if (count < low || count > high || pad_cycle + 2 * SLOTS < deadline ||
          (timeout_exact && pad_cycle > deadline + TIMEOUT_SLACK)) begin
        $fatal(
            1,
            "tb_writer: block %0d closed with %0d records, padding from cycle %0d; the flush timeout (deadline cycle %0d) allows %0d..%0d records, padding from the deadline",
            blk.block_number, count, pad_cycle, deadline, low, high);
      end
      records = count;
      timeout_blocks++;
    end
    if (records == 0 || records > passing_staged()) begin
      $fatal(1, "tb_writer: block %0d exposed with header count %0d; %0d records staged",
             blk.block_number, count, passing_staged());
    end
    if (staged[0].ts_full[31:0] > ts_at(first_load) % (64'h1 << 32)) begin
      wrap_blocks++;
    end
    for (int unsigned passed = 0; passed < records;) begin
      wr_staged_t entry = take_staged();
      feed_record(entry);
      if (!entry.aged) passed++;
    end
    if (records < RECORDS_PER_BLOCK) begin
      void'(cbm_dpi_close(model));
      padded_blocks++;
    end
  endfunction

  // Stream blocks: T_H is the timestamp in the cycle the writer places the first payload
  // word into its request register, the cycle before the word is on the writer's port (the
  // memory port may show it later, behind a command-controller request).
  protected function void check_stream(cedar_block blk);
    stream_blocks++;
    stream_first_load = writer_load_cycle(blk.address + cedar_addr_t'(HEADER_WORDS));
    stream_exposed_cycle = blk.exposed_cycle;
    stream_load_log.push_back(stream_first_load);
    stream_expose_log.push_back(stream_exposed_cycle);
    if (stream_flush_cycle != 0 && stream_first_load > stream_flush_cycle) begin
      late_stream_blocks++;
      $display(
          "tb_writer: ERROR: stream block %0d begun after the flush: first payload word loaded in cycle %0d, flush requested in cycle %0d",
          blk.block_number, stream_first_load, stream_flush_cycle);
    end
    if (cbm_dpi_stream_block(model, ts_at(stream_first_load)) == 0) begin
      $fatal(1, "tb_writer: stream block %0d exposed with no stream block due", blk.block_number);
    end
  endfunction

  protected function void compare_block(cedar_block blk);
    int unsigned mismatches = 0;
    if (cbm_dpi_pending(model) != 1) begin
      $fatal(1, "tb_writer: block %0d: model holds %0d blocks", blk.block_number, cbm_dpi_pending(
             model));
    end
    if (cbm_dpi_head_sequence(
            model
        ) != blk.block_number || cbm_dpi_head_address(
            model
        ) != 32'(blk.address)) begin
      $fatal(1, "tb_writer: block %0d at %06h, model expects block %0d at %06h", blk.block_number,
             blk.address, cbm_dpi_head_sequence(model), cbm_dpi_head_address(model));
    end
    for (int unsigned word = 0; word < BLOCK_WORDS; word++) begin
      if (loose_gaps && word == HDR_DROPS) begin
        // At least one drop per gap-flagged record, and none without one.
        if (blk.words[word] < cbm_dpi_head_word(
                model, word
            ) || (blk.words[word] == 0) != (cbm_dpi_head_word(
                model, word
            ) == 0)) begin
          $display("tb_writer: block %0d: drop count %0d with %0d gap-flagged records",
                   blk.block_number, blk.words[word], cbm_dpi_head_word(model, word));
          mismatches++;
        end
        continue;
      end
      if (blk.words[word] !== cbm_dpi_head_word(model, word)) begin
        if (mismatches < 8) begin
          $display("tb_writer: block %0d word %0d: %08h, model %08h", blk.block_number, word,
                   blk.words[word], cbm_dpi_head_word(model, word));
        end
        mismatches++;
      end
    end
    if (mismatches != 0) begin
      $fatal(1, "tb_writer: block %0d differs from the model in %0d words", blk.block_number,
             mismatches);
    end
    header_drops += longint'(blk.words[HDR_DROPS]);
    blocks_checked++;
    cbm_dpi_pop(model);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Test steps
  // ---------------------------------------------------------------------------------------
  task wait_cycles(int unsigned count);
    repeat (count) @(posedge vif.clk_i);
  endtask

  task apply_reset(int unsigned low_cycles);
    #0.4;
    vif.rst_n = 1'b0;
    in_reset  = 1'b1;
    sram.set_reset(1'b1);
    cmd_master.set_reset(1'b1);
    wait_cycles(low_cycles);
    @(negedge vif.clk_i);
    drive_idle();
    #0.1;
    vif.rst_n = 1'b1;
    sram.set_reset(1'b0);
    cmd_master.set_reset(1'b0);
    consumer.reset();
    cbm_dpi_reset(model);
    clear_state();
    in_reset = 1'b0;
    resets_done++;
  endtask

  // Sources off, record path drained, then a flush; returns when the flush is done.
  task flush(int unsigned drain_cycles = 200);
    flush_issue(drain_cycles);
    flush_wait();
  endtask

  task flush_issue(int unsigned drain_cycles);
    sources_on = 1'b0;
    wait_cycles(drain_cycles);
    flush_pending = 1'b1;
    flush_req_cycle = cycle;
    flush_now = 1'b1;
  endtask

  task flush_wait();
    for (int unsigned waited = 0; waited < 40000 && flush_pending; waited++) begin
      @(posedge vif.clk_i);
    end
    if (flush_pending) $fatal(1, "tb_writer: cycle %0d: flush not done", cycle);
    wait_cycles(4);
  endtask

  task stream(int unsigned blocks);
    cbm_dpi_stream_start(model, blocks);
    stream_count = blocks;
    stream_now   = 1'b1;
    wait_cycles(2);
  endtask

  task wait_exposed(int unsigned blocks, int unsigned limit);
    for (int unsigned waited = 0; waited < limit && consumer.exposed < blocks; waited++) begin
      @(posedge vif.clk_i);
    end
    if (consumer.exposed < blocks) begin
      $fatal(1, "tb_writer: cycle %0d: %0d blocks exposed, %0d expected", cycle, consumer.exposed,
             blocks);
    end
  endtask

  // Waits until the ring is full: every slot holds an exposed block not yet released.
  task wait_ring_full(int unsigned limit);
    for (
        int unsigned waited = 0;
        waited < limit && consumer.exposed - consumer.consumed != int'(CFG.ring_blocks);
        waited++
    ) begin
      @(posedge vif.clk_i);
    end
    if (consumer.exposed - consumer.consumed != int'(CFG.ring_blocks)) begin
      $fatal(1, "tb_writer: cycle %0d: ring not full (%0d exposed, %0d released)", cycle,
             consumer.exposed, consumer.consumed);
    end
  endtask

  // Grant cycle of the first payload word of block block_number, written after cycle since.
  task wait_first_payload(int unsigned block_number, longint unsigned since,
                          output longint unsigned grant);
    cedar_addr_t addr = consumer.slot_address(block_number) + cedar_addr_t'(HEADER_WORDS);
    for (
        int unsigned waited = 0;
        waited < 2 * BLOCK_CYCLES && !(sram.last_write.exists(
            addr
        ) && sram.last_write[addr].cycle > since);
        waited++
    ) begin
      @(posedge vif.clk_i);
    end
    if (!(sram.last_write.exists(addr) && sram.last_write[addr].cycle > since)) begin
      $fatal(1, "tb_writer: cycle %0d: block %0d not begun", cycle, block_number);
    end
    grant = sram.last_write[addr].cycle;
  endtask

  task run_sources(int unsigned permille, int unsigned cycles);
    rec_permille = permille;
    sources_on   = 1'b1;
    wait_cycles(cycles);
  endtask

  // End of every test: everything emitted is in an exposed block or counted as dropped.
  task finish();
    wait_cycles(200);
    drain_aged();
    if (staged.size() != 0 || cbm_dpi_open_records(model) != 0 || cbm_dpi_pending(model) != 0) begin
      $fatal(1, "tb_writer: %0d staged records and %0d expected blocks never exposed",
             staged.size(), cbm_dpi_pending(model));
    end
    if (period_buf.size() != 0 || vif.merge_empty !== 1'b1) begin
      $fatal(1, "tb_writer: record path not drained: %0d records of an open period, merge empty %b",
             period_buf.size(), vif.merge_empty);
    end
    // Records emitted after the last one written to staging and never written were dropped
    // too, long ago now that the record path has drained. Headers count the drops in the order
    // they happened (a merge FIFO drops a later record at its arrival, before earlier ones are
    // written to staging): all but those in or after the last staging write's cycle.
    // The feed's drops reach a header with the next record that passes; those after the last
    // one are still carried.
    if (feed_drops != cbm_dpi_age_dropped(model) || record_drops != status_drops + feed_drops) begin
      $fatal(1, "tb_writer: records dropped %0d: merge %0d, too old %0d (model %0d)", record_drops,
             status_drops, feed_drops, cbm_dpi_age_dropped(model));
    end
    if (status_drops != missing + expected.size() ||
        header_drops + saturation_loss !=
        record_drops - drops_after_accept - cbm_dpi_age_carry(
            model
        )) begin
      if (expected.size() != 0) begin
        $display("tb_writer: first record left %08h arrival %0d, last staging write at cycle %0d",
                 expected[0].word0, expected[0].arrival, last_accept);
      end
      $fatal(
          1,
          "tb_writer: %0d records missing before the last staging write and %0d after it; drop outputs counted %0d (%0d since the last staging write), headers %0d",
          missing, expected.size(), status_drops, drops_after_accept, header_drops);
    end
    if (consumer.unexposed_words() != 0) begin
      $fatal(1, "tb_writer: %0d ring words written outside exposed blocks",
             consumer.unexposed_words());
    end
    consumer.final_check();
    if (late_stream_blocks != 0) begin
      $fatal(1, "tb_writer: %0d stream blocks begun after the flush that ended their stream",
             late_stream_blocks);
    end
    if (exposed_pulses != consumer.exposed) begin
      $fatal(1, "tb_writer: %0d block_exposed_o pulses for %0d blocks", exposed_pulses,
             consumer.exposed);
    end
  endtask

  function void report(string test_name);
    int unsigned min_cycles = 0;
    int unsigned max_cycles = 0;
    foreach (block_cycles[index]) begin
      if (index == 0 || block_cycles[index] < min_cycles) min_cycles = block_cycles[index];
      if (block_cycles[index] > max_cycles) max_cycles = block_cycles[index];
    end
    $display(
        "tb_writer: %s: %0d blocks checked (%0d event, %0d stream, %0d padded, %0d by timeout), %0d resets",
        test_name, blocks_checked, event_blocks, stream_blocks, padded_blocks, timeout_blocks,
        resets_done);
    $display(
        "tb_writer: %s: records emitted %0d, written to staging %0d, dropped %0d in %0d runs (since last reset), at most %0d written and not yet in an exposed block",
        test_name, emitted, accepted, missing, drop_runs, max_staged);
    if (block_cycles.size() > 0) begin
      $display(
          "tb_writer: %s: cycles per block (1025 words) %0d..%0d: %0.4f..%0.4f words per cycle",
          test_name, min_cycles, max_cycles, real'(BLOCK_CYCLES) / real'(max_cycles),
          real'(BLOCK_CYCLES) / real'(min_cycles));
    end
    $display(
        "tb_writer: %s: grant withheld in %0d request cycles, %0d consumer-index reads, %0d blocks opened across a timestamp wrap",
        test_name, sram.withheld_cycles, consumer.consumer_reads.size(), wrap_blocks);
    $display(
        "tb_writer: %s: records dropped %0d: %0d by the merge, %0d too old at the feed (%0d at the limit, %0d passed just under it), %0d blocks closed by the span limit",
        test_name, record_drops, status_drops, feed_drops, aged_at_limit, passed_under_limit,
        span_blocks);
  endfunction

  // Consumer-index reads of one ring-full episode follow each other every poll_interval.
  function int unsigned check_polls();
    int unsigned polls = 0;
    longint unsigned min_spacing = 0;
    longint unsigned max_spacing = 0;
    int unsigned interval = int'(CFG.poll_interval);
    for (int index = 1; index < consumer.consumer_reads.size(); index++) begin
      longint unsigned spacing = consumer.consumer_reads[index] - consumer.consumer_reads[index-1];
      if (spacing < interval) begin
        $fatal(
            1,
            "tb_writer: consumer index read %0d cycles after the previous one (poll interval %0d)",
            spacing, interval);
      end
      if (spacing < 2 * interval) begin
        if (spacing > interval + POLL_SLACK) begin
          $fatal(1, "tb_writer: consumer index re-read after %0d cycles (poll interval %0d)",
                 spacing, interval);
        end
        if (polls == 0 || spacing < min_spacing) min_spacing = spacing;
        if (spacing > max_spacing) max_spacing = spacing;
        polls++;
      end
    end
    $display(
        "tb_writer: consumer index re-read every %0d..%0d cycles while the ring is full (poll interval %0d)",
        min_spacing, max_spacing, interval);
    return polls;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------------------
  task run_test(string test_name);
    if (cbm_dpi_selftest(0) != 0) $fatal(1, "tb_writer: block model self-test failed");
    $display("tb_writer: test %s", test_name);
    case (test_name)
      "random_init": begin
        garbage_in_reset = 1'b1;
        sram.fill_random(CFG.ring_base, BLOCK_WORDS * int'(CFG.ring_blocks));
        sram.fill_random(CFG.ctrl_base, 2);
      end
      // The low timestamp half wraps within the test; records reach back across the wrap.
      "random_grant": begin
        ts_start   = 48'h7FFE_FFFF_FA00 + 48'(rand32() % 512);
        ts_lag_max = 2000;
      end
      "reset": ts_start = 48'h0000_FFFF_FF00 + 48'(rand32() % 256);
      "span_limit": ts_start = 48'h1234_5678_0000;
      // The jump past the age limit crosses a wrap of the low half: ts_low above T_now[31:0].
      "record_age": ts_start = 48'h0001_F000_0000 + 48'(rand32() % 4096);
      default: ;
    endcase
    start();
    wait_cycles(3 + rand32() % 20);
    @(negedge vif.clk_i);
    // Inputs are quiet when reset is released, as the datapaths leave reset with the writer.
    garbage_in_reset = 1'b0;
    drive_idle();
    #0.1;
    vif.rst_n = 1'b1;
    sram.set_reset(1'b0);
    cmd_master.set_reset(1'b0);
    consumer.reset();
    clear_state();
    in_reset = 1'b0;
    case (test_name)
      "full_rate": test_full_rate();
      "random_grant": test_random_grant();
      "withhold_fill": test_withhold_fill();
      "ring_full": test_ring_full();
      "ring_full_flag": test_ring_full_flag();
      "stream_count": test_stream_count();
      "stream_stop": test_stream_stop();
      "stop_partial": test_stop_partial();
      "flush_timeout": test_flush_timeout();
      "merge_order": test_merge_order();
      "reset": test_reset();
      "random_init": test_random_init();
      "span_limit": test_span_limit();
      "merge_stress": test_merge_stress();
      "stream_flush_full": test_stream_flush_full();
      "stream_flush_gap": test_stream_flush_gap();
      "ring_wrap": test_ring_wrap();
      "merge_burst": test_merge_burst();
      "staging_burst": test_staging_burst();
      "drop_saturate": test_drop_saturate();
      "record_age": test_record_age();
      "record_age_gap": test_record_age_gap();
      "rate_long": test_rate_long();
      default: $fatal(1, "tb_writer: unknown test %s", test_name);
    endcase
    finish();
    report(test_name);
  endtask

  // Grant always high: every block from its first payload word to its producer-index write
  // takes one cycle per word. Staging is kept from running dry during the measured blocks.
  task test_full_rate();
    sram.set_grant(100, 1);
    check_rate = 1'b1;
    run_sources(1000, 300);
    // Exactly two records per period (the writer's rate), so staging neither fills nor runs
    // dry during the measured blocks.
    dp_mask = NDP'(3);
    run_sources(1000, 3200);
    dp_mask = '1;
    wait_exposed(3, 4000);
    check_rate = 1'b0;
    flush();
    for (int index = 0; index < 3; index++) begin
      if (block_cycles[index] != BLOCK_CYCLES) $fatal(1, "tb_writer: block rate not measured");
    end
    if (missing != 0) $fatal(1, "tb_writer: %0d records dropped at full grant", missing);
  endtask

  // Random grant withholding with the other master busy: order kept, nothing partial, no
  // drop at a record rate the port sustains; timestamps cross a 32-bit boundary.
  task test_random_grant();
    sram.set_read_latency(1, 6);
    cmd_master.enable = 1'b1;
    for (int round = 0; round < 4; round++) begin
      sram.set_grant(80 + rand32() % 16, 1 + rand32() % 8);
      run_sources(100 + rand32() % 100, 5000);
    end
    cmd_master.enable = 1'b0;
    flush();
    // The rounds cross a wrap of the time base's low half but need not open a block just
    // after it with a record from before it: one such block, directed. The time base jumps
    // to a few periods past the next wrap; one record whose maximum lies before the wrap
    // opens the block, so T_H's high half is the current one less one.
    ts_set_value   = (((ts_cur >> 32) + 1) << 32) | 48'd5;
    ts_set_pending = 1'b1;
    wait_cycles(2 * SLOTS);
    ts_lag_min = 10;
    ts_lag_max = 40;
    single_dp  = 0;
    wait_cycles(2 * SLOTS);
    ts_lag_min = 0;
    flush();
    if (blocks_checked < 4) $fatal(1, "tb_writer: only %0d blocks", blocks_checked);
    if (wrap_blocks == 0) $fatal(1, "tb_writer: no block opened across a timestamp wrap");
    if (sram.withheld_cycles == 0) $fatal(1, "tb_writer: grant never withheld");
  endtask

  // Grant withheld from the start until staging has long overflowed: the drops are whole
  // records, one run, flagged and counted exactly in the next header.
  task test_withhold_fill();
    sram.withhold_until = 1'b1;
    run_sources(900, 1500);
    // Quiet from before the grant returns until staging has drained, so that every drop
    // falls in the one overflow. Staging drains only once the writer takes records again:
    // when the flush timeout closed the first block while grant was withheld, that is after
    // the block's padding, header and producer write (a block's worth of cycles), then at a
    // record per two cycles.
    sources_on = 1'b0;
    wait_cycles(100);
    sram.withhold_until = 1'b0;
    wait_cycles(BLOCK_CYCLES + 2 * int'(CFG.staging_depth) + 100);
    // A rate the writer sustains with margin, also while it pads a block closed by timeout.
    run_sources(150, 4000);
    flush();
    if (missing < 500)
      $fatal(1, "tb_writer: only %0d records dropped with grant withheld", missing);
    if (drop_runs != 1) $fatal(1, "tb_writer: drops in %0d runs, expected one", drop_runs);
    $display("tb_writer: withhold_fill: %0d records dropped while grant was withheld", missing);
  endtask

  // Ring full: the consumer releases nothing for a while; the writer polls the consumer index
  // every poll_interval cycles, staging fills and drops, then everything resumes.
  task test_ring_full();
    int unsigned polls;
    sram.set_grant(100, 1);
    consumer.hold = 1'b1;
    run_sources(450, 9000);
    wait_exposed(int'(CFG.ring_blocks), 20000);
    run_sources(450, 2000);
    if (vif.ring_full !== 1'b1) $fatal(1, "tb_writer: ring_full_o low with the ring full");
    if (consumer.exposed != int'(CFG.ring_blocks)) $fatal(1, "tb_writer: ring overrun");
    // A flush with the ring full waits for a free slot; nothing completes meanwhile.
    flush_issue(200);
    wait_cycles(3000);
    if (!flush_pending || consumer.exposed != int'(CFG.ring_blocks)) begin
      $fatal(1, "tb_writer: flush done or block exposed with the ring full");
    end
    consumer.delay_min = 100;
    consumer.delay_max = 400;
    consumer.hold = 1'b0;
    flush_wait();
    run_sources(300, 6000);
    run_sources(60, 2000);
    flush();
    polls = check_polls();
    if (polls < 4) $fatal(1, "tb_writer: only %0d polls at the poll interval", polls);
    if (missing == 0) $fatal(1, "tb_writer: no drop with the ring full");
    $display("tb_writer: ring_full: %0d polls at the poll interval, %0d records dropped", polls,
             missing);
  endtask

  // ring_full_o (the status bit "ring full, writer waiting for a slot") in every cycle of a
  // ring-full wait, across several consumer-index reads and the re-check after each, and low
  // again once a released slot lets the next block begin.
  task test_ring_full_flag();
    localparam int unsigned POLLS = 4;
    // From the exposure that fills the ring to the first consumer-index read: the ring check
    // and the poll interval's first wait.
    int unsigned settle = int'(CFG.poll_interval) + 32;
    int unsigned window = POLLS * (int'(CFG.poll_interval) + 8);
    int unsigned low_cycles = 0;
    int unsigned reads;
    int unsigned exposed;
    int unsigned waited;
    sram.set_grant(100, 1);
    consumer.hold = 1'b1;
    run_sources(450, 4000);
    wait_exposed(int'(CFG.ring_blocks), 20000);
    // Staging stays full: the writer has a block to begin throughout.
    run_sources(450, settle);
    reads = consumer.consumer_reads.size();
    for (int unsigned index = 0; index < window; index++) begin
      @(posedge vif.clk_i);
      if (vif.ring_full !== 1'b1) begin
        if (low_cycles == 0) begin
          $display("tb_writer: cycle %0d: ring_full_o low with the ring full and records staged",
                   cycle);
        end
        low_cycles++;
      end
    end
    if (consumer.consumed != 0 || consumer.exposed != int'(CFG.ring_blocks)) begin
      $fatal(1, "tb_writer: ring not held full (%0d exposed, %0d released)", consumer.exposed,
             consumer.consumed);
    end
    if (consumer.consumer_reads.size() < reads + POLLS - 1) begin
      $fatal(1, "tb_writer: %0d consumer-index reads in %0d cycles of a ring-full wait",
             consumer.consumer_reads.size() - reads, window);
    end
    if (low_cycles != 0) begin
      $fatal(1,
             "tb_writer: ring_full_o low in %0d of %0d cycles while the writer waited for a slot",
             low_cycles, window);
    end
    // A released slot: the next block begins and ring_full_o falls.
    exposed = consumer.exposed;
    consumer.hold = 1'b0;
    waited = 0;
    while (waited < 4 * int'(CFG.poll_interval) + 2000 && vif.ring_full !== 1'b0) begin
      @(posedge vif.clk_i);
      waited++;
    end
    if (vif.ring_full !== 1'b0) $fatal(1, "tb_writer: ring_full_o high after slots were released");
    wait_exposed(exposed + 1, 4 * BLOCK_CYCLES);
    flush();
    $display(
        "tb_writer: ring_full_flag: ring_full_o high in all %0d cycles of the wait (%0d consumer-index reads), low %0d cycles after the release",
        window, consumer.consumer_reads.size() - reads, waited);
  endtask

  // Stream mode for a count: exactly that many blocks, one word per cycle, then nothing.
  task test_stream_count();
    int unsigned exposed;
    sram.set_grant(100, 1);
    check_rate = 1'b1;
    stream(3);
    wait_exposed(3, 8000);
    wait_cycles(3000);
    if (consumer.exposed != 3 || vif.streaming !== 1'b0) begin
      $fatal(1, "tb_writer: stream of 3 exposed %0d blocks, streaming %b", consumer.exposed,
             vif.streaming);
    end
    check_rate = 1'b0;
    // A second stream restarts the counter, under random grant; then events again.
    sram.set_grant(70, 6);
    stream(2);
    wait_exposed(5, 12000);
    wait_cycles(3000);
    exposed = consumer.exposed;
    if (exposed != 5) $fatal(1, "tb_writer: second stream exposed %0d blocks", exposed - 3);
    run_sources(300, 2000);
    run_sources(60, 2000);
    flush();
  endtask

  // Stream until stop: the flush completes the stream block in progress and ends the stream.
  task test_stream_stop();
    sram.set_grant(80, 4);
    stream(0);
    wait_exposed(2, 8000);
    wait_cycles(600);
    flush(0);
    if (consumer.exposed != 3)
      $fatal(1, "tb_writer: stream stopped after %0d blocks, expected 3", consumer.exposed);
    cbm_dpi_stream_stop(model);
    wait_cycles(3000);
    if (consumer.exposed != 3) $fatal(1, "tb_writer: stream went on after its stop");
    run_sources(300, 1000);
    flush();
  endtask

  // Stop with a partial block: padded, flagged and exposed; a stop with nothing open exposes
  // nothing.
  task test_stop_partial();
    int unsigned exposed;
    sram.set_grant(75, 5);
    run_sources(300, 400);
    flush();
    if (consumer.exposed != 1 || padded_blocks != 1)
      $fatal(1, "tb_writer: partial block not exposed");
    exposed = consumer.exposed;
    flush();
    wait_cycles(2000);
    if (consumer.exposed != exposed)
      $fatal(1, "tb_writer: a flush with nothing open exposed a block");
    run_sources(400, 5000);
    // A slower spell lets staging drain, so the last drops reach a block header.
    run_sources(100, 3000);
    flush();
    if (padded_blocks != 2 + timeout_blocks) begin
      $fatal(1, "tb_writer: %0d padded blocks, expected 2 and %0d by timeout", padded_blocks,
             timeout_blocks);
    end
  endtask

  // Sparse records: each block closes by the flush timeout with the records of its window.
  task test_flush_timeout();
    // Four records fall in each timeout window, none near its end.
    int unsigned spacing = int'(CFG.flush_timeout) * 4 / 15;
    sram.set_grant(100, 1);
    timeout_exact = 1'b1;
    for (int index = 0; index < 12; index++) begin
      // One record, then a quiet spell.
      single_dp = index % NDP;
      wait_cycles(spacing * SLOTS);
    end
    wait_cycles(int'(CFG.flush_timeout) * SLOTS + 2000);
    if (timeout_blocks != 3)
      $fatal(1, "tb_writer: %0d blocks closed by timeout, expected 3", timeout_blocks);
    flush();
  endtask

  // Emission order across the four datapaths (period, then channel), simultaneous records on
  // all slots of all datapaths, and bursts that overflow merge FIFOs.
  task test_merge_order();
    merge_mode = 1'b1;
    sram.set_grant(100, 1);
    per_slot = 1'b1;
    for (int round = 0; round < 6; round++) begin
      // A round stays shorter than the flush timeout: its flush closes its block.
      run_sources(40 + rand32() % 80, 300);
      simul_periods = 1;
      wait_cycles(8);
      run_sources(40, 150);
      burst_mask = NDP'(3) << (2 * (round % 2));
      // Long enough to overflow the merge FIFOs, short enough that the gap-flagged records
      // fit the gap FIFO, so that every drop is a merge FIFO drop.
      burst_periods = 3 + rand32() % 2;
      wait_cycles(40);
      run_sources(30, 300);
      flush();
    end
    if (missing == 0) $fatal(1, "tb_writer: no merge FIFO drop");
    $display("tb_writer: merge_order: %0d records dropped at the merge FIFOs", missing);
  endtask

  // Every slot of every datapath for many periods: merge FIFOs, the period queue and the gap
  // FIFO overflow; order, whole-record drops and the total drop count still hold.
  task test_merge_stress();
    loose_gaps = 1'b1;
    sram.set_grant(90, 3);
    per_slot = 1'b1;
    for (int round = 0; round < 4; round++) begin
      run_sources(60, 300);
      simul_periods = 10 + rand32() % 30;
      wait_cycles(200);
      run_sources(60, 1500);
    end
    flush();
    if (missing == 0) $fatal(1, "tb_writer: no drop under merge stress");
    $display("tb_writer: merge_stress: %0d records dropped", missing);
  endtask

  // Reset in operation, in the middle of blocks and streams; each time the block numbering
  // restarts and the next blocks are whole and correct.
  task test_reset();
    sram.set_read_latency(1, 4);
    for (int round = 0; round < 4; round++) begin
      sram.set_grant(60 + rand32() % 41, 1 + rand32() % 8);
      cmd_master.enable = 1'b1;
      if (round == 2) begin
        sources_on = 1'b0;
        stream(0);
      end else begin
        run_sources(200 + rand32() % 200, 0);
      end
      wait_cycles(1500 + rand32() % 2500);
      apply_reset(1 + rand32() % 10);
      cmd_master.enable = 1'b0;
    end
    sram.set_grant(80, 4);
    run_sources(300, 3000);
    run_sources(60, 3000);
    flush();
    if (blocks_checked < 3) $fatal(1, "tb_writer: only %0d blocks checked", blocks_checked);
  endtask

  // Span limit: a block whose first record is BLOCK_SPAN_LIMIT periods old closes, padded,
  // once the time base gets there, and not before. The bench's time base jumps to three
  // periods short of the limit.
  task test_span_limit();
    longint unsigned first_ts;
    longint unsigned reach_cycle;
    sram.set_grant(100, 1);
    ts_lag_max = 0;
    for (int index = 0; index < 5; index++) begin
      single_dp = index % NDP;
      wait_cycles(40);
    end
    wait_cycles(100);
    if (staged.size() != 5 || consumer.exposed != 0) $fatal(1, "tb_writer: span block not open");
    first_ts = staged[0].ts_full;
    span_close = 1'b1;
    ts_set_value = first_ts + longint'(BLOCK_SPAN_LIMIT) - 3;
    ts_set_pending = 1'b1;
    wait_cycles(2000);
    if (span_blocks != 1 || consumer.exposed != 1) begin
      $fatal(1, "tb_writer: %0d blocks closed by the span limit, %0d exposed", span_blocks,
             consumer.exposed);
    end
    reach_cycle = 0;
    foreach (ts_hist[index]) begin
      if (ts_hist[index] >= first_ts + longint'(BLOCK_SPAN_LIMIT)) begin
        reach_cycle = hist_base + index;
        break;
      end
    end
    if (reach_cycle == 0 || span_pad_cycle < reach_cycle || span_pad_cycle > reach_cycle + 16) begin
      $fatal(1,
             "tb_writer: span close padded from cycle %0d; the time base reached the limit at %0d",
             span_pad_cycle, reach_cycle);
    end
    $display("tb_writer: span_limit: limit reached at cycle %0d, padding from cycle %0d",
             reach_cycle, span_pad_cycle);
    run_sources(300, 2000);
    flush();
  endtask

  // Endless stream with the consumer holding: the ring fills and the writer polls the consumer
  // index. A flush then, timed over the poll period (while the writer waits, and around a
  // consumer-index read), ends the stream without another block and without waiting for a
  // slot: flush done while the ring is still full, nothing written, no block after the
  // release; the next stream starts again from counter 0.
  task test_stream_flush_full();
    localparam int unsigned ROUNDS = 7;
    localparam int unsigned READ_LATENCY_MAX = 4;
    // The stream ends at once, without waiting for another poll: a consumer-index read
    // already issued is answered first, then a few cycles to leave the ring check.
    localparam int unsigned DONE_LIMIT = READ_LATENCY_MAX + 8;
    int unsigned interval = int'(CFG.poll_interval);
    // Flush offsets from a consumer-index read's grant: well inside the wait, and around the
    // next read.
    int unsigned offsets[ROUNDS] = '{
        3,
        interval / 2,
        interval - 1,
        interval,
        interval + 1,
        interval + 2,
        interval + 3
    };
    int unsigned during_read = 0;
    int unsigned while_waiting = 0;
    longint unsigned max_latency = 0;
    int unsigned base;
    sram.set_grant(100, 1);
    sram.set_read_latency(1, READ_LATENCY_MAX);
    for (int unsigned round = 0; round < ROUNDS; round++) begin
      int unsigned reads;
      int unsigned exposed;
      int unsigned reads_after;
      longint unsigned last_read;
      longint unsigned flush_cycle;
      longint unsigned writes;
      longint unsigned latency;
      consumer.hold = 1'b1;
      stream(0);
      wait_cycles(2);
      if (vif.streaming !== 1'b1)
        $fatal(1, "tb_writer: cycle %0d: streaming_o low in a stream", cycle);
      wait_ring_full((int'(CFG.ring_blocks) + 2) * BLOCK_CYCLES * 2);
      // Two consumer-index reads with the ring full: the writer is polling.
      reads = consumer.consumer_reads.size();
      for (
          int unsigned waited = 0;
          waited < 3 * interval + 200 && consumer.consumer_reads.size() < reads + 2;
          waited++
      ) begin
        @(posedge vif.clk_i);
      end
      if (consumer.consumer_reads.size() < reads + 2) begin
        $fatal(1, "tb_writer: cycle %0d: no consumer-index poll with the ring full", cycle);
      end
      if (vif.ring_full !== 1'b1) $fatal(1, "tb_writer: ring_full_o low with the ring full");
      last_read   = consumer.consumer_reads[$];
      flush_cycle = last_read + longint'(offsets[round]);
      if (flush_cycle <= cycle + 1) begin
        $fatal(1, "tb_writer: cycle %0d: flush for cycle %0d scheduled too late", cycle,
               flush_cycle);
      end
      exposed = consumer.exposed;
      writes  = sram.write_count;
      // Every block of this stream is exposed; the model expects no other.
      cbm_dpi_stream_stop(model);
      stream_flush_cycle = flush_cycle;
      flush_at = flush_cycle;
      while (flush_at != 0) @(posedge vif.clk_i);
      for (int unsigned waited = 0; waited < DONE_LIMIT && flush_pending; waited++) begin
        @(posedge vif.clk_i);
      end
      if (flush_pending) begin
        $fatal(
            1,
            "tb_writer: cycle %0d: flush of cycle %0d not done at once with the ring full (the stream waits for a poll or a slot)",
            cycle, flush_cycle);
      end
      latency = flush_done_cycle - flush_cycle;
      if (latency > max_latency) max_latency = latency;
      reads_after = 0;
      foreach (consumer.consumer_reads[index]) begin
        if (consumer.consumer_reads[index] >= flush_cycle) reads_after++;
      end
      if (reads_after != 0) during_read++;
      else while_waiting++;
      wait_cycles(200);
      if (consumer.exposed != exposed || sram.write_count != writes) begin
        $fatal(1, "tb_writer: cycle %0d: %0d blocks exposed, %0d words written after the flush",
               cycle, consumer.exposed - exposed, sram.write_count - writes);
      end
      if (consumer.unexposed_words() != 0) begin
        $fatal(1, "tb_writer: cycle %0d: %0d ring words written outside exposed blocks", cycle,
               consumer.unexposed_words());
      end
      consumer.final_check();
      if (vif.streaming !== 1'b0) $fatal(1, "tb_writer: cycle %0d: still streaming", cycle);
      $display(
          "tb_writer: stream_flush_full: round %0d: flush %0d cycles after a consumer-index read, done %0d cycles later, %0d reads after it",
          round, offsets[round], latency, reads_after);
      // The consumer releases every slot: the stream has ended, no block follows.
      consumer.hold = 1'b0;
      for (
          int unsigned waited = 0; waited < 4000 && consumer.consumed != consumer.exposed; waited++
      ) begin
        @(posedge vif.clk_i);
      end
      if (consumer.consumed != consumer.exposed) $fatal(1, "tb_writer: slots not released");
      wait_cycles(2 * BLOCK_CYCLES);
      if (consumer.exposed != exposed || sram.write_count != writes || vif.streaming !== 1'b0) begin
        $fatal(1, "tb_writer: cycle %0d: the stream went on after its flush once slots were free",
               cycle);
      end
      stream_flush_cycle = 0;
    end
    // A counted stream after the flushed ones: again from counter 0, exactly its blocks.
    base = consumer.exposed;
    check_rate = 1'b1;
    stream(2);
    wait_exposed(base + 2, 3 * BLOCK_CYCLES);
    wait_cycles(2 * BLOCK_CYCLES);
    check_rate = 1'b0;
    if (consumer.exposed != base + 2 || vif.streaming !== 1'b0) begin
      $fatal(1, "tb_writer: stream of 2 after the flushes exposed %0d blocks, streaming %b",
             consumer.exposed - base, vif.streaming);
    end
    if (flush_dones != ROUNDS || during_read == 0 || while_waiting == 0) begin
      $fatal(1, "tb_writer: %0d flushes done of %0d; %0d met a consumer-index read, %0d the wait",
             flush_dones, ROUNDS, during_read, while_waiting);
    end
    $display(
        "tb_writer: stream_flush_full: %0d flushes with the ring full (%0d around a read, %0d in the wait), done at most %0d cycles after the request, %0d stream blocks checked",
        ROUNDS, during_read, while_waiting, max_latency, stream_blocks);
  endtask

  // Endless stream, grant always high: flushes timed to the cycle around the producer-index
  // grant of stream block k (k = 0..2), derived from the block's first payload grant at one
  // word per cycle, and around the cycle the next block would begin (the gap between blocks
  // is measured on a first stream). Every block whose first payload word was loaded into the
  // request register in or before the flush's cycle is completed; no block begun later
  // (check_stream); the stream ends, flush done pulses, nothing is written after it; each
  // case starts a new stream from counter 0.
  task test_stream_flush_gap();
    localparam int unsigned PASSES = 2;
    localparam int unsigned BLOCK_SPREAD = 3;
    localparam int unsigned QUIET_CYCLES = 400;
    localparam int unsigned MEASURED = 4;
    int unsigned cases = 0;
    int unsigned completed = 0;
    int unsigned ended = 0;
    int offsets[$];
    longint unsigned gap;
    int unsigned stream_start;
    sram.set_grant(100, 1);
    check_rate   = 1'b1;
    // Gap from a block's producer-index grant to the next block's first word, on a stream
    // flushed in the middle of a block (that block completes, none follows).
    stream_start = stream_load_log.size();
    stream(0);
    wait_exposed(MEASURED, (MEASURED + 1) * (BLOCK_CYCLES + 64));
    gap = 0;
    for (int unsigned index = stream_start + 1; index < stream_load_log.size(); index++) begin
      longint unsigned this_gap = stream_load_log[index] - stream_expose_log[index-1];
      if (gap == 0 || this_gap < gap) gap = this_gap;
    end
    wait_cycles(BLOCK_CYCLES / 2);
    stream_flush_cycle = cycle + 2;
    flush_at = stream_flush_cycle;
    while (flush_at != 0) @(posedge vif.clk_i);
    flush_wait();
    cbm_dpi_stream_stop(model);
    stream_flush_cycle = 0;
    if (consumer.exposed != MEASURED + 1) begin
      $fatal(1, "tb_writer: flush in the middle of block %0d: %0d blocks exposed", MEASURED,
             consumer.exposed);
    end
    // Offsets from the producer-index grant: the grant's neighbourhood and that of the next
    // block's first word.
    for (int offset = -3; offset <= 3; offset++) offsets.push_back(offset);
    for (int offset = int'(gap) - 3; offset <= int'(gap) + 2; offset++) begin
      if (offset > 3) offsets.push_back(offset);
    end
    $display("tb_writer: stream_flush_gap: next block's first word %0d cycles after the grant",
             gap);
    for (int unsigned pass = 0; pass < PASSES; pass++) begin
      foreach (offsets[offset_index]) begin
        int offset = offsets[offset_index];
        int unsigned flush_block = (offset_index + pass) % BLOCK_SPREAD;
        int unsigned base = consumer.exposed;
        int unsigned blocks;
        longint unsigned since;
        longint unsigned first_grant;
        longint unsigned grant_cycle;
        longint unsigned flush_cycle;
        longint unsigned writes;
        int unsigned stream_before = stream_blocks;
        since = cycle;
        stream(0);
        wait_cycles(2);
        if (vif.streaming !== 1'b1) begin
          $fatal(1, "tb_writer: cycle %0d: streaming_o low in a stream", cycle);
        end
        if (flush_block > 0) begin
          wait_exposed(base + flush_block, (flush_block + 1) * BLOCK_CYCLES + 200);
          since = stream_exposed_cycle;
        end
        wait_first_payload(base + flush_block, since, first_grant);
        // One word per cycle from the first payload word to the producer-index write.
        grant_cycle = first_grant + BLOCK_CYCLES - 1;
        flush_cycle = longint'(longint'(grant_cycle) + offset);
        stream_flush_cycle = flush_cycle;
        flush_at = flush_cycle;
        while (flush_at != 0) @(posedge vif.clk_i);
        flush_wait();
        cbm_dpi_stream_stop(model);
        writes = sram.write_count;
        wait_cycles(QUIET_CYCLES);
        if (sram.write_count != writes || vif.streaming !== 1'b0) begin
          $fatal(1, "tb_writer: cycle %0d: %0d words written after the flush, streaming %b", cycle,
                 sram.write_count - writes, vif.streaming);
        end
        blocks = consumer.exposed - base;
        if (blocks < flush_block + 1) begin
          $fatal(1, "tb_writer: flush in cycle %0d: stream block %0d, in progress, not completed",
                 flush_cycle, flush_block);
        end
        if (stream_blocks - stream_before != blocks) begin
          $fatal(1, "tb_writer: %0d blocks exposed in a stream, %0d of them stream blocks", blocks,
                 stream_blocks - stream_before);
        end
        if (blocks == flush_block + 2) completed++;
        else ended++;
        $display(
            "tb_writer: stream_flush_gap: flush at grant%s%0d of block %0d (cycle %0d): %0d blocks, last one's first word loaded in cycle %0d (%0d from the flush), flush done in cycle %0d",
            offset < 0 ? "" : "+", offset, flush_block, flush_cycle, blocks, stream_first_load,
            longint'(stream_first_load) - longint'(flush_cycle), flush_done_cycle);
        stream_flush_cycle = 0;
        cases++;
      end
    end
    check_rate = 1'b0;
    if (late_stream_blocks != 0) begin
      $fatal(1, "tb_writer: %0d of %0d flushes were followed by a stream block begun after them",
             late_stream_blocks, cases);
    end
    if (cases != PASSES * offsets.size() || flush_dones != cases + 1) begin
      $fatal(1, "tb_writer: %0d flushes done in %0d cases", flush_dones, cases);
    end
    if (completed == 0 || ended == 0) begin
      $fatal(
          1,
          "tb_writer: the sweep did not reach both sides: %0d cases completed the next block, %0d ended before it",
          completed, ended);
    end
    $display(
        "tb_writer: stream_flush_gap: %0d flushes, %0d completed the next block, %0d ended the stream before it, %0d stream blocks checked",
        cases, completed, ended, stream_blocks);
  endtask

  // Record age (Record path, record feed): grant is withheld while records wait in staging, the
  // first two with their maximum at emission (they open a block), the rest with it LAG periods
  // before emission, one per period; the bench's time base then jumps forward so that the
  // staging head is past RECORD_AGE_LIMIT and the open block is still 100 periods short of its
  // span limit. While grant stays withheld, the feed drops the staging head
  // each time its age reaches the limit; when grant returns, the next record passes just under
  // the limit, and the rest after it. Every rebuilt timestamp and T_H exact, the drops counted
  // per cycle, carried by the next passing record and flagged; the block closes by the span
  // limit.
  task test_record_age();
    localparam int unsigned WAITING = 100;
    // The writer's open record and the feed's two-record output buffer: checked before the
    // jump, so young; the next record is the staging head at the jump.
    localparam int unsigned YOUNG = 2;
    // The head at the jump is 20 periods past the limit; the drops then follow at one record
    // per two cycles (half a period) while each next record is one period younger, so about
    // 40 drop at once and then one per period as each reaches the limit.
    localparam int unsigned WITHHELD = 50;
    localparam int unsigned SPAN_MARGIN = 100;
    localparam int unsigned LAG = SPAN_MARGIN + 22;
    longint unsigned first_ts;
    int unsigned passed_before;
    sram.set_grant(100, 1);
    ts_lag_min = 5;
    ts_lag_max = 5;
    run_sources(300, 800);
    flush();
    sram.withhold_until = 1'b1;
    for (int unsigned index = 0; index < WAITING; index++) begin
      ts_lag_min = (index < YOUNG) ? 0 : LAG;
      ts_lag_max = ts_lag_min;
      single_dp  = index % NDP;
      wait_cycles(SLOTS);
    end
    wait_cycles(4 * SLOTS);
    if (staged.size() != WAITING) begin
      $fatal(1, "tb_writer: %0d records written to staging of %0d", staged.size(), WAITING);
    end
    first_ts = staged[0].ts_full;
    passed_before = passed_under_limit;
    ts_set_value = first_ts + longint'(BLOCK_SPAN_LIMIT) - SPAN_MARGIN;
    ts_set_pending = 1'b1;
    wait_cycles(WITHHELD * SLOTS);
    sram.withhold_until = 1'b0;
    wait_cycles(SLOTS * SPAN_MARGIN + 2000);
    ts_lag_min = 0;
    ts_lag_max = 40;
    flush();
    run_sources(300, 2000);
    flush();
    $display(
        "tb_writer: record_age: of %0d waiting records %0d dropped too old (%0d at the limit exactly), %0d passed at age limit - 1 or - 2",
        WAITING, feed_drops, aged_at_limit, passed_under_limit - passed_before);
    if (feed_drops < WAITING / 3 || aged_at_limit < WITHHELD / 4 ||
        passed_under_limit == passed_before) begin
      $fatal(1,
             "tb_writer: %0d records dropped too old (%0d at the limit), %0d passed just under it",
             feed_drops, aged_at_limit, passed_under_limit - passed_before);
    end
    if (span_blocks == 0) $fatal(1, "tb_writer: no block closed by the span limit");
    if (feed_drops + status_drops != record_drops || feed_drops >= WAITING - YOUNG) begin
      $fatal(1, "tb_writer: %0d of %0d waiting records dropped too old", feed_drops, WAITING);
    end
  endtask

  // Record age with staging-full drops (Record path, record feed, drops and gaps): grant is
  // withheld until staging has overflowed; a first time-base jump ages every staged record, so
  // the feed drops them and staging takes new records again, the first with the gap flag and
  // the staging-full count; a second jump ages those too. When grant returns, the first record
  // that passes carries every drop: the aged records, and the gap counts they carried.
  task test_record_age_gap();
    longint unsigned drops_before;
    sram.withhold_until = 1'b1;
    run_sources(1000, 1000 + 4 * int'(CFG.staging_depth) / NDP);
    sources_on = 1'b0;
    wait_cycles(200);
    drops_before = status_drops;
    if (drops_before < 100) $fatal(1, "tb_writer: staging did not overflow");
    ts_set_value   = ts_cur + longint'(RECORD_AGE_LIMIT) - 20;
    ts_set_pending = 1'b1;
    wait_cycles(4 * int'(CFG.staging_depth) + 200);
    if (feed_drops < int'(CFG.staging_depth) - 8) begin
      $fatal(1, "tb_writer: %0d staged records dropped too old after the first jump", feed_drops);
    end
    // New records take the freed room; the first carries the staging-full count.
    run_sources(250, 80 * SLOTS);
    sources_on = 1'b0;
    wait_cycles(100);
    ts_set_value   = ts_cur + longint'(RECORD_AGE_LIMIT) + 10;
    ts_set_pending = 1'b1;
    wait_cycles(400);
    sram.withhold_until = 1'b0;
    wait_cycles(3 * BLOCK_CYCLES);
    run_sources(200, 3000);
    flush();
    if (aged_gap_records == 0) $fatal(1, "tb_writer: no gap-flagged record dropped too old");
    $display(
        "tb_writer: record_age_gap: %0d staging-full drops, %0d records dropped too old (%0d of them gap-flagged), %0d drops in the headers",
        status_drops, feed_drops, aged_gap_records, header_drops);
  endtask

  // Bursts of one record on every channel in one sample period, through merge, staging, feed
  // and writer with grant always high (Record path, record rate): isolated, none is dropped;
  // repeated every NDP + 1 periods (merge FIFO depth 4) or NDP periods (depth 8) while staging
  // has room, none is dropped. Then the shortest repetition period without a merge drop is
  // measured and printed against the specification's.
  task test_merge_burst();
    int unsigned spec_period = (int'(CFG.merge_fifo_depth) == 4) ? NDP + 1 : NDP;
    // Few enough bursts that staging never fills, whatever the period.
    int unsigned bursts = int'(CFG.staging_depth) / int'(CFG.channels) / 2;
    int unsigned measured = 0;
    longint unsigned drops_before;
    longint unsigned emitted_before;
    merge_mode = 1'b1;
    sram.set_grant(100, 1);
    // No random records: only the bursts.
    rec_permille = 0;
    sources_on   = 1'b1;
    for (int index = 0; index < 40; index++) begin
      simul_periods = 1;
      wait_cycles(SLOTS * (12 + rand32() % 20));
    end
    flush();
    if (emitted != 40 * int'(CFG.channels) || accepted != emitted) begin
      $fatal(1, "tb_writer: isolated bursts: %0d records emitted, %0d written to staging", emitted,
             accepted);
    end
    if (status_drops != 0 || missing != 0) begin
      $fatal(1, "tb_writer: %0d records dropped in isolated bursts on all %0d channels",
             status_drops, CFG.channels);
    end
    $display(
        "tb_writer: merge_burst: 40 isolated periods with a record on all %0d channels: no drop",
        CFG.channels);
    for (int unsigned period = 1; period <= spec_period + 1; period++) begin
      // Below the specification's period the merge FIFOs and the gap FIFO overflow together:
      // gap flags are taken as written, drop counts checked in total.
      loose_gaps = period < spec_period;
      drops_before = status_drops;
      emitted_before = emitted;
      period_count = 0;
      simul_every = period;
      simul_bursts = bursts;
      rec_permille = 0;
      sources_on = 1'b1;
      wait_cycles(SLOTS * period * (bursts + 2) + 200);
      flush();
      if (emitted - emitted_before != bursts * int'(CFG.channels)) begin
        $fatal(1, "tb_writer: %0d records emitted in %0d bursts", emitted - emitted_before, bursts);
      end
      $display(
          "tb_writer: merge_burst: a record on all %0d channels every %0d periods, %0d times: %0d dropped",
          CFG.channels, period, bursts, status_drops - drops_before);
      if (status_drops == drops_before && measured == 0) measured = period;
      if (period >= spec_period && status_drops != drops_before) begin
        $fatal(
            1,
            "tb_writer: %0d records dropped with a full period every %0d periods (specification: none at %0d or more)",
            status_drops - drops_before, period, spec_period);
      end
    end
    $display(
        "tb_writer: merge_burst: shortest repetition without a drop %0d periods (specification: %0d at merge FIFO depth %0d, %0d datapaths)",
        measured, spec_period, CFG.merge_fifo_depth, NDP);
  endtask

  // Drop counts saturate at 16 bits on their way to a header (the merge's pending gap count, the
  // gap FIFO, the feed's rec_drops): grant withheld while every datapath emits a record in every
  // period (a rate the merge passes, so every drop is a staging-full drop, in stream order),
  // until more than 65535 records are dropped in one run; then the sources stop and grant
  // returns. The next record written to staging carries 65535, and so does its block's header.
  task test_drop_saturate();
    localparam int unsigned TARGET_DROPS = 70_000;
    sram.withhold_until = 1'b1;
    run_sources(1000, SLOTS * TARGET_DROPS / NDP + 2000);
    sources_on = 1'b0;
    wait_cycles(200);
    if (status_drops < TARGET_DROPS) begin
      $fatal(1, "tb_writer: only %0d records dropped with grant withheld", status_drops);
    end
    sram.withhold_until = 1'b0;
    wait_cycles(2 * BLOCK_CYCLES + 2 * int'(CFG.staging_depth));
    run_sources(100, 2000);
    flush();
    if (saturation_loss == 0) $fatal(1, "tb_writer: no drop count saturated");
    if (header_drops != DROPS_MAX) begin
      $fatal(1, "tb_writer: %0d drops in the headers after %0d dropped in one run, expected %0d",
             header_drops, status_drops, DROPS_MAX);
    end
    $display(
        "tb_writer: drop_saturate: %0d records dropped in one run, %0d in the block headers (%0d beyond the 16-bit counts)",
        status_drops, header_drops, saturation_loss);
  endtask

  // Staging absorbs bursts above the writer's rate (Record path, record rate): a record on every
  // channel every NDP + 1 periods (which the merge passes at either depth), r = channels /
  // (NDP + 1) records per period, fills staging at r - 1.975 per period; the specification puts
  // the first drop about S / (r - 1.975) periods on. The burst of the first drop is printed
  // against that figure; no drop may come before 90% of it.
  task test_staging_burst();
    int unsigned period = NDP + 1;
    real growth = real'(CFG.channels) - 1.975 * real'(period);
    real predicted = real'(CFG.staging_depth) / growth;
    int unsigned first_drop = 0;
    longint unsigned start_period;
    if (growth <= 0.0) $fatal(1, "tb_writer: staging_burst needs bursts above the writer's rate");
    loose_gaps = 1'b1;
    sram.set_grant(100, 1);
    rec_permille = 0;
    sources_on   = 1'b1;
    period_count = 0;
    simul_every  = period;
    simul_bursts = 2 * int'(predicted) + 20;
    start_period = period_count;
    for (
        int unsigned waited = 0; waited < SLOTS * period * simul_bursts && first_drop == 0; waited++
    ) begin
      @(posedge vif.clk_i);
      if (status_drops != 0) first_drop = int'((period_count - start_period) / period);
    end
    simul_bursts = 0;
    flush();
    if (first_drop == 0) $fatal(1, "tb_writer: staging never overflowed");
    $display(
        "tb_writer: staging_burst: a record on all %0d channels every %0d periods (%0.2f records per period): first drop in burst %0d, specification about %0.1f (%0d records of staging / %0.3f per burst)",
        CFG.channels, period, real'(CFG.channels) / real'(period), first_drop, predicted,
        CFG.staging_depth, growth);
    if (real'(first_drop) < 0.9 * predicted) begin
      $fatal(1, "tb_writer: staging overflowed in burst %0d, the specification expects about %0.1f",
             first_drop, predicted);
    end
  endtask

  // Long-run rate with grant always high (Record path, record rate): two records per period,
  // above the writer's rate, keep staging from running dry; from one block's first payload word
  // to the next block's takes at most 1029 cycles for 508 records, and 5 + L more (L the read
  // latency, 1 here) when a consumer-index read comes between (the cached index shows the ring
  // full). The average, printed as the long-run rate, is held to 1029 + (5 + L) /
  // (ring_blocks - 1) cycles, the figure for a consumer that keeps up. Then 1.95
  // records per period, below the writer's rate, for 48 blocks without a drop.
  task test_rate_long();
    localparam int unsigned SPEC_BLOCK_PERIOD = 1029;
    localparam int unsigned READ_LATENCY = 1;
    localparam int unsigned SPEC_READ_COST = 5 + READ_LATENCY;
    real spec_average = real'(SPEC_BLOCK_PERIOD) + ((CFG.ring_blocks == 1) ? real'(SPEC_READ_COST) :
        real'(SPEC_READ_COST) / real'(int'(CFG.ring_blocks) - 1));
    // Blocks measured: at two records per period staging fills at the difference from the
    // writer's rate (0.025 per period at the specification's), in 2 / 0.025 * S / 1029 blocks.
    int unsigned measured_blocks = (int'(CFG.staging_depth) / 8 < 24) ?
        int'(CFG.staging_depth) / 8 : 24;
    int unsigned first;
    int unsigned read_blocks = 0;
    longint unsigned longest = 0;
    longint unsigned shortest = 0;
    longint unsigned total = 0;
    longint unsigned start_cycle;
    longint unsigned start_emitted;
    longint unsigned drops_before;
    real rate;
    sram.set_grant(100, 1);
    sram.set_read_latency(READ_LATENCY, READ_LATENCY);
    if (NDP < 2) $fatal(1, "tb_writer: rate_long needs two datapaths");
    dp_mask = NDP'(3);
    first = blocks_checked;
    rec_permille = 1000;
    sources_on = 1'b1;
    wait_exposed(first + measured_blocks + 3, (measured_blocks + 4) * 1200);
    // Blocks 2 on: staging holds records at every block start.
    for (int unsigned index = first + 3; index < first + measured_blocks + 3; index++) begin
      longint unsigned period = first_payload_log[index] - first_payload_log[index-1];
      bit polled = 1'b0;
      foreach (consumer.consumer_reads[read]) begin
        if (consumer.consumer_reads[read] > exposed_log[index-1] &&
            consumer.consumer_reads[read] < first_payload_log[index])
          polled = 1'b1;
      end
      if (block_start_level[index] == 0) begin
        $fatal(1, "tb_writer: staging ran dry before block %0d", index);
      end
      total += period;
      if (polled) begin
        read_blocks++;
        if (period > SPEC_BLOCK_PERIOD + SPEC_READ_COST) begin
          $fatal(
              1,
              "tb_writer: block %0d: %0d cycles after the previous one with a consumer-index read between, specification %0d",
              index, period, SPEC_BLOCK_PERIOD + SPEC_READ_COST);
        end
        continue;
      end
      if (longest == 0 || period > longest) longest = period;
      if (shortest == 0 || period < shortest) shortest = period;
    end
    if (longest == 0) $fatal(1, "tb_writer: no block period measured");
    $display(
        "tb_writer: rate_long: writer saturated: 508 records per %0d..%0d cycles between blocks without a consumer-index read (specification: 508 per %0d cycles, %0.3f records per sample period)",
        shortest, longest, SPEC_BLOCK_PERIOD, 508.0 * 4.0 / real'(SPEC_BLOCK_PERIOD));
    $display(
        "tb_writer: rate_long: long-run over %0d blocks (%0d after a consumer-index read, each at most %0d cycles): %0.2f cycles per block, %0.4f records per sample period, %0.1f M records/s (specification with %0d-block ring: %0.2f cycles, %0.4f records per period)",
        measured_blocks, read_blocks, SPEC_BLOCK_PERIOD + SPEC_READ_COST,
        real'(total) / real'(measured_blocks), 508.0 * 4.0 * real'(measured_blocks) / real'(total),
        508.0 * 400.0 * real'(measured_blocks) / real'(total), CFG.ring_blocks, spec_average,
        508.0 * 4.0 / spec_average);
    if (longest > SPEC_BLOCK_PERIOD) begin
      $fatal(1, "tb_writer: block period %0d cycles, above the specification's %0d", longest,
             SPEC_BLOCK_PERIOD);
    end
    if (real'(total) / real'(measured_blocks) > spec_average) begin
      $fatal(1, "tb_writer: long-run %0.2f cycles per block, above the specification's %0.2f",
             real'(total) / real'(measured_blocks), spec_average);
    end
    $display("tb_writer: rate_long: %0d records dropped at two records per period", status_drops);
    flush();
    drops_before = status_drops;
    // Just below the writer's rate: 39 records per 20 periods.
    skip_every = 20;
    start_cycle = cycle;
    start_emitted = emitted;
    first = blocks_checked;
    rec_permille = 1000;
    sources_on = 1'b1;
    wait_exposed(consumer.exposed + 48, 48 * 1200);
    rate = real'(emitted - start_emitted) * 4.0 / real'(cycle - start_cycle);
    sources_on = 1'b0;
    skip_every = 0;
    dp_mask = '1;
    flush();
    if (status_drops != drops_before) begin
      $fatal(1, "tb_writer: %0d records dropped at %0.3f records per period",
             status_drops - drops_before, rate);
    end
    $display(
        "tb_writer: rate_long: %0.3f records per sample period (%0.1f M records/s) for %0d blocks: no drop, at most %0d records written and not yet in an exposed block",
        rate, rate * 100.0, blocks_checked - first, max_staged);
  endtask

  // A ring of any size: a counted stream of exactly ring_blocks blocks fills it with the
  // consumer holding; records then wait in staging and drop while the writer polls, and no
  // block is exposed beyond the ring. After a partial release the slot index wraps (block
  // ring_blocks goes to slot 0) and a second stream fills the ring again across the wrap.
  task test_ring_wrap();
    int unsigned ring = int'(CFG.ring_blocks);
    int unsigned released;
    int unsigned second;
    int unsigned base;
    int unsigned polls;
    longint unsigned drops_before;
    sram.set_grant(100, 1);
    sram.set_read_latency(1, 3);
    consumer.hold = 1'b1;
    check_rate = 1'b1;
    stream(ring);
    wait_exposed(ring, ring * (BLOCK_CYCLES + 64) + 1000);
    check_rate = 1'b0;
    wait_cycles(200);
    if (vif.streaming !== 1'b0 || consumer.exposed != ring) begin
      $fatal(1, "tb_writer: stream of %0d blocks: %0d exposed, streaming %b", ring,
             consumer.exposed, vif.streaming);
    end
    // Ring full with records arriving: staging fills and drops.
    drops_before = status_drops;
    run_sources(450, 3 * int'(CFG.staging_depth) + 4 * int'(CFG.poll_interval) + 2000);
    sources_on = 1'b0;
    if (vif.ring_full !== 1'b1) $fatal(1, "tb_writer: ring_full_o low with the ring full");
    if (consumer.exposed != ring) $fatal(1, "tb_writer: ring overrun");
    if (status_drops == drops_before) $fatal(1, "tb_writer: no drop with the ring full");
    polls = check_polls();
    if (polls < 3) $fatal(1, "tb_writer: only %0d polls at the poll interval", polls);
    // Release a little more than half the ring; the staged records take the first free slots,
    // from slot 0 on.
    consumer.delay_min = 0;
    consumer.delay_max = 0;
    consumer.hold = 1'b0;
    released = ring / 2 + 1;
    for (
        int unsigned waited = 0; waited < 20 * ring && consumer.consumed < released; waited++
    ) begin
      @(posedge vif.clk_i);
    end
    consumer.hold = 1'b1;
    // The staged records go out, the last block padded by a flush, before the stream.
    flush();
    // A second stream fills the remaining slots and two more: the writer waits for them.
    base   = consumer.exposed;
    second = ring - (consumer.exposed - consumer.consumed) + 2;
    stream(second);
    wait_ring_full(second * (BLOCK_CYCLES + 64) + 4000);
    wait_cycles(3 * int'(CFG.poll_interval) + 100);
    if (consumer.exposed - consumer.consumed != ring || vif.ring_full !== 1'b1) begin
      $fatal(1, "tb_writer: ring not held full across the slot wrap (%0d exposed, %0d released)",
             consumer.exposed, consumer.consumed);
    end
    if (consumer.exposed <= ring) $fatal(1, "tb_writer: the slot index did not wrap");
    $display(
        "tb_writer: ring_wrap: ring of %0d full at block %0d (%0d released), slot index wrapped",
        ring, consumer.exposed, consumer.consumed);
    consumer.delay_min = 10;
    consumer.delay_max = 100;
    consumer.hold = 1'b0;
    wait_exposed(base + second, 4 * second * BLOCK_CYCLES + 4000);
    wait_cycles(2 * BLOCK_CYCLES);
    if (vif.streaming !== 1'b0) $fatal(1, "tb_writer: second stream did not end");
    run_sources(300, 4000);
    flush();
    if (blocks_checked < ring + ring / 2 + 3) begin
      $fatal(1, "tb_writer: only %0d blocks checked on a ring of %0d", blocks_checked, ring);
    end
  endtask

  // Random contents in the ring and control words, random inputs during reset, then normal
  // operation under random grant.
  task test_random_init();
    sram.set_grant(70, 8);
    cmd_master.enable = 1'b1;
    run_sources(350, 6000);
    run_sources(60, 4000);
    cmd_master.enable = 1'b0;
    flush();
    if (blocks_checked < 2) $fatal(1, "tb_writer: only %0d blocks checked", blocks_checked);
  endtask

endclass
