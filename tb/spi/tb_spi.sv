// tb_spi: unit test of cedar_spi_master with the three SPI part models and the top-level SDIO
// synchronizer, at sclk_div 100 (the default), 8 and 14. Expectations come from the SPI
// chapter's timing (a cycle-exact pin-schedule checker here) and the part models' registers.
// Plusargs: +seed=N, +frames=N (random frames per master), +resets=N (resets inside frames),
// +strict_sample (read data valid only at the rising edge the specification names).
module tb_spi;
  timeunit 1ns; timeprecision 1ps;
  import cedar_pkg::*;
  import cedar_spi_pkg::*;

  localparam realtime CLK_PERIOD = 2.5ns;
  localparam int unsigned INSTANCES = 3;
  localparam longint unsigned WATCHDOG_CYCLES = 40_000_000;
  // Frame schedule in half periods from the chip-select fall (SPI chapter, timing).
  localparam int unsigned CS_RISE_HALF = 49;
  localparam int unsigned LAST_FALL_HALF = 48;
  localparam int unsigned READ_RELEASE_HALF = 32;
  localparam int unsigned FRAME_BITS = 24;

  function automatic int unsigned sclk_div_of(int unsigned index);
    case (index)
      0: return int'(CFG_DEFAULT.sclk_div);
      1: return 8;
      default: return 14;
    endcase
  endfunction

  function automatic cfg_t cfg_of(int unsigned index);
    cfg_t cfg = CFG_DEFAULT;
    cfg.sclk_div = 16'(sclk_div_of(index));
    return cfg;
  endfunction

  // Preselection bytes of the three parts {ADCs, clock manager, offset DAC} per master.
  function automatic bit [23:0] presels_of(int unsigned index);
    case (index)
      0: return {CFG_DEFAULT.presel_adc, CFG_DEFAULT.presel_clk, CFG_DEFAULT.presel_dac};
      1: return 24'h01_FE_5A;
      default: return 24'h00_FF_A5;
    endcase
  endfunction

  logic clk = 1'b0;
  longint unsigned cycle_count = 0;
  int unsigned seed = 1;
  int unsigned random_frames = 150;
  int unsigned reset_tests = 4;
  bit seeded = 1'b0;
  bit instance_done[INSTANCES];

  always #(CLK_PERIOD / 2) clk = ~clk;

  always @(posedge clk) begin
    cycle_count++;
    if (cycle_count > WATCHDOG_CYCLES)
      $fatal(1, "watchdog: test hung after %0d cycles", cycle_count);
  end

  class spi_tester;
    string                        label;
    virtual spi_ctl_if            ctl;
    virtual cedar_spi_if          pins;
    cedar_spi_bus                 bus;
    int unsigned                  div;
    int unsigned                  half;
    // statistics
    int unsigned                  frames_done;
    int unsigned                  part_frames     [SPI_PARTS][2];  // per part: writes, reads
    int unsigned                  resets_in_frame;
    int unsigned                  period_min;
    int unsigned                  period_max;
    int unsigned                  start_to_cs_max;
    // pin-schedule checker
    bit                           in_reset;
    bit                           expect_frame;
    bit                    [23:0] sched_frame;
    longint unsigned              mon_cycle;
    longint unsigned              start_cycle;
    local bit                     in_frame;
    local bit              [23:0] cur_frame;
    local int unsigned            t_cycles;
    local bit                     prev_sclk;
    local bit                     have_rise;
    local longint unsigned        last_rise_cycle;

    function new(string name, virtual spi_ctl_if ctl_vif, virtual cedar_spi_if spi_vif,
                 int unsigned sclk_div, bit [23:0] presels, int unsigned bus_seed);
      label = name;
      ctl   = ctl_vif;
      pins  = spi_vif;
      div   = sclk_div;
      half  = sclk_div / 2;
      bus   = new(spi_vif, presels[23:16], presels[15:8], presels[7:0], half, bus_seed);
      // The read data settles just before the rising edge: the master must sample at it.
      foreach (bus.parts[index]) bus.parts[index].tco_cycles = half - 1;
      if ($test$plusargs("strict_sample"))
        foreach (bus.parts[index]) bus.parts[index].strict_sampling = 1'b1;
      period_min = '1;
      period_max = 0;
      start_to_cs_max = 0;
      in_reset = 1'b1;
    endfunction

    function void fail(string msg);
      $fatal(1, "%s: cycle %0d: %s", label, mon_cycle, msg);
    endfunction

    // Cycle-exact check of the pins against the SPI chapter's schedule, once per cycle.
    task monitor();
      int unsigned half_index;
      bit exp_cs_n;
      bit exp_sclk;
      bit exp_oe;
      forever begin
        @(negedge ctl.clk_i);
        mon_cycle++;
        if (in_reset) begin
          in_frame  = 1'b0;
          have_rise = 1'b0;
          prev_sclk = 1'b0;
          if (ctl.rst_n === 1'b0) begin
            if (pins.cs_n !== 1'b1 || pins.sclk !== 1'b0 || pins.sdio_oe !== 1'b0)
              fail($sformatf(
                   "pins not idle in reset: cs_n %b sclk %b oe %b",
                   pins.cs_n,
                   pins.sclk,
                   pins.sdio_oe
                   ));
            if (ctl.busy !== 1'b0 || ctl.done !== 1'b0) fail("busy or done high in reset");
          end
          continue;
        end
        if (!in_frame) begin
          if (pins.cs_n === 1'b0) begin
            if (!expect_frame) fail("chip select fell without a start");
            expect_frame = 1'b0;
            in_frame = 1'b1;
            t_cycles = 0;
            cur_frame = sched_frame;
            if (mon_cycle - start_cycle > longint'(start_to_cs_max))
              start_to_cs_max = int'(mon_cycle - start_cycle);
          end else begin
            if (pins.cs_n !== 1'b1 || pins.sclk !== 1'b0 || pins.sdio_oe !== 1'b0)
              fail($sformatf(
                   "outside a frame: cs_n %b sclk %b oe %b", pins.cs_n, pins.sclk, pins.sdio_oe));
            continue;
          end
        end
        half_index = t_cycles / half;
        exp_cs_n = half_index >= CS_RISE_HALF;
        exp_sclk = half_index < LAST_FALL_HALF && half_index[0];
        exp_oe = half_index < (cur_frame[SPI_READ_BIT] ? READ_RELEASE_HALF : LAST_FALL_HALF);
        if (pins.cs_n !== exp_cs_n)
          fail($sformatf(
               "t = %0d cycles (half %0d): cs_n %b, expected %b",
               t_cycles,
               half_index,
               pins.cs_n,
               exp_cs_n
               ));
        if (pins.sclk !== exp_sclk)
          fail($sformatf(
               "t = %0d cycles (half %0d): sclk %b, expected %b",
               t_cycles,
               half_index,
               pins.sclk,
               exp_sclk
               ));
        if (pins.sdio_oe !== exp_oe)
          fail($sformatf(
               "t = %0d cycles (half %0d): sdio_oe %b, expected %b (%s)",
               t_cycles,
               half_index,
               pins.sdio_oe,
               exp_oe,
               cur_frame[SPI_READ_BIT] ? "read" : "write"
               ));
        if (exp_oe && pins.sdio_m !== cur_frame[FRAME_BITS-1-half_index/2])
          fail($sformatf(
               "t = %0d cycles: sdio %b, expected frame bit %0d = %b",
               t_cycles,
               pins.sdio_m,
               FRAME_BITS - 1 - half_index / 2,
               cur_frame[FRAME_BITS-1-half_index/2]
               ));
        if (pins.sclk && !prev_sclk) begin
          if (have_rise) begin
            if (mon_cycle - last_rise_cycle < longint'(period_min))
              period_min = int'(mon_cycle - last_rise_cycle);
            if (mon_cycle - last_rise_cycle > longint'(period_max))
              period_max = int'(mon_cycle - last_rise_cycle);
          end
          have_rise = 1'b1;
          last_rise_cycle = mon_cycle;
        end
        prev_sclk = pins.sclk;
        if (pins.cs_n === 1'b1) begin
          in_frame  = 1'b0;
          have_rise = 1'b0;
        end
        t_cycles++;
      end
    endtask

    function bit [23:0] make_frame(int unsigned part_index, bit rw, bit [6:0] addr, bit [7:0] data);
      return {bus.parts[part_index].presel, rw, addr, data};
    endfunction

    // One frame through the master; returns 0 if a reset cut it short.
    task automatic do_frame(bit [23:0] word, output bit completed);
      cedar_spi_part_model part = bus.part_for(word[23:16]);
      bit rw = word[SPI_READ_BIT];
      bit [6:0] addr = word[14:8];
      bit [7:0] expect_read;
      int unsigned frames_before;
      int unsigned waited = 0;
      int unsigned limit = (CS_RISE_HALF + 8) * half + 64;
      spi_frame_t frame;
      completed = 1'b0;
      if (part == null) fail($sformatf("test error: no part for frame %06h", word));
      expect_read = part.reg_value(addr);
      while (ctl.busy !== 1'b0) begin
        @(negedge ctl.clk_i);
        if (in_reset) return;
      end
      frames_before = bus.frames.size();
      sched_frame = word;
      expect_frame = 1'b1;
      start_cycle = mon_cycle;
      ctl.frame = word;
      ctl.start = 1'b1;
      @(negedge ctl.clk_i);
      ctl.start = 1'b0;
      ctl.frame = 24'($urandom);  // the master must have taken the frame with start
      if (in_reset) return;
      if (ctl.busy !== 1'b1) fail("busy low in the cycle after start");
      while (ctl.done !== 1'b1) begin
        if (ctl.busy !== 1'b1) fail("busy fell before done");
        @(negedge ctl.clk_i);
        if (in_reset) return;
        waited++;
        if (waited > limit) fail($sformatf("no done %0d cycles after start", waited));
      end
      if (pins.cs_n !== 1'b1) fail("done before chip select rose");
      if (rw && ctl.rdata !== expect_read)
        fail($sformatf(
             "read %s reg %02h: rdata %02h, part register %02h",
             part.name,
             addr,
             ctl.rdata,
             expect_read
             ));
      @(negedge ctl.clk_i);
      if (in_reset) return;
      if (ctl.done !== 1'b0) fail("done longer than one cycle");
      if (bus.frames.size() != frames_before + 1)
        fail($sformatf(
             "%0d frames seen on the pins for one start", bus.frames.size() - frames_before));
      frame = bus.frames[$];
      if (frame.part != part.name || frame.presel != word[23:16] || frame.rw != rw ||
          frame.addr != addr || frame.bits != FRAME_BITS || !frame.ok)
        fail($sformatf(
             "frame on the pins %s presel %02h rw %b reg %02h bits %0d ok %b, sent %06h",
             frame.part,
             frame.presel,
             frame.rw,
             frame.addr,
             frame.bits,
             frame.ok,
             word
             ));
      if (!rw && (frame.data != word[7:0] || part.reg_value(addr) != word[7:0]))
        fail($sformatf(
             "write %s reg %02h: data on the pins %02h, register %02h, sent %02h",
             part.name,
             addr,
             frame.data,
             part.reg_value(
                 addr
             ),
             word[7:0]
             ));
      if (rw && (frame.rvalue != expect_read || frame.data != expect_read))
        fail("read data byte on the line differs from the part register");
      if (frame.setup_cycles != half || frame.hold_cycles != half)
        fail($sformatf(
             "chip-select setup %0d hold %0d cycles, expected %0d",
             frame.setup_cycles,
             frame.hold_cycles,
             half
             ));
      if (frame.high_min != half || frame.high_max != half || frame.low_min != half ||
          frame.low_max != half)
        fail($sformatf(
             "SCLK high %0d..%0d low %0d..%0d cycles, expected %0d",
             frame.high_min,
             frame.high_max,
             frame.low_min,
             frame.low_max,
             half
             ));
      if (frame.oe_read_phase != 0)
        fail($sformatf("master drove SDIO in %0d cycles of the read data phase", frame.oe_read_phase
             ));
      foreach (bus.parts[index]) if (bus.parts[index] == part) part_frames[index][rw]++;
      frames_done++;
      completed = 1'b1;
    endtask

    task automatic frame_checked(bit [23:0] word);
      bit completed;
      do_frame(word, completed);
      if (!completed) fail("frame cut short without a reset");
    endtask

    task automatic idle_cycles(int unsigned cycles);
      repeat (cycles) @(negedge ctl.clk_i);
    endtask

    task automatic assert_reset();
      bus.enable(1'b0);
      in_reset = 1'b1;
      expect_frame = 1'b0;
      #(CLK_PERIOD * 0.3);
      ctl.rst_n = 1'b0;
      ctl.start = 1'b0;
    endtask

    task automatic release_reset();
      #(CLK_PERIOD * 0.4);
      ctl.rst_n = 1'b1;
      @(negedge ctl.clk_i);
      @(negedge ctl.clk_i);
      in_reset = 1'b0;
      bus.enable(1'b1);
    endtask

    // Directed: a write, a read back and a read of a register never written, per part, with
    // the edge values of address and data.
    task automatic directed();
      bit [6:0] addr;
      bit [7:0] data;
      for (int unsigned part_index = 0; part_index < SPI_PARTS; part_index++) begin
        frame_checked(make_frame(part_index, 1'b1, 7'h7F, 8'h00));
        frame_checked(make_frame(part_index, 1'b0, 7'h00, 8'hFF));
        frame_checked(make_frame(part_index, 1'b1, 7'h00, 8'h00));
        frame_checked(make_frame(part_index, 1'b0, 7'h55, 8'h00));
        frame_checked(make_frame(part_index, 1'b1, 7'h55, 8'hFF));
        addr = 7'($urandom_range(1, 126));
        data = 8'($urandom);
        frame_checked(make_frame(part_index, 1'b0, addr, data));
        frame_checked(make_frame(part_index, 1'b1, addr, 8'($urandom)));
        frame_checked(make_frame(part_index, 1'b1, 7'($urandom_range(1, 126)), 8'($urandom)));
        idle_cycles($urandom_range(0, 3));
      end
    endtask

    task automatic random_frames_run(int unsigned count);
      for (int unsigned index = 0; index < count; index++) begin
        frame_checked(make_frame(
                      $urandom_range(0, SPI_PARTS - 1), 1'($urandom), 7'($urandom), 8'($urandom)));
        if ($urandom_range(0, 3) != 0) idle_cycles($urandom_range(0, 3 * half));
      end
    endtask

    // Reset at a random point of a frame; the aborted write is not taken by the part, and the
    // next frames work.
    task automatic reset_in_frame();
      bit [23:0] word = make_frame(
          $urandom_range(0, SPI_PARTS - 1), 1'($urandom), 7'($urandom), 8'($urandom)
      );
      bit completed;
      int unsigned delay = $urandom_range(1, (CS_RISE_HALF + 1) * half);
      cedar_spi_part_model part = bus.part_for(word[23:16]);
      bit [7:0] old_value = part.reg_value(word[14:8]);
      int unsigned frames_before = bus.frames.size();
      bit frame_finished;
      fork
        do_frame(word, completed);
        begin
          idle_cycles(delay);
          @(posedge ctl.clk_i);
          assert_reset();
        end
      join
      idle_cycles($urandom_range(1, 8));
      release_reset();
      // Chip select may have risen (the part took the frame) before reset cut off done.
      frame_finished = bus.frames.size() > frames_before && bus.frames[$].ok;
      if (completed && !frame_finished) fail("done without a complete frame on the pins");
      if (!word[SPI_READ_BIT] && !frame_finished && part.reg_value(word[14:8]) != old_value)
        fail("a write cut short by reset changed the part register");
      resets_in_frame++;
      frame_checked(make_frame($urandom_range(0, SPI_PARTS - 1), 1'b1, 7'($urandom), 8'h00));
      frame_checked({word[23:16], 1'b1, word[14:8], 8'h00});
    endtask

    task automatic run_all();
      ctl.start = 1'b0;
      ctl.frame = 24'($urandom);
      ctl.rst_n = 1'b0;
      bus.run();
      fork
        monitor();
      join_none
      idle_cycles(3);
      release_reset();
      idle_cycles(2);
      directed();
      random_frames_run(random_frames);
      for (int unsigned index = 0; index < reset_tests; index++) reset_in_frame();
      random_frames_run(10);
      if (bus.error_count() != 0) fail("SPI bus errors");
      if (period_min != div || period_max != div)
        fail($sformatf(
             "SCLK period %0d..%0d cycles, expected sclk_div %0d", period_min, period_max, div));
      $display("%s: sclk_div %0d: SCLK period %0d cycles = %0.1f ns (%0.3f MHz), %0d frames",
               label, div, period_min, period_min * CLK_PERIOD, 1000.0 / (period_min * CLK_PERIOD),
               frames_done);
      foreach (bus.parts[index])
        $display(
            "%s:   part %s (presel %02h): %0d writes, %0d reads",
            label,
            bus.parts[index].name,
            bus.parts[index].presel,
            part_frames[index][0],
            part_frames[index][1]
        );
      $display("%s:   %0d resets inside a frame, start to chip select at most %0d cycles", label,
               resets_in_frame, start_to_cs_max);
      for (int unsigned part_index = 0; part_index < SPI_PARTS; part_index++)
        if (part_frames[part_index][0] == 0 || part_frames[part_index][1] == 0)
          fail("a part saw no write or no read");
    endtask
  endclass

  for (genvar inst = 0; inst < INSTANCES; inst++) begin : gen_inst
    localparam cfg_t CFG = cfg_of(inst);
    spi_ctl_if ctl (.clk_i(clk));
    cedar_spi_if pins (.clk_i(clk));
    logic sdio_sync;
    spi_tester tester;

    cedar_spi_master #(
        .CFG(CFG)
    ) dut (
        .clk_i      (clk),
        .rst_ni     (ctl.rst_n),
        .start_i    (ctl.start),
        .frame_i    (ctl.frame),
        .busy_o     (ctl.busy),
        .done_o     (ctl.done),
        .rdata_o    (ctl.rdata),
        .sclk_o     (pins.sclk),
        .cs_no      (pins.cs_n),
        .sdio_o     (pins.sdio_m),
        .sdio_oe_o  (pins.sdio_oe),
        .sdio_sync_i(sdio_sync)
    );

    // The top-level synchronizer between the SDIO pad and the master (idles at the pull-up).
    cedar_sync #(
        .STAGES     (SYNC_STAGES),
        .WIDTH      (1),
        .RESET_VALUE(1'b1)
    ) sdio_synchronizer (
        .clk_i (clk),
        .rst_ni(ctl.rst_n),
        .data_i(pins.sdio_s),
        .data_o(sdio_sync)
    );

    initial begin
      wait (seeded);
      #(CLK_PERIOD * 0.1);
      tester = new(
          $sformatf(
              "spi[%0d]", inst
          ),
          ctl,
          pins,
          sclk_div_of(
              inst
          ),
          presels_of(
              inst
          ),
          seed * 7 + inst
      );
      tester.run_all();
      instance_done[inst] = 1'b1;
    end
  end

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("frames=%d", random_frames));
    void'($value$plusargs("resets=%d", reset_tests));
    if (seed == 0) seed = 1;
    void'($urandom(seed));
    seeded = 1'b1;
    $display("tb_spi: seed %0d, %0d random frames and %0d resets per master", seed, random_frames,
             reset_tests);
    wait (instance_done[0] && instance_done[1] && instance_done[2]);
    $display("TEST PASSED");
    $finish;
  end

endmodule
