// wave_env: the cedar_wave bench environment. One thread per clock edge watches the pins, the
// register port and the ring-state hook and steps the C model through each row's cycles in
// order; the SRAM model (random grant) and the block consumer take the blocks, and the
// checker compares every trace word against the model and every sample against the bus as
// it was driven, and every block word against the model's packing.

typedef class wave_env;

class wave_checker extends cedar_block_checker;
  protected wave_env env;

  function new(wave_env owner);
    env = owner;
  endfunction

  virtual function void check_block(cedar_block blk);
    env.check_block(blk);
  endfunction
endclass

class wave_env;
  localparam int unsigned CH = cedar_pkg::MAX_CHANNELS;
  localparam int unsigned SW = cedar_pkg::SAMPLE_W;
  localparam int unsigned HDR = cedar_pkg::HEADER_WORDS;
  localparam int unsigned TRACE_MAX = cedar_wave_pkg::TRACE_MAX_WORDS;
  // Slack, in cycles, on the readout's lower time bound (pipeline start-up).
  localparam int unsigned READOUT_SLACK = 8;

  typedef logic [SW*CH-1:0] row_t;

  // ---- configuration ----
  int unsigned channels;
  int unsigned ring_blocks;
  cedar_addr_t ring_base;
  cedar_addr_t ctrl_base;
  string name;

  // ---- components ----
  virtual wave_pins_if pins;
  virtual cedar_mem_if mem;
  virtual cedar_reg_if regs;
  virtual wave_hook_if hook;
  cedar_sram_model sram;
  cedar_block_consumer consumer;
  wave_checker blocks_in;
  cedar_reg_master_pkg::cedar_reg_master master;
  wave_source source;
  chandle model;
  cedar_rng_pkg::cedar_rng rng;

  // ---- knobs ----
  longint unsigned watchdog_limit;
  bit drops_allowed;  // traces may be dropped (block writer ring full)
  bit counters_exact;  // register reads of status and counters are compared exactly
  bit reg_monitor_on;
  bit verbose;
  // 0 where another bench drives reset, strobe and the sample bus (system bench): the
  // source stays idle and note_reset() follows that bench's resets.
  bit own_pins;
  bit keep_traces;  // keep every checked trace in `seen`

  // ---- state ----
  longint unsigned cycle;  // rising edges since start, as the SRAM model counts them
  bit in_reset;
  int unsigned since_capture;  // edges since the last capture edge (0: none pending)
  longint unsigned row_cycle[longint unsigned];  // capture-edge cycle of each row
  row_t history[$];  // every row captured since reset, as seen on the bus
  longint unsigned hist_base;  // timestamp of history[0]
  longint unsigned rows_captured;
  longint unsigned freeze_cycle[int unsigned];  // per window: cycle of its freeze decision
  longint unsigned window_last_row[int unsigned];
  int unsigned window_traces[int unsigned];
  int unsigned window_rows[int unsigned];
  int unsigned window_seen[int unsigned];  // traces of the window seen in blocks
  int unsigned window_skipped[int unsigned];  // traces of the window dropped
  int unsigned readout_cycles[int unsigned];  // last row's capture edge to last word grant
  int unsigned frozen_windows[$];  // windows frozen and not yet released, in freeze order
  longint unsigned last_release_cycle;
  int unsigned flushes_requested;
  int unsigned flushes_used;
  int unsigned irq_rises;
  int unsigned irq_at_reset;
  bit irq_q;
  int unsigned irq_high;  // cycles the interrupt has been high in the current pulse
  int unsigned irq_cycles;  // the configuration's irq_pulse_cycles; 0: not checked
  // The model's ACCEPTED, LOST, SHORT and DEAD at each of the last COUNTER_LAG edges, for
  // counter reads while the block runs.
  localparam int unsigned COUNTER_LAG = 6;
  localparam bit [7:0] COUNTER_ADDR[4] = '{
      cedar_wave_pkg::REG_ACCEPTED,
      cedar_wave_pkg::REG_LOST,
      cedar_wave_pkg::REG_SHORT,
      cedar_wave_pkg::REG_DEAD
  };
  int unsigned counter_hist[COUNTER_LAG][4];
  int unsigned counter_reads_bounded;

  // One trace as checked, for system checks.
  typedef struct {
    int unsigned channel;
    longint unsigned trig_ts;
    longint unsigned first_row;
    int unsigned rows;
    int unsigned sources;
    int unsigned self_hits;
    int unsigned samples[cedar_pkg::BLOCK_WORDS];
  } seen_trace_t;
  seen_trace_t seen[$];

  // ---- statistics ----
  int unsigned blocks_checked;
  int unsigned traces_checked;
  longint unsigned samples_checked;
  int unsigned traces_dropped;
  int unsigned lost_flag_traces;  // traces seen with the lost flag
  int unsigned short_flag_traces;
  int unsigned gap_flag_traces;
  int unsigned max_lost_count;  // largest lost count seen in a trace header
  int unsigned traces_since_reset;  // what TRACES and DROPPED count: since the last reset
  int unsigned dropped_since_reset;
  int unsigned windows_frozen;
  int unsigned releases;
  int unsigned accepted_total;
  int unsigned lost_total;
  int unsigned short_total;
  int unsigned dead_total;
  int unsigned reg_writes;
  int unsigned reg_reads;
  int unsigned reg_errors;
  int unsigned resets;
  int unsigned padded_blocks;
  int unsigned state_checks;

  function new(string test_name, int unsigned cfg_channels, int unsigned cfg_ring_blocks,
               cedar_addr_t cfg_ring_base, cedar_addr_t cfg_ctrl_base,
               virtual wave_pins_if pins_vif, virtual cedar_mem_if mem_vif,
               virtual cedar_reg_if reg_vif, virtual wave_hook_if hook_vif, int unsigned seed);
    name = test_name;
    channels = cfg_channels;
    ring_blocks = cfg_ring_blocks;
    ring_base = cedar_addr_clean(cfg_ring_base);
    ctrl_base = cedar_addr_clean(cfg_ctrl_base);
    pins = pins_vif;
    mem = mem_vif;
    regs = reg_vif;
    hook = hook_vif;
    rng = new(64'hC2B2_AE3D_27D4_EB4F ^ {32'h0, seed});
    sram = new(mem, seed * 7 + 1);
    consumer = new(sram, ctrl_base, ring_base, ring_blocks, seed * 7 + 2);
    blocks_in = new(this);
    consumer.block_check = blocks_in;
    master = new("reg_master", regs, seed * 7 + 3);
    source = new(pins, seed * 7 + 4);
    model = cwm_dpi_new(channels, ring_blocks, ring_base, ctrl_base);
    watchdog_limit = 2_000_000;
    drops_allowed = 1'b0;
    counters_exact = 1'b0;
    reg_monitor_on = 1'b1;
    own_pins = 1'b1;
    keep_traces = 1'b0;
    verbose = $test$plusargs("wave_verbose");
    cycle = 0;
    in_reset = 1'b1;
    if ($test$plusargs("mem_verbose")) sram.verbose = 1'b1;
    if ($test$plusargs("block_verbose")) consumer.verbose = 1'b1;
    clear_state();
  endfunction

  function void fail(string msg);
    $fatal(1, "%s @%0d: %s", name, cycle, msg);
  endfunction

  // Everything that restarts with the block.
  function void clear_state();
    since_capture = 0;
    row_cycle.delete();
    history.delete();
    hist_base = 0;
    freeze_cycle.delete();
    window_last_row.delete();
    window_traces.delete();
    window_rows.delete();
    window_seen.delete();
    window_skipped.delete();
    frozen_windows.delete();
    last_release_cycle = 0;
    traces_since_reset = 0;
    dropped_since_reset = 0;
    flushes_requested = 0;
    flushes_used = 0;
    cwm_dpi_reset(model);
  endfunction

  // ---- start, reset ----
  task start();
    if (own_pins) begin
      pins.rst_n = 1'b1;
      #0.001;
      pins.rst_n   = 1'b0;
      pins.trigger = 1'b0;
    end
    sram.set_reset(1'b1);
    sram.start();
    consumer.start();
    master.start();
    fork
      if (own_pins) source.run();
      edges();
    join_none
  endtask

  // Another bench resets the block: called with 1 before it asserts reset, with 0 after the
  // release (before the first strobe).
  function void note_reset(bit active);
    if (active) begin
      in_reset = 1'b1;
      sram.set_reset(1'b1);
      consumer.reset();
      sram.write_word(ctrl_base + cedar_pkg::PRODUCER_OFFSET, '0);
      clear_state();
      irq_at_reset = irq_rises;
      resets++;
    end else begin
      sram.set_reset(1'b0);
      in_reset = 1'b0;
    end
  endfunction

  // Reset asserted and released between clock edges, as from a pad. With garbage set, the
  // sample bus and the trigger carry random values while reset is held.
  task reset_dut(int unsigned cycles, bit garbage = 1'b0);
    @(posedge pins.clk);
    #(real'(1 + rng.next32() % 23) / 10.0);
    pins.rst_n = 1'b0;
    in_reset   = 1'b1;
    sram.set_reset(1'b1);
    consumer.reset();
    sram.write_word(ctrl_base + cedar_pkg::PRODUCER_OFFSET, '0);
    clear_state();
    irq_at_reset = irq_rises;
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
        pins.trigger <= rng.next32() [0];
      end
      #0.1;
      if (mem.req !== 1'b0) fail("mem_req_o not low in reset");
      if (pins.block_irq !== 1'b0) fail("irq_o not low in reset");
    end
    // The first strobe comes a random number of cycles after the release: every phase of the
    // sample period against the reset synchronizer.
    source.restart(rng.next32() % 10);
    @(posedge pins.clk);
    #(real'(1 + rng.next32() % 23) / 10.0);
    pins.rst_n = 1'b1;
    sram.set_reset(1'b0);
    in_reset = 1'b0;
    // The block leaves reset through its synchronizer; registers answer after that.
    repeat (3) @(posedge pins.clk);
  endtask

  // ---- the per-edge thread ----
  protected task edges();
    forever begin
      @(posedge pins.clk);
      cycle++;
      if (cycle > watchdog_limit)
        fail($sformatf("watchdog: still running after %0d cycles", watchdog_limit));
      step();
    end
  endtask

  // At a rising edge: the values seen are those of the cycle the edge ends. The model takes
  // the events of that cycle in the design's order: a ring released during the cycle, the
  // row pipeline, a capture at this edge, then the register access that this edge ends.
  protected function void step();
    bit irq_now;
    if (pins.rst_n !== 1'b1 || in_reset) begin
      since_capture = 0;
      irq_q = 1'b0;
      irq_high = 0;
      return;
    end
    for (int lag = COUNTER_LAG - 1; lag > 0; lag--) counter_hist[lag] = counter_hist[lag-1];
    for (int index = 0; index < 4; index++) begin
      int unsigned value;
      void'(cwm_dpi_reg_read(model, COUNTER_ADDR[index], value));
      counter_hist[0][index] = value;
    end
    irq_now = pins.block_irq === 1'b1;
    if (irq_now && !irq_q) irq_rises++;
    // Every interrupt pulse lasts irq_pulse_cycles (blocks are far more cycles apart).
    if (irq_now) irq_high++;
    else if (irq_q && irq_cycles != 0 && irq_high != irq_cycles)
      fail($sformatf("irq_o pulse of %0d cycles, irq_pulse_cycles is %0d", irq_high, irq_cycles));
    if (!irq_now) irq_high = 0;
    irq_q = irq_now;
    watch_release();
    if (since_capture != 0) begin
      case (since_capture)
        1: if (cwm_dpi_write_row(model) != 0) fail("model: row write out of order");
        2: if (cwm_dpi_resolve(model) != 0) fail("model: resolve out of order");
        3: decide();
        default: ;
      endcase
      since_capture = (since_capture == 3) ? 0 : since_capture + 1;
    end
    if (pins.sample_strobe === 1'b1) capture();
    if (reg_monitor_on) watch_register_port();
  endfunction

  protected function void capture();
    row_t bus = pins.sample;
    longint unsigned ts = cwm_dpi_next_ts(model);
    if (since_capture != 0) fail("capture edge before the previous row's decision");
    if ($isunknown(pins.trigger)) fail("trigger_i unknown at a capture edge");
    compare_ring_states();
    for (int ch = 0; ch < int'(CH); ch++) cwm_dpi_set_code(model, ch, bus[ch*SW+:SW]);
    if (cwm_dpi_capture(model, pins.trigger) != 0) fail("model: capture out of order");
    row_cycle[ts] = cycle;
    if (row_cycle.exists(ts - 4096)) row_cycle.delete(ts - 4096);
    if (history.size() == 0) hist_base = ts;
    history.push_back(bus);
    rows_captured++;
    since_capture = 1;
  endfunction

  // The design's ring states held in the strobe cycle against the model's after the previous
  // decision. Frozen and read are one class here: when the readout starts on a frozen ring
  // is the design's choice.
  protected function void compare_ring_states();
    for (int ring = 0; ring < 2; ring++) begin
      int unsigned want = cwm_dpi_ring_state(model, ring);
      int unsigned got = hook.ring_state[ring];
      if ($isunknown(hook.ring_state[ring])) fail($sformatf("ring %0d state unknown", ring));
      if (want >= cedar_wave_pkg::RING_FROZEN) want = cedar_wave_pkg::RING_FROZEN;
      if (got >= cedar_wave_pkg::RING_FROZEN) got = cedar_wave_pkg::RING_FROZEN;
      if (want != got)
        fail($sformatf(
             "row %0d: ring %0d state %0d, model %0d (0 free, 1 live, 2 frozen or read)",
             cwm_dpi_next_ts(
                 model
             ),
             ring,
             hook.ring_state[ring],
             cwm_dpi_ring_state(
                 model, ring
             )
             ));
    end
    state_checks++;
  endfunction

  // The readout has released the ring the model reads: it is free or live in this cycle.
  protected function void watch_release();
    int reading = cwm_dpi_reading(model);
    int unsigned state;
    int unsigned window;
    if (reading < 0) return;
    state = hook.ring_state[reading];
    if (state != cedar_wave_pkg::RING_FREE && state != cedar_wave_pkg::RING_LIVE) return;
    if (frozen_windows.size() == 0) fail("model reads a ring with no frozen window");
    window = frozen_windows.pop_front();
    // The readout of a window starts at its freeze or at the previous release, and takes at
    // least W_a + 6 cycles per trace.
    if (freeze_cycle.exists(window)) begin
      longint unsigned read_start = freeze_cycle[window];
      longint unsigned least = longint'(window_traces[window] * (window_rows[window] + 6));
      if (last_release_cycle > read_start) read_start = last_release_cycle;
      if (!drops_allowed && !$test$plusargs(
              "no_release_bound"
          ) && cycle + READOUT_SLACK < read_start + least)
        fail($sformatf(
             "window %0d: ring %0d released %0d cycles after its readout could start, before %0d traces of %0d rows can have been read",
             window,
             reading,
             cycle - read_start,
             window_traces[window],
             window_rows[window]
             ));
    end
    last_release_cycle = cycle;
    if (verbose)
      $display(
          "%s @%0d: ring %0d released (window %0d) at row %0d",
          name,
          cycle,
          reading,
          window,
          cwm_dpi_next_ts(
              model
          )
      );
    void'(cwm_dpi_release(model));
    releases++;
  endfunction

  protected function void decide();
    int events = cwm_dpi_decide(model);
    if (events < 0) fail("model: decision out of order");
    if (events & 1) accepted_total++;
    if (events & 4) lost_total++;
    if (events & 8) dead_total++;
    if (events & 16) short_total++;
    if (events & 2) begin
      int unsigned window = cwm_dpi_win_field(model, 1, 3);
      freeze_cycle[window] = cycle;
      window_traces[window] = cwm_dpi_win_field(model, 1, 4);
      window_rows[window] = cwm_dpi_win_field(model, 1, 2);
      window_last_row[window] = cwm_dpi_win_ts(model, 1, 0) + window_rows[window] - 1;
      window_seen[window] = 0;
      window_skipped[window] = 0;
      frozen_windows.push_back(window);
      windows_frozen++;
      if (verbose)
        $display(
            "%s @%0d: window %0d frozen at row %0d: ring %0d, S %0d, P_a %0d, W_a %0d, traces %0d, sources %0d",
            name,
            cycle,
            window,
            cwm_dpi_win_ts(
                model, 1, 2
            ),
            cwm_dpi_win_field(
                model, 1, 0
            ),
            cwm_dpi_win_ts(
                model, 1, 0
            ),
            cwm_dpi_win_field(
                model, 1, 1
            ),
            window_rows[window],
            window_traces[window],
            cwm_dpi_win_field(
                model, 1, 5
            )
        );
      if (window_traces[window] == 0) begin
        readout_cycles[window] = 0;
      end
    end
    prune_history();
  endfunction

  // Rows older than every pending trace's first row are no longer needed.
  protected function void prune_history();
    longint unsigned keep_from = cwm_dpi_next_ts(model);
    if (cwm_dpi_trace_pending(model) != 0) begin
      longint unsigned trig = cwm_dpi_trace_ts(model, 0);
      longint unsigned first = (trig > 300) ? trig - 300 : 0;
      if (first < keep_from) keep_from = first;
    end
    keep_from = (keep_from > 600) ? keep_from - 600 : 0;
    while (history.size() > 0 && hist_base < keep_from) begin
      void'(history.pop_front());
      hist_base++;
    end
  endfunction

  // ---- register port monitor ----
  protected function void watch_register_port();
    cedar_pkg::reg_req_t req;
    cedar_pkg::reg_rsp_t rsp;
    int unsigned addr;
    int unsigned want_data;
    int want_err;
    req.sel = regs.sel;
    req.enable = regs.enable;
    req.write = regs.write;
    req.addr = regs.addr;
    req.wdata = regs.wdata;
    rsp.ready = regs.ready;
    rsp.rdata = regs.rdata;
    rsp.slverr = regs.slverr;
    if (req.sel !== 1'b1 || req.enable !== 1'b1 || rsp.ready !== 1'b1) return;
    addr = int'(req.addr[cedar_pkg::REG_ADDR_W-1:0]);
    if (req.write) begin
      want_err = cwm_dpi_reg_write(model, addr, req.wdata);
      reg_writes++;
      if (addr == int'(cedar_wave_pkg::REG_CMD) && req.wdata[cedar_wave_pkg::CMD_FLUSH]) begin
        flushes_requested++;
        if (verbose)
          $display("%s @%0d: flush requested (%0d so far)", name, cycle, flushes_requested);
      end
    end else begin
      want_err = cwm_dpi_reg_read(model, addr, want_data);
      reg_reads++;
    end
    if (rsp.slverr !== want_err[0])
      fail($sformatf(
           "register %s of 0x%02h (data 0x%08h): slverr %b, model %0d",
           req.write ? "write" : "read",
           addr,
           req.wdata,
           rsp.slverr,
           want_err
           ));
    if (want_err != 0) reg_errors++;
    if (!req.write && want_err == 0 && read_compared(addr) && rsp.rdata !== want_data)
      fail($sformatf("register 0x%02h reads 0x%08h, model 0x%08h", addr, rsp.rdata, want_data));
    // A counter read while the block runs is taken in the setup cycle: it lies between the
    // model's value a few edges back and its value now (the counter update may lag the
    // decision by a cycle or two).
    if (!req.write && !counters_exact && rows_captured > COUNTER_LAG) begin
      for (int index = 0; index < 4; index++) begin
        if (addr == int'(COUNTER_ADDR[index])) begin
          int unsigned now_value = counter_hist[0][index];
          int unsigned old_value = counter_hist[COUNTER_LAG-1][index];
          if (rsp.rdata < old_value || rsp.rdata > now_value)
            fail($sformatf(
                 "counter 0x%02h reads %0d while the model went from %0d to %0d over the last %0d cycles",
                 addr,
                 rsp.rdata,
                 old_value,
                 now_value,
                 COUNTER_LAG
                 ));
          counter_reads_bounded++;
        end
      end
    end
  endfunction

  // Settings and identity always; status and counters only where the test holds the block
  // still (their exact cycle of change is the design's).
  function bit read_compared(int unsigned addr);
    if (addr >= cedar_wave_pkg::REG_STATUS && addr <= cedar_wave_pkg::REG_BLOCKS)
      return counters_exact && addr != cedar_wave_pkg::REG_TRACES &&
          addr != cedar_wave_pkg::REG_DROPPED && addr != cedar_wave_pkg::REG_BLOCKS &&
          addr != cedar_wave_pkg::REG_STATUS;
    return 1'b1;
  endfunction

  // ---- blocks ----
  function bit [31:0] hist_code(longint unsigned ts, int unsigned channel, output bit found);
    found = ts >= hist_base && ts < hist_base + history.size();
    if (!found) return '0;
    return 32'(history[ts-hist_base][channel*SW+:SW]);
  endfunction

  function void check_block(cedar_block blk);
    int unsigned offset = HDR;
    int unsigned count = blk.words[cedar_pkg::HDR_COUNT];
    int unsigned padded;
    if (blk.words[cedar_pkg::HDR_MAGIC] != 32'hCEDA_0803)
      fail($sformatf("block %0d: word 0 is 0x%08h", blk.block_number, blk.words[0]));
    if (count == 0 || count > cedar_pkg::PAYLOAD_WORDS / 6)
      fail($sformatf("block %0d: record count %0d", blk.block_number, count));
    for (int unsigned record = 0; record < count; record++) begin
      int unsigned len;
      if (offset + cedar_wave_pkg::TRACE_HEADER_WORDS > cedar_pkg::BLOCK_WORDS)
        fail($sformatf("block %0d: record %0d starts at word %0d", blk.block_number, record, offset
             ));
      len = cedar_wave_pkg::TRACE_HEADER_WORDS + (blk.words[offset+4][24:16] + 1) / 2;
      if (len > TRACE_MAX || offset + len > cedar_pkg::BLOCK_WORDS)
        fail($sformatf(
             "block %0d record %0d: length %0d at word %0d", blk.block_number, record, len, offset
             ));
      check_trace(blk, offset, len);
      offset += len;
    end
    // Closed without the model's packer closing it: the next record did not fit, or a flush.
    if (cwm_dpi_block_pending(model) == 0) begin
      int unsigned remaining = cedar_pkg::PAYLOAD_WORDS - cwm_dpi_open_words(model);
      bit next_too_long = 1'b0;
      for (int unsigned index = 0; index < cwm_dpi_trace_pending(model); index++) begin
        if (cwm_dpi_trace_len(model, index) > remaining) next_too_long = 1'b1;
        if (!drops_allowed) break;
      end
      if (verbose)
        $display(
            "%s @%0d: block %0d: %0d records, %0d words free; flushes %0d of %0d used; next longer %0b",
            name,
            cycle,
            blk.block_number,
            count,
            remaining,
            flushes_used,
            flushes_requested,
            next_too_long
        );
      if (flushes_used < flushes_requested && !next_too_long) flushes_used++;
      else if (!next_too_long)
        fail($sformatf(
             "block %0d closed with %0d payload words free, no flush requested and no pending trace longer",
             blk.block_number,
             remaining
             ));
      void'(cwm_dpi_pack_close(model));
    end
    if (cwm_dpi_block_pending(model) != 1)
      fail($sformatf(
           "block %0d: the model has %0d blocks for it",
           blk.block_number,
           cwm_dpi_block_pending(
               model
           )
           ));
    if (cwm_dpi_block_sequence(
            model
        ) != blk.block_number || cedar_addr_clean(
            cwm_dpi_block_address(model)
        ) != blk.address)
      fail($sformatf(
           "block %0d at %06h: model block %0d at %06h",
           blk.block_number,
           blk.address,
           cwm_dpi_block_sequence(
               model
           ),
           cwm_dpi_block_address(
               model
           )
           ));
    for (int word = 0; word < int'(cedar_pkg::BLOCK_WORDS); word++) begin
      if (blk.words[word] != cwm_dpi_block_word(model, word))
        fail($sformatf(
             "block %0d word %0d: 0x%08h, model 0x%08h",
             blk.block_number,
             word,
             blk.words[word],
             cwm_dpi_block_word(
                 model, word
             )
             ));
    end
    padded = blk.words[cedar_pkg::HDR_FLAGS][cedar_pkg::BLK_FLAG_PADDED];
    padded_blocks += padded;
    cwm_dpi_block_pop(model);
    blocks_checked++;
  endfunction

  // One trace at word offset of the block: found in the expected stream (skipping dropped
  // traces where allowed), compared word by word, every sample also against the bus.
  protected function void check_trace(cedar_block blk, int unsigned offset, int unsigned len);
    int unsigned skip = 0;
    bit [31:0] word0 = blk.words[offset];
    int unsigned window = blk.words[offset+3];
    int unsigned channel = word0[31:28];
    longint unsigned first_row;
    int unsigned rows;
    while (skip < cwm_dpi_trace_pending(
        model
    ) && (cwm_dpi_trace_window(
        model, skip
    ) != window || cwm_dpi_trace_channel(
        model, skip
    ) != channel)) begin
      if (!drops_allowed) break;
      skip++;
    end
    if (skip >= cwm_dpi_trace_pending(
            model
        ) || cwm_dpi_trace_window(
            model, skip
        ) != window || cwm_dpi_trace_channel(
            model, skip
        ) != channel)
      fail($sformatf(
           "block %0d word %0d: trace of channel %0d window %0d, expected channel %0d window %0d (%0d pending)",
           blk.block_number,
           offset,
           channel,
           window,
           cwm_dpi_trace_channel(
               model, 0
           ),
           cwm_dpi_trace_window(
               model, 0
           ),
           cwm_dpi_trace_pending(
               model
           )
           ));
    if (cwm_dpi_trace_len(model, skip) != len)
      fail($sformatf(
           "block %0d word %0d: trace length %0d, model %0d",
           blk.block_number,
           offset,
           len,
           cwm_dpi_trace_len(
               model, skip
           )
           ));
    for (int unsigned word = 0; word < len; word++) begin
      bit [31:0] want = cwm_dpi_trace_word(model, skip, word);
      if (word == 0 && skip != 0) want |= 32'h1 << (24 + cedar_wave_pkg::TFLAG_GAP);
      if (blk.words[offset+word] != want)
        fail($sformatf(
             "block %0d: channel %0d window %0d trace word %0d is 0x%08h, model 0x%08h",
             blk.block_number,
             channel,
             window,
             word,
             blk.words[offset+word],
             want
             ));
    end
    // Samples against the bus: row S + k is sample k.
    rows = blk.words[offset+4][24:16];
    first_row = cwm_dpi_trace_ts(model, skip) - longint'(blk.words[offset+4][7:0]);
    for (int unsigned index = 0; index < rows; index++) begin
      bit found;
      bit [31:0] code = hist_code(first_row + index, channel, found);
      bit [31:0] got = blk.words[offset+cedar_wave_pkg::TRACE_HEADER_WORDS+index/2];
      bit [31:0] got_code = (index % 2 == 1) ? (got >> 16) & 32'h3FFF : got & 32'h3FFF;
      if (!found)
        fail($sformatf(
             "trace of window %0d: row %0d is not in the bench's history", window, first_row + index
             ));
      if (got_code != code)
        fail($sformatf(
             "channel %0d window %0d sample %0d (row %0d): 0x%04h, bus had 0x%04h",
             channel,
             window,
             index,
             first_row + index,
             got_code,
             code
             ));
      samples_checked++;
    end
    for (int unsigned index = 0; index < skip; index++) begin
      int unsigned dropped_window = cwm_dpi_trace_window(model, 0);
      if (window_skipped.exists(dropped_window)) window_skipped[dropped_window]++;
      cwm_dpi_trace_pop(model);
    end
    if (keep_traces) begin
      seen_trace_t kept;
      kept.channel = channel;
      kept.trig_ts = cwm_dpi_trace_ts(model, skip);
      kept.first_row = first_row;
      kept.rows = rows;
      kept.sources = word0[18:16];
      kept.self_hits = word0[15:0];
      for (int unsigned index = 0; index < rows; index++) begin
        bit [31:0] got = blk.words[offset+cedar_wave_pkg::TRACE_HEADER_WORDS+index/2];
        kept.samples[index] = (index % 2 == 1) ? (got >> 16) & 32'h3FFF : got & 32'h3FFF;
      end
      seen.push_back(kept);
    end
    traces_dropped += skip;
    dropped_since_reset += skip;
    cwm_dpi_pack_trace(model, 0, skip);
    cwm_dpi_trace_pop(model);
    traces_checked++;
    traces_since_reset++;
    if (word0[24+cedar_wave_pkg::TFLAG_LOST]) lost_flag_traces++;
    if (word0[24+cedar_wave_pkg::TFLAG_SHORT]) short_flag_traces++;
    if (word0[24+cedar_wave_pkg::TFLAG_GAP]) gap_flag_traces++;
    if (blk.words[offset+2][31:16] > max_lost_count) max_lost_count = blk.words[offset+2][31:16];
    if (window_seen.exists(window)) begin
      window_seen[window]++;
      if (window_seen[window] + window_skipped[window] == window_traces[window] && row_cycle.exists(
              window_last_row[window]
          )) begin
        cedar_addr_t last_addr = blk.address + cedar_addr_t'(offset + len - 1);
        readout_cycles[window] = int'(sram.last_write[last_addr].cycle -
                                      row_cycle[window_last_row[window]]);
      end
    end
  endfunction

  // ---- waiting ----
  task wait_cycles(int unsigned count);
    repeat (count) @(posedge pins.clk);
  endtask

  task wait_rows(int unsigned count);
    longint unsigned target = cwm_dpi_next_ts(model) + count;
    while (cwm_dpi_next_ts(model) < target) @(posedge pins.clk);
  endtask

  // Until the row with timestamp ts is the one on the bus (its capture edge is next).
  task wait_row_driven(longint unsigned ts);
    while (source.driven_ts < ts) @(posedge pins.clk);
  endtask

  // No window armed, frozen or being read, in the model and in the design.
  function bit idle();
    int unsigned status = cwm_dpi_status(model);
    return status[5:4] == 2'b00 && cwm_dpi_ring_state(
        model, 0
    ) <= 1 && cwm_dpi_ring_state(
        model, 1
    ) <= 1;
  endfunction

  task wait_idle(int unsigned timeout_cycles = 400_000);
    int unsigned waited = 0;
    while (!idle()) begin
      @(posedge pins.clk);
      waited++;
      if (waited > timeout_cycles) fail("the block did not become idle");
    end
  endtask

  // ---- register access ----
  task reg_write(bit [7:0] addr, bit [31:0] data);
    cedar_reg_master_pkg::reg_result_t result;
    master.transfer(1'b1, addr, data, result, 4'(rng.next32()));
  endtask

  task reg_read(bit [7:0] addr, output bit [31:0] data);
    cedar_reg_master_pkg::reg_result_t result;
    master.transfer(1'b0, addr, 32'h0, result, 4'(rng.next32()));
    data = result.rdata;
  endtask

  task set_window(int unsigned pre, int unsigned win);
    reg_write(cedar_wave_pkg::REG_WINDOW, {7'h0, 9'(win), 8'h0, 8'(pre)});
  endtask

  task software_trigger();
    reg_write(cedar_wave_pkg::REG_CMD, 32'h1 << cedar_wave_pkg::CMD_SW_TRIGGER);
  endtask

  task flush();
    reg_write(cedar_wave_pkg::REG_CMD, 32'h1 << cedar_wave_pkg::CMD_FLUSH);
  endtask

  function void grant_always();
    sram.withhold_until = 1'b0;
    sram.set_grant(100, 1);
    sram.set_read_latency(1, 1);
  endfunction

  function void grant_random(int unsigned percent, int unsigned burst);
    sram.withhold_until = 1'b0;
    sram.set_grant(percent, burst);
    sram.set_read_latency(1, 6);
  endfunction

  // ---- end of a test ----
  // Triggers off, every window read out, the last block flushed out; then every expected
  // trace must have been seen (or, where drops are allowed, counted as dropped), and the
  // counters read exactly the model's.
  task finish(int unsigned min_traces = 1);
    bit [31:0] data;
    int unsigned waited;
    reg_write(cedar_wave_pkg::REG_CTRL, 32'h0);
    wait_rows(4);
    wait_idle();
    wait_cycles(200);
    flush();
    waited = 0;
    while (cwm_dpi_trace_pending(
        model
    ) != 0 || cwm_dpi_open_words(
        model
    ) != 0 || consumer.exposed != sram.read_word(
        ctrl_base + cedar_pkg::PRODUCER_OFFSET
    )) begin
      @(posedge pins.clk);
      waited++;
      if (drops_allowed && waited > 20_000 && cwm_dpi_trace_pending(model) != 0) break;
      if (waited > 400_000)
        fail($sformatf(
             "%0d traces and %0d words never reached an exposed block",
             cwm_dpi_trace_pending(
                 model
             ),
             cwm_dpi_open_words(
                 model
             )
             ));
    end
    // Traces still expected were dropped at the end (nothing came after them to carry the gap).
    if (cwm_dpi_trace_pending(model) != 0) begin
      if (!drops_allowed) fail("traces left over");
      traces_dropped += cwm_dpi_trace_pending(model);
      dropped_since_reset += cwm_dpi_trace_pending(model);
      while (cwm_dpi_trace_pending(model) != 0) cwm_dpi_trace_pop(model);
    end
    wait_cycles(100);
    if (consumer.unexposed_words() != 0)
      fail($sformatf(
           "%0d ring words written that belong to no exposed block", consumer.unexposed_words()));
    consumer.final_check();
    check_write_areas();
    counters_exact = 1'b1;
    for (int addr = cedar_wave_pkg::REG_ACCEPTED; addr <= cedar_wave_pkg::REG_DEAD; addr++) begin
      reg_read(8'(addr), data);
    end
    reg_read(cedar_wave_pkg::REG_TRACES, data);
    if (data != traces_since_reset)
      fail($sformatf(
           "TRACES reads %0d, %0d traces reached memory since reset", data, traces_since_reset));
    reg_read(cedar_wave_pkg::REG_DROPPED, data);
    if (data != dropped_since_reset)
      fail($sformatf("DROPPED reads %0d, %0d traces missing since reset", data, dropped_since_reset
           ));
    reg_read(cedar_wave_pkg::REG_BLOCKS, data);
    if (data != consumer.exposed)
      fail($sformatf("BLOCKS reads %0d, %0d blocks exposed", data, consumer.exposed));
    reg_read(cedar_wave_pkg::REG_STATUS, data);
    if (data[5:0] != cwm_dpi_status(model) || data[7] != 1'b0)
      fail($sformatf("STATUS reads 0x%02h, model 0x%02h", data, cwm_dpi_status(model)));
    counters_exact = 1'b0;
    if (irq_rises - irq_at_reset != consumer.exposed)
      fail($sformatf(
           "%0d interrupts for %0d exposed blocks", irq_rises - irq_at_reset, consumer.exposed));
    if (traces_checked < min_traces || samples_checked == 0 || blocks_checked == 0)
      fail($sformatf(
           "too little checked: %0d traces (at least %0d), %0d samples, %0d blocks",
           traces_checked,
           min_traces,
           samples_checked,
           blocks_checked
           ));
    print_figures();
  endtask

  // The block writes only its ring and its producer index.
  function void check_write_areas();
    longint unsigned ring_end = longint'(ring_base) + 64'(cedar_pkg::BLOCK_WORDS) * ring_blocks;
    cedar_addr_t producer = ctrl_base + cedar_pkg::PRODUCER_OFFSET;
    foreach (sram.write_log[index]) begin
      cedar_addr_t addr = sram.write_log[index].addr;
      if (addr != producer && (longint'(addr) < longint'(ring_base) || longint'(addr) >= ring_end))
        fail($sformatf("write to %06h, outside the ring and the producer index", addr));
    end
  endfunction

  function void print_figures();
    $display(
        "%s: rows %0d, windows frozen %0d, released %0d; triggers accepted %0d lost %0d short %0d; dead periods %0d",
        name, rows_captured, windows_frozen, releases, accepted_total, lost_total, short_total,
        dead_total);
    $display(
        "%s: traces checked %0d (samples %0d; flags: lost %0d, short %0d, gap %0d), dropped %0d; blocks %0d (padded %0d); ring-state checks %0d",
        name, traces_checked, samples_checked, lost_flag_traces, short_flag_traces,
        gap_flag_traces, traces_dropped, blocks_checked, padded_blocks, state_checks);
    $display(
        "%s: register writes %0d reads %0d (counters read while running %0d) slverr %0d; memory writes %0d reads %0d, grant withheld %0d cycles; resets %0d; cycles %0d",
        name, reg_writes, reg_reads, counter_reads_bounded, reg_errors, sram.write_count,
        sram.read_count, sram.withheld_cycles, resets, cycle);
  endfunction
endclass
