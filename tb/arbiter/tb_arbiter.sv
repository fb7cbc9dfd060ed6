// tb_arbiter: unit test of cedar_mem_arbiter with two random masters and the SRAM model.
// An independent monitor checks grant routing, round robin, the read limit and in-order
// response routing with its own tag queue; strays, withheld grant and reset in operation.
module tb_arbiter;
  import cedar_tb_pkg::*;

  function automatic cedar_pkg::cfg_t arbiter_cfg();
    cedar_pkg::cfg_t cfg = cedar_pkg::CFG_DEFAULT;
    cfg.max_reads = 3'd3;
    return cfg;
  endfunction

  localparam cedar_pkg::cfg_t CFG = arbiter_cfg();
  localparam int unsigned MASTERS = cedar_pkg::ARB_MASTERS;
  localparam int unsigned MAX_READS = int'(CFG.max_reads);
  localparam longint unsigned WATCHDOG_CYCLES = 400_000;
  // A request that waits this long with grant available is starved.
  localparam int unsigned STARVE_CYCLES = 4000;
  localparam int unsigned IDLE_LIMIT = 4;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1.25 clk = ~clk;
  end

  cedar_mem_if port_if (.clk_i(clk));
  cedar_mem_if m_if[MASTERS] (.clk_i(clk));

  cedar_pkg::mem_req_t m_req     [MASTERS];
  cedar_pkg::mem_rsp_t m_rsp     [MASTERS];
  cedar_pkg::mem_req_t port_req;
  cedar_pkg::mem_rsp_t port_rsp;
  logic                proto_err;

  for (genvar master = 0; master < MASTERS; master++) begin : gen_master
    assign m_req[master].req   = m_if[master].req;
    assign m_req[master].we    = m_if[master].we;
    assign m_req[master].addr  = m_if[master].addr;
    assign m_req[master].wdata = m_if[master].wdata;
    assign m_if[master].gnt    = m_rsp[master].gnt;
    assign m_if[master].rvalid = m_rsp[master].rvalid;
    assign m_if[master].rdata  = m_rsp[master].rdata;
  end

  assign port_if.req = port_req.req;
  assign port_if.we = port_req.we;
  assign port_if.addr = port_req.addr;
  assign port_if.wdata = port_req.wdata;
  assign port_rsp.gnt = port_if.gnt;
  assign port_rsp.rvalid = port_if.rvalid;
  assign port_rsp.rdata = port_if.rdata;

  cedar_mem_arbiter #(
      .MASTERS  (cedar_pkg::ARB_MASTERS),
      .MAX_READS(int'(CFG.max_reads)),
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

  // ---- monitor state ----
  typedef struct {
    int unsigned master;
    cedar_data_t data;
  } delivery_t;

  int unsigned         tag_queue             [      $];
  delivery_t           deliver_queue         [      $];
  int unsigned         stray_age             [      $];
  bit                  monitor_on;
  bit                  port_wait_prev;
  int                  last_accepted;
  bit                  req_prev              [MASTERS];
  bit                  eligible_prev         [MASTERS];
  cedar_pkg::mem_req_t req_fields_prev       [MASTERS];
  int unsigned         wait_cycles           [MASTERS];
  int unsigned         idle_cycles;
  longint unsigned     cycle;
  // statistics
  longint unsigned     accepts               [MASTERS];
  longint unsigned     conflict_cycles;
  longint unsigned     conflict_alternations;
  longint unsigned     conflict_repeats;
  longint unsigned     limit_cycles;
  longint unsigned     limit_blocked;
  int unsigned         strays_seen;
  int unsigned         proto_errors;
  int unsigned         resets_done;

  function automatic bit same_request(cedar_pkg::mem_req_t left, cedar_pkg::mem_req_t right);
    return left.we == right.we && left.addr == right.addr && left.wdata == right.wdata;
  endfunction

  function automatic void monitor_clear();
    tag_queue.delete();
    deliver_queue.delete();
    stray_age.delete();
    port_wait_prev = 1'b0;
    last_accepted = -1;
    idle_cycles = 0;
    for (int master = 0; master < MASTERS; master++) begin
      req_prev[master] = 1'b0;
      eligible_prev[master] = 1'b0;
      wait_cycles[master] = 0;
    end
  endfunction

  // Sampled at each rising edge: the values of the cycle that ends.
  function automatic void monitor_step();
    bit          accept;
    int          granted;
    int          presented;
    int unsigned gnt_count;
    int unsigned match_count;
    bit          match       [MASTERS];
    bit          eligible    [MASTERS];
    int unsigned outstanding;
    delivery_t   delivery;

    outstanding = tag_queue.size();
    accept = port_req.req && port_rsp.gnt;
    gnt_count = 0;
    granted = -1;
    match_count = 0;
    presented = -1;
    for (int master = 0; master < MASTERS; master++) begin
      eligible[master] = m_req[master].req && (m_req[master].we || outstanding < MAX_READS);
      match[master] = m_req[master].req && port_req.req && same_request(m_req[master], port_req);
      if (match[master]) begin
        match_count++;
        presented = master;
      end
      if (m_rsp[master].gnt) begin
        gnt_count++;
        granted = master;
      end
    end

    // Grant routing: exactly the presented master sees the port's acceptance.
    if (!accept && gnt_count != 0) begin
      $fatal(1, "tb_arbiter: cycle %0d: master %0d sees gnt without a port acceptance", cycle,
             granted);
    end
    if (accept && gnt_count != 1) begin
      $fatal(1, "tb_arbiter: cycle %0d: port acceptance granted to %0d masters", cycle, gnt_count);
    end
    if (port_req.req && match_count == 0) begin
      $fatal(1, "tb_arbiter: cycle %0d: port request %s %06h matches no master request", cycle,
             port_req.we ? "wr" : "rd", port_req.addr);
    end
    if (accept && !match[granted]) begin
      $fatal(1, "tb_arbiter: cycle %0d: master %0d granted but its request is not on the port",
             cycle, granted);
    end
    // Read limit, crediting a response delivered in the same cycle.
    if (port_req.req && !port_req.we &&
        outstanding - (port_rsp.rvalid && outstanding > 0 ? 1 : 0) >= MAX_READS) begin
      $fatal(1, "tb_arbiter: cycle %0d: read presented with %0d reads outstanding (max_reads %0d)",
             cycle, outstanding, MAX_READS);
    end
    if (outstanding == MAX_READS) begin
      limit_cycles++;
      for (int master = 0; master < MASTERS; master++) begin
        if (m_req[master].req && !m_req[master].we) limit_blocked++;
      end
    end

    // Round robin: a freshly presented request goes to the other master if that one has
    // been waiting with a presentable request since the previous cycle.
    if (port_req.req && !port_wait_prev && match_count == 1 && last_accepted == presented) begin
      int other = 1 - presented;
      if (req_prev[other] && eligible_prev[other] && eligible[other] && same_request(
              req_fields_prev[other], m_req[other]
          )) begin
        $fatal(
            1,
            "tb_arbiter: cycle %0d: master %0d presented again after its acceptance while master %0d waited",
            cycle, presented, other);
      end
    end
    if (m_req[0].req && m_req[1].req) conflict_cycles++;

    // Liveness: a presentable request never waits on an idle port.
    if (!port_req.req && (eligible[0] || eligible[1])) idle_cycles++;
    else idle_cycles = 0;
    if (idle_cycles > IDLE_LIMIT) begin
      $fatal(1, "tb_arbiter: cycle %0d: port idle for %0d cycles while a master requests", cycle,
             idle_cycles);
    end
    for (int master = 0; master < MASTERS; master++) begin
      if (m_req[master].req && !m_rsp[master].gnt) wait_cycles[master]++;
      else wait_cycles[master] = 0;
      if (wait_cycles[master] > STARVE_CYCLES) begin
        $fatal(1, "tb_arbiter: cycle %0d: master %0d starved", cycle, master);
      end
    end

    // Responses: the oldest port read owns each rvalid.
    if (port_rsp.rvalid) begin
      if (tag_queue.size() == 0) begin
        stray_age.push_back(0);
        strays_seen++;
      end else begin
        delivery.master = tag_queue.pop_front();
        delivery.data   = port_rsp.rdata;
        deliver_queue.push_back(delivery);
      end
    end
    if (accept) begin
      accepts[granted]++;
      if (!port_req.we) tag_queue.push_back(granted);
      if (m_req[0].req && m_req[1].req) begin
        if (last_accepted >= 0 && last_accepted != granted) conflict_alternations++;
        else conflict_repeats++;
      end
      last_accepted = granted;
    end
    for (int master = 0; master < MASTERS; master++) begin
      if (m_rsp[master].rvalid) begin
        if (deliver_queue.size() == 0) begin
          $fatal(1, "tb_arbiter: cycle %0d: master %0d sees rvalid with no port response for it",
                 cycle, master);
        end
        delivery = deliver_queue.pop_front();
        if (delivery.master != master) begin
          $fatal(1, "tb_arbiter: cycle %0d: response of master %0d routed to master %0d", cycle,
                 delivery.master, master);
        end
        if (m_rsp[master].rdata !== delivery.data) begin
          $fatal(1, "tb_arbiter: cycle %0d: master %0d rdata %08h, port gave %08h", cycle, master,
                 m_rsp[master].rdata, delivery.data);
        end
      end
    end
    if (deliver_queue.size() > 1) begin
      $fatal(1, "tb_arbiter: cycle %0d: port response not routed to its master", cycle);
    end
    if (proto_err) begin
      if (stray_age.size() == 0) begin
        $fatal(1, "tb_arbiter: cycle %0d: proto_err_o without a stray rvalid", cycle);
      end
      void'(stray_age.pop_front());
      proto_errors++;
    end
    foreach (stray_age[index]) begin
      stray_age[index]++;
      if (stray_age[index] > 2) begin
        $fatal(1, "tb_arbiter: cycle %0d: stray rvalid not flagged on proto_err_o", cycle);
      end
    end

    port_wait_prev = port_req.req && !port_rsp.gnt;
    for (int master = 0; master < MASTERS; master++) begin
      req_prev[master] = m_req[master].req && !m_rsp[master].gnt;
      eligible_prev[master] = eligible[master];
      req_fields_prev[master] = m_req[master];
    end
  endfunction

  // Cycles since reset was asserted; the masters and the SRAM go quiet one edge later.
  int unsigned reset_cycles;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (monitor_on && rst_n) monitor_step();
    reset_cycles <= rst_n ? 0 : reset_cycles + 1;
    if (!rst_n && reset_cycles >= 1) begin
      if (port_req.req || m_rsp[0].gnt || m_rsp[1].gnt || m_rsp[0].rvalid || m_rsp[1].rvalid ||
          proto_err) begin
        $fatal(1, "tb_arbiter: cycle %0d: output active during reset", cycle);
      end
    end
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "tb_arbiter: watchdog: test did not finish");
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

  task automatic drain();
    for (int master = 0; master < MASTERS; master++) masters[master].enable = 1'b0;
    for (int tries = 0; tries < 20000; tries++) begin
      @(posedge clk);
      if (masters[0].idle() && masters[1].idle() && tag_queue.size() == 0) break;
    end
    if (!(masters[0].idle() && masters[1].idle())) $fatal(1, "tb_arbiter: masters did not drain");
    wait_cycles_n(4);
  endtask

  function automatic void set_masters(int unsigned req_pct, int unsigned write_pct);
    for (int master = 0; master < MASTERS; master++) begin
      masters[master].req_pct = req_pct;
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
    string       test_name;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "conflict";
    cycle = 0;
    monitor_on = 1'b0;
    resets_done = 0;
    strays_seen = 0;
    proto_errors = 0;
    conflict_cycles = 0;
    conflict_alternations = 0;
    conflict_repeats = 0;
    limit_cycles = 0;
    limit_blocked = 0;
    for (int master = 0; master < MASTERS; master++) accepts[master] = 0;
    monitor_clear();
    rst_n = 1'b0;
    sram = new(port_if, seed);
    sram.max_outstanding = MAX_READS;
    masters[0] = new("master0", m_if[0], sram, seed * 3 + 1);
    masters[1] = new("master1", m_if[1], sram, seed * 5 + 2);
    masters[0].set_regions(24'h00_0000, 32, 24'h00_0100, 64);
    masters[1].set_regions(24'h00_0400, 1024, 24'h00_1000, 64);
    sram.set_reset(1'b1);
    for (int master = 0; master < MASTERS; master++) masters[master].set_reset(1'b1);
    sram.start();
    masters[0].start();
    masters[1].start();
    wait_cycles_n(5);
    @(negedge clk);
    rst_n = 1'b1;
    sram.set_reset(1'b0);
    for (int master = 0; master < MASTERS; master++) masters[master].set_reset(1'b0);
    monitor_on = 1'b1;
    $display("tb_arbiter: test %s seed %0d max_reads %0d", test_name, seed, MAX_READS);

    case (test_name)
      "conflict": begin
        // Both masters request every cycle: every acceptance must alternate.
        sram.set_grant(100, 1);
        sram.set_read_latency(1, 8);
        set_masters(100, 40);
        run_phase(20000, 0, 0);
        if (conflict_alternations == 0) $fatal(1, "tb_arbiter: no conflict was arbitrated");
      end
      "withhold": begin
        sram.set_grant(55, 12);
        sram.set_read_latency(1, 12);
        set_masters(70, 50);
        run_phase(30000, 0, 0);
      end
      "stray": begin
        sram.set_grant(80, 4);
        sram.set_read_latency(1, 6);
        set_masters(30, 50);
        run_phase(20000, 150, 0);
        if (strays_seen == 0) $fatal(1, "tb_arbiter: no stray rvalid was injected");
      end
      "reset": begin
        sram.set_grant(70, 6);
        sram.set_read_latency(2, 10);
        set_masters(80, 40);
        for (int round = 0; round < 6; round++) begin
          run_phase(2000 + sram.rand32() % 3000, 0, 100 + sram.rand32() % 1500);
        end
        if (resets_done != 6) $fatal(1, "tb_arbiter: %0d resets applied", resets_done);
      end
      "random": begin
        for (int round = 0; round < 12; round++) begin
          sram.set_grant(30 + sram.rand32() % 71, 1 + sram.rand32() % 16);
          sram.set_read_latency(1 + sram.rand32() % 3, 1 + sram.rand32() % 16);
          set_masters(10 + sram.rand32() % 91, sram.rand32() % 101);
          run_phase(3000, (round % 3 == 0) ? 300 : 0, (round == 7) ? 1000 : 0);
        end
      end
      default: $fatal(1, "tb_arbiter: unknown test %s", test_name);
    endcase
    drain();

    $display("tb_arbiter: accepts master0 %0d master1 %0d, conflict cycles %0d", accepts[0],
             accepts[1], conflict_cycles);
    $display("tb_arbiter: acceptances under conflict: %0d alternating, %0d repeated",
             conflict_alternations, conflict_repeats);
    $display(
        "tb_arbiter: read limit reached in %0d cycles (%0d read requests held), max outstanding seen %0d",
        limit_cycles, limit_blocked, sram.max_outstanding_seen);
    $display("tb_arbiter: responses checked master0 %0d master1 %0d", masters[0].responses_checked,
             masters[1].responses_checked);
    $display("tb_arbiter: stray rvalid %0d, proto_err pulses %0d, resets %0d", strays_seen,
             proto_errors, resets_done);
    if (strays_seen != proto_errors) begin
      $fatal(1, "tb_arbiter: %0d strays but %0d proto_err pulses", strays_seen, proto_errors);
    end
    if (masters[0].responses_checked == 0 || masters[1].responses_checked == 0) begin
      $fatal(1, "tb_arbiter: a master got no read response");
    end
    if (sram.max_outstanding_seen != MAX_READS) begin
      $fatal(1, "tb_arbiter: read limit never reached (max outstanding %0d)",
             sram.max_outstanding_seen);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
