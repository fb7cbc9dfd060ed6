// words_env: the word-stream source, the record monitor at the writer's handshake, block
// checks against the C block packer model (close reason of every padded block justified by
// the specification: the next record does not fit, a flush, the flush timeout or the span
// limit), and the tests of the word-stream writer bench.

// One record of the word stream.
class words_record;
  int unsigned     length;
  cedar_data_t     words                                          [$];
  longint unsigned ts;
  int unsigned     drops;
  longint unsigned first_taken;  // cycle its first word was taken
  longint unsigned last_taken;  // cycle its last word was taken
endclass

typedef class words_env;

class words_checker extends cedar_block_checker;
  protected words_env env;

  function new(words_env owner);
    env = owner;
  endfunction

  virtual function void check_block(cedar_block blk);
    env.check_block(blk);
  endfunction
endclass

class words_env;
  localparam writer_cfg_t CFG = WORDS_CFG;
  localparam int unsigned SLOTS = SLOTS_PER_DP;
  localparam int unsigned MAX_LEN = int'(WORDS_CFG.max_record_words);
  localparam int unsigned BLOCK_CYCLES = BLOCK_WORDS + 1;  // payload, header, producer index
  localparam longint unsigned WATCHDOG_CYCLES = 600_000;
  localparam int unsigned POLL_SLACK = 16;
  localparam longint unsigned TIMEOUT_SLACK = 16;

  virtual words_if vif;
  cedar_sram_model sram;
  cedar_block_consumer consumer;
  words_checker block_checker;
  chandle model;
  cedar_rng_pkg::cedar_rng rng;

  // ---- source knobs ----
  bit sources_on;
  int unsigned rec_permille;  // chance per idle cycle that a record starts
  int unsigned word_gap_pct;  // chance that a word of a record is not offered in a cycle
  int unsigned len_mode;  // 0 random 1..MAX_LEN, 1 edges, 2 fixed_len
  int unsigned fixed_len;
  int unsigned drop_pct;  // chance that a record carries drops
  longint unsigned lag_max;  // rec_ts lies up to this many periods before the current time
  longint unsigned ts_start;
  bit garbage_in_reset;
  bit check_rate;  // every block takes one cycle per word
  // Grant high: a block closed by the timeout pads within TIMEOUT_SLACK cycles of its deadline,
  // or as soon as a record in progress at the deadline is complete.
  bit timeout_exact;
  bit ts_set_pending;
  longint unsigned ts_set_value;
  // Records queued by a directed test, sent before random ones.
  words_record directed[$];

  // ---- state ----
  longint unsigned cycle;
  bit in_reset;
  int unsigned phase_cur;
  bit strobe_cur;
  longint unsigned ts_cur;
  longint unsigned ts_hist[$];
  longint unsigned hist_base;
  words_record offering;  // record whose words are being offered (null: none)
  int unsigned offer_index;  // next word of it to offer
  bit offer_valid;  // a word is offered in the current cycle
  words_record taking;  // record whose words the writer is taking
  int unsigned take_index;
  words_record taken[$];  // taken whole, not yet in a checked block
  bit flush_now;
  bit flush_pending;
  longint unsigned flush_req_cycle;
  longint unsigned writer_issue[cedar_addr_t];
  bit writer_waiting;
  int unsigned exposed_pulses;
  longint unsigned exposed_pulse_cycle;
  int unsigned irq_run;
  longint unsigned open_th;  // T_H of the model's open block
  longint unsigned open_last_taken;  // cycle the last word of its last record was taken
  int unsigned serial;

  // ---- statistics ----
  longint unsigned records_offered;
  longint unsigned records_taken;
  longint unsigned words_taken;
  int unsigned blocks_checked;
  int unsigned full_blocks;  // payload used up exactly
  int unsigned nofit_blocks;  // closed because the next record did not fit
  int unsigned flush_blocks;
  int unsigned timeout_blocks;
  int unsigned span_blocks;
  int unsigned flush_dones;
  int unsigned resets_done;
  int unsigned max_len_records;
  int unsigned one_word_records;
  int unsigned saturated_drops;
  longint unsigned span_pad_cycle;
  int unsigned block_cycles[$];

  function new(virtual words_if words_vif, virtual cedar_mem_if port_vif, int unsigned seed);
    vif = words_vif;
    rng = new(64'hBB67_AE85_84CA_A73B ^ {32'h0, seed});
    sram = new(port_vif, seed * 7 + 3);
    sram.max_outstanding = 1;
    consumer = new(sram, CFG.ctrl_base, CFG.ring_base, int'(CFG.ring_blocks), seed * 11 + 5);
    block_checker = new(this);
    consumer.block_check = block_checker;
    model = cbm_dpi_new(int'(CFG.ring_blocks), int'(CFG.ring_base), int'(CFG.ctrl_base));
    if (cbm_dpi_set_source(model, int'(CFG.block_type), MAX_LEN) != 0) begin
      $fatal(1, "tb_writer_words: block model refused the source settings");
    end
    sources_on = 1'b0;
    rec_permille = 0;
    word_gap_pct = 0;
    len_mode = 0;
    fixed_len = 1;
    drop_pct = 10;
    lag_max = 1 << 20;
    ts_start = 0;
    garbage_in_reset = 1'b0;
    check_rate = 1'b0;
    timeout_exact = 1'b0;
    ts_set_pending = 1'b0;
    cycle = 0;
    in_reset = 1'b1;
    hist_base = 1;
    serial = 0;
    records_offered = 0;
    records_taken = 0;
    words_taken = 0;
    blocks_checked = 0;
    full_blocks = 0;
    nofit_blocks = 0;
    flush_blocks = 0;
    timeout_blocks = 0;
    span_blocks = 0;
    flush_dones = 0;
    resets_done = 0;
    max_len_records = 0;
    one_word_records = 0;
    saturated_drops = 0;
    span_pad_cycle = 0;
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
    strobe_cur = 1'b0;
    ts_cur = ts_start;
    offering = null;
    offer_index = 0;
    offer_valid = 1'b0;
    taking = null;
    take_index = 0;
    taken.delete();
    directed.delete();
    flush_now = 1'b0;
    flush_pending = 1'b0;
    writer_waiting = 1'b0;
    exposed_pulses = 0;
    exposed_pulse_cycle = 0;
    irq_run = 0;
    open_th = 0;
  endfunction

  function longint unsigned ts_at(longint unsigned at_cycle);
    if (at_cycle < hist_base || at_cycle - hist_base >= ts_hist.size()) return 0;
    return ts_hist[at_cycle-hist_base];
  endfunction

  // A new record: length by mode, random words, rec_ts shortly before now, random drops.
  function words_record new_record();
    words_record rec = new();
    longint unsigned lag;
    case (len_mode)
      1: begin
        case (rand32() % 6)
          0: rec.length = 1;
          1: rec.length = MAX_LEN;
          2: rec.length = MAX_LEN - 1;
          3: rec.length = 2;
          default: rec.length = rand_range(1, MAX_LEN);
        endcase
      end
      2: rec.length = fixed_len;
      default: rec.length = rand_range(1, MAX_LEN);
    endcase
    for (int unsigned index = 0; index < rec.length; index++) begin
      // The first word carries a serial number, so a lost or repeated record is named.
      rec.words.push_back(index == 0 ? {8'hA5, 24'(serial)} : rand32());
    end
    serial++;
    lag = (rand32() % 8 == 0) ? {rand32(), rand32()} % (longint'(1) << 29) :
        {rand32(), rand32()} % (lag_max + 1);
    rec.ts = (lag > ts_cur) ? 0 : ts_cur - lag;
    rec.drops = 0;
    if (rand32() % 100 < drop_pct) begin
      case (rand32() % 4)
        0: rec.drops = 16'hFFFF;
        1: rec.drops = 1;
        default: rec.drops = rand32() % 65536;
      endcase
    end
    return rec;
  endfunction

  function words_record make_record(int unsigned length, int unsigned drops);
    words_record rec = new_record();
    rec.length = length;
    rec.words.delete();
    for (int unsigned index = 0; index < length; index++) begin
      rec.words.push_back(index == 0 ? {8'h5A, 24'(serial)} : rand32());
    end
    serial++;
    rec.drops = drops;
    return rec;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Per-cycle driver and monitor
  // ---------------------------------------------------------------------------------------
  task start();
    vif.rst_n <= 1'b0;
    drive_idle();
    sram.set_reset(1'b1);
    sram.start();
    consumer.start();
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

  protected function void drive_garbage_fields();
    vif.rec_word  <= rand32();
    vif.rec_first <= rand32() % 2 == 1;
    vif.rec_len   <= REC_LEN_W'(rand32());
    vif.rec_ts    <= TS_W'({rand32(), rand32()});
    vif.rec_drops <= 16'(rand32());
  endfunction

  protected function void drive_idle();
    vif.rec_valid <= garbage_in_reset ? rand32() % 2 == 1 : 1'b0;
    drive_garbage_fields();
    vif.timestamp <= TS_W'(ts_start);
    vif.strobe <= garbage_in_reset ? rand32() % 2 == 1 : 1'b0;
    vif.flush_req <= garbage_in_reset ? rand32() % 2 == 1 : 1'b0;
  endfunction

  // At each rising edge: check what the cycle that ends showed, then drive the next cycle.
  protected function void step();
    int unsigned phase_next;
    bit taken_now;
    cycle++;
    ts_hist.push_back(ts_cur);
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "tb_writer_words: watchdog: test did not finish");
    if (in_reset) begin
      drive_idle();
      return;
    end
    if ($isunknown(vif.rec_ready) || $isunknown(vif.flush_done) || $isunknown(vif.streaming)) begin
      $fatal(1, "tb_writer_words: cycle %0d: unknown writer output", cycle);
    end
    if (vif.streaming !== 1'b0) begin
      $fatal(1, "tb_writer_words: cycle %0d: streaming_o high without a stream source", cycle);
    end
    watch_writer_request();
    taken_now = offer_valid && vif.rec_ready;
    if (taken_now) on_taken();
    if (vif.flush_done) on_flush_done();
    check_exposure_outputs();

    // Next cycle's time base: steps at the edge that ends a strobe cycle.
    phase_next = (phase_cur + 1) % SLOTS;
    if (strobe_cur) begin
      ts_cur = ts_set_pending ? ts_set_value : ts_cur + 1;
      ts_set_pending = 1'b0;
    end
    strobe_cur = (phase_next == SLOTS - 1);
    phase_cur  = phase_next;
    vif.timestamp <= TS_W'(ts_cur);
    vif.strobe <= strobe_cur;

    // Next cycle's offer: a word not taken is held; otherwise the next word or record.
    if (offer_valid && !taken_now) begin
      // Held unchanged until taken.
    end else begin
      offer_valid = 1'b0;
      if (offering != null && offer_index < offering.length) begin
        offer_valid = rand32() % 100 >= word_gap_pct;
      end else begin
        offering = null;
        if (directed.size() > 0) begin
          offering = directed.pop_front();
        end else if (sources_on && rand32() % 1000 < rec_permille) begin
          offering = new_record();
        end
        if (offering != null) begin
          offer_index = 0;
          offer_valid = 1'b1;
          records_offered++;
        end
      end
      if (offer_valid) begin
        drive_garbage_fields();
        vif.rec_word  <= offering.words[offer_index];
        vif.rec_first <= offer_index == 0;
        if (offer_index == 0) begin
          vif.rec_len <= REC_LEN_W'(offering.length);
          vif.rec_ts <= TS_W'(offering.ts);
          vif.rec_drops <= 16'(offering.drops);
        end
        offer_index++;
      end else begin
        drive_garbage_fields();
      end
      vif.rec_valid <= offer_valid;
    end
    vif.flush_req <= flush_now;
    flush_now = 1'b0;
  endfunction

  // A word taken: the offered record's next word.
  protected function void on_taken();
    if (offer_index == 1) begin
      if (taking != null) begin
        $fatal(1, "tb_writer_words: cycle %0d: a record began before the previous one ended",
               cycle);
      end
      taking = offering;
      take_index = 0;
      taking.first_taken = cycle;
    end
    if (taking == null || taking != offering || take_index + 1 != offer_index) begin
      $fatal(1, "tb_writer_words: cycle %0d: word taken out of its record", cycle);
    end
    take_index++;
    words_taken++;
    if (take_index == taking.length) begin
      taking.last_taken = cycle;
      taken.push_back(taking);
      records_taken++;
      if (taking.length == MAX_LEN) max_len_records++;
      if (taking.length == 1) one_word_records++;
      if (taking.drops == 16'hFFFF) saturated_drops++;
      taking = null;
    end
  endfunction

  protected function void watch_writer_request();
    if ($isunknown(vif.wr_request.req))
      $fatal(1, "tb_writer_words: cycle %0d: writer request unknown", cycle);
    if (vif.wr_request.req) begin
      if (!writer_waiting && vif.wr_request.we) writer_issue[vif.wr_request.addr] = cycle;
      writer_waiting = !vif.wr_gnt;
    end else begin
      writer_waiting = 1'b0;
    end
  endfunction

  // Cycle in which the writer placed its latest write to addr into its request register.
  function longint unsigned writer_load_cycle(cedar_addr_t addr);
    if (!writer_issue.exists(addr)) begin
      $fatal(1, "tb_writer_words: cycle %0d: no write to %06h issued by the writer", cycle, addr);
    end
    return writer_issue[addr] - 1;
  endfunction

  protected function void check_exposure_outputs();
    if ($isunknown(vif.block_exposed) || $isunknown(vif.block_irq)) begin
      $fatal(1, "tb_writer_words: cycle %0d: unknown exposure output", cycle);
    end
    if (vif.block_exposed) begin
      exposed_pulses++;
      exposed_pulse_cycle = cycle;
      if (exposed_pulses != consumer.exposed) begin
        $fatal(1, "tb_writer_words: cycle %0d: block_exposed_o pulse %0d, %0d blocks exposed",
               cycle, exposed_pulses, consumer.exposed);
      end
    end
    if (vif.block_irq) begin
      if (irq_run == 0 && (exposed_pulses == 0 || cycle > exposed_pulse_cycle + 2)) begin
        $fatal(1, "tb_writer_words: cycle %0d: block_irq_o rose without a block exposed", cycle);
      end
      irq_run++;
    end else if (irq_run != 0) begin
      if (irq_run != int'(CFG.irq_pulse_cycles)) begin
        $fatal(1, "tb_writer_words: cycle %0d: block_irq_o high %0d cycles, expected %0d", cycle,
               irq_run, CFG.irq_pulse_cycles);
      end
      irq_run = 0;
    end
  endfunction

  protected function void on_flush_done();
    flush_dones++;
    if (!flush_pending)
      $fatal(1, "tb_writer_words: cycle %0d: flush done with no flush requested", cycle);
    if (taken.size() != 0 || cbm_dpi_open_records(model) != 0 || cbm_dpi_pending(model) != 0) begin
      $fatal(1, "tb_writer_words: cycle %0d: flush done with %0d records not in exposed blocks",
             cycle, taken.size() + cbm_dpi_open_records(model));
    end
    flush_pending = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Block checks
  // ---------------------------------------------------------------------------------------
  protected function void feed(words_record rec);
    int result;
    if (cbm_dpi_open_records(model) == 0) open_th = rec.ts;
    foreach (rec.words[index]) cbm_dpi_word(model, rec.words[index]);
    result = cbm_dpi_record_words(model, rec.ts, rec.drops);
    if (result < 0) $fatal(1, "tb_writer_words: model refused a record of %0d words", rec.length);
    // The record opened the next block when the one before was completed for it.
    if (cbm_dpi_open_records(model) == 1) open_th = rec.ts;
    open_last_taken = rec.last_taken;
  endfunction

  function void check_block(cedar_block blk);
    int unsigned count = blk.words[HDR_COUNT];
    int unsigned cycles;
    if (cbm_dpi_pending(model) != 0) begin
      $fatal(1, "tb_writer_words: block %0d: the model already holds a block", blk.block_number);
    end
    // Records taken, in order, into the model until it completes a block or holds the
    // header's count.
    while (cbm_dpi_pending(
        model
    ) == 0 && cbm_dpi_open_records(
        model
    ) < count && taken.size() > 0) begin
      feed(taken.pop_front());
    end
    if (cbm_dpi_pending(model) == 0) begin
      if (cbm_dpi_open_records(model) != count) begin
        $fatal(1, "tb_writer_words: block %0d holds %0d records; %0d were taken whole",
               blk.block_number, count, cbm_dpi_open_records(model));
      end
      justify_close(blk);
    end else begin
      full_blocks++;
    end
    compare_block(blk);
    cycles = int'(blk.exposed_cycle - blk.first_payload.cycle + 1);
    block_cycles.push_back(cycles);
    if (check_rate && cycles != BLOCK_CYCLES) begin
      $fatal(
          1,
          "tb_writer_words: block %0d took %0d cycles from its first payload word to its exposure, expected %0d",
          blk.block_number, cycles, BLOCK_CYCLES);
    end
  endfunction

  // A block exposed with fewer words than a payload: the record after its last one does not
  // fit, a flush was requested, the flush timeout has passed or the span limit was reached.
  protected function void justify_close(cedar_block blk);
    int unsigned room = PAYLOAD_WORDS - cbm_dpi_open_words(model);
    int unsigned next_length = 0;
    longint unsigned first_load;
    longint unsigned pad_cycle;
    longint unsigned deadline;
    if (taken.size() > 0) next_length = taken[0].length;
    else if (taking != null) next_length = taking.length;
    else if (offering != null && offer_valid && offer_index == 1) next_length = offering.length;
    first_load = writer_load_cycle(blk.address + cedar_addr_t'(HEADER_WORDS));
    pad_cycle = writer_load_cycle(
        blk.address + cedar_addr_t'(HEADER_WORDS + cbm_dpi_open_words(model))) + 1;
    deadline = first_load + 1 + longint'(CFG.flush_timeout) * SLOTS;
    if (next_length > room) begin
      nofit_blocks++;
    end else if (flush_pending) begin
      flush_blocks++;
    end else if (CFG.flush_timeout != 0 && pad_cycle + 2 * SLOTS >= deadline) begin
      // A record whose words were being taken at the deadline is completed first.
      longint unsigned due = (open_last_taken > deadline) ? open_last_taken : deadline;
      if (timeout_exact && pad_cycle > due + TIMEOUT_SLACK) begin
        $fatal(
            1,
            "tb_writer_words: block %0d: flush timeout deadline cycle %0d, padding only from cycle %0d",
            blk.block_number, deadline, pad_cycle);
      end
      if (timeout_exact) begin
        $display(
            "tb_writer_words: block %0d closed by the flush timeout: deadline cycle %0d, last record complete %0d, padding from %0d",
            blk.block_number, deadline, open_last_taken, pad_cycle);
      end
      timeout_blocks++;
    end else if (ts_at(
            pad_cycle
        ) - open_th >= longint'(BLOCK_SPAN_LIMIT) && ts_at(
            pad_cycle
        ) >= open_th) begin
      span_blocks++;
      span_pad_cycle = pad_cycle;
    end else begin
      $fatal(
          1,
          "tb_writer_words: block %0d closed padded with %0d records (%0d words free, next record %0d words) with no flush, before its timeout (padding from cycle %0d, deadline %0d) and within the span limit",
          blk.block_number, cbm_dpi_open_records(model), room, next_length, pad_cycle, deadline);
    end
    void'(cbm_dpi_close(model));
  endfunction

  protected function void compare_block(cedar_block blk);
    int unsigned mismatches = 0;
    if (cbm_dpi_pending(model) != 1) begin
      $fatal(1, "tb_writer_words: block %0d: model holds %0d blocks", blk.block_number,
             cbm_dpi_pending(model));
    end
    if (cbm_dpi_head_sequence(
            model
        ) != blk.block_number || cbm_dpi_head_address(
            model
        ) != 32'(blk.address)) begin
      $fatal(1, "tb_writer_words: block %0d at %06h, model expects block %0d at %06h",
             blk.block_number, blk.address, cbm_dpi_head_sequence(model), cbm_dpi_head_address(
             model));
    end
    for (int unsigned word = 0; word < BLOCK_WORDS; word++) begin
      if (blk.words[word] !== cbm_dpi_head_word(model, word)) begin
        if (mismatches < 8) begin
          $display("tb_writer_words: block %0d word %0d: %08h, model %08h", blk.block_number, word,
                   blk.words[word], cbm_dpi_head_word(model, word));
        end
        mismatches++;
      end
    end
    if (mismatches != 0) begin
      $fatal(1, "tb_writer_words: block %0d differs from the model in %0d words", blk.block_number,
             mismatches);
    end
    blocks_checked++;
    cbm_dpi_pop(model);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Test steps
  // ---------------------------------------------------------------------------------------
  task wait_cycles(int unsigned count);
    repeat (count) @(posedge vif.clk_i);
  endtask

  // The source has offered and the writer taken every record.
  task wait_source_idle(int unsigned limit);
    for (
        int unsigned waited = 0;
        waited < limit && (offering != null || directed.size() > 0 || taking != null);
        waited++
    ) begin
      @(posedge vif.clk_i);
    end
    if (offering != null || directed.size() > 0 || taking != null) begin
      $fatal(1, "tb_writer_words: cycle %0d: source still busy after %0d cycles", cycle, limit);
    end
  endtask

  // Sources off and idle, then a flush; returns when the flush is done.
  task flush(int unsigned limit = 40000);
    sources_on = 1'b0;
    wait_source_idle(limit);
    wait_cycles(2);
    flush_pending = 1'b1;
    flush_req_cycle = cycle;
    flush_now = 1'b1;
    for (int unsigned waited = 0; waited < limit && flush_pending; waited++) begin
      @(posedge vif.clk_i);
    end
    if (flush_pending) $fatal(1, "tb_writer_words: cycle %0d: flush not done", cycle);
    wait_cycles(4);
  endtask

  task apply_reset(int unsigned low_cycles);
    #0.4;
    vif.rst_n = 1'b0;
    in_reset  = 1'b1;
    sram.set_reset(1'b1);
    wait_cycles(low_cycles);
    @(negedge vif.clk_i);
    drive_idle();
    #0.1;
    vif.rst_n = 1'b1;
    sram.set_reset(1'b0);
    consumer.reset();
    cbm_dpi_reset(model);
    clear_state();
    in_reset = 1'b0;
    resets_done++;
  endtask

  task wait_exposed(int unsigned blocks, int unsigned limit);
    for (int unsigned waited = 0; waited < limit && consumer.exposed < blocks; waited++) begin
      @(posedge vif.clk_i);
    end
    if (consumer.exposed < blocks) begin
      $fatal(1, "tb_writer_words: cycle %0d: %0d blocks exposed, %0d expected", cycle,
             consumer.exposed, blocks);
    end
  endtask

  task run_sources(int unsigned permille, int unsigned cycles);
    rec_permille = permille;
    sources_on   = 1'b1;
    wait_cycles(cycles);
  endtask

  // End of every test: every record taken is in an exposed block, nothing else was written.
  task finish();
    wait_cycles(200);
    if (taken.size() != 0 || taking != null || cbm_dpi_open_records(
            model
        ) != 0 || cbm_dpi_pending(
            model
        ) != 0) begin
      $fatal(1, "tb_writer_words: %0d records taken and never exposed",
             taken.size() + cbm_dpi_open_records(model));
    end
    if (consumer.unexposed_words() != 0) begin
      $fatal(1, "tb_writer_words: %0d ring words written outside exposed blocks",
             consumer.unexposed_words());
    end
    consumer.final_check();
    if (exposed_pulses != consumer.exposed) begin
      $fatal(1, "tb_writer_words: %0d block_exposed_o pulses for %0d blocks", exposed_pulses,
             consumer.exposed);
    end
    if (blocks_checked == 0) $fatal(1, "tb_writer_words: no block checked");
  endtask

  function void report(string test_name);
    int unsigned min_cycles = 0;
    int unsigned max_cycles = 0;
    foreach (block_cycles[index]) begin
      if (index == 0 || block_cycles[index] < min_cycles) min_cycles = block_cycles[index];
      if (block_cycles[index] > max_cycles) max_cycles = block_cycles[index];
    end
    $display(
        "tb_writer_words: %s: %0d blocks checked (%0d full, %0d closed as the next record did not fit, %0d by flush, %0d by timeout, %0d by span), %0d resets",
        test_name, blocks_checked, full_blocks, nofit_blocks, flush_blocks, timeout_blocks,
        span_blocks, resets_done);
    $display(
        "tb_writer_words: %s: records offered %0d, taken %0d (%0d words; %0d of %0d words, %0d of one word, %0d with rec_drops 65535)",
        test_name, records_offered, records_taken, words_taken, max_len_records, MAX_LEN,
        one_word_records, saturated_drops);
    if (block_cycles.size() > 0) begin
      $display("tb_writer_words: %s: cycles per block (1025 words) %0d..%0d", test_name,
               min_cycles, max_cycles);
    end
    $display("tb_writer_words: %s: grant withheld in %0d request cycles, %0d consumer-index reads",
             test_name, sram.withheld_cycles, consumer.consumer_reads.size());
  endfunction

  // Consumer-index reads of one ring-full episode follow each other every poll_interval.
  function int unsigned check_polls();
    int unsigned polls = 0;
    int unsigned interval = int'(CFG.poll_interval);
    for (int index = 1; index < consumer.consumer_reads.size(); index++) begin
      longint unsigned spacing = consumer.consumer_reads[index] - consumer.consumer_reads[index-1];
      if (spacing < interval) begin
        $fatal(1, "tb_writer_words: consumer index read %0d cycles after the previous one",
               spacing);
      end
      // Reads of one ring-full wait, told from the next wait's first read by their spacing.
      if (spacing < 2 * interval || spacing <= interval + POLL_SLACK) begin
        if (spacing > interval + POLL_SLACK) begin
          $fatal(1, "tb_writer_words: consumer index re-read after %0d cycles (interval %0d)",
                 spacing, interval);
        end
        polls++;
      end
    end
    return polls;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------------------
  task run_test(string test_name);
    if (cbm_dpi_selftest(0) != 0) $fatal(1, "tb_writer_words: block model self-test failed");
    $display("tb_writer_words: test %s", test_name);
    case (test_name)
      "random_init": begin
        garbage_in_reset = 1'b1;
        sram.fill_random(CFG.ring_base, BLOCK_WORDS * int'(CFG.ring_blocks));
        sram.fill_random(CFG.ctrl_base, 2);
      end
      "random": ts_start = 48'h7FFE_FFFF_F000 + 48'(rand32() % 4096);
      "span_limit": ts_start = 48'h0000_1234_0000;
      default: ts_start = 48'(rand32()) << 8;
    endcase
    start();
    wait_cycles(3 + rand32() % 20);
    @(negedge vif.clk_i);
    garbage_in_reset = 1'b0;
    drive_idle();
    #0.1;
    vif.rst_n = 1'b1;
    sram.set_reset(1'b0);
    consumer.reset();
    clear_state();
    in_reset = 1'b0;
    case (test_name)
      "full_rate": test_full_rate();
      "edges": test_edges();
      "random": test_random();
      "ring_full": test_ring_full();
      "flush_timeout": test_flush_timeout();
      "span_limit": test_span_limit();
      "reset": test_reset();
      "random_init": test_random();
      default: $fatal(1, "tb_writer_words: unknown test %s", test_name);
    endcase
    finish();
    report(test_name);
  endtask

  // Grant always high and a word offered in every cycle: one word per cycle for every block,
  // the ones closed because the next record does not fit included.
  task test_full_rate();
    sram.set_grant(100, 1);
    check_rate   = 1'b1;
    word_gap_pct = 0;
    run_sources(1000, 8 * BLOCK_CYCLES);
    sources_on = 1'b0;
    wait_source_idle(4 * BLOCK_CYCLES);
    check_rate = 1'b0;
    flush();
    if (nofit_blocks < 4) $fatal(1, "tb_writer_words: only %0d no-fit closes", nofit_blocks);
  endtask

  // Directed lengths: blocks filled exactly by equal records (127 x 8, 1 x 1016, 133 x 7 and
  // an 85-word record into the rest), a record of the exact room left, one a word too long.
  task test_edges();
    sram.set_grant(85, 4);
    word_gap_pct = 20;
    for (int index = 0; index < 8; index++) directed.push_back(make_record(127, index));
    for (int index = 0; index < 1016; index++)
      directed.push_back(make_record(1, index % 97 == 0 ? 16'hFFFF : 0));
    for (int index = 0; index < 7; index++) directed.push_back(make_record(133, 0));
    directed.push_back(make_record(85, 3));
    // 7 x 133 + 84 leaves one word: a one-word record fills it, a two-word one does not.
    for (int index = 0; index < 7; index++) directed.push_back(make_record(133, 0));
    directed.push_back(make_record(84, 0));
    directed.push_back(make_record(1, 1));
    for (int index = 0; index < 7; index++) directed.push_back(make_record(133, 0));
    directed.push_back(make_record(84, 0));
    directed.push_back(make_record(2, 2));
    wait_source_idle(40000);
    flush();
    if (full_blocks < 4 || nofit_blocks < 1 || flush_blocks < 1) begin
      $fatal(1, "tb_writer_words: %0d exactly full blocks and %0d no-fit closes", full_blocks,
             nofit_blocks);
    end
  endtask

  // Random lengths, gaps between words, drops and timestamps under random grant withholding,
  // with flushes, sparse spells that close blocks by the timeout, and ring-full spells.
  task test_random();
    sram.set_read_latency(1, 5);
    len_mode = 1;
    for (int round = 0; round < 6; round++) begin
      sram.set_grant(70 + rand32() % 30, 1 + rand32() % 12);
      word_gap_pct  = rand32() % 40;
      consumer.hold = (round == 2);
      run_sources(20 + rand32() % 200, 6000);
      consumer.hold = 1'b0;
      if (round % 2 == 1) begin
        flush();
      end else begin
        // Sparse: the open block closes by the flush timeout (or stays open if it is 0).
        run_sources(1, (CFG.flush_timeout != 0) ? int'(CFG.flush_timeout) * SLOTS + 3000 : 8000);
      end
    end
    flush();
    // With the flush timeout disabled (0) no block may close by it: justify_close refuses one.
    if (blocks_checked < 10 || nofit_blocks == 0 || flush_blocks == 0 ||
        (CFG.flush_timeout != 0 && timeout_blocks == 0)) begin
      $fatal(1, "tb_writer_words: close reasons not all reached");
    end
    if (sram.withheld_cycles == 0) $fatal(1, "tb_writer_words: grant never withheld");
  endtask

  // Ring full: the consumer releases nothing; the writer polls, the source is held off, then
  // everything resumes.
  task test_ring_full();
    int unsigned polls;
    sram.set_grant(100, 1);
    consumer.hold = 1'b1;
    run_sources(300, (int'(CFG.ring_blocks) + 2) * 3 * BLOCK_CYCLES);
    wait_exposed(int'(CFG.ring_blocks), 20000);
    wait_cycles(10 * int'(CFG.poll_interval));
    if (vif.ring_full !== 1'b1) $fatal(1, "tb_writer_words: ring_full_o low with the ring full");
    if (consumer.exposed != int'(CFG.ring_blocks)) $fatal(1, "tb_writer_words: ring overrun");
    consumer.delay_min = 50;
    consumer.delay_max = 300;
    consumer.hold = 1'b0;
    run_sources(300, 6000);
    flush();
    polls = check_polls();
    if (polls < 4) $fatal(1, "tb_writer_words: only %0d polls at the poll interval", polls);
    $display("tb_writer_words: ring_full: %0d polls at the poll interval", polls);
  endtask

  // Sparse records: blocks close by the flush timeout; a record whose words straddle the
  // deadline (a long gap between its words) stays whole in its block.
  task test_flush_timeout();
    sram.set_grant(100, 1);
    timeout_exact = 1'b1;
    for (int index = 0; index < 6; index++) begin
      directed.push_back(make_record(rand_range(1, MAX_LEN), index));
      wait_cycles(int'(CFG.flush_timeout) * SLOTS / 3);
    end
    word_gap_pct = 99;
    directed.push_back(make_record(MAX_LEN, 0));
    wait_cycles(int'(CFG.flush_timeout) * SLOTS * 2);
    word_gap_pct = 0;
    wait_source_idle(40000);
    wait_cycles(int'(CFG.flush_timeout) * SLOTS + 2000);
    if (timeout_blocks < 2)
      $fatal(1, "tb_writer_words: %0d blocks closed by timeout", timeout_blocks);
    flush();
  endtask

  // Span limit: the time base jumps to three periods short of T_H + BLOCK_SPAN_LIMIT; the block
  // closes, padded, once the time base gets there.
  task test_span_limit();
    longint unsigned reach_cycle = 0;
    longint unsigned th;
    sram.set_grant(100, 1);
    lag_max = 0;
    directed.push_back(make_record(7, 1));
    directed.push_back(make_record(MAX_LEN < 100 ? MAX_LEN : 100, 0));
    wait_source_idle(2000);
    wait_cycles(100);
    if (consumer.exposed != 0 || taken.size() != 2)
      $fatal(1, "tb_writer_words: span block not open");
    th = taken[0].ts;
    ts_set_value = th + longint'(BLOCK_SPAN_LIMIT) - 3;
    ts_set_pending = 1'b1;
    wait_cycles(2000);
    if (span_blocks != 1 || consumer.exposed != 1) begin
      $fatal(1, "tb_writer_words: %0d blocks closed by the span limit, %0d exposed", span_blocks,
             consumer.exposed);
    end
    foreach (ts_hist[index]) begin
      if (ts_hist[index] >= th + longint'(BLOCK_SPAN_LIMIT)) begin
        reach_cycle = hist_base + index;
        break;
      end
    end
    if (reach_cycle == 0 || span_pad_cycle < reach_cycle || span_pad_cycle > reach_cycle + 16) begin
      $fatal(1, "tb_writer_words: span close padded from cycle %0d; the limit was reached at %0d",
             span_pad_cycle, reach_cycle);
    end
    $display("tb_writer_words: span_limit: limit reached at cycle %0d, padding from cycle %0d",
             reach_cycle, span_pad_cycle);
    run_sources(200, 3000);
    flush();
  endtask

  // Reset in operation, in the middle of records and blocks; numbering restarts, the next
  // blocks are whole and correct.
  task test_reset();
    for (int round = 0; round < 4; round++) begin
      sram.set_grant(60 + rand32() % 41, 1 + rand32() % 8);
      word_gap_pct = rand32() % 30;
      run_sources(50 + rand32() % 300, 1500 + rand32() % 3000);
      apply_reset(1 + rand32() % 10);
    end
    sram.set_grant(80, 4);
    run_sources(200, 5000);
    flush();
    if (blocks_checked < 3) $fatal(1, "tb_writer_words: only %0d blocks checked", blocks_checked);
  endtask

endclass
