// tmr_harness: one configuration of cedar_tmr_store with its C model in lock-step, the
// register master, the bench-side upsets of the named flip-flops and the tests. It runs when
// +cfg=<CFG_NAME> selects it; otherwise it holds its store in reset.
module tmr_harness #(
    parameter cedar_tmr_pkg::tmr_cfg_t CFG      = cedar_tmr_pkg::TMR_CFG_DEFAULT,
    parameter string                   CFG_NAME = "default"
) (
    input logic clk
);

  import cedar_pkg::*;
  import cedar_tmr_pkg::*;
  import cedar_rng_pkg::*;
  import tb_tmr_pkg::*;

  localparam int unsigned WORDS = int'(CFG.words);
  localparam int unsigned ID_VALUE = {BLOCK_ID_MAGIC, BLOCK_TYPE_TMR, BLOCK_VERSION_1_0};

  // Upset targets: a store copy, one of the triplicated state registers (widths from the
  // specification's list of hierarchical names), or the image output register.
  typedef enum int {
    UP_WORD,
    UP_XFER,
    UP_CTRL,
    UP_WALK,
    UP_STAGE,
    UP_PASS,
    UP_STATUS,
    UP_IMAGE
  } upset_kind_e;
  localparam int STATE_WIDTH[7] = '{32, 42, 60, 31, 43, 33, 172};

  typedef struct {
    upset_kind_e kind;
    int unsigned copy;
    int unsigned index;  // store word, or bit of a state register
    logic [31:0] mask;   // bits of a store word
  } upset_t;

  logic                       rst_n;
  reg_req_t                   req;
  reg_rsp_t                   rsp;
  logic     [WORDS-1:0][31:0] image;
  logic                       irq;

  cedar_tmr_store #(
      .CFG      (CFG),
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .reg_req_i(req),
      .reg_rsp_o(rsp),
      .image_o  (image),
      .irq_o    (irq)
  );

  chandle                 model;
  tmr_reg_driver          driver;
  cedar_rng               rng;
  string                  test_name;
  bit                     selected;
  bit                     rst_n_next;
  longint unsigned        cycle;
  longint unsigned        watchdog_cycles;
  upset_t                 upset_queue          [    $];
  // A deposit of every copy of the status counters (not an upset), applied at the next tick.
  bit                     status_deposit;
  logic            [31:0] status_deposit_value;

  // What the checks saw: a test passes only if its checks ran.
  longint unsigned        image_checks;
  longint unsigned        copy_checks;
  longint unsigned        read_checks;
  longint unsigned        write_checks;
  longint unsigned        word_upsets;
  longint unsigned        state_upsets;
  longint unsigned        image_upsets;
  int unsigned            errors;

  // Upset ledger, from the model's copies (checked against the store's every cycle): since
  // when each copy of each word has disagreed with the vote, and how many such episodes began
  // and ended per copy.
  longint                 disagree_since       [    3] [WORDS];
  longint unsigned        episodes             [    3];
  longint unsigned        episodes_ended       [    3];
  longint unsigned        max_repair_cycles;
  longint unsigned        walk_restart_cycle;
  // A step that a write or an injection to its word won leaves that word's upsets to the
  // next pass.
  longint unsigned        blocked_step_cycle   [WORDS];
  // Upsets of the image register and deposits into every copy of a state register break
  // the design's own fault-free invariants for one edge: its assertions pause for it.
  bit                     asserts_paused;

  // The image the bench wrote (reset image, then every accepted WORD write): image_o must
  // show it whenever no two copies of one bit are upset.
  logic            [31:0] intended             [WORDS];
  bit                     intended_check;

  task automatic fail(string message);
    errors++;
    $error("[%0s cycle %0d] %0s", test_name, cycle, message);
    if (errors >= 20) $fatal(1, "too many errors");
  endtask

  // -----------------------------------------------------------------------------------------
  // Lock-step: one call per cycle, at the falling edge
  // -----------------------------------------------------------------------------------------
  function automatic logic [127:0][31:0] image_full();
    logic [127:0][31:0] full = '0;
    full[WORDS-1:0] = image;
    return full;
  endfunction

  task automatic check_outputs();
    int mismatch = ctm_dpi_image_mismatch(model, image_full());
    image_checks++;
    if (mismatch >= 0)
      fail($sformatf(
           "image_o[%0d] = %08h, model %08h",
           mismatch,
           image[mismatch],
           ctm_dpi_image(
               model, mismatch
           )
           ));
    if (irq !== ctm_dpi_irq(model)) fail($sformatf("irq_o = %b, model %b", irq, !irq));
    if (intended_check) begin
      for (int word = 0; word < WORDS; word++) begin
        if (image[word] !== intended[word])
          fail($sformatf("image_o[%0d] = %08h, written %08h", word, image[word], intended[word]));
      end
    end
    if (rsp.ready !== ctm_dpi_ready(model))
      fail($sformatf("ready = %b, model %b", rsp.ready, ctm_dpi_ready(model)));
    for (int copy = 0; copy < 3; copy++) begin
      for (int word = 0; word < WORDS; word++) begin
        if (dut.u_copies.copy_q[copy][word] !== ctm_dpi_copy(model, copy, word))
          fail($sformatf(
               "copy %0d of word %0d = %08h, model %08h",
               copy,
               word,
               dut.u_copies.copy_q[copy][word],
               ctm_dpi_copy(
                   model, copy, word
               )
               ));
      end
    end
    copy_checks++;
  endtask

  task automatic check_answer(tmr_txn txn);
    if (txn.slverr !== ctm_dpi_slverr(model))
      fail($sformatf(
           "%0s %03h: slverr %b, model %b",
           txn.write ? "write" : "read",
           txn.addr,
           txn.slverr,
           ctm_dpi_slverr(
               model
           )
           ));
    if (txn.write) begin
      write_checks++;
    end else begin
      read_checks++;
      if (!txn.slverr && txn.rdata !== ctm_dpi_rdata(model))
        fail($sformatf("read %03h = %08h, model %08h", txn.addr, txn.rdata, ctm_dpi_rdata(model)));
    end
    // The restarted walk's first step is in A1, this cycle.
    if (txn.write && !txn.slverr && txn.addr[7:0] == REG_SCRUB_INTERVAL) walk_restart_cycle = cycle;
    if (txn.write && !txn.slverr && txn.addr[7] && txn.addr[6:0] < WORDS)
      intended[txn.addr[6:0]] = txn.wdata;
  endtask

  task automatic apply_upset(upset_t upset);
    case (upset.kind)
      UP_WORD: begin
        dut.u_copies.copy_q[upset.copy][upset.index] <=
            dut.u_copies.copy_q[upset.copy][upset.index] ^ upset.mask;
        ctm_dpi_upset(model, upset.copy, upset.index, upset.mask);
        word_upsets++;
      end
      UP_XFER:
      dut.u_regs.u_xfer.copy_q[upset.copy][upset.index] <=
          !dut.u_regs.u_xfer.copy_q[upset.copy][upset.index];
      UP_CTRL:
      dut.u_regs.u_ctrl.copy_q[upset.copy][upset.index] <=
          !dut.u_regs.u_ctrl.copy_q[upset.copy][upset.index];
      UP_WALK:
      dut.u_scrub.u_walk.copy_q[upset.copy][upset.index] <=
          !dut.u_scrub.u_walk.copy_q[upset.copy][upset.index];
      UP_STAGE:
      dut.u_scrub.u_stage.copy_q[upset.copy][upset.index] <=
          !dut.u_scrub.u_stage.copy_q[upset.copy][upset.index];
      UP_PASS:
      dut.u_scrub.u_pass.copy_q[upset.copy][upset.index] <=
          !dut.u_scrub.u_pass.copy_q[upset.copy][upset.index];
      UP_STATUS:
      dut.u_scrub.u_status.copy_q[upset.copy][upset.index] <=
          !dut.u_scrub.u_status.copy_q[upset.copy][upset.index];
      UP_IMAGE: begin
        // Not triplicated: the flip shows on image_o until the next edge reloads the vote.
        dut.u_copies.image_q[upset.index] <= dut.u_copies.image_q[upset.index] ^ upset.mask;
        $assertoff;
        asserts_paused = 1'b1;
        image_upsets++;
      end
      default: fail("unknown upset kind");
    endcase
    if (upset.kind != UP_WORD && upset.kind != UP_IMAGE) state_upsets++;
  endtask

  task automatic deposit_status();
    status_t status = dut.u_scrub.u_status.copy_q[0];
    for (int copy = 0; copy < 3; copy++) status.corrections[copy] = status_deposit_value;
    status.pass_count = status_deposit_value;
    for (int copy = 0; copy < 3; copy++) begin
      dut.u_scrub.u_status.copy_q[copy] <= status;
      ctm_dpi_set_corrections(model, copy, status_deposit_value);
    end
    ctm_dpi_set_pass_count(model, status_deposit_value);
    status_deposit = 1'b0;
    $assertoff;
    asserts_paused = 1'b1;
  endtask

  // Opens an episode for every copy that has started to disagree with the vote and, unless
  // starts_only, closes one for every copy that agrees again. The engine scans twice a cycle:
  // before the bench's upsets (the edge just passed repaired or injected) and after them (the
  // upsets of this cycle), so that a repair and a new upset of the same copy in consecutive
  // cycles are two episodes, as the store counts them.
  task automatic ledger_scan(bit starts_only);
    for (int word = 0; word < WORDS; word++) begin
      int unsigned voted = ctm_dpi_voted(model, word);
      for (int copy = 0; copy < 3; copy++) begin
        bit disagrees = ctm_dpi_copy(model, copy, word) != voted;
        if (disagrees && disagree_since[copy][word] < 0) begin
          disagree_since[copy][word] = longint'(cycle);
          episodes[copy]++;
        end else if (!starts_only && !disagrees && disagree_since[copy][word] >= 0) begin
          disagree_since[copy][word] = -1;
          episodes_ended[copy]++;
        end
      end
    end
  endtask

  // Every upset is repaired at the next step at its word, at most N x I cycles after it
  // happened: a copy upset in cycle u disagrees in cycles u .. u + N x I - 1 at most (the
  // step in u + N x I - 1 rewrites it at its closing edge). Counted from the upset, from the
  // first step of a restarted walk (A1 of a SCRUB_INTERVAL write, the first cycle after the
  // internal reset release), or from the cycle after a step that a write or an injection to
  // the word won.
  task automatic ledger_bound();
    longint unsigned bound;
    if (!ctm_dpi_running(model) || ctm_dpi_interval(model) == 0) return;
    bound = longint'(WORDS) * ctm_dpi_interval(model);
    for (int word = 0; word < WORDS; word++) begin
      for (int copy = 0; copy < 3; copy++) begin
        longint since = disagree_since[copy][word];
        if (since >= 0) begin
          longint unsigned start = (longint'(walk_restart_cycle) > since) ?
              walk_restart_cycle : longint'(since);
          longint unsigned age;
          if (blocked_step_cycle[word] + 1 > start) start = blocked_step_cycle[word] + 1;
          age = cycle + 1 - start;  // cycles of disagreement, this one included
          if (cycle + 1 > start && age > max_repair_cycles) max_repair_cycles = age;
          if (cycle + 1 > start && age > bound) begin
            fail($sformatf(
                 "copy %0d of word %0d disagrees for %0d cycles (bound N x I = %0d)",
                 copy,
                 word,
                 age,
                 bound
                 ));
            disagree_since[copy][word] = longint'(cycle);
          end
        end
      end
    end
  endtask

  task automatic ledger_clear();
    foreach (disagree_since[copy, word]) disagree_since[copy][word] = -1;
    episodes = '{0, 0, 0};
    episodes_ended = '{0, 0, 0};
  endtask

  // The lock-step engine: one pass per cycle at the falling edge, written once so that the
  // tests' many waits stay small. A test's tick() returns after the engine's pass, so what a
  // test queues there acts in the next cycle.
  event cycle_done;
  bit   engine_on;

  task automatic engine_cycle();
    reg_req_t request;
    tmr_txn finished;
    int unsigned step_word;
    longint unsigned blocked;
    if (asserts_paused) begin
      $asserton;
      asserts_paused = 1'b0;
    end
    cycle++;
    if (cycle > watchdog_cycles) $fatal(1, "[%0s] watchdog: %0d cycles", test_name, cycle);
    check_outputs();
    request  = driver.drive(cycle);
    finished = driver.observe(rsp.ready, rsp.rdata, rsp.slverr);
    if (finished != null) check_answer(finished);
    if (driver.late) fail("no ready within four cycles of the access phase");
    driver.late = 1'b0;
    ledger_scan(1'b0);
    while (upset_queue.size() != 0) apply_upset(upset_queue.pop_front());
    if (status_deposit) deposit_status();
    ledger_scan(1'b1);
    ledger_bound();
    step_word = ctm_dpi_next_word(model);
    blocked   = ctm_dpi_stat(model, STAT_BLOCKED);
    ctm_dpi_cycle(model, rst_n_next, request.sel, request.enable, request.write, 32'(request.addr),
                  request.wdata);
    if (ctm_dpi_stat(model, STAT_BLOCKED) != blocked) blocked_step_cycle[step_word] = cycle;
    req   = request;
    rst_n = rst_n_next;
  endtask

  always @(negedge clk) begin
    if (engine_on) begin
      engine_cycle();
      ->cycle_done;
    end
  end

  task automatic tick();
    @(cycle_done);
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) tick();
  endtask

  // -----------------------------------------------------------------------------------------
  // Register access
  // -----------------------------------------------------------------------------------------
  // Block-number bits 11:8 are not the slave's to decode: they are random.
  function automatic logic [11:0] bus_addr(logic [7:0] reg_addr);
    return {4'(rng.next32()), reg_addr};
  endfunction

  task automatic transfer(tmr_txn txn);
    driver.push(txn);
    while (!txn.done) tick();
  endtask

  task automatic write_reg(logic [7:0] addr, logic [31:0] data, output bit slverr);
    tmr_txn txn = new(1'b1, bus_addr(addr), data);
    transfer(txn);
    slverr = txn.slverr;
  endtask

  task automatic read_reg(logic [7:0] addr, output logic [31:0] data, output bit slverr);
    tmr_txn txn = new(1'b0, bus_addr(addr), 0);
    transfer(txn);
    data   = txn.rdata;
    slverr = txn.slverr;
  endtask

  // A write that must be accepted, or refused.
  task automatic write_ok(logic [7:0] addr, logic [31:0] data, bit want_slverr = 1'b0);
    bit slverr;
    write_reg(addr, data, slverr);
    if (slverr !== want_slverr)
      fail($sformatf("write %02h <- %08h: slverr %b, expected %b", addr, data, slverr, want_slverr
           ));
  endtask

  task automatic read_ok(logic [7:0] addr, output logic [31:0] data);
    bit slverr;
    read_reg(addr, data, slverr);
    if (slverr) fail($sformatf("read %02h answered slverr", addr));
  endtask

  // A read whose value the test knows independently of the model.
  task automatic read_expect(logic [7:0] addr, logic [31:0] want, string what);
    logic [31:0] data;
    read_ok(addr, data);
    if (data !== want)
      fail($sformatf("%0s: read %02h = %08h, expected %08h", what, addr, data, want));
  endtask

  task automatic wait_idle();
    while (!driver.idle()) tick();
  endtask

  // -----------------------------------------------------------------------------------------
  // Upsets chosen at random
  // -----------------------------------------------------------------------------------------
  // A single upset of a store bit: only a bit whose three copies agree, so that no two
  // copies of one bit are ever upset at once.
  function automatic bit pick_word_upset(output upset_t upset);
    for (int attempt = 0; attempt < 16; attempt++) begin
      int unsigned word = rng.next32() % WORDS;
      int unsigned copy = rng.next32() % 3;
      int unsigned bits = 1 + (rng.next32() % 3 == 0 ? rng.next32() % 4 : 0);
      logic [31:0] agree = ~((ctm_dpi_copy(
          model, 0, word
      ) ^ ctm_dpi_copy(
          model, 1, word
      )) | (ctm_dpi_copy(
          model, 1, word
      ) ^ ctm_dpi_copy(
          model, 2, word
      )));
      logic [31:0] mask = '0;
      for (int index = 0; index < bits; index++) mask[rng.next32()%32] = 1'b1;
      mask &= agree;
      if (mask != 0) begin
        upset = '{kind: UP_WORD, copy: copy, index: word, mask: mask};
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // One copy of one bit of a triplicated state register; corrected at the next edge.
  function automatic upset_t pick_state_upset();
    upset_kind_e kind = upset_kind_e'(UP_XFER + rng.next32() % (UP_STATUS - UP_XFER + 1));
    return
    '{kind: kind, copy: rng.next32() % 3, index: rng.next32() % STATE_WIDTH[kind], mask: '0}
    ;
  endfunction

  task automatic queue_word_upset();
    upset_t upset;
    if (pick_word_upset(upset)) upset_queue.push_back(upset);
  endtask

  // -----------------------------------------------------------------------------------------
  // Reset and test frame
  // -----------------------------------------------------------------------------------------
  task automatic pad_reset(int unsigned cycles);
    driver.abort();
    rst_n_next = 1'b0;
    tick();
    for (int word = 0; word < WORDS; word++) begin
      intended[word] = CFG.reset_image[word];
      blocked_step_cycle[word] = 0;
    end
    idle(cycles - 1);
    rst_n_next = 1'b1;
    // The synchronizer releases the block two edges later; the walk's first step is in the
    // cycle after the model's last reset cycle.
    while (!ctm_dpi_running(model)) tick();
    walk_restart_cycle = cycle + 1;
  endtask

  task automatic finish(bit checks_ran, string what);
    idle(4);
    if (image_checks == 0 || copy_checks == 0) fail("the output checks never ran");
    if (!checks_ran) fail($sformatf("the test's checks saw nothing: %0s", what));
    $display(
        "[%0s] cycles %0d, image checks %0d, reads %0d, writes %0d, upsets: words %0d, state %0d, image %0d",
        test_name, cycle, image_checks, read_checks, write_checks, word_upsets, state_upsets,
        image_upsets);
    $display(
        "[%0s] model: steps %0d, corrected copies %0d, blocked steps %0d, passes %0d, injections %0d, slverr %0d; longest repair %0d cycles",
        test_name, ctm_dpi_stat(model, STAT_STEPS), ctm_dpi_stat(model, STAT_CORRECTED),
        ctm_dpi_stat(model, STAT_BLOCKED), ctm_dpi_stat(model, STAT_PASSES), ctm_dpi_stat(
        model, STAT_INJECTIONS), ctm_dpi_stat(model, STAT_SLVERR), max_repair_cycles);
    if (errors != 0) $fatal(1, "[%0s] %0d error(s)", test_name, errors);
    $display("TEST PASSED");
    $finish;
  endtask

  `include "tmr_tests.svh"

  initial begin
    string cfg_name;
    longint unsigned seed = 1;
    // A falling reset edge before the first clock edge puts every flop in reset, whatever
    // its random initial value.
    rst_n = 1'b1;
    rst_n_next = 1'b0;
    req = '0;
    #0.5 rst_n = 1'b0;
    if (!$value$plusargs("cfg=%s", cfg_name)) cfg_name = "default";
    selected = cfg_name == CFG_NAME;
    if (selected) begin
      if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test=<name>");
      void'($value$plusargs("seed=%d", seed));
      if (!$value$plusargs("max_cycles=%d", watchdog_cycles)) watchdog_cycles = 3_000_000;
      rng = new(seed * 64'h9E37_79B9_7F4A_7C15 + 1);
      driver = new();
      begin
        logic [127:0][31:0] reset_image = CFG.reset_image;
        model = ctm_dpi_new(WORDS, int'(CFG.scrub_interval_reset), reset_image);
      end
      if (model == null) $fatal(1, "model refused the configuration");
      ledger_clear();
      walk_restart_cycle = 0;
      intended_check = 1'b1;
      for (int word = 0; word < WORDS; word++) intended[word] = CFG.reset_image[word];
      engine_on = 1'b1;
      pad_reset(3);
      run_test();
    end
  end

  // Handshake and output invariants.
  property ready_in_access;
    @(posedge clk) disable iff (!rst_n) rsp.ready |-> req.sel && req.enable;
  endproperty
  assert property (ready_in_access)
  else $error("ready outside an access phase");
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({rsp.ready, irq}))
  else $error("ready or irq_o unknown");

endmodule
