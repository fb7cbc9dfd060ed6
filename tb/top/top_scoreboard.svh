// top_scoreboard: feeds every sample set, with the run windows and coefficient switches the
// chip reported, to the channel model, and checks every exposed block against the block
// packer model: records bit-exact and in emission order, header fields, CRC and padding.
// Drops are recognised as expected records missing from the stream; they must carry the gap
// flag and the header drop count, and are allowed only where a test permits them. With a
// flush timeout configured, a padded block may also close a run window's block mid-run.
class top_scoreboard;
  localparam int unsigned CH = cedar_pkg::MAX_CHANNELS;
  localparam int unsigned RPB = cedar_pkg::RECORDS_PER_BLOCK;
  typedef bit [cedar_pkg::SAMPLE_W-1:0] code_t;

  typedef struct {
    longint unsigned ts;
    code_t codes[CH];
  } sample_set_t;

  typedef struct {
    longint unsigned apply_ts;
    bit is_chan_cfg;
    bit [31:0] k1;
    bit [31:0] k2;
    bit [31:0] threshold;
    bit [31:0] cfg_word;
  } bank_change_t;

  typedef struct {
    bit [31:0] word0;
    bit [31:0] word1;
    longint unsigned ts_full;
    longint unsigned emit_ts;
  } exp_rec_t;

  typedef struct {
    longint unsigned ts;
    bit run;
  } run_change_t;

  cedar_pkg::cfg_t cfg;
  int unsigned channels;
  chandle block_model;
  top_channel_model chan_model[CH];

  // Time and the horizon: the model runs only over periods whose run flag and banks are known.
  longint unsigned captures;  // capture edges since reset: timestamp of the next capture
  longint unsigned model_ts;  // next period the channel model takes
  int unsigned holds;  // commands in flight that can change what a period means
  longint unsigned hold_ts;  // first period a command in flight may affect
  local sample_set_t samples[$];

  // Configuration as the model applies it.
  bit [31:0] shadow_k1[CH];
  bit [31:0] shadow_k2[CH];
  bit [31:0] shadow_thr[CH];
  bit [31:0] shadow_cfg[CH];
  local bank_change_t changes[CH][$];
  local run_change_t run_changes[$];
  longint unsigned stop_history[$];  // first stopped period of every stop that ended a run
  bit model_running;
  bit run_requested;  // last run/stop command reply seen was a run

  // Records and drops.
  exp_rec_t expected[$];
  bit drops_allowed;
  // flush_timeout is set: a padded event block may be closed by the timeout, with no stop and
  // no records dropped after it; records missing after it are counted at the next block.
  bit timeout_mode;
  // A bench-side preset of the merge's pending gap count: the difference between the value
  // deposited and the one it replaced, added to the next gap-flagged record's count.
  longint gap_bias;
  longint unsigned max_record_gap;  // largest gap count handed to the block model
  int unsigned full_periods;  // periods in which every channel emitted a record
  // Merge-FIFO drops happen when a record arrives, and the gap flag goes to the next record
  // accepted into staging in time, which may precede the dropped record in stream order. With
  // loose_gaps a block's gap flags, drop flag, drop count and CRC are not taken from the block
  // model but checked against bounds: the drop counts of the headers so far are at least the
  // records missing before the last record of the block, and at most all records missing.
  bit loose_gaps;
  longint unsigned header_drops;  // sum of the header drop counts since reset
  longint unsigned dropped_before_last;  // records missing before the last record checked
  longint unsigned records_emitted;  // model records of running periods since reset
  longint unsigned records_matched;
  longint unsigned records_dropped;  // expected records missing from the blocks
  local int unsigned carried_drops;  // drops since the last record accepted into staging
  int unsigned max_drop_run;
  int unsigned max_records_per_period;
  int unsigned gap_records;  // records in blocks with the gap flag
  int unsigned over_range_records;  // matched records with the over-range flag
  int unsigned long_records;  // matched records with the long-pulse flag
  int unsigned model_long_records;  // records the model emitted with the long-pulse flag
  longint unsigned model_long_emit_ts;  // period in which the model emitted the last of them
  // A grant withholding the test measures: from SRAM cycle mark_cycle, the records that reach
  // memory after it and precede the first drop after it were all held inside the chip
  // (staging and the writer) when that drop happened.
  longint unsigned mark_cycle;
  bit mark_set;
  bit mark_dropped;
  int unsigned accepted_after_mark;
  longint unsigned total_emitted;  // over all resets, for the test's figures
  longint unsigned total_matched;
  longint unsigned total_dropped;

  // Blocks.
  top_block pending[$];
  int unsigned blocks_checked;
  int unsigned event_blocks;
  int unsigned stream_blocks;
  int unsigned padded_blocks;
  int unsigned drop_flag_blocks;
  bit stream_active;
  longint unsigned stream_start_ts;
  longint unsigned last_stream_th;
  bit stream_stop_pending;
  int unsigned stream_stop_sequence;
  local longint unsigned retry_ts;
  local longint unsigned emitted_hist[longint unsigned];
  localparam longint unsigned HIST_PERIODS = 1024;
  bit final_mode;

  function new(cedar_pkg::cfg_t cfg);
    // Typed locals: Verilator 5.052 does not mask a packed-struct field passed as an argument.
    int unsigned ring_blocks = cfg.ring_blocks;
    int unsigned ring_base = cfg.ring_base;
    int unsigned ctrl_base = cfg.ctrl_base;
    int unsigned long_limit = cfg.long_pulse_limit;
    this.cfg = cfg;
    channels = cfg.channels;
    timeout_mode = cfg.flush_timeout != 0;
    block_model = cbm_dpi_new(ring_blocks, ring_base, ctrl_base);
    for (int ch = 0; ch < CH; ch++) chan_model[ch] = new(ch, long_limit);
    chip_reset();
  endfunction

  // The chip was reset: timestamps, banks, block numbering and the record stream restart.
  function void chip_reset();
    captures = 0;
    model_ts = 0;
    holds = 0;
    gap_bias = 0;
    samples.delete();
    for (int ch = 0; ch < CH; ch++) begin
      chan_model[ch].reset();
      shadow_k1[ch]  = cedar_pkg::COEF_RESET.k1;
      shadow_k2[ch]  = cedar_pkg::COEF_RESET.k2;
      shadow_thr[ch] = cedar_pkg::COEF_RESET.threshold;
      shadow_cfg[ch] = cedar_pkg::CHAN_CFG_RESET;
      changes[ch].delete();
    end
    run_changes.delete();
    model_running = 1'b0;
    run_requested = 1'b0;
    expected.delete();
    total_emitted += records_emitted;
    total_matched += records_matched;
    total_dropped += records_dropped;
    records_emitted = 0;
    records_matched = 0;
    records_dropped = 0;
    emitted_hist.delete();
    stop_history.delete();
    carried_drops = 0;
    header_drops = 0;
    dropped_before_last = 0;
    pending.delete();
    stream_active = 1'b0;
    stream_stop_pending = 1'b0;
    retry_ts = 0;
    cbm_dpi_reset(block_model);
  endfunction

  function void fail(string msg);
    $fatal(1, "scoreboard @%0d: %s", captures, msg);
  endfunction

  // --- inputs from the pulse source ------------------------------------------------------
  function void add_samples(longint unsigned ts, code_t codes[CH]);
    sample_set_t set;
    set.ts = ts;
    set.codes = codes;
    samples.push_back(set);
  endfunction

  function void capture_edge(longint unsigned ts);
    if (ts != captures) fail($sformatf("capture of timestamp %0d, expected %0d", ts, captures));
    captures = ts + 1;
    advance();
  endfunction

  // --- inputs from the payload computer --------------------------------------------------
  // A command that may change the meaning of periods from now on holds the model here.
  function void hold();
    if (holds == 0) hold_ts = captures;
    holds++;
  endfunction

  function void release_hold();
    if (holds == 0) fail("hold released twice");
    holds--;
    advance();
  endfunction

  function void add_run_change(longint unsigned ts, bit run);
    run_change_t change;
    if (ts < model_ts) fail($sformatf("run change at %0d, model already at %0d", ts, model_ts));
    change.ts  = ts;
    change.run = run;
    run_changes.push_back(change);
    run_requested = run;
  endfunction

  function void add_bank_change(int channel, longint unsigned apply_ts, bit is_chan_cfg,
                                bit [31:0] k1, bit [31:0] k2, bit [31:0] threshold,
                                bit [31:0] cfg_word);
    bank_change_t change;
    if (apply_ts < model_ts)
      fail($sformatf("bank switch at %0d, model already at %0d", apply_ts, model_ts));
    change.apply_ts = apply_ts;
    change.is_chan_cfg = is_chan_cfg;
    change.k1 = k1;
    change.k2 = k2;
    change.threshold = threshold;
    change.cfg_word = cfg_word;
    changes[channel].push_back(change);
  endfunction

  function longint unsigned horizon();
    return (holds != 0 && hold_ts < captures) ? hold_ts : captures;
  endfunction

  // --- the channel model -----------------------------------------------------------------
  function void advance();
    longint unsigned limit = horizon();
    bit progressed = 1'b0;
    while (model_ts < limit && samples.size() != 0) begin
      step_period(samples.pop_front());
      progressed = 1'b1;
    end
    if (progressed && pending.size() != 0 && model_ts >= retry_ts) check_blocks();
  endfunction

  local function void step_period(sample_set_t set);
    bit [31:0] word0;
    bit [31:0] word1;
    exp_rec_t rec;
    int unsigned period_records = 0;
    if (set.ts != model_ts) fail($sformatf("sample set %0d, model at %0d", set.ts, model_ts));
    emitted_hist[model_ts] = records_emitted;
    if (model_ts >= HIST_PERIODS) emitted_hist.delete(model_ts - HIST_PERIODS);
    while (run_changes.size() != 0 && run_changes[0].ts <= model_ts)
    model_running = run_changes.pop_front().run;
    for (int ch = 0; ch < int'(channels); ch++) begin
      while (changes[ch].size() != 0 && changes[ch][0].apply_ts <= model_ts) begin
        bank_change_t change = changes[ch].pop_front();
        if (change.is_chan_cfg) shadow_cfg[ch] = change.cfg_word;
        else begin
          shadow_k1[ch]  = change.k1;
          shadow_k2[ch]  = change.k2;
          shadow_thr[ch] = change.threshold;
        end
      end
      if (chan_model[ch].step(
              shadow_k1[ch],
              shadow_k2[ch],
              shadow_thr[ch],
              shadow_cfg[ch],
              set.codes[ch],
              set.ts,
              model_running,
              word0,
              word1
          )) begin
        rec.word0   = word0;
        rec.word1   = word1;
        rec.emit_ts = set.ts;
        rec.ts_full = set.ts - longint'(set.ts[31:0] - word1);
        expected.push_back(rec);
        if (word0[24+cedar_pkg::FLAG_LONG_PULSE]) begin
          model_long_records++;
          model_long_emit_ts = set.ts;
        end
        records_emitted++;
        period_records++;
      end
    end
    if (period_records > max_records_per_period) max_records_per_period = period_records;
    if (period_records == channels) full_periods++;
    model_ts++;
  endfunction

  // --- blocks ----------------------------------------------------------------------------
  function void add_block(top_block blk);
    pending.push_back(blk);
    check_blocks();
  endfunction

  // The stop reply: a stream in progress ends with the blocks exposed up to producer_now.
  function void stop_seen(int unsigned producer_now);
    if (stream_active) begin
      stream_stop_pending  = 1'b1;
      stream_stop_sequence = producer_now;
      maybe_stop_stream();
    end
  endfunction

  // Once every stream block exposed before the stop has been checked, no more are due.
  local function void maybe_stop_stream();
    if (stream_stop_pending && cbm_dpi_produced(block_model) >= stream_stop_sequence) begin
      cbm_dpi_stream_stop(block_model);
      stream_stop_pending = 1'b0;
      stream_active = 1'b0;
    end
  endfunction

  // The writer may issue the first stream word before the reply arrives, so the header time
  // is bounded below by the doorbell.
  function void stream_started(int unsigned blocks, longint unsigned doorbell_ts);
    cbm_dpi_stream_start(block_model, blocks);
    stream_active   = 1'b1;
    stream_start_ts = doorbell_ts;
    last_stream_th  = 0;
  endfunction

  local function bit record_equal(bit [31:0] word0, bit [31:0] word1, exp_rec_t rec);
    return (word0 & ~cbm_rec_gap_mask()) == rec.word0 && word1 == rec.word1;
  endfunction

  local function bit [31:0] cbm_rec_gap_mask();
    return 32'h1 << (24 + cedar_pkg::FLAG_GAP);
  endfunction

  // Every record of a block was emitted before the block was exposed, so once the model has
  // passed the exposure the expected stream holds all of them.
  local function bit expected_complete(top_block blk);
    return final_mode || model_ts >= blk.seen_ts;
  endfunction

  // Records emitted by the model in the periods before ts (a lower bound for old periods).
  function longint unsigned emitted_before(longint unsigned ts);
    if (ts >= model_ts) return records_emitted;
    if (emitted_hist.exists(ts)) return emitted_hist[ts];
    return 0;
  endfunction

  function void check_blocks();
    while (pending.size() != 0) begin
      if (!check_block(pending[0])) return;
      void'(pending.pop_front());
    end
  endfunction

  // Returns 0 if the block cannot be decided yet.
  local function bit check_block(top_block blk);
    bit [7:0] btype = blk.block_type();
    if (blk.word(
            cedar_pkg::HDR_MAGIC
        ) [31:16] != cedar_pkg::BLOCK_MAGIC || blk.word(
            cedar_pkg::HDR_MAGIC
        ) [15:8] != 8'(cedar_pkg::HEADER_WORDS))
      fail($sformatf(
           "block %0d: magic word 0x%08h", blk.seq_number(), blk.word(cedar_pkg::HDR_MAGIC)));
    if (blk.word(cedar_pkg::HDR_SEQUENCE) != blk.seq_number())
      fail($sformatf(
           "block exposed as number %0d has sequence %0d",
           blk.seq_number(),
           blk.word(
               cedar_pkg::HDR_SEQUENCE
           )
           ));
    if (btype == cedar_pkg::BLOCK_TYPE_STREAM) return check_stream_block(blk);
    if (btype != cedar_pkg::BLOCK_TYPE_EVENT)
      fail($sformatf("block %0d: type 0x%02h", blk.seq_number(), btype));
    return check_event_block(blk);
  endfunction

  local function bit check_stream_block(top_block blk);
    longint unsigned th = blk.header_ts();
    maybe_stop_stream();
    if (!stream_active || cbm_dpi_streaming(block_model) == 0)
      fail($sformatf("stream block %0d where no stream block is due", blk.seq_number()));
    // The header time is when the block's first word was issued: after the command, before
    // the payload computer saw the block, later than the previous block's.
    if (th < stream_start_ts || th > blk.seen_ts || (last_stream_th != 0 && th <= last_stream_th))
      fail($sformatf(
           "stream block %0d: header timestamp %0d outside [%0d, %0d] or not after %0d",
           blk.seq_number(),
           th,
           stream_start_ts,
           blk.seen_ts,
           last_stream_th
           ));
    last_stream_th = th;
    if (cbm_dpi_stream_block(block_model, th) != 1)
      fail($sformatf("stream block %0d: model has no stream block due", blk.seq_number()));
    compare_with_model(blk);
    stream_blocks++;
    if (cbm_dpi_streaming(block_model) == 0) stream_active = 1'b0;
    maybe_stop_stream();
    return 1'b1;
  endfunction

  local function bit check_event_block(top_block blk);
    int unsigned count = blk.count();
    bit padded = blk.flags() [cedar_pkg::BLK_FLAG_PADDED];
    int match_index[$];
    int position = 0;
    longint unsigned stop_ts;
    if (count == 0 || count > RPB)
      fail($sformatf("event block %0d: record count %0d", blk.seq_number(), count));
    // Find every record of the block in the expected stream before consuming any.
    for (int index = 0; index < int'(count); index++) begin
      bit [31:0] word0 = blk.record_word(index, 0);
      bit [31:0] word1 = blk.record_word(index, 1);
      longint unsigned ts_full = blk.record_ts(index);
      int found = -1;
      for (int probe = position; probe < expected.size(); probe++) begin
        if (record_equal(word0, word1, expected[probe]) && expected[probe].ts_full == ts_full) begin
          found = probe;
          break;
        end
        if (!drops_allowed) break;
      end
      if (found < 0) begin
        if (!drops_allowed && position < expected.size())
          fail($sformatf(
               "block %0d record %0d: got word0 0x%08h ts %0d, expected word0 0x%08h ts %0d (emitted at %0d)",
               blk.seq_number(),
               index,
               word0,
               ts_full,
               expected[position].word0,
               expected[position].ts_full,
               expected[position].emit_ts
               ));
        if (expected_complete(blk))
          fail($sformatf(
               "block %0d record %0d: word0 0x%08h ts %0d is not in the expected stream (%0d expected records pending)",
               blk.seq_number(),
               index,
               word0,
               ts_full,
               expected.size()
               ));
        retry_ts = blk.seen_ts;
        return 1'b0;
      end
      match_index.push_back(found);
      position = found + 1;
    end
    // A padded block closes a run window: every later record of that window was dropped.
    // Under a flush timeout it may instead close a block mid-run: nothing is taken for granted
    // then, and records missing after it are counted where the next block resumes the stream.
    if (padded && !timeout_mode) begin
      if (!find_stop_after(expected[match_index[count-1]].emit_ts, stop_ts)) begin
        if (final_mode)
          fail($sformatf(
               "event block %0d is padded but no stop ended its run window", blk.seq_number()));
        return 1'b0;
      end
    end
    position = 0;
    for (int index = 0; index < int'(count); index++) begin
      int skipped = match_index[index] - position;
      exp_rec_t rec = expected[match_index[index]];
      if (skipped > 0) note_drops(skipped, blk.seq_number());
      if (skipped > 0 && mark_set && !mark_dropped && blk.record_cycle[index] > mark_cycle)
        mark_dropped = 1'b1;
      if (mark_set && !mark_dropped && blk.record_cycle[index] > mark_cycle) accepted_after_mark++;
      if (blk.record_word(index, 0) [24+cedar_pkg::FLAG_GAP]) gap_records++;
      if (rec.word0[24+cedar_pkg::FLAG_OVER_RANGE]) over_range_records++;
      if (rec.word0[24+cedar_pkg::FLAG_LONG_PULSE]) long_records++;
      if (cbm_dpi_record(block_model, rec.word0, rec.word1, rec.ts_full, record_gap()) != 0)
        fail("block model refused a record");
      carried_drops = 0;
      records_matched++;
      position = match_index[index] + 1;
    end
    for (int index = 0; index < position; index++) void'(expected.pop_front());
    dropped_before_last = records_dropped;
    if (padded && timeout_mode) begin
      if (cbm_dpi_close(block_model) != 1) fail("block model had no open block to close");
      padded_blocks++;
    end else if (padded) begin
      int tail = 0;
      while (tail < expected.size() && expected[tail].emit_ts < stop_ts) tail++;
      if (tail > 0) note_drops(tail, blk.seq_number());
      for (int index = 0; index < tail; index++) void'(expected.pop_front());
      if (cbm_dpi_close(block_model) != 1) fail("block model had no open block to close");
      padded_blocks++;
    end
    compare_with_model(blk);
    event_blocks++;
    if (blk.flags() [cedar_pkg::BLK_FLAG_DROP]) drop_flag_blocks++;
    return 1'b1;
  endfunction

  // Gap count of the record now taken: the drops carried since the last one, with a preset's
  // bias, saturating at 16 bits as the merge's pending gap count does.
  local function int unsigned record_gap();
    longint gap = longint'(carried_drops);
    if (carried_drops != 0 && gap_bias != 0) begin
      gap += gap_bias;
      gap_bias = 0;
    end
    if (gap > longint'(16'hFFFF)) gap = longint'(16'hFFFF);
    if (gap < 0) fail($sformatf("negative gap count %0d after a preset", gap));
    if (longint'(max_record_gap) < gap) max_record_gap = 64'(gap);
    return 32'(gap);
  endfunction

  local function void note_drops(int count, int unsigned block_number);
    if (!drops_allowed)
      fail($sformatf("%0d expected records missing before or in block %0d", count, block_number));
    carried_drops += count;
    records_dropped += count;
    if (carried_drops > max_drop_run) max_drop_run = carried_drops;
  endfunction

  // First reported stop after period ts.
  local function bit find_stop_after(longint unsigned ts, output longint unsigned stop_ts);
    foreach (stop_history[index]) begin
      if (stop_history[index] > ts) begin
        stop_ts = stop_history[index];
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function void note_stop_ts(longint unsigned ts);
    stop_history.push_back(ts);
  endfunction

  local function void compare_with_model(top_block blk);
    int unsigned mismatches = 0;
    if (cbm_dpi_pending(block_model) == 0)
      fail($sformatf(
           "block %0d (count %0d, flags 0x%0h) exposed but the model has no block due",
           blk.seq_number(),
           blk.count(),
           blk.flags()
           ));
    if (cbm_dpi_head_sequence(
            block_model
        ) != blk.seq_number() || cbm_dpi_head_address(
            block_model
        ) != blk.raw.address)
      fail($sformatf(
           "block %0d at 0x%06h: model expects block %0d at 0x%06h",
           blk.seq_number(),
           blk.raw.address,
           cbm_dpi_head_sequence(
               block_model
           ),
           cbm_dpi_head_address(
               block_model
           )
           ));
    for (int index = 0; index < int'(cedar_pkg::BLOCK_WORDS); index++) begin
      bit [31:0] want = cbm_dpi_head_word(block_model, index);
      bit [31:0] mask = loose_mask(blk, index);
      if ((blk.word(index) & mask) != (want & mask)) begin
        if (mismatches < 8)
          $display(
              "scoreboard: block %0d word %0d: got 0x%08h expected 0x%08h",
              blk.seq_number(),
              index,
              blk.word(
                  index
              ),
              want
          );
        mismatches++;
      end
    end
    if (mismatches != 0)
      fail($sformatf(
           "block %0d: %0d words differ from the block model", blk.seq_number(), mismatches));
    if (loose_gaps && blk.block_type() == cedar_pkg::BLOCK_TYPE_EVENT) check_loose(blk);
    cbm_dpi_pop(block_model);
    blocks_checked++;
  endfunction

  // Bits of a block word compared with the block model: all, except under loose_gaps the
  // drop flag, drop count and CRC of an event block and the gap flag of each record.
  local function bit [31:0] loose_mask(top_block blk, int unsigned index);
    if (!loose_gaps || blk.block_type() != cedar_pkg::BLOCK_TYPE_EVENT) return '1;
    if (index == cedar_pkg::HDR_DROPS || index == cedar_pkg::HDR_CRC) return '0;
    if (index == cedar_pkg::HDR_FLAGS) return ~(32'h1 << cedar_pkg::BLK_FLAG_DROP);
    if (index >= cedar_pkg::HEADER_WORDS && index < cedar_pkg::HEADER_WORDS + 2 * blk.count() &&
        (index - cedar_pkg::HEADER_WORDS) % 2 == 0)
      return ~cbm_rec_gap_mask();
    return '1;
  endfunction

  // The parts of an event block loose_gaps leaves out of the model comparison.
  local function void check_loose(top_block blk);
    int unsigned state = cbm_dpi_crc_init();
    int unsigned flagged = 0;
    bit [31:0] drops = blk.word(cedar_pkg::HDR_DROPS);
    for (int index = cedar_pkg::HEADER_WORDS; index < int'(cedar_pkg::BLOCK_WORDS); index++)
    state = cbm_dpi_crc_word(state, blk.word(index));
    if (cbm_dpi_crc_final(state) != blk.word(cedar_pkg::HDR_CRC))
      fail($sformatf(
           "block %0d: CRC 0x%08h, payload gives 0x%08h",
           blk.seq_number(),
           blk.word(
               cedar_pkg::HDR_CRC
           ),
           cbm_dpi_crc_final(
               state
           )
           ));
    for (int index = 0; index < int'(blk.count()); index++)
    if ((blk.record_word(index, 0) & cbm_rec_gap_mask()) != 0) flagged++;
    if (blk.flags() [cedar_pkg::BLK_FLAG_DROP] != (drops != 0) || (flagged != 0) != (drops != 0))
      fail($sformatf(
           "block %0d: drop flag %0b, drop count %0d, %0d gap-flagged records",
           blk.seq_number(),
           blk.flags() [cedar_pkg::BLK_FLAG_DROP],
           drops,
           flagged
           ));
    header_drops += drops;
    if (header_drops < dropped_before_last)
      fail($sformatf(
           "block %0d: header drop counts sum to %0d, %0d records missing before its last record",
           blk.seq_number(),
           header_drops,
           dropped_before_last
           ));
  endfunction

  // End of test: every period is known; all blocks must be decided and nothing left over.
  function void finish();
    final_mode = 1'b1;
    if (holds != 0) fail("a command is still in flight at the end of the test");
    advance();
    check_blocks();
    if (pending.size() != 0) fail($sformatf("%0d exposed blocks undecided", pending.size()));
    if (cbm_dpi_pending(block_model) != 0)
      fail($sformatf(
           "the model has %0d blocks that were never exposed", cbm_dpi_pending(block_model)));
    if (!model_running && !run_requested) begin
      // Stopped: what is left of the expected stream was dropped after the last block.
      if (expected.size() != 0) begin
        note_drops(expected.size(), 32'hFFFF_FFFF);
        expected.delete();
      end
      if (loose_gaps && header_drops > records_dropped)
        fail(
            $sformatf(
            "header drop counts sum to %0d, only %0d records missing", header_drops, records_dropped
            ));
      if (cbm_dpi_open_records(block_model) != 0)
        fail($sformatf(
             "%0d records left in an open block after the stop", cbm_dpi_open_records(block_model)
             ));
    end
  endfunction
endclass
