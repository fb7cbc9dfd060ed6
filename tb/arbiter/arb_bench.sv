// arb_bench: cedar_mem_arbiter with MASTERS random masters and the SRAM model. A reference
// written from the arbiter's cycle rules predicts, every cycle, which master is presented
// (round robin from the last acceptance, lock while waiting, read limit), every gnt, every
// routed rvalid and every proto_err pulse; stray rvalids, withheld grant and reset in operation.
// It runs when +masters=MASTERS is given (2 by default).
module arb_bench #(
    parameter int unsigned MASTERS   = 2,
    parameter int unsigned MAX_READS = 3
) (
    input logic clk
);
  import cedar_tb_pkg::*;

  localparam longint unsigned WATCHDOG_CYCLES = 600_000;
  // A request that waits this long with grant available is starved.
  localparam int unsigned STARVE_CYCLES = 4000;
  localparam int unsigned IDLE_LIMIT = 4;

  logic rst_n;
  bit   selected;

  cedar_mem_if port_if (.clk_i(clk));
  cedar_mem_if m_if[MASTERS] (.clk_i(clk));

  cedar_pkg::mem_req_t m_req     [MASTERS];
  cedar_pkg::mem_rsp_t m_rsp     [MASTERS];
  cedar_pkg::mem_req_t port_req;
  cedar_pkg::mem_rsp_t port_rsp;
  logic                proto_err;

  // The masters' interfaces for the classes, indexed at run time.
  virtual cedar_mem_if m_vif     [MASTERS];

  for (genvar master = 0; master < MASTERS; master++) begin : gen_master
    assign m_req[master].req   = m_if[master].req;
    assign m_req[master].we    = m_if[master].we;
    assign m_req[master].addr  = m_if[master].addr;
    assign m_req[master].wdata = m_if[master].wdata;
    assign m_if[master].gnt    = m_rsp[master].gnt;
    assign m_if[master].rvalid = m_rsp[master].rvalid;
    assign m_if[master].rdata  = m_rsp[master].rdata;
    initial m_vif[master] = m_if[master];
  end

  assign port_if.req = port_req.req;
  assign port_if.we = port_req.we;
  assign port_if.addr = port_req.addr;
  assign port_if.wdata = port_req.wdata;
  assign port_rsp.gnt = port_if.gnt;
  assign port_rsp.rvalid = port_if.rvalid;
  assign port_rsp.rdata = port_if.rdata;

  cedar_mem_arbiter #(
      .MASTERS  (MASTERS),
      .MAX_READS(MAX_READS),
      .req_t    (cedar_pkg::mem_req_t),
      .rsp_t    (cedar_pkg::mem_rsp_t)
  ) dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .m_req_i    (m_req),
      .m_rsp_o    (m_rsp),
      .port_req_o (port_req),
      .port_rsp_i (port_rsp),
      .proto_err_o(proto_err)
  );

  cedar_sram_model sram;
  cedar_mem_master masters[MASTERS];

  // ---- reference state ----
  int unsigned ref_first;  // master that comes first in the next choice
  int ref_lock;  // master presented without gnt, -1 when none
  cedar_pkg::mem_req_t ref_lock_req;
  int unsigned ref_tags[$];  // masters of the outstanding reads
  bit ref_stray_prev;  // a stray rvalid in the previous cycle
  bit monitor_on;
  int unsigned idle_cycles;
  int unsigned wait_cycles[MASTERS];
  longint unsigned cycle;
  // statistics
  longint unsigned accepts[MASTERS];
  longint unsigned conflict_cycles;  // two or more masters eligible
  longint unsigned conflict_accepts;  // acceptances in such cycles
  longint unsigned order_skips;  // choices that passed over a requesting master
  longint unsigned lock_cycles;  // cycles presented again while waiting
  longint unsigned lock_overtaken;  // of those, with a master before it in the order
  longint unsigned limit_cycles;
  longint unsigned limit_blocked;
  int unsigned strays_seen;
  int unsigned proto_errors;
  int unsigned resets_done;
  int unsigned max_eligible;

  function automatic bit same_request(cedar_pkg::mem_req_t left, cedar_pkg::mem_req_t right);
    return left.we == right.we && left.addr == right.addr && left.wdata == right.wdata;
  endfunction

  function automatic void fail(string msg);
    $fatal(1, "arb_bench %0d masters: cycle %0d: %s", MASTERS, cycle, msg);
  endfunction

  function automatic void monitor_clear();
    ref_first = 0;
    ref_lock  = -1;
    ref_tags.delete();
    ref_stray_prev = 1'b0;
    idle_cycles = 0;
    for (int master = 0; master < MASTERS; master++) wait_cycles[master] = 0;
  endfunction

  // Sampled at each rising edge: the values of the cycle that ends.
  function automatic void monitor_step();
    int unsigned outstanding = ref_tags.size();
    bit          eligible                                        [MASTERS];
    int unsigned eligible_count = 0;
    int          chosen = -1;
    bit          accept;
    bit          stray;
    int          head = outstanding > 0 ? int'(ref_tags[0]) : -1;

    for (int master = 0; master < MASTERS; master++) begin
      if ($isunknown(m_rsp[master].gnt) || $isunknown(m_rsp[master].rvalid))
        fail($sformatf("master %0d gnt or rvalid unknown", master));
      eligible[master] = m_req[master].req && (m_req[master].we || outstanding < MAX_READS);
      if (eligible[master]) eligible_count++;
    end
    if (eligible_count > max_eligible) max_eligible = eligible_count;

    // The choice: the waiting master, else the first eligible one from ref_first on.
    if (ref_lock >= 0) begin
      chosen = ref_lock;
      if (!m_req[chosen].req || !same_request(m_req[chosen], ref_lock_req))
        fail($sformatf("bench master %0d changed its request while waiting", chosen));
      lock_cycles++;
      for (int step = 0; step < MASTERS; step++) begin
        int master = (int'(ref_first) + step) % MASTERS;
        if (master == chosen) break;
        if (eligible[master]) begin
          lock_overtaken++;
          break;
        end
      end
    end else begin
      for (int step = 0; step < MASTERS; step++) begin
        int master = (int'(ref_first) + step) % MASTERS;
        if (eligible[master]) begin
          chosen = master;
          break;
        end
        if (m_req[master].req) order_skips++;
      end
    end

    // The port, every gnt, every rvalid and proto_err against the prediction.
    if ($isunknown(port_req.req)) fail("port req unknown");
    if (port_req.req !== (chosen >= 0))
      fail($sformatf(
           "port req %b, the reference presents %s",
           port_req.req,
           chosen >= 0 ? $sformatf(
               "master %0d", chosen
           ) : "nothing"
           ));
    if (chosen >= 0 && !same_request(port_req, m_req[chosen]))
      fail($sformatf(
           "port request %s %06h is not master %0d's %s %06h (first in order %0d, lock %0d, %0d reads outstanding)",
           port_req.we ? "wr" : "rd",
           port_req.addr,
           chosen,
           m_req[chosen].we ? "wr" : "rd",
           m_req[chosen].addr,
           ref_first,
           ref_lock,
           outstanding
           ));
    accept = chosen >= 0 && port_rsp.gnt;
    stray  = port_rsp.rvalid && outstanding == 0;
    for (int master = 0; master < MASTERS; master++) begin
      bit want_gnt = accept && master == chosen;
      bit want_rvalid = port_rsp.rvalid && master == head;
      if (m_rsp[master].gnt !== want_gnt)
        fail($sformatf("master %0d gnt %b, expected %b", master, m_rsp[master].gnt, want_gnt));
      if (m_rsp[master].rvalid !== want_rvalid)
        fail($sformatf(
             "master %0d rvalid %b, expected %b (oldest read is master %0d's)",
             master,
             m_rsp[master].rvalid,
             want_rvalid,
             head
             ));
      if (want_rvalid && m_rsp[master].rdata !== port_rsp.rdata)
        fail($sformatf(
             "master %0d rdata %08h, port gave %08h", master, m_rsp[master].rdata, port_rsp.rdata));
    end
    if (proto_err !== ref_stray_prev)
      fail($sformatf(
           "proto_err_o %b, a stray rvalid in the cycle before: %b", proto_err, ref_stray_prev));
    if (proto_err === 1'b1) proto_errors++;
    if (stray) strays_seen++;

    // Statistics and liveness.
    if (eligible_count >= 2) begin
      conflict_cycles++;
      if (accept) conflict_accepts++;
    end
    if (outstanding == MAX_READS) begin
      limit_cycles++;
      for (int master = 0; master < MASTERS; master++)
      if (m_req[master].req && !m_req[master].we) limit_blocked++;
    end
    if (!port_req.req && eligible_count != 0) idle_cycles++;
    else idle_cycles = 0;
    if (idle_cycles > IDLE_LIMIT) fail("port idle while a master can be served");
    for (int master = 0; master < MASTERS; master++) begin
      if (m_req[master].req && !m_rsp[master].gnt) wait_cycles[master]++;
      else wait_cycles[master] = 0;
      if (wait_cycles[master] > STARVE_CYCLES) fail($sformatf("master %0d starved", master));
    end

    // Next state, as the rules give it.
    if (port_rsp.rvalid && outstanding > 0) void'(ref_tags.pop_front());
    if (accept) begin
      accepts[chosen]++;
      if (!port_req.we) ref_tags.push_back(chosen);
      ref_first = (chosen + 1) % MASTERS;
      ref_lock  = -1;
    end else if (chosen >= 0) begin
      ref_lock = chosen;
      ref_lock_req = m_req[chosen];
    end
    ref_stray_prev = stray;
  endfunction

  // Cycles since reset was asserted; the masters and the SRAM go quiet one edge later.
  int unsigned reset_cycles;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (monitor_on && rst_n) monitor_step();
    reset_cycles <= rst_n ? 0 : reset_cycles + 1;
    if (selected && !rst_n && reset_cycles >= 1) begin
      if (port_req.req || proto_err) fail("output active during reset");
      for (int master = 0; master < MASTERS; master++)
      if (m_rsp[master].gnt || m_rsp[master].rvalid) fail("output active during reset");
    end
    if (cycle > WATCHDOG_CYCLES) fail("watchdog: test did not finish");
  end

  // ---- stimulus ----
  task automatic wait_cycles_n(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic apply_reset(int unsigned low_cycles);
    // Asynchronous assertion between edges, release away from the rising edge.
    #0.4;
    rst_n = 1'b0;
    sram.set_reset(1'b1);
    for (int master = 0; master < MASTERS; master++) masters[master].set_reset(1'b1);
    monitor_on = 1'b0;
    wait_cycles_n(low_cycles);
    @(negedge clk);
    rst_n = 1'b1;
    sram.set_reset(1'b0);
    for (int master = 0; master < MASTERS; master++) masters[master].set_reset(1'b0);
    monitor_clear();
    monitor_on = 1'b1;
    resets_done++;
  endtask

  function automatic bit all_idle();
    for (int master = 0; master < MASTERS; master++) if (!masters[master].idle()) return 1'b0;
    return ref_tags.size() == 0;
  endfunction

  task automatic drain();
    for (int master = 0; master < MASTERS; master++) masters[master].enable = 1'b0;
    for (int tries = 0; tries < 20000 && !all_idle(); tries++) @(posedge clk);
    if (!all_idle()) fail("masters did not drain");
    wait_cycles_n(4);
  endtask

  // Request and write chances per master; skewed spreads some masters far apart.
  function automatic void set_masters(int unsigned req_pct, int unsigned write_pct,
                                      bit skewed = 1'b0);
    for (int master = 0; master < MASTERS; master++) begin
      masters[master].req_pct = skewed ? 5 + (req_pct * (master + 1)) / MASTERS : req_pct;
      masters[master].write_pct = write_pct;
      masters[master].enable = 1'b1;
    end
  endfunction

  task automatic run_phase(int unsigned cycles, int unsigned stray_every, int unsigned reset_at);
    for (int unsigned step = 0; step < cycles; step++) begin
      @(posedge clk);
      if (stray_every != 0 && (sram.rand32() % stray_every) == 0) sram.inject_stray();
      if (reset_at != 0 && step == reset_at) apply_reset(2 + sram.rand32() % 8);
    end
  endtask

  initial begin
    int unsigned seed;
    int unsigned masters_selected;
    string       test_name;
    rst_n = 1'b0;
    cycle = 0;
    monitor_on = 1'b0;
    if (!$value$plusargs("masters=%d", masters_selected)) masters_selected = 2;
    selected = masters_selected == MASTERS;
    // After the interface handles are taken at time zero.
    #0.1;
    if (selected) begin
      if (!$value$plusargs("seed=%d", seed)) seed = 1;
      if (!$value$plusargs("test=%s", test_name)) test_name = "conflict";
      monitor_clear();
      sram = new(port_if, seed);
      sram.max_outstanding = MAX_READS;
      for (int master = 0; master < MASTERS; master++) begin
        masters[master] = new(
            $sformatf(
                "master%0d", master
            ),
            m_vif[master],
            sram,
            seed * (2 * master + 3) + master + 1
        );
        masters[master].set_regions(24'h00_0000 + cedar_addr_t'(master * 24'h1000),
                                    32 + 200 * master,
                                    24'h10_0000 + cedar_addr_t'(master * 24'h100), 64);
        masters[master].set_reset(1'b1);
      end
      sram.set_reset(1'b1);
      sram.start();
      for (int master = 0; master < MASTERS; master++) masters[master].start();
      wait_cycles_n(5);
      @(negedge clk);
      rst_n = 1'b1;
      sram.set_reset(1'b0);
      for (int master = 0; master < MASTERS; master++) masters[master].set_reset(1'b0);
      monitor_on = 1'b1;
      $display("arb_bench: test %s seed %0d, %0d masters, max_reads %0d", test_name, seed, MASTERS,
               MAX_READS);

      case (test_name)
        "conflict": begin
          // Every master requests every cycle: each acceptance passes priority on.
          sram.set_grant(100, 1);
          sram.set_read_latency(1, 8);
          set_masters(100, 40);
          run_phase(20000, 0, 0);
          if (conflict_accepts == 0) fail("no conflict was arbitrated");
        end
        "withhold": begin
          sram.set_grant(55, 12);
          sram.set_read_latency(1, 12);
          set_masters(70, 50);
          run_phase(30000, 0, 0);
          if (lock_overtaken == 0) fail("no waiting request had a master before it in the order");
        end
        "stray": begin
          sram.set_grant(80, 4);
          sram.set_read_latency(1, 6);
          set_masters(30, 50);
          run_phase(20000, 150, 0);
          if (strays_seen == 0) fail("no stray rvalid was injected");
        end
        "reset": begin
          sram.set_grant(70, 6);
          sram.set_read_latency(2, 10);
          set_masters(80, 40);
          for (int round = 0; round < 6; round++) begin
            run_phase(2000 + sram.rand32() % 3000, 0, 100 + sram.rand32() % 1500);
          end
          if (resets_done != 6) fail($sformatf("%0d resets applied", resets_done));
        end
        "random": begin
          for (int round = 0; round < 12; round++) begin
            sram.set_grant(30 + sram.rand32() % 71, 1 + sram.rand32() % 16);
            sram.set_read_latency(1 + sram.rand32() % 3, 1 + sram.rand32() % 16);
            set_masters(10 + sram.rand32() % 91, sram.rand32() % 101, round % 2 == 1);
            run_phase(3000, (round % 3 == 0) ? 300 : 0, (round == 7) ? 1000 : 0);
          end
        end
        default: fail($sformatf("unknown test %s", test_name));
      endcase
      drain();

      for (int master = 0; master < MASTERS; master++)
      $display(
          "arb_bench: master %0d: %0d accepted, %0d responses checked",
          master,
          accepts[master],
          masters[master].responses_checked
      );
      $display(
          "arb_bench: %0d cycles with two or more masters eligible (at most %0d at once), %0d acceptances in them, %0d choices passed over a requesting master",
          conflict_cycles, max_eligible, conflict_accepts, order_skips);
      $display(
          "arb_bench: %0d cycles presented again while waiting, %0d of them with another master first in the order",
          lock_cycles, lock_overtaken);
      $display(
          "arb_bench: read limit reached in %0d cycles (%0d read requests held), max outstanding seen %0d (max_reads %0d)",
          limit_cycles, limit_blocked, sram.max_outstanding_seen, MAX_READS);
      $display("arb_bench: stray rvalid %0d, proto_err pulses %0d, resets %0d", strays_seen,
               proto_errors, resets_done);
      if (strays_seen != proto_errors)
        fail($sformatf("%0d strays but %0d proto_err pulses", strays_seen, proto_errors));
      for (int master = 0; master < MASTERS; master++)
      if (masters[master].responses_checked == 0 || accepts[master] == 0)
        fail($sformatf("master %0d got no acceptance or no read response", master));
      if (sram.max_outstanding_seen != MAX_READS)
        fail($sformatf("read limit never reached (max outstanding %0d)", sram.max_outstanding_seen
             ));
      $display("TEST PASSED");
      $finish;
    end
  end

endmodule
