// tsync_sys_test: pulses on cedar_daq's channels while cedar_tsync sees a time pulse every
// 10,000 cycles at random offsets. Every strobe cycle both blocks' timestamps must be equal
// (the timestamp rule), and for every cedar_daq record the time-correlation records around
// its timestamp must give the mission time cedar_tsync showed at that sample's capture edge
// (plus the output's fixed latency of W + 6 cycles), to within two cycles' worth plus the
// change of the period from one pulse to the next over the elapsed part of it.

// cedar_daq's block checker, keeping each record's full timestamp.
class sys_daq_records extends top_block_checker;
  longint unsigned record_ts[$];

  function new(top_scoreboard sb, cedar_sram_model sram);
    super.new(sb, sram);
  endfunction

  virtual function void check_block(cedar_block blk);
    top_block wrapped = new(blk, 0, 0);
    if (wrapped.block_type() == cedar_pkg::BLOCK_TYPE_EVENT) begin
      for (int unsigned index = 0; index < wrapped.count(); index++) begin
        record_ts.push_back(wrapped.record_ts(index));
      end
    end
    super.check_block(blk);
  endfunction
endclass

// cedar_tsync's blocks: the header's type and count, then its records in order.
class sys_tsync_records extends cedar_block_checker;
  bit [31:0] words[$][4];

  virtual function void check_block(cedar_block blk);
    if (blk.words[0] != {16'hCEDA, 8'd8, BLOCK_TYPE_TSYNC}) begin
      $fatal(1, "tsync_sys: cedar_tsync block header word 0 is %08h", blk.words[0]);
    end
    for (int unsigned record = 0; record < blk.words[2]; record++) begin
      bit [31:0] rec[4];
      for (int unsigned word = 0; word < 4; word++)
      rec[word] = blk.words[HEADER_WORDS+4*record+word];
      words.push_back(rec);
    end
  endfunction
endclass

class tsync_sys_test;
  localparam longint unsigned PERIOD = longint'(TB_CFG.expected_period);
  localparam longint unsigned LATENCY = longint'(TB_CFG.filter_width) + 6;
  localparam bit [31:0] K_NEAR_ONE = 32'h0000_FFFF;
  localparam int unsigned DAQ_PULSES = 60;
  localparam int unsigned SPACING = 500;  // sample periods between cedar_daq pulses

  top_env daq;
  sys_daq_records daq_records;
  cedar_sram_model tsram;
  cedar_block_consumer tconsumer;
  sys_tsync_records tsync_records;
  tsync_reg_master treg;
  virtual tsync_if tif;
  cedar_rng_pkg::cedar_rng rng;
  int unsigned seed;

  bit [31:0] mission_at[longint unsigned];  // {seconds, fraction} by timestamp: two words
  bit [31:0] mission_sec_at[longint unsigned];
  longint unsigned strobes_checked;

  function new(cedar_pkg::cfg_t cfg, virtual top_pins_if pins, virtual cedar_mem_if mem,
               virtual cedar_spi_if spi, virtual tsync_if tsync_vif, virtual cedar_mem_if tmem);
    cedar_addr_t ctrl_base = TB_CFG.ctrl_base;
    cedar_addr_t ring_base = TB_CFG.ring_base;
    int unsigned ring_blocks = TB_CFG.ring_blocks;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    daq = new(cfg, pins, mem, spi, seed);
    daq_records = new(daq.sb, daq.sram);
    daq.block_check = daq_records;
    daq.watchdog_limit = 2_000_000;
    tif = tsync_vif;
    tsram = new(tmem, seed * 3 + 1);
    tsram.max_outstanding = 1;
    tsram.set_grant(80, 4);
    tconsumer = new(tsram, ctrl_base, ring_base, ring_blocks, seed * 3 + 2);
    tsync_records = new();
    tconsumer.block_check = tsync_records;
    treg = new(tsync_vif, seed * 3 + 3);
    rng = new(64'h510E_527F_ADE6_82D1 ^ {32'h0, seed});
    strobes_checked = 0;
  endfunction

  // Every rising edge: in a strobe cycle, both timestamps and the mission time shown.
  function void on_edge(cedar_pkg::timestamp_t daq_ts, cedar_pkg::timestamp_t tsync_ts);
    if (tif.rst_n !== 1'b1 || tif.sample_strobe !== 1'b1) return;
    if (daq_ts !== tsync_ts) begin
      $fatal(1, "tsync_sys: timestamp rule: cedar_daq %0d, cedar_tsync %0d", daq_ts, tsync_ts);
    end
    mission_sec_at[daq_ts] = tif.mission_time.seconds;
    mission_at[daq_ts] = tif.mission_time.fraction;
    strobes_checked++;
  endfunction

  task drive_time_pulses(longint unsigned count);
    for (longint unsigned index = 0; index < count; index++) begin
      #(real'(PERIOD * 2500 - 1250 + rng.next32() % 2500) / 1000.0);
      tif.time_pulse = 1'b1;
      #(real'(300 * 2500 + rng.next32() % 2500) / 1000.0);
      tif.time_pulse = 1'b0;
    end
  endtask

  task run();
    top_reply reply;
    longint unsigned first_ts;
    int unsigned matched = 0;
    int unsigned skipped = 0;
    longint unsigned worst_diff = 0;
    tif.time_pulse = 1'b0;
    daq.start();
    tsram.start();
    tconsumer.start();
    treg.drive_idle();
    daq.grant_always();
    tsram.set_reset(1'b1);
    daq.reset_chip(8);
    tsram.set_reset(1'b0);
    tconsumer.reset();
    for (int ch = 0; ch < 16; ch++) begin
      daq.pc.coef_cmd(ch, K_NEAR_ONE, K_NEAR_ONE, 100, reply);
    end
    daq.pc.run_cmd(reply);
    if (reply.status != ST_OK) $fatal(1, "tsync_sys: run command status %0h", reply.status);
    fork
      drive_time_pulses(DAQ_PULSES * SPACING * 4 / PERIOD + 3);
    join_none
    first_ts = daq.sb.captures + 2 * PERIOD / 4;
    for (int index = 0; index < int'(DAQ_PULSES); index++) begin
      daq.source.add_pulse(first_ts + longint'(SPACING * index + rng.next32() % 100),
                           (index * 5 + int'(seed)) % 16, 300 + int'(rng.next32() % 3000), 2, 6);
    end
    daq.wait_periods(2 * PERIOD / 4 + SPACING * DAQ_PULSES + 4 * PERIOD / 4);
    daq.pc.stop_cmd(reply);
    daq.finish("tsync_sys");
    treg.write(8'h02, 32'h1);
    begin
      longint unsigned waited = 0;
      while (tconsumer.exposed == 0) begin
        @(posedge tif.clk_i);
        if (++waited > 200_000) $fatal(1, "tsync_sys: no cedar_tsync block exposed");
      end
    end
    if (tsync_records.words.size() < 4) begin
      $fatal(1, "tsync_sys: %0d time-correlation records", tsync_records.words.size());
    end
    // Each cedar_daq record between two real pulses k and k+1 (both good or first).
    foreach (daq_records.record_ts[index]) begin
      longint unsigned ts = daq_records.record_ts[index];
      longint unsigned sample_cycle = 4 * ts + 3;  // the capture edge ends this cycle
      bit found = 1'b0;
      for (int k = 0; k + 1 < tsync_records.words.size(); k++) begin
        bit [31:0] rec[4] = tsync_records.words[k];
        bit [31:0] nxt[4] = tsync_records.words[k+1];
        longint unsigned edge_k = {rec[2][15:0], rec[1], rec[2][17:16]};
        longint unsigned edge_n = {nxt[2][15:0], nxt[1], nxt[2][17:16]};
        if (sample_cycle < edge_k || sample_cycle >= edge_n) continue;
        found = 1'b1;
        if (rec[2][24] == 1'b0 || nxt[2][24] == 1'b0 || sample_cycle < edge_k + LATENCY + 40 ||
            !mission_at.exists(
                ts
            )) begin
          skipped++;
          break;
        end
        begin
          // Mission time from the records: seconds of pulse k plus the elapsed part of the
          // measured period; what cedar_tsync showed, plus its fixed latency.
          longint unsigned interval = edge_n - edge_k;
          real estimate = real'(sample_cycle - edge_k) / real'(interval);
          real shown = real'(mission_at[ts]) / 4294967296.0 + real'(LATENCY) / real'(interval);
          real diff = (estimate > shown) ? estimate - shown : shown - estimate;
          longint unsigned diff_cycles = longint'(diff * real'(interval) + 0.5);
          // The block steps the fraction at the period measured up to pulse k (record word 3)
          // and latches each edge to within a cycle; the records give the next interval.
          real period_k = real'(rec[3]);
          real allowed = 2.0 + ((period_k > real'(interval)) ? period_k - real'(interval) :
              real'(interval) - period_k) * estimate;
          if (mission_sec_at[ts] != rec[0]) begin
            $fatal(1,
                   "tsync_sys: record at timestamp %0d: seconds shown %0d, correlation record %0d",
                   ts, mission_sec_at[ts], rec[0]);
          end
          if (diff * real'(interval) > allowed) begin
            $fatal(
                1,
                "tsync_sys: record at timestamp %0d: fraction from the correlation records %f, shown %f (%0d cycles apart)",
                ts, estimate, shown, diff_cycles);
          end
          if (diff_cycles > worst_diff) worst_diff = diff_cycles;
          matched++;
        end
        break;
      end
      if (!found) skipped++;
    end
    if (daq_records.record_ts.size() < DAQ_PULSES / 2 || matched < DAQ_PULSES / 2) begin
      $fatal(1, "tsync_sys: %0d cedar_daq records, %0d mapped", daq_records.record_ts.size(),
             matched);
    end
    $display(
        "tsync_sys: %0d strobe cycles with equal timestamps; %0d cedar_daq records mapped to mission time through %0d correlation records (%0d skipped near a pulse), worst %0d cycles",
        strobes_checked, matched, tsync_records.words.size(), skipped, worst_diff);
  endtask
endclass
