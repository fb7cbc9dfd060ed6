// tb_ram: unit test of cedar_ram_1r1w in flop and macro configurations. Every read is
// compared with an associative-array model of the written words, read-first.
// Plusargs: +seed=N, +test=sweep|random|all, +cycles=N (random cycles per configuration).
module tb_ram;
  timeunit 1ns; timeprecision 1ps;

  localparam realtime CLK_PERIOD = 2.5ns;
  // Time after the falling edge at which the outputs are checked a second time, once the
  // next cycle's inputs are applied: a registered read output must not follow them.
  localparam realtime INPUT_TO_CHECK = 0.2ns;
  localparam longint unsigned WATCHDOG_CYCLES = 5_000_000;
  // Flops below 4096 bits, macros above: 32x64 and 20x13 are flops, the others macros
  // (one bank padded, two banks, three banks padded).
  localparam int unsigned CONFIGS = 5;
  localparam int unsigned CONFIG_WIDTH[CONFIGS] = '{64, 13, 40, 64, 40};
  localparam int unsigned CONFIG_DEPTH[CONFIGS] = '{32, 20, 128, 256, 384};

  logic clk = 1'b0;
  longint unsigned cycle_count = 0;
  int unsigned finished = 0;

  always #(CLK_PERIOD / 2) clk = ~clk;

  always @(posedge clk) begin
    cycle_count++;
    if (cycle_count > WATCHDOG_CYCLES)
      $fatal(1, "watchdog: test hung after %0d cycles", cycle_count);
  end

  class ram_tester #(
      int unsigned WIDTH = 64,
      int unsigned DEPTH = 256
  );
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
    typedef logic [ADDR_W-1:0] addr_t;
    typedef logic [WIDTH-1:0] data_t;

    virtual ram_if #(WIDTH, DEPTH) vif;
    string label;
    // Words written since the last reset; anything else reads as undefined.
    data_t model[int unsigned];
    bit pending_check = 1'b0;
    addr_t pending_addr;
    data_t pending_expect;
    int unsigned reads_checked = 0;
    int unsigned read_first_checks = 0;
    int unsigned resets = 0;

    function new(virtual ram_if #(WIDTH, DEPTH) vif);
      this.vif   = vif;
      this.label = $sformatf("ram %0dx%0d", DEPTH, WIDTH);
    endfunction

    function automatic data_t random_data();
      return data_t'({$urandom, $urandom});
    endfunction

    function automatic addr_t random_addr();
      return addr_t'($urandom_range(DEPTH - 1));
    endfunction

    // All ones or all zeros, alternating by address: every bit is read at both values.
    function automatic data_t checker_word(int unsigned addr, int unsigned pattern);
      return ((addr + pattern) % 2 == 0) ? '1 : '0;
    endfunction

    function automatic void check_read(string when);
      if (!pending_check) return;
      if (vif.rd_data !== pending_expect) begin
        $fatal(1, "%s: read of address %0d %s: got %h, expected %h", label, pending_addr, when,
               vif.rd_data, pending_expect);
      end
    endfunction

    // One clock cycle, entered just after a falling edge: checks the read issued in the
    // previous cycle, applies this cycle's inputs and updates the model, read before write.
    task automatic cycle(bit wr_en, addr_t wr_addr, data_t wr_data, bit rd_en, addr_t rd_addr);
      check_read("at mid cycle");
      if (pending_check) reads_checked++;
      vif.wr_en   = wr_en;
      vif.wr_addr = wr_addr;
      vif.wr_data = wr_data;
      vif.rd_en   = rd_en;
      vif.rd_addr = rd_addr;
      #(INPUT_TO_CHECK);
      check_read("after the next inputs");
      pending_check = rd_en && model.exists(int'(rd_addr));
      if (pending_check) begin
        pending_addr   = rd_addr;
        pending_expect = model[int'(rd_addr)];
        if (wr_en && wr_addr == rd_addr && wr_data != pending_expect) read_first_checks++;
      end
      if (wr_en) model[int'(wr_addr)] = wr_data;
      @(negedge vif.clk);
    endtask

    task automatic write(addr_t addr, data_t data);
      cycle(1'b1, addr, data, 1'b0, '0);
    endtask

    task automatic read(addr_t addr);
      cycle(1'b0, '0, '0, 1'b1, addr);
    endtask

    task automatic idle();
      cycle(1'b0, '0, '0, 1'b0, '0);
    endtask

    // Reset in operation: asserted between edges, held for one to three edges with the
    // ports idle. Contents are not promised across reset, so the model forgets them.
    task automatic reset_in_operation();
      vif.wr_en = 1'b0;
      vif.rd_en = 1'b0;
      #(CLK_PERIOD / 4);
      vif.rst_n = 1'b0;
      resets++;
      repeat ($urandom_range(3, 1)) @(negedge vif.clk);
      vif.rst_n = 1'b1;
      model.delete();
      pending_check = 1'b0;
    endtask

    task automatic start();
      vif.rst_n = 1'b1;
      vif.wr_en = 1'b0;
      vif.rd_en = 1'b0;
      @(negedge vif.clk);
      reset_in_operation();
    endtask

    // Full-address sweeps: fill, read back, overwrite while reading the same address (each
    // read must return the old word), read back again, then fixed patterns on every bit.
    task automatic sweep();
      for (int unsigned addr = 0; addr < DEPTH; addr++) write(addr_t'(addr), random_data());
      for (int unsigned addr = 0; addr < DEPTH; addr++) read(addr_t'(addr));
      for (int addr = int'(DEPTH) - 1; addr >= 0; addr--) begin
        cycle(1'b1, addr_t'(addr), random_data(), 1'b1, addr_t'(addr));
      end
      for (int unsigned addr = 0; addr < DEPTH; addr++) read(addr_t'(addr));
      for (int unsigned pattern = 0; pattern < 2; pattern++) begin
        for (int unsigned addr = 0; addr < DEPTH; addr++)
        write(addr_t'(addr), checker_word(addr, pattern));
        // Back to back: read each address while overwriting the one before with the inverse.
        for (int unsigned addr = 0; addr < DEPTH; addr++) begin
          cycle(1'b1, addr_t'((addr + DEPTH - 1) % DEPTH), ~checker_word(
                (addr + DEPTH - 1) % DEPTH, pattern), 1'b1, addr_t'(addr));
        end
      end
      idle();
      if (reads_checked < 4 * DEPTH || read_first_checks < DEPTH / 2) begin
        $fatal(1, "%s: sweep checked too little (%0d reads, %0d read-first)", label, reads_checked,
               read_first_checks);
      end
    endtask

    // Random traffic: writes and reads of random addresses, often the same address in one
    // cycle, with a reset now and then.
    task automatic random_traffic(int unsigned cycles);
      addr_t wr_addr;
      addr_t rd_addr;
      for (int unsigned count = 0; count < cycles; count++) begin
        if ($urandom_range(1999) == 0) reset_in_operation();
        wr_addr = random_addr();
        rd_addr = ($urandom_range(99) < 30) ? wr_addr : random_addr();
        cycle($urandom_range(99) < 60, wr_addr, random_data(), $urandom_range(99) < 60, rd_addr);
      end
      idle();
      if (reads_checked < cycles / 8 || read_first_checks < cycles / 100 || resets < 2) begin
        $fatal(1, "%s: random test checked too little (%0d reads, %0d read-first, %0d resets)",
               label, reads_checked, read_first_checks, resets);
      end
    endtask

    task automatic run(string test_name, int unsigned cycles);
      start();
      if (test_name inside {"sweep", "all"}) sweep();
      if (test_name inside {"random", "all"}) random_traffic(cycles);
      $display("%s: %0d reads checked, %0d read-first, %0d resets", label, reads_checked,
               read_first_checks, resets);
    endtask
  endclass

  for (genvar config_index = 0; config_index < CONFIGS; config_index++) begin : gen_config
    localparam int unsigned WIDTH = CONFIG_WIDTH[config_index];
    localparam int unsigned DEPTH = CONFIG_DEPTH[config_index];

    ram_if #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) bus (
        .clk(clk)
    );

    cedar_ram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .clk_i    (clk),
        .rst_ni   (bus.rst_n),
        .wr_en_i  (bus.wr_en),
        .wr_addr_i(bus.wr_addr),
        .wr_data_i(bus.wr_data),
        .rd_en_i  (bus.rd_en),
        .rd_addr_i(bus.rd_addr),
        .rd_data_o(bus.rd_data)
    );

    initial begin
      automatic ram_tester #(WIDTH, DEPTH) tester = new(bus);
      automatic string test_name = "all";
      automatic int unsigned cycles = 20000;
      void'($value$plusargs("test=%s", test_name));
      void'($value$plusargs("cycles=%d", cycles));
      tester.run(test_name, cycles);
      finished++;
    end
  end

  initial begin
    automatic int unsigned seed = 1;
    automatic string test_name = "all";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("test=%s", test_name));
    if (!(test_name inside {"sweep", "random", "all"})) $fatal(1, "unknown +test=%s", test_name);
    void'($urandom(seed));
    $display("tb_ram: test %s, seed %0d", test_name, seed);
    wait (finished == CONFIGS);
    $display("TEST PASSED");
    $finish;
  end

endmodule
