// top_payload: the payload computer. Writes each command into the mailbox by backdoor, rings
// the doorbell between clock edges, waits for reply_irq_o, reads the reply area and checks it
// against the command-decoder model; reports run, stop and bank-switch timestamps to the
// scoreboard after checking them against the windows the specification allows, and checks
// every SPI frame against the frame the command asked for, and every register transfer (or
// its absence) against the register access the command asked for.
class top_payload;
  localparam int unsigned RW = cedar_pkg::REPLY_WORDS;
  localparam int unsigned MW = cedar_pkg::MAILBOX_WORDS;
  // Periods from a capture until all its samples have left the datapaths, with one of margin.
  localparam int unsigned DRAIN_PERIODS = cedar_pkg::DP_LATENCY / cedar_pkg::STAGE_CYCLES + 2;
  localparam bit [31:0] POISON = 32'hBAD0_0000;

  typedef struct {
    bit [31:0] words[RW];
    longint unsigned ts;
    longint unsigned cycle;
    int unsigned producer;
    int unsigned consumer;
    int unsigned consumer_read;  // value the chip last read from the consumer index
    int unsigned consumer_read_before;  // the read before it (the last may still be in flight)
  } irq_snapshot_t;

  cedar_pkg::cfg_t cfg;
  // Memory-map addresses as typed copies of the configuration fields (see top_env).
  cedar_addr_t mailbox_base;
  cedar_addr_t reply_base;
  cedar_addr_t producer_addr;
  cedar_addr_t consumer_addr;
  virtual top_pins_if pins;
  cedar_sram_model sram;
  cedar_spi_bus spi;
  cedar_reg_slave_model slaves[$];  // register slave of decoder block b
  top_scoreboard sb;
  top_rng rng;

  longint unsigned cycle;  // rising edges since the bench started
  longint unsigned spi_activity;  // cycles with any SPI pin away from its idle level
  bit overrun_expected;  // one doorbell edge in flight is expected to be ignored
  // Status counters were preset by the bench: words 1 .. 5 of a status reply are taken as
  // they come and checked by the test; words 6 .. 8 still against the model.
  bit counters_preset;
  int unsigned reply_timeout;
  bit [7:0] tag;
  int unsigned reset_generation;
  longint unsigned reset_sram_cycle;  // SRAM model cycle of the last chip reset

  // Statistics.
  int unsigned commands;
  int unsigned per_status[256];
  int unsigned latency_max[256];
  longint unsigned latency_sum[256];
  int unsigned latency_count[256];
  int unsigned run_delay_max;  // doorbell capture count to the first running period
  int unsigned stop_delay_max;
  int unsigned apply_delay_max;
  int unsigned apply_to_irq_max;
  int unsigned spi_frames_checked;
  int unsigned reg_transfers;  // transfers checked, and of them:
  int unsigned reg_slverrs;
  int unsigned reg_timeouts;
  int unsigned reg_decoder_errors;  // block numbers the decoder answered itself
  int unsigned sclk_period;
  longint unsigned last_samples;  // samples processed in the last status reply

  local irq_snapshot_t irq_queue[$];
  local int unsigned replies_expected;

  function new(cedar_pkg::cfg_t cfg, virtual top_pins_if pins, cedar_sram_model sram,
               cedar_spi_bus spi, top_scoreboard sb, longint unsigned seed);
    this.cfg = cfg;
    mailbox_base = cfg.mailbox_base;
    reply_base = cfg.reply_base;
    producer_addr = cfg.ctrl_base;
    producer_addr += cedar_pkg::PRODUCER_OFFSET;
    consumer_addr = cfg.ctrl_base;
    consumer_addr += cedar_pkg::CONSUMER_OFFSET;
    this.pins = pins;
    this.sram = sram;
    this.spi = spi;
    this.sb = sb;
    this.rng = new(seed);
    reply_timeout = 200_000;
    tag = 8'h00;
    begin
      int unsigned  channels = cfg.channels;
      byte unsigned presel_adc = cfg.presel_adc;
      byte unsigned presel_clk = cfg.presel_clk;
      byte unsigned presel_dac = cfg.presel_dac;
      cedar_cmd_dpi_init(channels, presel_adc, presel_clk, presel_dac);
    end
  endfunction

  function void fail(string msg);
    $fatal(1, "payload @%0d: %s", cycle, msg);
  endfunction

  function int unsigned producer_index();
    return sram.read_word(producer_addr);
  endfunction

  function int unsigned consumer_index();
    return sram.read_word(consumer_addr);
  endfunction

  // Data of the chip's nth last consumer-index read since the last reset (n = 0: the last);
  // 0 if there is none, as the writer's cached index starts at 0.
  function int unsigned last_consumer_read(int unsigned nth = 0);
    for (int index = sram.read_log.size() - 1; index >= 0; index--) begin
      if (sram.read_log[index].cycle <= reset_sram_cycle) break;
      if (sram.read_log[index].addr == consumer_addr) begin
        if (nth == 0) return sram.read_log[index].data;
        nth--;
      end
    end
    return 0;
  endfunction

  // The chip was reset: a command in flight is lost, its reply never comes.
  function void abort();
    reset_generation++;
    reset_sram_cycle = sram.cycle;
    irq_queue.delete();
    replies_expected = 0;
    overrun_expected = 1'b0;
    cedar_cmd_dpi_reset();
  endfunction

  // Watches reply_irq_o and takes the reply area at each rising edge, before a held command
  // can overwrite it.
  task monitor();
    bit irq_q = 1'b0;
    forever begin
      @(negedge pins.clk);
      if (pins.rst_n !== 1'b1) begin
        irq_q = 1'b0;
        continue;
      end
      if (pins.reply_irq === 1'b1 && !irq_q) begin
        irq_snapshot_t snap;
        if (replies_expected == 0) fail("reply_irq_o rose with no command outstanding");
        replies_expected--;
        for (int index = 0; index < int'(RW); index++)
        snap.words[index] = sram.read_word(reply_base + cedar_addr_t'(index));
        snap.ts = sb.captures;
        snap.cycle = cycle;
        snap.producer = producer_index();
        snap.consumer = consumer_index();
        snap.consumer_read = last_consumer_read();
        snap.consumer_read_before = last_consumer_read(1);
        irq_queue.push_back(snap);
      end
      irq_q = pins.reply_irq === 1'b1;
    end
  endtask

  // --- sending -----------------------------------------------------------------------------
  function bit [31:0] command_word(bit [7:0] opcode, int unsigned args);
    tag++;
    return {cedar_pkg::CMD_SYNC, tag, 8'(args), opcode};
  endfunction

  // Mailbox image: the command word, its arguments, garbage in the words it does not use.
  // The reply area is poisoned too, unless a command still executing may be writing it.
  function top_reply prepare(bit [31:0] word, bit [31:0] args[$], bit poison = 1'b1);
    top_reply reply = new();
    reply.mailbox[0] = word;
    for (int index = 1; index < int'(MW); index++)
    reply.mailbox[index] = (index - 1 < args.size()) ? args[index-1] : rng.next32();
    for (int index = 0; index < int'(MW); index++)
    sram.write_word(mailbox_base + cedar_addr_t'(index), reply.mailbox[index]);
    if (poison)
      for (int index = 0; index < int'(RW); index++)
      sram.write_word(reply_base + cedar_addr_t'(index), POISON | index);
    return reply;
  endfunction

  // One doorbell pulse whose rising edge falls between the clock edges after bench cycle
  // at_cycle; irq_high tells whether reply_irq_o was high at that edge.
  task ring_doorbell_at(longint unsigned at_cycle, output bit irq_high);
    while (cycle < at_cycle) @(posedge pins.clk);
    #(real'(rng.range(100, 2400)) / 1000.0);
    replies_expected++;
    irq_high = pins.reply_irq === 1'b1;
    pins.doorbell = 1'b1;
    repeat (rng.range(3, 6)) @(posedge pins.clk);
    #(real'(rng.range(100, 2400)) / 1000.0);
    pins.doorbell = 1'b0;
  endtask

  // One doorbell pulse a few cycles long, edges between clock edges.
  task ring_doorbell(bit expect_reply);
    @(posedge pins.clk);
    #(real'(rng.range(100, 2400)) / 1000.0);
    if (expect_reply) replies_expected++;
    pins.doorbell = 1'b1;
    repeat (rng.range(3, 6)) @(posedge pins.clk);
    #(real'(rng.range(100, 2400)) / 1000.0);
    pins.doorbell = 1'b0;
    repeat (2) @(posedge pins.clk);
  endtask

  function void mark_doorbell(top_reply reply);
    reply.ts_doorbell = sb.captures;
    reply.cycle_doorbell = cycle;
    reply.producer_doorbell = producer_index();
    reply.frames_before = spi.frames.size();
    reply.spi_activity_before = spi_activity;
    reply.xfers_before.delete();
    foreach (slaves[block]) reply.xfers_before.push_back(slaves[block].log.size());
  endfunction

  task wait_reply(top_reply reply);
    int unsigned   waited = 0;
    int unsigned   generation = reset_generation;
    irq_snapshot_t snap;
    while (irq_queue.size() == 0) begin
      @(negedge pins.clk);
      if (generation != reset_generation) begin
        reply.aborted = 1'b1;
        return;
      end
      waited++;
      if (waited > reply_timeout)
        fail($sformatf("no reply to command word 0x%08h after %0d cycles", reply.mailbox[0], waited
             ));
    end
    snap = irq_queue.pop_front();
    reply.words = snap.words;
    reply.ts_irq = snap.ts;
    reply.cycle_irq = snap.cycle;
    reply.producer_irq = snap.producer;
    reply.consumer_irq = snap.consumer;
    reply.consumer_read = snap.consumer_read;
    reply.consumer_read_before = snap.consumer_read_before;
    reply.status = reply.words[0][31:24];
    reply.payload_words = reply.words[0][15:8];
  endtask

  // Sends one command word with its arguments and checks the reply.
  task send(bit [31:0] word, bit [31:0] args[$], output top_reply reply,
            input bit exact_drops = 1'b0);
    // A status command changes nothing the channel model needs, and its counters are checked
    // against the model up to the reply, so the model is not held for it.
    bit hold = word[7:0] != cedar_pkg::OP_STATUS;
    reply = prepare(word, args);
    if (hold) sb.hold();
    mark_doorbell(reply);
    ring_doorbell(1'b1);
    wait_reply(reply);
    if (reply.aborted) return;
    check_reply(reply, exact_drops);
    if (hold) sb.release_hold();
  endtask

  task command(bit [7:0] opcode, bit [31:0] args[$], output top_reply reply,
               input bit exact_drops = 1'b0);
    send(command_word(opcode, args.size()), args, reply, exact_drops);
  endtask

  // --- checking ----------------------------------------------------------------------------
  // The specification fixes where a command's effect period lies (after the doorbell, before
  // the reply interrupt) but no latency bound, so the delays are measured, not judged.
  function void check_window(string what, longint unsigned ts, top_reply reply);
    if (ts < reply.ts_doorbell || ts >= reply.ts_irq)
      fail($sformatf(
           "%s timestamp %0d outside [%0d, %0d): doorbell and reply captures",
           what,
           ts,
           reply.ts_doorbell,
           reply.ts_irq
           ));
  endfunction

  // Status counters that move while the command runs are checked against the windows of the
  // doorbell and the interrupt, then taken into the expected reply.
  function void check_status_windows(top_reply reply, ref bit [31:0] expected[RW],
                                     input bit exact_drops);
    longint unsigned samples;
    longint unsigned first = reply.ts_doorbell > DRAIN_PERIODS ?
        reply.ts_doorbell - DRAIN_PERIODS : 0;
    longint unsigned lo;
    longint unsigned hi;
    bit [31:0] state = reply.words[9];
    samples = {reply.words[2][15:0], reply.words[1]};
    last_samples = samples;
    if (counters_preset) begin
      for (int index = 1; index <= 5; index++) expected[index] = reply.words[index];
      expected[9][cedar_pkg::STATE_STREAMING] = state[cedar_pkg::STATE_STREAMING];
      expected[9][cedar_pkg::STATE_RING_FULL] = state[cedar_pkg::STATE_RING_FULL];
      return;
    end
    lo = longint'(cfg.channels) * first;
    hi = longint'(cfg.channels) * reply.ts_irq;
    if (samples < lo || samples > hi)
      fail($sformatf("status: samples processed %0d outside [%0d, %0d]", samples, lo, hi));
    last_samples = samples;
    lo = sb.emitted_before(first);
    hi = sb.records_emitted;
    if (reply.words[3] < lo || reply.words[3] > hi)
      fail($sformatf("status: records emitted %0d outside [%0d, %0d]", reply.words[3], lo, hi));
    if (exact_drops) begin
      if (reply.words[4] != sb.records_dropped)
        fail($sformatf(
             "status: records dropped %0d, the block stream shows %0d",
             reply.words[4],
             sb.records_dropped
             ));
    end else if (reply.words[4] < sb.records_dropped ||
                 reply.words[4] > sb.records_emitted - sb.records_matched)
      fail($sformatf(
           "status: records dropped %0d outside [%0d, %0d]",
           reply.words[4],
           sb.records_dropped,
           sb.records_emitted - sb.records_matched
           ));
    if (reply.words[5] < reply.producer_doorbell || reply.words[5] > reply.producer_irq)
      fail($sformatf(
           "status: blocks exposed %0d outside [%0d, %0d]",
           reply.words[5],
           reply.producer_doorbell,
           reply.producer_irq
           ));
    for (int index = 1; index <= 5; index++) expected[index] = reply.words[index];
    // Streaming may end while the command runs, when its last block is exposed.
    if (state[cedar_pkg::STATE_STREAMING] != expected[9][cedar_pkg::STATE_STREAMING] &&
        !(reply.producer_irq != reply.producer_doorbell))
      fail($sformatf(
           "status: streaming bit %0b, expected %0b",
           state[cedar_pkg::STATE_STREAMING],
           expected[9][cedar_pkg::STATE_STREAMING]
           ));
    expected[9][cedar_pkg::STATE_STREAMING] = state[cedar_pkg::STATE_STREAMING];
    // The writer judges the ring by the consumer index it last read (0 after reset), so ring
    // full needs every slot taken by that value, at the doorbell or at the reply.
    if (state[cedar_pkg::STATE_RING_FULL] &&
        reply.producer_irq - reply.consumer_read != cfg.ring_blocks &&
        reply.producer_doorbell - reply.consumer_read != cfg.ring_blocks &&
        reply.producer_irq - reply.consumer_read_before != cfg.ring_blocks &&
        reply.producer_doorbell - reply.consumer_read_before != cfg.ring_blocks)
      fail($sformatf(
           "status: ring-full bit set with %0d of %0d slots taken by the last consumer index read",
           reply.producer_irq - reply.consumer_read,
           cfg.ring_blocks
           ));
    expected[9][cedar_pkg::STATE_RING_FULL] = state[cedar_pkg::STATE_RING_FULL];
  endfunction

  function void check_spi_frame(top_reply reply, bit [23:0] frame);
    spi_frame_t got;
    cedar_spi_part_model part;
    int unsigned half = cfg.sclk_div / 2;
    if (spi.frames.size() != reply.frames_before + 1)
      fail($sformatf(
           "spi command 0x%06h: %0d frames on the pins, expected 1",
           frame,
           spi.frames.size() - reply.frames_before
           ));
    got  = spi.frames[reply.frames_before];
    part = spi.part_for(frame[23:16]);
    if (part == null) fail($sformatf("no part for preselection byte 0x%02h", frame[23:16]));
    if (got.part != part.name || !got.ok || got.bits != cedar_pkg::SPI_FRAME_W)
      fail($sformatf(
           "spi frame: part %s ok %0b bits %0d, expected part %s, 24 bits",
           got.part,
           got.ok,
           got.bits,
           part.name
           ));
    if (got.presel != frame[23:16] || got.rw != frame[cedar_pkg::SPI_READ_BIT] ||
        got.addr != frame[14:8])
      fail($sformatf(
           "spi frame: presel 0x%02h rw %0b reg 0x%02h, expected 0x%06h",
           got.presel,
           got.rw,
           got.addr,
           frame
           ));
    if (!got.rw && got.data != frame[7:0])
      fail($sformatf("spi write frame: data 0x%02h, expected 0x%02h", got.data, frame[7:0]));
    if (!got.rw && part.reg_value(got.addr) != frame[7:0])
      fail("spi write: the part's register does not hold the written byte");
    if (got.rw && got.oe_read_phase != 0)
      fail($sformatf(
           "spi read: master drove SDIO in %0d samples of the data phase", got.oe_read_phase));
    if (got.high_min != half || got.high_max != half || got.low_min != half || got.low_max != half)
      fail($sformatf(
           "SCLK high %0d..%0d low %0d..%0d cycles, expected %0d (sclk_div %0d)",
           got.high_min,
           got.high_max,
           got.low_min,
           got.low_max,
           half,
           cfg.sclk_div
           ));
    if (got.setup_cycles < half || got.hold_cycles < half)
      fail($sformatf(
           "chip-select setup %0d hold %0d cycles, at least %0d",
           got.setup_cycles,
           got.hold_cycles,
           half
           ));
    sclk_period = got.high_min + got.low_min;
    spi_frames_checked++;
  endfunction

  // --- register access ---------------------------------------------------------------------
  function int unsigned new_transfers(top_reply reply);
    int unsigned count = 0;
    foreach (slaves[block]) count += slaves[block].log.size() - reply.xfers_before[block];
    return count;
  endfunction

  // The answer the command's transfer got, for the model: the addressed slave's, or the
  // decoder's slave error for a block number it does not have.
  function void set_reg_outcome(top_reply reply);
    int unsigned block = reply.mailbox[1][11:8];
    if (block >= slaves.size()) begin
      cedar_cmd_dpi_set_reg(1, 0);
    end else if (slaves[block].log.size() > reply.xfers_before[block]) begin
      cedar_reg_xfer_t xfer = slaves[block].log[reply.xfers_before[block]];
      cedar_cmd_dpi_set_reg(!xfer.completed ? 2 : xfer.slverr ? 1 : 0, xfer.rdata);
    end else begin
      cedar_cmd_dpi_set_reg(0, 0);
    end
  endfunction

  // One transfer on the addressed block's port (none beyond the decoder's blocks), with the
  // command's fields, answered in the cycle the slave chose if that is within the timeout,
  // abandoned after exactly REG_TIMEOUT_CYCLES access cycles otherwise, before the reply.
  function void check_reg_transfer(top_reply reply);
    int unsigned block = cedar_cmd_dpi_field(8) >> cedar_pkg::REG_ADDR_W;
    cedar_reg_xfer_t xfer;
    longint unsigned header_cycle = sram.last_write[reply_base].cycle;
    if (block >= slaves.size()) begin
      if (new_transfers(reply) != 0)
        fail($sformatf("register access to block %0d reached a slave", block));
      reg_decoder_errors++;
      return;
    end
    if (new_transfers(reply) != 1 || slaves[block].log.size() != reply.xfers_before[block] + 1)
      fail($sformatf(
           "register access to block %0d: %0d transfers, %0d on its port",
           block,
           new_transfers(
               reply
           ),
           slaves[block].log.size() - reply.xfers_before[block]
           ));
    xfer = slaves[block].log[reply.xfers_before[block]];
    if (xfer.write != cedar_cmd_dpi_field(
            7
        ) || xfer.addr != 12'(cedar_cmd_dpi_field(
            8
        )) || (xfer.write && xfer.wdata != cedar_cmd_dpi_field(
            9
        )))
      fail($sformatf(
           "register transfer %s %03h data %08h, the command asked for %s %03h data %08h",
           xfer.write ? "write" : "read",
           xfer.addr,
           xfer.wdata,
           cedar_cmd_dpi_field(
               7
           ) ? "write" : "read",
           cedar_cmd_dpi_field(
               8
           ),
           cedar_cmd_dpi_field(
               9
           )
           ));
    if (xfer.ready_at != 0 && xfer.ready_at <= cedar_pkg::REG_TIMEOUT_CYCLES) begin
      if (!xfer.completed || xfer.access_cycles != xfer.ready_at)
        fail($sformatf(
             "slave answered in access cycle %0d, transfer %s after %0d access cycles",
             xfer.ready_at,
             xfer.completed ? "ended" : "abandoned",
             xfer.access_cycles
             ));
    end else if (xfer.completed || xfer.access_cycles != cedar_pkg::REG_TIMEOUT_CYCLES) begin
      fail($sformatf(
           "no answer in time: transfer %s after %0d access cycles (timeout %0d)",
           xfer.completed ? "completed" : "abandoned",
           xfer.access_cycles,
           cedar_pkg::REG_TIMEOUT_CYCLES
           ));
    end
    if (header_cycle <= xfer.end_cycle) fail("reply written before the register transfer ended");
    reg_transfers++;
    if (!xfer.completed) reg_timeouts++;
    else if (xfer.slverr) reg_slverrs++;
  endfunction

  function void check_reply(top_reply reply, bit exact_drops);
    bit [7:0] opcode = reply.opcode();
    bit [31:0] expected[RW];
    bit [7:0] spi_rdata = 8'h00;
    int unsigned status;
    int unsigned words;
    int unsigned effect;
    longint unsigned ts = reply.reply_ts();
    bit was_running = cedar_cmd_dpi_running() != 0;
    if (spi.frames.size() > reply.frames_before) spi_rdata = spi.frames[reply.frames_before].rvalue;
    for (int index = 0; index < int'(MW); index++)
    cedar_cmd_dpi_set_mailbox(index, reply.mailbox[index]);
    cedar_cmd_dpi_set_flags(sb.stream_active, 0);
    set_reg_outcome(reply);
    status = cedar_cmd_dpi_decode(ts, ts, ts, spi_rdata);
    words  = cedar_cmd_dpi_reply_words();
    for (int index = 0; index < int'(RW); index++) expected[index] = cedar_cmd_dpi_reply(index);
    if (opcode == cedar_pkg::OP_STATUS && status == cedar_pkg::ST_OK && reply.status == status)
      check_status_windows(reply, expected, exact_drops);
    for (int index = 0; index < int'(words); index++) begin
      if (reply.words[index] != expected[index])
        fail($sformatf(
             "command 0x%08h: reply word %0d is 0x%08h, expected 0x%08h",
             reply.mailbox[0],
             index,
             reply.words[index],
             expected[index]
             ));
    end
    // Payload first, header last.
    for (int index = 1; index < int'(words); index++) begin
      if (sram.last_write[reply_base + cedar_addr_t'(index)].cycle > sram.last_write[reply_base].cycle)
        fail($sformatf("reply word %0d written after the reply header", index));
    end
    effect = cedar_cmd_dpi_effect();
    if (effect != 7 && new_transfers(reply) != 0)
      fail($sformatf(
           "command 0x%08h (status 0x%02h) made a register transfer", reply.mailbox[0], status));
    if (effect != 3 && (spi.frames.size() != reply.frames_before ||
                        spi_activity != reply.spi_activity_before))
      fail($sformatf("command 0x%08h (status 0x%02h) moved the SPI pins", reply.mailbox[0], status
           ));
    case (effect)
      1, 2: begin
        check_window("bank switch", ts, reply);
        if (ts - reply.ts_doorbell > apply_delay_max) apply_delay_max = ts - reply.ts_doorbell;
        if (reply.ts_irq - ts > apply_to_irq_max) apply_to_irq_max = reply.ts_irq - ts;
        sb.add_bank_change(cedar_cmd_dpi_field(0), ts, effect == 2, cedar_cmd_dpi_field(1),
                           cedar_cmd_dpi_field(2), cedar_cmd_dpi_field(3), cedar_cmd_dpi_field(4));
      end
      3: check_spi_frame(reply, cedar_cmd_dpi_field(5));
      7: check_reg_transfer(reply);
      4: begin
        check_window("run", ts, reply);
        if (ts - reply.ts_doorbell > run_delay_max) run_delay_max = ts - reply.ts_doorbell;
        if (!was_running) sb.add_run_change(ts, 1'b1);
      end
      5: begin
        check_window("stop", ts, reply);
        if (ts - reply.ts_doorbell > stop_delay_max) stop_delay_max = ts - reply.ts_doorbell;
        if (was_running) begin
          sb.add_run_change(ts, 1'b0);
          sb.note_stop_ts(ts);
        end
        if (sb.stream_active && reply.producer_irq - reply.producer_doorbell > 1)
          fail($sformatf(
               "stop during a stream: %0d blocks exposed after the doorbell, at most 1",
               reply.producer_irq - reply.producer_doorbell
               ));
        sb.stop_seen(reply.producer_irq);
      end
      6: sb.stream_started(cedar_cmd_dpi_field(6), reply.ts_doorbell);
      default: ;
    endcase
    cedar_cmd_dpi_commit();
    commands++;
    per_status[status]++;
    latency_count[opcode]++;
    latency_sum[opcode] += reply.latency();
    if (reply.latency() > latency_max[opcode]) latency_max[opcode] = reply.latency();
  endfunction

  // --- commands by name ----------------------------------------------------------------------
  task echo(bit [31:0] args[$]);
    top_reply reply;
    command(cedar_pkg::OP_ECHO, args, reply);
  endtask

  task run_cmd(output top_reply reply);
    bit [31:0] args[$];
    command(cedar_pkg::OP_RUN, args, reply);
  endtask

  task stop_cmd(output top_reply reply);
    bit [31:0] args[$];
    command(cedar_pkg::OP_STOP, args, reply);
  endtask

  task status_cmd(output top_reply reply, input bit exact_drops = 1'b0);
    bit [31:0] args[$];
    command(cedar_pkg::OP_STATUS, args, reply, exact_drops);
  endtask

  task stream_cmd(int unsigned blocks, output top_reply reply);
    bit [31:0] args[$];
    args.push_back(blocks);
    command(cedar_pkg::OP_STREAM, args, reply);
  endtask

  task coef_cmd(bit [31:0] channel, bit [31:0] k1, bit [31:0] k2, bit [31:0] threshold,
                output top_reply reply);
    bit [31:0] args[$];
    args.push_back(channel);
    args.push_back(k1);
    args.push_back(k2);
    args.push_back(threshold);
    command(cedar_pkg::OP_COEF, args, reply);
  endtask

  task chan_cfg_cmd(bit [31:0] channel, bit [31:0] cfg_word, output top_reply reply);
    bit [31:0] args[$];
    args.push_back(channel);
    args.push_back(cfg_word);
    command(cedar_pkg::OP_CHAN_CFG, args, reply);
  endtask

  // Register access; bits the chip ignores in argument word 1 are garbage.
  task reg_cmd(bit write, bit [3:0] block, bit [7:0] reg_addr, bit [31:0] data,
               output top_reply reply);
    bit [31:0] args[$];
    args.push_back({write, 19'(rng.next32()), block, reg_addr});
    args.push_back(data);
    command(cedar_pkg::OP_REG, args, reply);
  endtask

  task spi_cmd(bit [7:0] presel, bit read, bit [6:0] reg_addr, bit [7:0] data,
               output top_reply reply);
    bit [31:0] args[$];
    // Bits above the frame are ignored by the chip: fill them with garbage.
    args.push_back({rng.next32() & 32'hFF00_0000} | {8'h00, presel, read, reg_addr, data});
    command(cedar_pkg::OP_SPI, args, reply);
  endtask
endclass
