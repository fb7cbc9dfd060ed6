// coinc_env: the cedar_coinc bench environment. One thread at every rising edge samples the
// pins and the register port, steps the C model through each period (stages 0 to 4 at the
// capture edge, stage 5 five cycles later) and register accesses in cycle order, and checks in
// every cycle trigger_o and trigger_term_o against the model's triggering periods, every
// register answer against the model, and the register port's timing. The SRAM model withholds
// grant at random; the block consumer hands every exposed block to the model's block check.

typedef class coinc_env;

class coinc_block_checker extends cedar_block_checker;
  protected coinc_env env;

  function new(coinc_env owner);
    env = owner;
  endfunction

  virtual function void check_block(cedar_block blk);
    env.check_block(blk);
  endfunction
endclass

class coinc_env;
  localparam int unsigned CH = cedar_pkg::MAX_CHANNELS;
  localparam int unsigned SW = cedar_pkg::SAMPLE_W;
  localparam int unsigned TRIG_FIRST = 6;  // edges after the capture edge: trigger_o high
  localparam int unsigned TRIG_LAST = 9;
  localparam int unsigned STAGE5 = 5;

  // ---- configuration ----
  string name;
  int unsigned channels;
  int unsigned ring_blocks;
  cedar_addr_t ring_base;
  cedar_addr_t ctrl_base;

  // ---- components ----
  virtual coinc_pins_if pins;
  virtual cedar_mem_if mem;
  virtual cedar_reg_if regs;
  cedar_sram_model sram;
  cedar_block_consumer consumer;
  coinc_block_checker blocks_in;
  coinc_reg_master master;
  coinc_source source;
  chandle model;
  cedar_rng_pkg::cedar_rng rng;

  // ---- knobs ----
  longint unsigned watchdog_limit;
  bit drops_allowed;
  bit verbose;
  bit keep_history;  // keep every captured set and triggering period (system tests)

  // ---- state ----
  longint unsigned cycle;
  bit in_reset;
  int unsigned reset_edges;  // edges seen with rst_n low in the current reset
  longint unsigned ts_next;  // timestamp of the next capture
  longint unsigned trig_start[$];  // first edge at which trigger_o is high, per trigger
  int unsigned trig_term[$];
  longint unsigned stage5_due[$];
  bit read_pending;
  int read_answer;
  int unsigned read_value;
  bit [7:0] read_addr;
  bit write_pending;
  bit [7:0] write_addr;
  bit [31:0] write_data;
  bit [31:0] level_word[CH];  // CH_LEVEL as last written, for stimulus that crosses it
  // With keep_history: each captured set by timestamp, and each triggering period.
  typedef struct {
    longint unsigned ts;
    int unsigned term;
    bit [15:0] hits;
    bit [15:0] gated;
  } trigger_log_t;
  logic [SW*CH-1:0] history[longint unsigned];
  trigger_log_t trigger_log[$];

  // ---- statistics ----
  longint unsigned trigger_cycles_checked;
  bit trig_q;
  longint unsigned rise_min;  // first edge with trigger_o high, after the capture edge
  longint unsigned rise_max;
  longint unsigned triggers_expected;  // triggering periods since start
  int unsigned term_triggers[4];
  int unsigned term_fired[4];
  longint unsigned hits_seen;
  int unsigned blocks_checked;
  longint unsigned records_checked;
  int unsigned reg_reads;
  int unsigned reg_writes;
  int unsigned reg_slverrs;
  int unsigned resets;
  int unsigned gate_starts;
  longint unsigned last_gate_start;  // capture edge of the latest gate's first period
  int unsigned consistent_sets;  // latched sets read with equal GATE_SEQ before and after
  longint unsigned periods;

  function new(string test_name, int unsigned cfg_channels, int unsigned cfg_ring_blocks,
               cedar_addr_t cfg_ring_base, cedar_addr_t cfg_ctrl_base,
               virtual coinc_pins_if pins_vif, virtual cedar_mem_if mem_vif,
               virtual cedar_reg_if reg_vif, int unsigned seed);
    name = test_name;
    channels = cfg_channels;
    ring_blocks = cfg_ring_blocks;
    ring_base = cedar_addr_clean(cfg_ring_base);
    ctrl_base = cedar_addr_clean(cfg_ctrl_base);
    pins = pins_vif;
    mem = mem_vif;
    regs = reg_vif;
    rng = new(64'hA076_1D64_78BD_642F ^ {32'h0, seed});
    sram = new(mem, seed * 11 + 1);
    consumer = new(sram, ctrl_base, ring_base, ring_blocks, seed * 11 + 2);
    blocks_in = new(this);
    consumer.block_check = blocks_in;
    master = new("reg_master", regs, seed * 11 + 3);
    source = new(pins, seed * 11 + 4);
    model = ccm_dpi_new(channels, ring_blocks, ring_base, ctrl_base);
    watchdog_limit = 2_000_000;
    drops_allowed = 1'b0;
    keep_history = 1'b0;
    verbose = $test$plusargs("coinc_verbose");
    cycle = 0;
    in_reset = 1'b1;
    trigger_cycles_checked = 0;
    trig_q = 1'b0;
    rise_min = '1;
    rise_max = 0;
    triggers_expected = 0;
    blocks_checked = 0;
    records_checked = 0;
    reg_reads = 0;
    reg_writes = 0;
    reg_slverrs = 0;
    resets = 0;
    gate_starts = 0;
    consistent_sets = 0;
    periods = 0;
    hits_seen = 0;
    foreach (term_triggers[t]) begin
      term_triggers[t] = 0;
      term_fired[t] = 0;
    end
    clear_state();
  endfunction

  function void fail(string msg);
    $fatal(1, "%s @%0d: %s", name, cycle, msg);
  endfunction

  function void clear_state();
    ts_next = 0;
    trig_start.delete();
    trig_term.delete();
    stage5_due.delete();
    read_pending  = 1'b0;
    write_pending = 1'b0;
    foreach (level_word[ch]) level_word[ch] = 32'h0010_3FFF;
    ccm_dpi_reset(model);
  endfunction

  task start();
    pins.rst_n = 1'b1;
    #0.001;
    pins.rst_n = 1'b0;
    pins.sample_strobe = 1'b0;
    pins.sample = '0;
    sram.set_reset(1'b1);
    sram.start();
    consumer.start();
    master.start();
    source.note_reset();
    fork
      edges();
    join_none
  endtask

  // Reset asserted and released between clock edges, as from a pad. With garbage set, the
  // sample bus and the strobe carry random values while reset is held.
  task reset_dut(int unsigned cycles, bit garbage = 1'b0);
    @(posedge pins.clk);
    #(real'(1 + rng.next32() % 23) / 10.0);
    pins.rst_n = 1'b0;
    in_reset   = 1'b1;
    sram.set_reset(1'b1);
    consumer.reset();
    sram.write_word(ctrl_base + cedar_pkg::PRODUCER_OFFSET, '0);
    clear_state();
    source.note_reset();
    resets++;
    repeat (cycles) begin
      @(posedge pins.clk);
      if (garbage) begin
        pins.sample <= {
          rng.next32(),
          rng.next32(),
          rng.next32(),
          rng.next32(),
          rng.next32(),
          rng.next32(),
          rng.next32()
        };
        pins.sample_strobe <= rng.next32() [0];
      end
    end
    #(real'(1 + rng.next32() % 23) / 10.0);
    pins.sample_strobe = 1'b0;
    pins.rst_n = 1'b1;
    sram.set_reset(1'b0);
  endtask

  // ---- per-edge monitor ----
  protected task edges();
    forever begin
      @(posedge pins.clk);
      cycle = bench_cycle();
      if (cycle > watchdog_limit) fail($sformatf("watchdog: %0d cycles", watchdog_limit));
      step();
    end
  endtask

  protected function void step();
    bit rst_n = pins.rst_n;
    bit strobe = pins.sample_strobe;
    bit trig = pins.trigger;
    bit [1:0] term = pins.trigger_term;
    bit want_trig = 1'b0;
    int unsigned want_term = 0;
    if ($isunknown({pins.trigger, pins.trigger_term}) && !in_reset)
      fail("trigger_o or trigger_term_o unknown");
    if (!rst_n) begin
      // The outputs are reset asynchronously; in simulation from random initial state a flop
      // whose reset input was already low sees no falling edge and resets at the first clock
      // edge, so the check starts at the second edge in reset.
      reset_edges++;
      if (reset_edges > 1 && (pins.trigger !== 1'b0 || pins.trigger_term !== 2'd0))
        fail($sformatf("trigger_o %b trigger_term_o %b in reset", pins.trigger, pins.trigger_term));
      in_reset = 1'b1;
      source.step(1'b0, 1'b0);
      return;
    end
    in_reset = 1'b0;
    reset_edges = 0;
    monitor_regs_before();
    // trigger_o: high at edges E+6 .. E+9 of each triggering period E.
    while (trig_start.size() > 0 && trig_start[0] + (TRIG_LAST - TRIG_FIRST) < cycle) begin
      void'(trig_start.pop_front());
      void'(trig_term.pop_front());
    end
    if (trig_start.size() > 0 && trig_start[0] <= cycle) begin
      want_trig = 1'b1;
      want_term = trig_term[0];
    end
    if (trig !== want_trig || (want_trig && term !== 2'(want_term)) || (!want_trig && term !== 0))
      fail($sformatf("trigger_o %b term %0d, expected %b term %0d", trig, term, want_trig, want_term
           ));
    trigger_cycles_checked++;
    // Measured latency: the edge after trigger_o rises, from its period's capture edge.
    if (trig && !trig_q && trig_start.size() > 0) begin
      longint unsigned rise = cycle - (trig_start[0] - TRIG_FIRST);
      if (rise < rise_min) rise_min = rise;
      if (rise > rise_max) rise_max = rise;
    end
    trig_q = trig;
    // Stage 5 of the period captured five edges ago.
    while (stage5_due.size() > 0 && stage5_due[0] == cycle) begin
      void'(stage5_due.pop_front());
      if (ccm_dpi_stage5(model) != 0) fail("model: stage 5 without a period");
    end
    if (stage5_due.size() > 0 && stage5_due[0] < cycle) fail("bench: stage 5 missed");
    if (strobe) capture();
    monitor_regs_after();
    source.step(1'b1, strobe);
  endfunction

  // A capture edge: the set on the bus now is the period's.
  protected function void capture();
    int unsigned result;
    int unsigned triggered;
    logic [SW*CH-1:0] bus = pins.sample;
    for (int unsigned ch = 0; ch < CH; ch++) ccm_dpi_sample(model, ch, 32'(bus[ch*SW+:SW]));
    result = ccm_dpi_period(model);
    if (keep_history) history[ts_next] = bus;
    triggered = result & 32'hF;
    periods++;
    hits_seen += $countones(ccm_dpi_last_hits(model));
    if (result[12]) begin
      gate_starts++;
      last_gate_start = cycle;
    end
    for (int t = 0; t < 4; t++) begin
      if (result[4+t]) term_fired[t]++;
      if (result[t]) term_triggers[t]++;
    end
    stage5_due.push_back(cycle + STAGE5);
    if (triggered != 0) begin
      trig_start.push_back(cycle + TRIG_FIRST);
      trig_term.push_back((result >> 8) & 3);
      triggers_expected++;
      if (keep_history) begin
        trigger_log_t entry;
        entry.ts = ts_next;
        entry.term = (result >> 8) & 3;
        entry.hits = 16'(ccm_dpi_last_hits(model));
        entry.gated = 16'(ccm_dpi_last_gated(model));
        trigger_log.push_back(entry);
      end
      if (verbose)
        $display(
            "%s @%0d: ts %0d triggers terms %b (fired %b) gated %04h hits %04h",
            name,
            cycle,
            ts_next,
            4'(triggered),
            4'(result >> 4),
            16'(ccm_dpi_last_gated(
                model
            )),
            16'(ccm_dpi_last_hits(
                model
            ))
        );
    end
    ts_next++;
  endfunction

  // The register port at this edge, before the edge's own effects: a setup cycle ending here
  // reads the registers as they are now; an access cycle ending here must carry ready.
  protected function void monitor_regs_before();
    bit sel = regs.sel;
    bit enable = regs.enable;
    bit ready = regs.ready;
    if ($isunknown(regs.ready)) fail("register ready unknown");
    if (ready && !(sel && enable)) fail("register ready outside an access phase");
    if (sel && !enable) begin
      read_addr = regs.addr[7:0];
      if (!regs.write) begin
        read_pending = 1'b1;
        read_answer  = ccm_dpi_reg_read(model, 32'(read_addr), read_value);
      end
    end
    if (sel && enable) begin
      if (!ready) fail($sformatf("register 0x%02h: no ready in the first access cycle", read_addr));
      if (regs.write) begin
        write_pending = 1'b1;
        write_addr = regs.addr[7:0];
        write_data = regs.wdata;
      end else begin
        check_read(regs.slverr, regs.rdata);
      end
    end
  endfunction

  protected function void check_read(bit slverr, logic [31:0] rdata);
    if (!read_pending) fail("register read answered without a setup cycle");
    read_pending = 1'b0;
    reg_reads++;
    if (slverr) reg_slverrs++;
    if (read_answer == 1) begin
      if (!slverr) fail($sformatf("read of register 0x%02h: no slverr (unmapped)", read_addr));
      return;
    end
    if (slverr) fail($sformatf("read of register 0x%02h: slverr", read_addr));
    if ($isunknown(rdata)) fail($sformatf("read of register 0x%02h: rdata unknown", read_addr));
    if (read_answer == 0) begin
      if (rdata !== read_value)
        fail($sformatf("register 0x%02h reads 0x%08h, model 0x%08h", read_addr, rdata, read_value));
      return;
    end
    // STATUS, DROPPED, BLOCKS: the writer's and FIFO's state.
    case (read_addr)
      cedar_coinc_pkg::REG_STATUS: begin
        if (rdata[31:3] != 0) fail($sformatf("STATUS 0x%08h: bits above 2 set", rdata));
      end
      cedar_coinc_pkg::REG_DROPPED: begin
        if (!drops_allowed && rdata != 0) fail($sformatf("DROPPED %0d without overload", rdata));
        if (rdata < ccm_dpi_records_dropped(model))
          fail($sformatf(
               "DROPPED %0d below the %0d records missing from blocks",
               rdata,
               ccm_dpi_records_dropped(
                   model
               )
               ));
      end
      cedar_coinc_pkg::REG_BLOCKS: begin
        if (rdata + 1 < consumer.exposed || rdata > consumer.exposed + 1)
          fail($sformatf("BLOCKS %0d, %0d blocks exposed", rdata, consumer.exposed));
      end
      default: fail($sformatf("bench: register 0x%02h not modelled", read_addr));
    endcase
  endfunction

  // A write that ended at this edge takes effect in the shadow at it, after the capture at
  // the same edge has loaded the active set.
  protected function void monitor_regs_after();
    int answer;
    if (!write_pending) return;
    write_pending = 1'b0;
    answer = ccm_dpi_reg_write(model, 32'(write_addr), write_data);
    reg_writes++;
    if (regs.slverr !== (answer == 1))
      fail($sformatf(
           "write 0x%08h to register 0x%02h: slverr %b, expected %0d",
           write_data,
           write_addr,
           regs.slverr,
           answer == 1
           ));
    if (regs.slverr) reg_slverrs++;
    if (write_addr >= cedar_coinc_pkg::REG_CH_LEVEL_BASE &&
        write_addr < cedar_coinc_pkg::REG_CH_LEVEL_BASE + CH && answer == 0)
      level_word[write_addr-cedar_coinc_pkg::REG_CH_LEVEL_BASE] = write_data;
  endfunction

  // ---- blocks ----
  function void check_block(cedar_block blk);
    for (int unsigned word = 0; word < cedar_pkg::BLOCK_WORDS; word++)
    ccm_dpi_check_word(model, word, blk.words[word]);
    if (ccm_dpi_check_block(model, blk.block_number, 32'(blk.address), int'(drops_allowed)) != 0)
      fail(ccm_dpi_message(model));
    blocks_checked++;
    records_checked += blk.words[cedar_pkg::HDR_COUNT];
  endfunction

  // ---- register access for the tests ----
  task write(bit [7:0] addr, bit [31:0] data);
    coinc_reg_result_t result;
    master.transfer(1'b1, addr, data, result);
  endtask

  task read(bit [7:0] addr, output bit [31:0] data);
    coinc_reg_result_t result;
    master.transfer(1'b0, addr, 32'h0, result);
    data = result.rdata;
  endtask

  // Settings in one call.
  task set_level(int unsigned ch, int unsigned level, int unsigned hyst, bit negative);
    write(8'(cedar_coinc_pkg::REG_CH_LEVEL_BASE + ch), {negative, 1'b0, 14'(hyst), 2'b0, 14'(level)
          });
  endtask

  task set_gate(int unsigned ch, int unsigned gate);
    write(8'(cedar_coinc_pkg::REG_CH_GATE_BASE + ch), 32'(gate));
  endtask

  task set_term(int unsigned t, bit [15:0] require, bit [15:0] veto, int unsigned mult, bit enable,
                int unsigned prescale);
    write(8'(cedar_coinc_pkg::REG_TERM_BASE + 4 * t + 0), 32'(require));
    write(8'(cedar_coinc_pkg::REG_TERM_BASE + 4 * t + 1), 32'(veto));
    write(8'(cedar_coinc_pkg::REG_TERM_BASE + 4 * t + 2), {19'h0, 5'(mult), 7'h0, enable});
    write(8'(cedar_coinc_pkg::REG_TERM_BASE + 4 * t + 3), 32'(prescale));
  endtask

  // Ends the current rate gate so that settings written so far apply from the next period.
  task restart_gate();
    write(cedar_coinc_pkg::REG_CMD, 32'h1);
  endtask

  task wait_periods(int unsigned count);
    longint unsigned target = ts_next + count;
    while (ts_next < target) @(posedge pins.clk);
  endtask

  // Called just after a rising edge: returns just after rising edge `target`.
  task at_edge(longint unsigned target);
    if (bench_cycle() > target) fail($sformatf("bench: edge %0d already passed", target));
    while (bench_cycle() < target) @(posedge pins.clk);
  endtask

  task wait_cycles(int unsigned count);
    repeat (count) @(posedge pins.clk);
  endtask

  // Reads the latched set as software does: GATE_SEQ, the counters, GATE_SEQ again (each read
  // is checked against the model by the monitor). Returns 1 with seq when both GATE_SEQ
  // reads agree, 0 after `attempts` tries (gates shorter than the reads).
  task read_latched_set(output bit consistent, output int unsigned seq, input int attempts = 3);
    bit [31:0] first, second, data;
    consistent = 1'b0;
    for (int attempt = 0; attempt < attempts; attempt++) begin
      read(cedar_coinc_pkg::REG_GATE_SEQ, first);
      read(cedar_coinc_pkg::REG_GATE_PERIODS, data);
      for (int t = 0; t < 4; t++) read(8'(cedar_coinc_pkg::REG_TERM_COUNT_BASE + t), data);
      for (int ch = 0; ch < int'(channels); ch++)
      read(8'(cedar_coinc_pkg::REG_CH_HITS_BASE + ch), data);
      read(cedar_coinc_pkg::REG_GATE_SEQ, second);
      seq = second;
      if (first == second) begin
        consistent = 1'b1;
        consistent_sets++;
        return;
      end
    end
  endtask

  // Every channel to a constant code that does not cross its level (a channel whose level
  // every code crosses hits at most once more).
  function void go_quiet();
    for (int ch = 0; ch < int'(CH); ch++) begin
      int unsigned level = level_word[ch][13:0];
      source.mode[ch] = coinc_source::MODE_CONST;
      source.script[ch].delete();
      if (level_word[ch][31]) source.idle_code[ch] = (level < 16383) ? 16383 : 0;
      else source.idle_code[ch] = (level > 0) ? 0 : 16383;
    end
  endfunction

  // End of a test: the source goes quiet, the pipeline drains, a flush exposes the open
  // block, and every expected record must have been found in a block (or, with drops
  // allowed, be counted by DROPPED); the live counters are then exact.
  task finish();
    bit [31:0] data;
    int unsigned wait_count = 0;
    go_quiet();
    // A veto gate that closes before the require gates could still make a term true.
    wait_periods(70);
    sram.set_grant(100, 1);
    // Records still in the FIFO drain before the flush is passed on.
    wait_cycles(400);
    // The monitor passes the write to the model, which queues the flush after every record.
    write(cedar_coinc_pkg::REG_CMD, 32'h2);
    while (ccm_dpi_items_left(
        model
    ) != 0 && !drops_allowed) begin
      wait_cycles(100);
      wait_count++;
      if (wait_count > 2000)
        fail($sformatf(
             "%0d expected records never reached an exposed block", ccm_dpi_items_left(model)));
    end
    do begin
      read(cedar_coinc_pkg::REG_STATUS, data);
      wait_count++;
      if (wait_count > 4000) fail("flush never completed");
    end while (data[cedar_coinc_pkg::STATUS_FLUSH_BIT] || !data[cedar_coinc_pkg::STATUS_EMPTY_BIT]);
    wait_cycles(200);
    if (drops_allowed) void'(ccm_dpi_drop_remaining(model));
    if (ccm_dpi_items_left(model) != 0)
      fail($sformatf("%0d expected records not in any block", ccm_dpi_items_left(model)));
    read(cedar_coinc_pkg::REG_DROPPED, data);
    if (data != ccm_dpi_records_dropped(model))
      fail($sformatf("DROPPED %0d, %0d records missing", data, ccm_dpi_records_dropped(model)));
    read(cedar_coinc_pkg::REG_BLOCKS, data);
    if (data != consumer.exposed)
      fail($sformatf("BLOCKS %0d, %0d blocks exposed", data, consumer.exposed));
    read(cedar_coinc_pkg::REG_TRIGGERS, data);
    consumer.final_check();
    if (triggers_expected != 0)
      $display(
          "%s: trigger_o first seen high %0d..%0d edges after the capture edge of its period (stated: rises 5 cycles after, high in cycles 6..9)",
          name,
          rise_min,
          rise_max
      );
    $display(
        "%s: %0d periods, %0d triggering periods (terms %0d %0d %0d %0d, fired %0d %0d %0d %0d), %0d hits, %0d trigger cycles checked, %0d blocks and %0d records checked, %0d dropped, %0d register reads, %0d writes, %0d slverr, %0d gate starts, %0d consistent latched sets read, %0d resets, grant withheld %0d cycles",
        name, periods, triggers_expected, term_triggers[0], term_triggers[1], term_triggers[2],
        term_triggers[3], term_fired[0], term_fired[1], term_fired[2], term_fired[3], hits_seen,
        trigger_cycles_checked, blocks_checked, records_checked, ccm_dpi_records_dropped(model),
        reg_reads, reg_writes, reg_slverrs, gate_starts, consistent_sets, resets,
        sram.withheld_cycles);
  endtask
endclass
