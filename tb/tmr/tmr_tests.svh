// tmr_tests: the tests of tb_tmr, included in tmr_harness (they drive its store through its
// tick, register and upset tasks). Every value the store shows is also checked every cycle
// against the C model by the harness; the checks below add what the test knows itself.

// ---------------------------------------------------------------------------------------
// Random register traffic
// ---------------------------------------------------------------------------------------
typedef struct {
  int unsigned reads;            // weights
  int unsigned word_writes;
  int unsigned control_writes;   // IRQ_MASK, IRQ_STATUS
  int unsigned interval_writes;
  int unsigned injections;
  int unsigned bad_accesses;     // unmapped, read-only, reserved bits, out of sequence
  int unsigned max_interval;
} traffic_t;

localparam traffic_t TRAFFIC_READS = '{
    reads: 1,
    word_writes: 0,
    control_writes: 0,
    interval_writes: 0,
    injections: 0,
    bad_accesses: 0,
    max_interval: 0
};

// A word being injected into: bench upsets keep off it until the fire is done.
int inject_word = -1;
tmr_txn inject_fire;

function automatic logic [7:0] random_reg_addr();
  case (rng.next32() % 4)
    0: return 8'(REG_WORD_BASE + rng.next32() % WORDS);
    1: return 8'(rng.next32() % 16);
    default: return 8'(rng.next32());
  endcase
endfunction

// A random scrub interval: off, 1, short, or up to max_interval.
function automatic logic [31:0] random_interval(int unsigned max_interval);
  case (rng.next32() % 6)
    0: return 0;
    1: return 1;
    2: return 2;
    default: return 1 + rng.next32() % (max_interval == 0 ? 1 : max_interval);
  endcase
endfunction

// The keyed sequence into one copy of a word whose three copies agree in the masked bits.
task automatic push_injection();
  int unsigned word = rng.next32() % WORDS;
  int unsigned copy = rng.next32() % 3;
  logic [31:0] agree = ~((ctm_dpi_copy(
      model, 0, word
  ) ^ ctm_dpi_copy(
      model, 1, word
  )) | (ctm_dpi_copy(
      model, 1, word
  ) ^ ctm_dpi_copy(
      model, 2, word
  )));
  logic [31:0] mask;
  tmr_txn txn;
  // A bench upset queued in this cycle is not in the copies yet: its bits are not agreeing
  // bits, or the injection would make a second copy of one bit disagree.
  foreach (upset_queue[index]) begin
    if (upset_queue[index].kind == UP_WORD && upset_queue[index].index == word)
      agree &= ~upset_queue[index].mask;
  end
  mask = rng.next32() & agree;
  if (mask == 0) return;
  txn = new(1'b1, bus_addr(REG_INJ_KEY), TMR_INJECT_KEY);
  driver.push(txn);
  txn = new(1'b1, bus_addr(REG_INJ_MASK), mask);
  driver.push(txn);
  inject_fire = new(1'b1, bus_addr(REG_INJ_FIRE), {22'd0, 2'(copy), 1'b0, 7'(word)});
  driver.push(inject_fire);
  inject_word = int'(word);
endtask

task automatic push_bad_access();
  logic [7:0] addr;
  logic [31:0] data = rng.next32();
  tmr_txn txn;
  case (rng.next32() % 7)
    0:       addr = 8'(REG_WORD_BASE + WORDS + rng.next32() % (128 - WORDS + 1));  // past the store
    1:       addr = 8'(8'h0F + rng.next32() % (8'h80 - 8'h0F));  // unmapped
    2:       addr = 8'(rng.next32() % 2);  // ID, PARAMS
    3:       addr = 8'(REG_STATUS + rng.next32() % 7);  // 0x05..0x0B
    4: begin
      addr = REG_SCRUB_INTERVAL;
      data[31:24] = 8'(1 + rng.next32() % 255);
    end
    5: begin
      addr = (rng.next32() % 2) ? REG_IRQ_MASK : REG_IRQ_STATUS;
      data[31:1] = 31'(1 + rng.next32() % 1000);
    end
    default: addr = (rng.next32() % 2) ? REG_INJ_FIRE : REG_INJ_MASK;  // out of sequence
  endcase
  // Past-the-store addresses of a full store wrap onto mapped words: keep them unmapped.
  if (WORDS == 128 && addr >= REG_WORD_BASE) addr = 8'h7F;
  // A mask write when armed or loaded is in sequence: use FIRE with a copy of 3 instead.
  if (addr == REG_INJ_MASK && ctm_dpi_inj_state(model) != 0) begin
    addr = REG_INJ_FIRE;
    data = 32'h300;
  end
  txn = new(rng.next32() % 4 != 0, bus_addr(addr), data);
  driver.push(txn);
endtask

// Issues at most one new transfer when the master is idle.
task automatic random_traffic(traffic_t traffic);
  int unsigned total = traffic.reads + traffic.word_writes + traffic.control_writes +
      traffic.interval_writes + traffic.injections + traffic.bad_accesses;
  int unsigned pick;
  tmr_txn txn;
  if (inject_fire != null && inject_fire.done) begin
    inject_fire = null;
    inject_word = -1;
  end
  if (!driver.idle() || total == 0) return;
  pick = rng.next32() % total;
  if (pick < traffic.reads) begin
    txn = new(1'b0, bus_addr(random_reg_addr()), 0);
    driver.push(txn);
    return;
  end
  pick -= traffic.reads;
  if (pick < traffic.word_writes) begin
    int unsigned word = rng.next32() % WORDS;
    if (int'(word) == inject_word) return;
    txn = new(1'b1, bus_addr(8'(REG_WORD_BASE + word)), rng.next32());
    driver.push(txn);
    return;
  end
  pick -= traffic.word_writes;
  if (pick < traffic.control_writes) begin
    txn = new(1'b1, bus_addr((rng.next32() % 2) ? REG_IRQ_MASK : REG_IRQ_STATUS),
              32'(rng.next32() % 2));
    driver.push(txn);
    return;
  end
  pick -= traffic.control_writes;
  if (pick < traffic.interval_writes) begin
    txn = new(1'b1, bus_addr(REG_SCRUB_INTERVAL), random_interval(traffic.max_interval));
    driver.push(txn);
    return;
  end
  pick -= traffic.interval_writes;
  if (pick < traffic.injections) begin
    if (inject_fire == null) push_injection();
    return;
  end
  push_bad_access();
endtask

// Bench upsets at random times: word upsets (never onto a word being injected), state upsets
// and image register upsets, each with its probability in 1/1000 per cycle.
task automatic random_upsets(int unsigned word_permille, int unsigned state_permille,
                             int unsigned image_permille = 0);
  if (rng.next32() % 1000 < word_permille) begin
    upset_t upset;
    if (pick_word_upset(upset) && int'(upset.index) != inject_word) upset_queue.push_back(upset);
  end
  if (rng.next32() % 1000 < state_permille) upset_queue.push_back(pick_state_upset());
  if (rng.next32() % 1000 < image_permille) begin
    int unsigned word = rng.next32() % WORDS;
    upset_queue.push_back('{kind: UP_IMAGE, copy: 0, index: word,
                          mask: 32'(1) << (rng.next32() % 32)});
  end
endtask

// Stops the traffic and upsets and waits until every copy agrees: one full pass at the
// current interval (which must be nonzero) after the last upset.
task automatic drain(int unsigned extra = 8);
  wait_idle();
  idle(WORDS * ctm_dpi_interval(model) + extra);
  for (int word = 0; word < WORDS; word++) begin
    for (int copy = 0; copy < 3; copy++) begin
      if (disagree_since[copy][word] >= 0)
        fail($sformatf("copy %0d of word %0d still upset after a full pass", copy, word));
    end
  end
endtask

// The correction counters against the ledger's episodes: every upset counted exactly once.
task automatic check_counts_against_ledger();
  for (int copy = 0; copy < 3; copy++) begin
    read_expect(8'(REG_CORRECTIONS_0 + copy), 32'(episodes[copy]), $sformatf(
                "CORRECTIONS_%0d against the upsets made", copy));
    if (episodes_ended[copy] != episodes[copy])
      fail($sformatf(
           "copy %0d: %0d upsets, %0d repaired", copy, episodes[copy], episodes_ended[copy]));
  end
endtask

task automatic write_random_image();
  for (int word = 0; word < WORDS; word++) write_ok(8'(REG_WORD_BASE + word), rng.next32());
endtask

function automatic logic [31:0] intended_crc();
  logic [31:0] words[$];
  for (int word = 0; word < WORDS; word++) words.push_back(intended[word]);
  return crc32_words(words);
endfunction

// Reads PASS_COUNT, PASS_CRC, PASS_COUNT until the two counts agree.
task automatic read_pass(output logic [31:0] count, output logic [31:0] crc);
  logic [31:0] count_after;
  do begin
    read_ok(REG_PASS_COUNT, count);
    read_ok(REG_PASS_CRC, crc);
    read_ok(REG_PASS_COUNT, count_after);
  end while (count != count_after);
endtask

// ---------------------------------------------------------------------------------------
// Tests
// ---------------------------------------------------------------------------------------
task automatic test_model_selftest();
  int failures = ctm_dpi_selftest(1);
  if (failures != 0) fail($sformatf("model self-test: %0d failure(s)", failures));
  idle(16);
  finish(failures == 0, "self-test");
endtask

// Every address after reset: identity, parameters, reset values, slverr on the unmapped ones;
// the image is the configured reset image.
task automatic test_reset_values();
  int unsigned refused = 0;
  int unsigned want_refused = 256 - 15 - WORDS;
  for (int word = 0; word < WORDS; word++) begin
    if (image[word] !== CFG.reset_image[word])
      fail($sformatf("image_o[%0d] after reset = %08h", word, image[word]));
  end
  read_expect(8'h00, ID_VALUE, "ID");
  read_expect(REG_PARAMS, WORDS, "PARAMS");
  read_expect(REG_SCRUB_INTERVAL, 32'(CFG.scrub_interval_reset), "SCRUB_INTERVAL reset");
  read_expect(REG_IRQ_MASK, 1, "IRQ_MASK reset");
  read_expect(REG_IRQ_STATUS, 0, "IRQ_STATUS reset");
  read_expect(REG_LAST_CORRECTION, 0, "LAST_CORRECTION reset");
  read_expect(REG_INJ_KEY, 0, "INJ_KEY reset");
  read_expect(REG_INJ_MASK, 0, "INJ_MASK reset");
  read_expect(REG_INJ_FIRE, 0, "INJ_FIRE reads 0");
  for (int copy = 0; copy < 3; copy++)
    read_expect(8'(REG_CORRECTIONS_0 + copy), 0, "CORRECTIONS reset");
  for (int addr = 0; addr < 256; addr++) begin
    logic [31:0] data;
    bit slverr;
    read_reg(8'(addr), data, slverr);
    refused += slverr;
    if (addr >= REG_WORD_BASE && addr - REG_WORD_BASE < WORDS && !slverr &&
        data !== CFG.reset_image[addr-REG_WORD_BASE])
      fail($sformatf("WORD[%0d] after reset = %08h", addr - REG_WORD_BASE, data));
  end
  if (refused != want_refused)
    fail($sformatf("%0d addresses answered slverr, expected %0d", refused, want_refused));
  finish(read_checks >= 256 + 12, "reads");
endtask

// Every register's access type, reserved bits, unmapped addresses and out-of-sequence
// injection writes, with the scrubber off so that nothing else moves: a refused write changes
// no register and no word.
task automatic test_regmap();
  logic [31:0] prior[256];
  logic [31:0] data;
  bit slverr;
  int unsigned refused = 0;
  write_ok(REG_SCRUB_INTERVAL, 24'hABCDEF);
  read_expect(REG_SCRUB_INTERVAL, 24'hABCDEF, "SCRUB_INTERVAL read back");
  write_ok(REG_SCRUB_INTERVAL, 0);
  read_expect(REG_STATUS, 0, "STATUS with the scrubber off");
  write_ok(REG_IRQ_MASK, 0);
  read_expect(REG_IRQ_MASK, 0, "IRQ_MASK read back");
  write_ok(REG_IRQ_STATUS, 1);
  write_ok(REG_IRQ_STATUS, 0);
  read_expect(REG_IRQ_STATUS, 0, "IRQ_STATUS");
  write_random_image();
  for (int word = 0; word < WORDS; word++)
    read_expect(8'(REG_WORD_BASE + word), intended[word], "WORD read back");

  for (int addr = 0; addr < 256; addr++) read_reg(8'(addr), prior[addr], slverr);
  for (int pass = 0; pass < 2; pass++) begin
    for (int addr = 0; addr < 256; addr++) begin
      bit mapped_rw = addr == REG_SCRUB_INTERVAL || addr == REG_IRQ_MASK ||
          addr == REG_IRQ_STATUS || addr == REG_INJ_KEY ||
          (addr >= REG_WORD_BASE && addr - REG_WORD_BASE < WORDS);
      logic [31:0] value = rng.next32();
      if (addr == REG_SCRUB_INTERVAL) value[31:24] = 8'(1 + rng.next32() % 255);
      if (addr == REG_IRQ_MASK || addr == REG_IRQ_STATUS) value[31:1] = 31'(1 + rng.next32());
      if (addr == REG_INJ_FIRE) value = pass == 0 ? 32'h0 : 32'h101;
      if (mapped_rw && addr != REG_SCRUB_INTERVAL && addr != REG_IRQ_MASK && addr != REG_IRQ_STATUS)
        continue;
      write_reg(8'(addr), value, slverr);
      refused += slverr;
      if (!slverr) fail($sformatf("write %02h <- %08h accepted", addr, value));
    end
  end
  for (int addr = 0; addr < 256; addr++) begin
    bit slverr_after;
    read_reg(8'(addr), data, slverr_after);
    if (!slverr_after && data !== prior[addr])
      fail($sformatf(
           "register %02h changed by refused writes: %08h -> %08h", addr, prior[addr], data));
  end
  // Injector state: reads do not disarm, other writes do, a wrong key disarms.
  write_ok(REG_INJ_KEY, TMR_INJECT_KEY);
  read_expect(REG_INJ_KEY, 1, "armed");
  read_expect(REG_STATUS, 32'h4, "STATUS injector armed");
  write_ok(REG_INJ_KEY, TMR_INJECT_KEY ^ 32'h1);
  read_expect(REG_INJ_KEY, 0, "wrong key disarms");
  write_ok(REG_INJ_KEY, TMR_INJECT_KEY);
  write_ok(REG_INJ_MASK, 32'h0000_0100);
  read_expect(REG_INJ_KEY, 2, "loaded");
  write_ok(REG_INJ_MASK, 32'h0000_0200);
  read_expect(REG_INJ_MASK, 32'h0000_0200, "mask reloaded");
  write_ok(REG_INJ_FIRE, {22'd0, 2'd3, 1'b0, 7'd0}, 1'b1);
  write_ok(REG_INJ_FIRE, WORDS < 128 ? 32'(WORDS) : 32'h80, 1'b1);
  read_expect(REG_INJ_KEY, 2, "loaded after refused fires");
  write_ok(REG_IRQ_MASK, 1);
  read_expect(REG_INJ_KEY, 0, "another write disarms");
  read_expect(REG_INJ_MASK, 32'h200, "mask kept when disarmed");
  // Refused: both passes over every address but INJ_KEY and the store words. Reads: four
  // read-backs, the store words, the two sweeps and eight injector reads.
  finish(refused == 2 * (255 - WORDS) && read_checks >= 2 * 256 + WORDS + 12, "refused writes");
endtask

// One setup cycle with no access phase after it.
task automatic tick_setup_only(logic [7:0] addr, logic [31:0] data);
  tmr_txn txn = new(1'b1, bus_addr(addr), data);
  txn.setup_only = 1'b1;
  transfer(txn);
  idle(2);
endtask

// Random single upsets of the store copies at random times under reads; every one repaired
// within a pass and counted exactly once.
task automatic test_upset_words();
  int unsigned interval = 2 + rng.next32() % 6;
  int unsigned cycles = 40 * WORDS * interval < 4000 ? 4000 : 40 * WORDS * interval;
  write_ok(REG_IRQ_MASK, 0);
  write_ok(REG_SCRUB_INTERVAL, interval);
  ledger_clear();
  repeat (cycles) begin
    random_upsets(40, 0);
    random_traffic(TRAFFIC_READS);
    tick();
  end
  drain();
  check_counts_against_ledger();
  finish(word_upsets >= 50 && episodes[0] + episodes[1] + episodes[2] >= 30, "upsets");
endtask

// Upsets of every triplicated state register and of the image register, with register
// traffic of every kind, besides store upsets.
task automatic test_upset_state();
  traffic_t traffic = '{
      reads: 6,
      word_writes: 2,
      control_writes: 2,
      interval_writes: 0,
      injections: 1,
      bad_accesses: 1,
      max_interval: 0
  };
  int unsigned interval = 1 + rng.next32() % 4;
  int unsigned cycles = 30 * WORDS * interval + 4000;
  write_ok(REG_IRQ_MASK, 0);
  write_ok(REG_SCRUB_INTERVAL, interval);
  repeat (cycles) begin
    random_upsets(20, 500, 20);
    random_traffic(traffic);
    tick();
  end
  drain();
  finish(state_upsets >= 1000 && image_upsets >= 10 && read_checks >= 100, "state upsets");
endtask

// Upsets through the injection port only, at random times; counted exactly once.
task automatic test_upset_inject();
  traffic_t traffic = '{
      reads: 2,
      word_writes: 0,
      control_writes: 0,
      interval_writes: 0,
      injections: 3,
      bad_accesses: 0,
      max_interval: 0
  };
  int unsigned interval = 1 + rng.next32() % 5;
  int unsigned cycles = 20 * WORDS * interval + 2000;
  write_ok(REG_SCRUB_INTERVAL, interval);
  ledger_clear();
  repeat (cycles) begin
    random_traffic(traffic);
    tick();
  end
  drain();
  check_counts_against_ledger();
  finish(ctm_dpi_stat(model, STAT_INJECTIONS) >= 20, "injections");
endtask

// Two copies of one bit upset: the vote is the upset value, the step rewrites the good copy
// and counts it, and the pass CRC covers the wrong word.
task automatic test_double_upset();
  int unsigned interval = 1 + rng.next32() % 4;
  int unsigned rounds = 0;
  write_ok(REG_SCRUB_INTERVAL, 0);
  write_random_image();
  write_ok(REG_SCRUB_INTERVAL, interval);
  intended_check = 1'b0;
  repeat (6) begin
    int unsigned word = rng.next32() % WORDS;
    int unsigned good = rng.next32() % 3;
    int unsigned bit_index = rng.next32() % 32;
    logic [31:0] mask = 32'(1) << bit_index;
    logic [31:0] prior[3];
    logic [31:0] count, crc, last;
    logic [31:0] wrong = intended[word] ^ mask;
    for (int copy = 0; copy < 3; copy++) read_ok(8'(REG_CORRECTIONS_0 + copy), prior[copy]);
    wait_idle();
    for (int copy = 0; copy < 3; copy++) begin
      if (copy != good)
        upset_queue.push_back('{kind: UP_WORD, copy: copy, index: word, mask: mask});
    end
    idle(2);
    if (image[word] !== wrong)
      fail($sformatf("image_o[%0d] = %08h, expected the wrong vote %08h", word, image[word], wrong
           ));
    read_expect(8'(REG_WORD_BASE + word), wrong, "read of a word with two copies upset");
    idle(WORDS * interval + 4);
    for (int copy = 0; copy < 3; copy++) begin
      read_expect(8'(REG_CORRECTIONS_0 + copy), prior[copy] + (copy == good),
                  "correction of the one good copy");
    end
    read_expect(REG_LAST_CORRECTION, {1'b1, 20'd0, 3'(1 << good), 1'b0, 7'(word)},
                "LAST_CORRECTION after a double upset");
    if (dut.u_copies.copy_q[good][word] !== wrong) fail("good copy not rewritten with the vote");
    // The next full pass's CRC is that of the wrong image, not of what was written.
    idle(WORDS * interval + 4);
    read_pass(count, crc);
    begin
      logic [31:0] written_crc = intended_crc();
      logic [31:0] words[$];
      intended[word] = wrong;
      for (int index = 0; index < WORDS; index++) words.push_back(intended[index]);
      if (crc !== crc32_words(words))
        fail($sformatf("PASS_CRC %08h, CRC of the voted image %08h", crc, crc32_words(words)));
      if (crc === written_crc) fail("PASS_CRC equals the CRC of the written image");
    end
    rounds++;
  end
  finish(rounds == 6, "double upsets");
endtask

// Register writes and injections whose access cycle is the scrub step of the same word: the
// write wins, nothing is counted; the injection wins and is repaired at the next step.
task automatic test_write_race();
  int unsigned races = 0;
  int unsigned inject_races = 0;
  longint unsigned blocked_before;
  int unsigned interval = CFG_NAME == "one" ? 1 + rng.next32() % 3 : 1 + rng.next32() % 4;
  write_ok(REG_IRQ_MASK, 0);
  write_ok(REG_SCRUB_INTERVAL, interval);
  blocked_before = ctm_dpi_stat(model, STAT_BLOCKED);
  repeat (24) begin
    int unsigned word;
    logic [31:0] prior[3];
    logic [31:0] value = rng.next32();
    bit inject = rng.next32() % 3 == 0;
    tmr_txn txn;
    for (int copy = 0; copy < 3; copy++) read_ok(8'(REG_CORRECTIONS_0 + copy), prior[copy]);
    if (inject) begin
      write_ok(REG_INJ_KEY, TMR_INJECT_KEY);
      write_ok(REG_INJ_MASK, 32'h8000_0001);
    end
    // At the end of a tick the model is in the next cycle: a setup there puts A0 one cycle
    // later, which is a step cycle when the timer is 1 (or always with an interval of 1).
    do tick(); while (!(interval == 1 || ctm_dpi_timer(model) == 1));
    word = interval == 1 ? (ctm_dpi_next_word(model) + 1) % WORDS : ctm_dpi_next_word(model);
    if (!inject) begin
      upset_t upset;
      if (pick_word_upset(upset)) begin
        upset.index = word;
        upset.mask  = 32'h1 << (rng.next32() % 32);
        if (ctm_dpi_copy(
                model, 0, word
            ) == ctm_dpi_copy(
                model, 1, word
            ) && ctm_dpi_copy(
                model, 1, word
            ) == ctm_dpi_copy(
                model, 2, word
            ))
          upset_queue.push_back(upset);
      end
      txn = new(1'b1, bus_addr(8'(REG_WORD_BASE + word)), value);
    end else begin
      txn = new(1'b1, bus_addr(REG_INJ_FIRE), {22'd0, 2'(rng.next32() % 3), 1'b0, 7'(word)});
    end
    transfer(txn);
    if (txn.slverr) fail("racing write refused");
    if (!inject) begin
      idle(3);
      for (int copy = 0; copy < 3; copy++) begin
        read_expect(8'(REG_CORRECTIONS_0 + copy), prior[copy], "a racing write counts nothing");
        if (dut.u_copies.copy_q[copy][word] !== value) fail("racing write lost to the scrub");
      end
      races++;
    end else begin
      inject_races++;
    end
    idle(WORDS * interval + 4 + rng.next32() % 8);
  end
  drain();
  if (ctm_dpi_stat(model, STAT_BLOCKED) - blocked_before < races + inject_races)
    fail($sformatf(
         "only %0d of %0d races met the step",
         ctm_dpi_stat(
             model, STAT_BLOCKED
         ) - blocked_before,
         races + inject_races
         ));
  finish(races > 0 && inject_races > 0, "races");
endtask

// Interval 0: nothing is repaired or counted, no pass completes; then interval 3 repairs
// every upset within one pass and counts each once.
task automatic test_interval_off();
  logic [31:0] count, crc, status;
  write_ok(REG_SCRUB_INTERVAL, 0);
  idle(4);
  read_pass(count, crc);
  ledger_clear();
  repeat (20 * WORDS + 2000) begin
    random_upsets(30, 100);
    random_traffic(TRAFFIC_READS);
    tick();
  end
  wait_idle();
  for (int copy = 0; copy < 3; copy++)
    read_expect(8'(REG_CORRECTIONS_0 + copy), 0, "no counts while off");
  read_expect(REG_PASS_COUNT, count, "no pass while off");
  read_expect(REG_STATUS, 0, "STATUS while off");
  begin
    int unsigned upset_copies = 0;
    for (int word = 0; word < WORDS; word++)
    for (int copy = 0; copy < 3; copy++) upset_copies += disagree_since[copy][word] >= 0;
    if (upset_copies == 0) fail("no upset copy left to see unrepaired");
  end
  write_ok(REG_SCRUB_INTERVAL, 3);
  drain();
  check_counts_against_ledger();
  finish(word_upsets >= 20, "upsets while off");
endtask

// Interval 1: a step every cycle, under upsets and injections; exact counts.
task automatic test_interval_one();
  traffic_t traffic = '{
      reads: 4,
      word_writes: 0,
      control_writes: 1,
      interval_writes: 0,
      injections: 2,
      bad_accesses: 1,
      max_interval: 0
  };
  write_ok(REG_SCRUB_INTERVAL, 1);
  ledger_clear();
  repeat (200 * WORDS + 4000) begin
    random_upsets(100, 100);
    random_traffic(traffic);
    tick();
  end
  drain();
  check_counts_against_ledger();
  finish(word_upsets >= 100 && ctm_dpi_stat(model, STAT_INJECTIONS) >= 10, "upsets at interval 1");
endtask

// The pass CRC after every full pass against the model (a PASS_CRC read after each), and
// after quiet stretches against the bench's own CRC of the image it wrote; a word write makes
// its pass dirty.
task automatic test_crc_pass();
  // Passes slower than the three reads of a consistent PASS_COUNT, PASS_CRC pair.
  int unsigned interval = WORDS < 4 ? 12 + rng.next32() % 3 : 3 + rng.next32() % 3;
  int unsigned clean = 0, dirty = 0, crc_reads = 0;
  write_ok(REG_SCRUB_INTERVAL, 0);
  write_random_image();
  write_ok(REG_SCRUB_INTERVAL, interval);
  repeat (12) begin
    logic [31:0] count, crc, status;
    longint unsigned passes = ctm_dpi_stat(model, STAT_PASSES);
    repeat (2 * WORDS * interval + 10) begin
      random_upsets(20, 50);
      if (ctm_dpi_stat(model, STAT_PASSES) != passes && driver.idle()) begin
        tmr_txn txn = new(1'b0, bus_addr(REG_PASS_CRC), 0);
        driver.push(txn);
        passes = ctm_dpi_stat(model, STAT_PASSES);
        crc_reads++;
      end
      tick();
    end
    wait_idle();
    read_ok(REG_STATUS, status);
    read_pass(count, crc);
    if (status[1]) fail("last pass dirty without a word write");
    if (count == 0) fail("no pass completed");
    if (crc !== intended_crc())
      fail($sformatf("PASS_CRC %08h, CRC of the written image %08h", crc, intended_crc()));
    clean++;
    if (rng.next32() % 2 == 0) begin
      write_ok(8'(REG_WORD_BASE + rng.next32() % WORDS), rng.next32());
      for (int index = 0; index < 2 * WORDS * interval / 3 + 4; index++) begin
        read_ok(REG_STATUS, status);
        if (status[1]) begin
          dirty++;
          break;
        end
      end
    end
  end
  finish(clean == 12 && crc_reads >= 12 && (WORDS == 1 || dirty >= 1), "passes");
endtask

// Interrupt: pending and irq_o under mask, unmask, clear, and a clear in the same cycle as a
// new correction.
task automatic test_irq();
  int unsigned same_cycle = 0;
  write_ok(REG_SCRUB_INTERVAL, 2);
  write_ok(REG_IRQ_MASK, 1);
  repeat (8) begin
    queue_word_upset();
    idle(WORDS * 2 + 6);
    read_expect(REG_IRQ_STATUS, 1, "pending after a correction");
    if (irq !== 1'b0) fail("irq_o high while masked");
    write_ok(REG_IRQ_MASK, 0);
    tick();
    if (irq !== 1'b1) fail("irq_o not high the cycle after the unmask's ready");
    write_ok(REG_IRQ_STATUS, 1);
    tick();
    if (irq !== 1'b0) fail("irq_o not low the cycle after the clear's ready");
    read_expect(REG_IRQ_STATUS, 0, "cleared");
    write_ok(REG_IRQ_MASK, 1);
  end
  // A clear whose A0 is the cycle that sets pending (t + 1 of a correcting step): set wins.
  write_ok(REG_IRQ_MASK, 0);
  repeat (6) begin
    tmr_txn txn;
    upset_t upset;
    do tick(); while (ctm_dpi_timer(model) != 0 || !driver.idle());
    // The model is at a step cycle s: upset its word now, set up in s, A0 in s + 1.
    if (pick_word_upset(upset)) begin
      upset.index = ctm_dpi_next_word(model);
      upset.mask  = 32'h1 << (rng.next32() % 32);
      if (ctm_dpi_copy(
              model, 0, upset.index
          ) == ctm_dpi_copy(
              model, 1, upset.index
          ) && ctm_dpi_copy(
              model, 1, upset.index
          ) == ctm_dpi_copy(
              model, 2, upset.index
          )) begin
        upset_queue.push_back(upset);
        txn = new(1'b1, bus_addr(REG_IRQ_STATUS), 1);
        transfer(txn);
        read_expect(REG_IRQ_STATUS, 1, "set and clear in one cycle leave it set");
        write_ok(REG_IRQ_STATUS, 1);
        read_expect(REG_IRQ_STATUS, 0, "cleared");
        same_cycle++;
      end
    end
  end
  finish(same_cycle >= 3, "interrupt");
endtask

// Reset in operation: mid-transfer, with upsets pending and a pass under way.
task automatic test_reset_op();
  traffic_t traffic = '{
      reads: 4,
      word_writes: 2,
      control_writes: 1,
      interval_writes: 1,
      injections: 1,
      bad_accesses: 1,
      max_interval: 8
  };
  int unsigned resets = 0;
  repeat (6) begin
    repeat (2000 + rng.next32() % 3000) begin
      random_upsets(20, 50);
      random_traffic(traffic);
      tick();
    end
    inject_fire = null;
    inject_word = -1;
    ledger_clear();
    pad_reset(1 + rng.next32() % 4);
    for (int word = 0; word < WORDS; word++) begin
      if (image[word] !== CFG.reset_image[word]) fail($sformatf("image_o[%0d] not reset", word));
    end
    read_expect(8'h00, ID_VALUE, "ID after reset");
    read_expect(REG_SCRUB_INTERVAL, 32'(CFG.scrub_interval_reset), "SCRUB_INTERVAL reset");
    read_expect(REG_IRQ_MASK, 1, "IRQ_MASK reset");
    read_expect(REG_LAST_CORRECTION, 0, "LAST_CORRECTION reset");
    for (int copy = 0; copy < 3; copy++)
    read_expect(8'(REG_CORRECTIONS_0 + copy), 0, "counter reset");
    resets++;
  end
  finish(resets == 6, "resets");
endtask

// Counters saturate: every copy of the status counters deposited next to the top.
task automatic test_saturate();
  write_ok(REG_SCRUB_INTERVAL, 1);
  status_deposit_value = 32'hFFFF_FFFE;
  status_deposit = 1'b1;
  tick();
  repeat (8) begin
    for (int copy = 0; copy < 3; copy++) begin
      upset_queue.push_back('{kind: UP_WORD, copy: copy, index: rng.next32() % WORDS,
                            mask: 32'h10 << copy});
      idle(WORDS + 4);
    end
  end
  for (int copy = 0; copy < 3; copy++)
    read_expect(8'(REG_CORRECTIONS_0 + copy), 32'hFFFF_FFFF, "saturated counter");
  read_expect(REG_PASS_COUNT, 32'hFFFF_FFFF, "saturated pass count");
  finish(ctm_dpi_stat(model, STAT_CORRECTED) >= 24, "saturation");
endtask

// Long random mix: every kind of upset, access, interval (0 and 1 included) and injection.
task automatic test_random_mix();
  traffic_t traffic = '{
      reads: 8,
      word_writes: 3,
      control_writes: 2,
      interval_writes: 1,
      injections: 2,
      bad_accesses: 2,
      max_interval: 6
  };
  int unsigned cycles = 200_000;
  void'($value$plusargs("cycles=%d", cycles));
  write_ok(REG_IRQ_MASK, rng.next32() % 2);
  write_ok(REG_SCRUB_INTERVAL, 1 + rng.next32() % 4);
  repeat (cycles) begin
    random_upsets(15, 60, 5);
    random_traffic(traffic);
    tick();
  end
  if (ctm_dpi_interval(model) == 0) write_ok(REG_SCRUB_INTERVAL, 2);
  drain();
  finish(word_upsets >= 100 && state_upsets >= 1000 && ctm_dpi_stat(model, STAT_PASSES
         ) >= 5 && ctm_dpi_stat(model, STAT_INJECTIONS) >= 5, "mix");
endtask

// Random initial state: the flops start random before reset (the run's +verilator+rand+reset),
// then a random image and a short mix.
task automatic test_random_init();
  traffic_t traffic = '{
      reads: 6,
      word_writes: 2,
      control_writes: 1,
      interval_writes: 1,
      injections: 1,
      bad_accesses: 1,
      max_interval: 4
  };
  write_random_image();
  write_ok(REG_SCRUB_INTERVAL, 1 + rng.next32() % 3);
  repeat (20_000) begin
    random_upsets(15, 60);
    random_traffic(traffic);
    tick();
  end
  if (ctm_dpi_interval(model) == 0) write_ok(REG_SCRUB_INTERVAL, 2);
  drain();
  finish(word_upsets >= 20, "random initial state");
endtask

// A setup cycle not followed by an access phase: the captured request is dropped unexecuted.
task automatic test_setup_drop();
  logic [31:0] prior[WORDS];
  write_ok(REG_SCRUB_INTERVAL, 0);
  write_random_image();
  for (int word = 0; word < WORDS; word++) prior[word] = intended[word];
  for (int index = 0; index < 8; index++) begin
    tick_setup_only(8'(REG_WORD_BASE + index % WORDS), 32'hDEAD_0000 + index);
  end
  tick_setup_only(REG_SCRUB_INTERVAL, 5);
  for (int word = 0; word < WORDS; word++)
    read_expect(8'(REG_WORD_BASE + word), prior[word], "word after dropped setups");
  read_expect(REG_SCRUB_INTERVAL, 0, "interval after a dropped setup");
  finish(read_checks >= WORDS + 1, "dropped setups");
endtask

task automatic run_test();
  case (test_name)
    "model_selftest": test_model_selftest();
    "reset_values": test_reset_values();
    "regmap": test_regmap();
    "upset_words": test_upset_words();
    "upset_state": test_upset_state();
    "upset_inject": test_upset_inject();
    "double_upset": test_double_upset();
    "write_race": test_write_race();
    "interval_off": test_interval_off();
    "interval_one": test_interval_one();
    "crc_pass": test_crc_pass();
    "irq": test_irq();
    "reset_op": test_reset_op();
    "saturate": test_saturate();
    "setup_drop": test_setup_drop();
    "random_mix": test_random_mix();
    "random_init": test_random_init();
    default: $fatal(1, "unknown test %0s", test_name);
  endcase
endtask
