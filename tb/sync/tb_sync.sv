// tb_sync: unit test of cedar_sync and cedar_reset_sync. Expectations come from edge-counting
// models in the bench; inputs and resets change between clock edges, as asynchronous inputs do.
// Plusargs: +seed=N, +test=directed|random|all, +cycles=N (random cycles per instance).
module tb_sync;
  timeunit 1ns; timeprecision 1ps;

  localparam realtime CLK_PERIOD = 2.5ns;
  // The specification's synchronizer: two flops, release on the second edge.
  localparam int unsigned SPEC_STAGES = 2;
  localparam int unsigned WIDE_STAGES = 3;
  localparam int unsigned WIDE_WIDTH = 8;
  localparam logic [WIDE_WIDTH-1:0] WIDE_RESET = 8'hA5;
  // Time after an edge or a change at which the outputs are checked.
  localparam realtime SETTLE = 0.05ns;
  localparam longint unsigned WATCHDOG_CYCLES = 2_000_000;

  logic clk = 1'b0;
  bit clk_running = 1'b1;
  longint unsigned cycle_count = 0;

  always begin
    #(CLK_PERIOD / 2);
    if (clk_running) clk = ~clk;
  end

  always @(posedge clk) begin
    cycle_count++;
    if (cycle_count > WATCHDOG_CYCLES)
      $fatal(1, "watchdog: test hung after %0d cycles", cycle_count);
  end

  // Waits for the next rising edge, then a random time that keeps clear of both edges.
  task automatic wait_mid_cycle();
    @(posedge clk);
    // verilator lint_off ZERODLY  // the random delay is never zero
    #((0.15 + 0.9 * ($urandom_range(1000) / 1000.0)) * 1ns);
    // verilator lint_on ZERODLY
  endtask

  // ---------------------------------------------------------------------------------------
  // cedar_sync
  // ---------------------------------------------------------------------------------------
  class sync_tester #(
      int unsigned STAGES = 2,
      int unsigned WIDTH = 1,
      logic [WIDTH-1:0] RESET_VALUE = '0
  );
    virtual sync_if #(WIDTH) vif;
    string label;
    // Input as sampled at the last STAGES rising edges since reset; index 0 is the newest.
    logic [WIDTH-1:0] model_stage[STAGES];
    int unsigned checks = 0;
    int unsigned resets = 0;

    function new(virtual sync_if #(WIDTH) vif, string label);
      this.vif   = vif;
      this.label = label;
    endfunction

    function automatic logic [WIDTH-1:0] random_value();
      return WIDTH'({$urandom, $urandom});
    endfunction

    function automatic void check(string where);
      checks++;
      if (vif.data_out !== model_stage[STAGES-1]) begin
        $fatal(1, "%s %s: data_out %h, expected %h", label, where, vif.data_out,
               model_stage[STAGES-1]);
      end
    endfunction

    task automatic model_and_check();
      fork
        forever begin
          @(posedge vif.clk);
          if (vif.rst_n) begin
            for (int stage = STAGES - 1; stage > 0; stage--) begin
              model_stage[stage] = model_stage[stage-1];
            end
            model_stage[0] = vif.data_in;
          end
          #(SETTLE);
          check("after edge");
        end
        forever begin
          @(negedge vif.clk);
          check("mid cycle");
        end
      join_none
    endtask

    // Asserts reset now (asynchronously) and checks the output follows without a clock edge.
    task automatic assert_reset();
      vif.rst_n = 1'b0;
      foreach (model_stage[stage]) model_stage[stage] = RESET_VALUE;
      resets++;
      #(SETTLE);
      check("after asynchronous reset");
    endtask

    // Reset is driven high first so that its assertion is an edge whatever the initial state.
    task automatic reset_and_start();
      vif.data_in = random_value();
      vif.rst_n   = 1'b1;
      #(SETTLE);
      assert_reset();
      model_and_check();
      repeat (3) @(posedge vif.clk);
      wait_mid_cycle();
      vif.rst_n = 1'b1;
    endtask

    // A change between edges reaches the output on exactly the STAGES-th rising edge.
    task automatic directed_latency();
      logic [WIDTH-1:0] old_value;
      logic [WIDTH-1:0] new_value;
      for (int trial = 0; trial < 20; trial++) begin
        old_value   = random_value();
        vif.data_in = old_value;
        repeat (STAGES + 1) @(posedge vif.clk);
        wait_mid_cycle();
        do new_value = random_value(); while (new_value == old_value);
        vif.data_in = new_value;
        for (int edge_index = 1; edge_index <= STAGES; edge_index++) begin
          @(posedge vif.clk);
          #(SETTLE);
          if (edge_index < STAGES && vif.data_out !== old_value) begin
            $fatal(1, "%s: new value visible after %0d edges, expected %0d", label, edge_index,
                   STAGES);
          end
          if (edge_index == STAGES && vif.data_out !== new_value) begin
            $fatal(1, "%s: after %0d edges data_out %h, expected %h", label, STAGES, vif.data_out,
                   new_value);
          end
        end
      end
    endtask

    // Reset value: asynchronously on assertion, held through edges, and while the pipeline
    // refills after release.
    task automatic directed_reset();
      logic [WIDTH-1:0] fill_value;
      fill_value  = ~RESET_VALUE;
      vif.data_in = fill_value;
      repeat (STAGES + 1) @(posedge vif.clk);
      wait_mid_cycle();
      if (vif.data_out !== fill_value) $fatal(1, "%s: pipeline did not fill", label);
      assert_reset();
      if (vif.data_out !== RESET_VALUE) $fatal(1, "%s: reset value not applied at once", label);
      repeat (4) begin
        @(posedge vif.clk);
        #(SETTLE);
        if (vif.data_out !== RESET_VALUE) $fatal(1, "%s: output left reset value", label);
      end
      wait_mid_cycle();
      vif.rst_n = 1'b1;
      for (int edge_index = 1; edge_index <= STAGES; edge_index++) begin
        @(posedge vif.clk);
        #(SETTLE);
        if (edge_index < STAGES && vif.data_out !== RESET_VALUE) begin
          $fatal(1, "%s: input reached the output %0d edges after release", label, edge_index);
        end
        if (edge_index == STAGES && vif.data_out !== fill_value) begin
          $fatal(1, "%s: input missing %0d edges after release", label, STAGES);
        end
      end
      // With the clock stopped, reset still acts.
      wait_mid_cycle();
      clk_running = 1'b0;
      #(CLK_PERIOD * 3);
      assert_reset();
      #(CLK_PERIOD * 3);
      if (vif.data_out !== RESET_VALUE) $fatal(1, "%s: reset without clock failed", label);
      vif.rst_n   = 1'b1;
      clk_running = 1'b1;
    endtask

    // Random input changes between edges, with resets of random length, some shorter than a
    // clock period, checked every half cycle against the model.
    task automatic random_traffic(int unsigned cycles);
      for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
        wait_mid_cycle();
        if ($urandom_range(99) < 60) vif.data_in = random_value();
        if ($urandom_range(99) < 2) begin
          assert_reset();
          if ($urandom_range(1) == 0) begin
            #(0.1ns);
          end else begin
            repeat ($urandom_range(4, 1)) @(posedge vif.clk);
            wait_mid_cycle();
          end
          vif.rst_n = 1'b1;
        end
      end
    endtask
  endclass

  // ---------------------------------------------------------------------------------------
  // cedar_reset_sync
  // ---------------------------------------------------------------------------------------
  class reset_sync_tester;
    virtual reset_sync_if vif;
    // Rising edges seen with the pad reset high since it last asserted.
    int unsigned edges_since_release = 0;
    int unsigned checks = 0;
    int unsigned releases = 0;

    function new(virtual reset_sync_if vif);
      this.vif = vif;
    endfunction

    function automatic void check(string where);
      logic expected;
      expected = vif.rst_pad_n && edges_since_release >= SPEC_STAGES;
      checks++;
      if (vif.rst_sync_n !== expected) begin
        $fatal(1, "reset_sync %s: rst_sync_no %b, expected %b (%0d edges since release)", where,
               vif.rst_sync_n, expected, edges_since_release);
      end
    endfunction

    task automatic model_and_check();
      fork
        forever begin
          @(posedge vif.clk);
          if (vif.rst_pad_n && edges_since_release < SPEC_STAGES + 1) begin
            edges_since_release++;
            if (edges_since_release == SPEC_STAGES) releases++;
          end
          #(SETTLE);
          check("after edge");
        end
        forever begin
          @(negedge vif.clk);
          check("mid cycle");
        end
      join_none
    endtask

    task automatic pad_assert();
      vif.rst_pad_n = 1'b0;
      edges_since_release = 0;
      #(SETTLE);
      check("after pad assertion");
    endtask

    task automatic pad_release();
      vif.rst_pad_n = 1'b1;
      #(SETTLE);
      check("after pad release");
    endtask

    task automatic start();
      vif.rst_pad_n = 1'b1;
      #(SETTLE);
      pad_assert();
      model_and_check();
      repeat (3) @(posedge vif.clk);
    endtask

    // Release on exactly the second edge after the pad reset rises.
    task automatic directed_release();
      for (int trial = 0; trial < 10; trial++) begin
        wait_mid_cycle();
        pad_assert();
        repeat ($urandom_range(3, 1)) @(posedge vif.clk);
        wait_mid_cycle();
        pad_release();
        for (int edge_index = 1; edge_index <= SPEC_STAGES + 1; edge_index++) begin
          @(posedge vif.clk);
          #(SETTLE);
          if (vif.rst_sync_n !== (edge_index >= SPEC_STAGES)) begin
            $fatal(1, "reset_sync: after %0d edges rst_sync_no is %b", edge_index, vif.rst_sync_n);
          end
        end
      end
    endtask

    // Assertion needs no clock: with the clock running, stopped, and as a short glitch.
    task automatic directed_assertion();
      wait_mid_cycle();
      pad_assert();
      if (vif.rst_sync_n !== 1'b0) $fatal(1, "reset_sync: not asserted at once");
      repeat (2) @(posedge vif.clk);
      wait_mid_cycle();
      pad_release();
      repeat (SPEC_STAGES + 1) @(posedge vif.clk);
      wait_mid_cycle();
      clk_running = 1'b0;
      #(CLK_PERIOD * 2);
      pad_assert();
      if (vif.rst_sync_n !== 1'b0) $fatal(1, "reset_sync: not asserted with the clock stopped");
      #(CLK_PERIOD * 2);
      pad_release();
      #(CLK_PERIOD * 4);
      if (vif.rst_sync_n !== 1'b0) $fatal(1, "reset_sync: released without a clock");
      clk_running = 1'b1;
      repeat (SPEC_STAGES + 1) @(posedge vif.clk);
      wait_mid_cycle();
      pad_assert();
      #(0.2ns);
      pad_release();
      if (vif.rst_sync_n !== 1'b0) $fatal(1, "reset_sync: glitch did not assert reset");
      repeat (SPEC_STAGES + 1) @(posedge vif.clk);
    endtask

    // Reset in operation: pad pulses of random length at random times.
    task automatic random_pulses(int unsigned cycles);
      for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
        wait_mid_cycle();
        if ($urandom_range(99) < 5) begin
          pad_assert();
          case ($urandom_range(
              2
          ))
            0: #(0.1ns);
            1: wait_mid_cycle();
            default: begin
              repeat ($urandom_range(5, 1)) @(posedge vif.clk);
              wait_mid_cycle();
            end
          endcase
          pad_release();
        end
      end
    endtask
  endclass

  // ---------------------------------------------------------------------------------------
  // Instances
  // ---------------------------------------------------------------------------------------
  sync_if #(.WIDTH(1)) default_bus (.clk(clk));
  sync_if #(.WIDTH(WIDE_WIDTH)) wide_bus (.clk(clk));
  reset_sync_if reset_bus (.clk(clk));

  cedar_sync u_sync_default (
      .clk_i (clk),
      .rst_ni(default_bus.rst_n),
      .data_i(default_bus.data_in),
      .data_o(default_bus.data_out)
  );

  cedar_sync #(
      .WIDTH      (WIDE_WIDTH),
      .STAGES     (WIDE_STAGES),
      .RESET_VALUE(WIDE_RESET)
  ) u_sync_wide (
      .clk_i (clk),
      .rst_ni(wide_bus.rst_n),
      .data_i(wide_bus.data_in),
      .data_o(wide_bus.data_out)
  );

  cedar_reset_sync u_reset_sync (
      .clk_i      (clk),
      .rst_ni     (reset_bus.rst_pad_n),
      .rst_sync_no(reset_bus.rst_sync_n)
  );

  initial begin
    sync_tester #(SPEC_STAGES, 1, 1'b0) default_tester;
    sync_tester #(WIDE_STAGES, WIDE_WIDTH, WIDE_RESET) wide_tester;
    reset_sync_tester reset_tester;
    automatic int unsigned seed = 1;
    automatic int unsigned cycles = 20000;
    automatic string test_name = "all";
    bit run_directed;
    bit run_random;

    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("test=%s", test_name));
    if (!(test_name inside {"directed", "random", "all"})) $fatal(1, "unknown +test=%s", test_name);
    run_directed = test_name inside {"directed", "all"};
    run_random   = test_name inside {"random", "all"};
    void'($urandom(seed));
    $display("tb_sync: test %s, seed %0d", test_name, seed);

    default_tester = new(default_bus, "sync default");
    wide_tester = new(wide_bus, "sync wide");
    reset_tester = new(reset_bus);

    default_tester.reset_and_start();
    wide_tester.reset_and_start();
    reset_tester.start();

    if (run_directed) begin
      default_tester.directed_latency();
      wide_tester.directed_latency();
      default_tester.directed_reset();
      wide_tester.directed_reset();
      reset_tester.directed_release();
      reset_tester.directed_assertion();
    end
    if (run_random) begin
      fork
        default_tester.random_traffic(cycles);
        wide_tester.random_traffic(cycles);
        reset_tester.random_pulses(cycles);
      join
      if (default_tester.resets < 10 || wide_tester.resets < 10 || reset_tester.releases < 10) begin
        $fatal(1, "random test exercised too few resets");
      end
    end
    repeat (4) @(posedge clk);

    $display("tb_sync: %0d + %0d + %0d checks, %0d releases", default_tester.checks,
             wide_tester.checks, reset_tester.checks, reset_tester.releases);
    $display("TEST PASSED");
    $finish;
  end

endmodule
