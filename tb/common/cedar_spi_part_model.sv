// cedar_spi_part_model: register-file model of one 3-wire SPI front-end part (24-bit frame,
// mode 0, read data after a turnaround) and cedar_spi_bus, the three parts on one SDIO line
// with a pull-up. Both sample the pins once per cycle, at the falling edge of clk_i, after the
// master's registered outputs have settled. Included by cedar_spi_pkg.

localparam int unsigned SPI_REGS = 128;
localparam int unsigned SPI_FRAME_BITS = 24;
localparam int unsigned SPI_HEAD_BITS = 16;  // preselection and instruction bytes
localparam int unsigned SPI_PRESEL_BITS = 8;
localparam int unsigned SPI_PARTS = 3;
localparam int unsigned SPI_PART_ADC = 0;
localparam int unsigned SPI_PART_CLK = 1;
localparam int unsigned SPI_PART_DAC = 2;

// One frame as a part decoded it.
typedef struct {
  string           part;           // name of the part that answered, "none" if no part did
  byte unsigned    presel;
  bit              rw;             // 1 read
  bit [6:0]        addr;
  bit [7:0]        data;           // data byte on the line at rising edges 16..23
  bit [7:0]        rvalue;         // read: the register value the part drove
  int unsigned     bits;           // rising edges inside the chip-select window
  bit              ok;             // 24 bits and no protocol error
  longint unsigned start_cycle;    // chip select fell
  longint unsigned end_cycle;      // chip select rose
  int unsigned     setup_cycles;   // chip-select fall to the first rising edge
  int unsigned     hold_cycles;    // last falling edge to chip-select rise
  int unsigned     high_min;       // SCLK high and low times inside the window, cycles
  int unsigned     high_max;
  int unsigned     low_min;
  int unsigned     low_max;
  int unsigned     oe_read_phase;  // samples with the master driving in the read data phase
} spi_frame_t;

// Pin values of one sample; line is the resolved SDIO before this sample's drive update.
typedef struct packed {
  bit sclk;
  bit cs_n;
  bit sdio_m;
  bit oe;
  bit line;
} spi_pins_t;

// Seeded generator, so register contents depend only on the seed.
// verilator lint_off DECLFILENAME
// The classes share one file, named for the part model, the main class.
class cedar_spi_rng extends cedar_rng_pkg::cedar_rng;
  function new(longint unsigned seed);
    super.new(seed * 64'h9E37_79B9_7F4A_7C15 + 64'h2545_F491_4F6C_DD1D);
  endfunction
endclass
// verilator lint_on DECLFILENAME

class cedar_spi_part_model;
  string name;
  byte unsigned presel;
  virtual cedar_spi_if vif;
  int unsigned half_period;  // cycles: minimum chip-select setup, hold and idle
  bit fatal_on_error;
  int unsigned errors;
  bit [7:0] regs[SPI_REGS];
  bit [7:0] reset_regs[SPI_REGS];
  spi_frame_t frames[$];  // frames addressed to this part
  spi_frame_t last_frame;  // last frame seen, addressed or not
  bit last_selected;
  bit drive_en;  // the part drives SDIO
  bit drive_val;
  // Clock-to-output time: for this many cycles after a falling edge of the read data phase
  // the line carries a random value before the new bit, so sampling early shows.
  int unsigned tco_cycles;
  // Read data valid only at the rising edge (random right after it): shows a master that
  // does not take the value the pin had at the rising edge.
  bit strict_sampling;

  local bit in_frame;
  local bit selected;
  local bit frame_error;
  local spi_frame_t cur;
  local bit [7:0] shift_reg;
  local int unsigned rises;
  local int unsigned falls;
  local longint unsigned last_rise_cycle;
  local longint unsigned last_fall_cycle;
  local longint unsigned cs_rise_cycle;
  local bit seen_cs_rise;
  local string pending_msgs[$];
  local int unsigned tco_left;
  local bit next_bit;
  local bit past_rise;
  local cedar_spi_rng junk_rng;

  function new(string part_name, byte unsigned part_presel, virtual cedar_spi_if spi_vif,
               int unsigned seed = 1, int unsigned min_half_period = 1);
    cedar_spi_rng rng;
    name = part_name;
    presel = part_presel;
    vif = spi_vif;
    half_period = min_half_period;
    fatal_on_error = 1'b1;
    rng = new(longint'(seed) ^ (longint'(part_presel) << 32));
    foreach (reset_regs[addr]) reset_regs[addr] = 8'(rng.next32());
    junk_rng = new(longint'(seed) + 1);
    tco_cycles = 0;
    strict_sampling = 1'b0;
    reset_contents();
    abort();
  endfunction

  // Register file back to its seeded reset contents (a power-on of the part).
  function void reset_contents();
    foreach (regs[addr]) regs[addr] = reset_regs[addr];
  endfunction

  function bit [7:0] reg_value(int unsigned addr);
    return regs[addr%SPI_REGS];
  endfunction

  function void set_reg(int unsigned addr, bit [7:0] value);
    regs[addr%SPI_REGS] = value;
  endfunction

  function bit [7:0] reset_value(int unsigned addr);
    return reset_regs[addr%SPI_REGS];
  endfunction

  // Forget the frame in progress and release SDIO (the master was reset).
  function void abort();
    in_frame = 1'b0;
    selected = 1'b0;
    drive_en = 1'b0;
    drive_val = 1'b1;
    tco_left = 0;
    past_rise = 1'b0;
    seen_cs_rise = 1'b0;
    pending_msgs.delete();
  endfunction

  local function void report(string msg);
    errors++;
    frame_error = 1'b1;
    if (fatal_on_error) $fatal(1, "SPI part %s: %s", name, msg);
    else $display("SPI part %s: ERROR %s", name, msg);
  endfunction

  // Protocol errors of a frame count only once the frame is known to be this part's.
  local function void frame_fault(string msg);
    if (selected) report(msg);
    else if (in_frame && rises < SPI_PRESEL_BITS) pending_msgs.push_back(msg);
  endfunction

  local function void update_minmax(int unsigned value, ref int unsigned min_v,
                                    ref int unsigned max_v);
    if (value < min_v) min_v = value;
    if (value > max_v) max_v = value;
  endfunction

  // One sample: p now, q the previous sample (whose line value the part does not need).
  // verilator lint_off UNUSEDSIGNAL
  function void sample (longint unsigned cycle, spi_pins_t p, spi_pins_t q);
    bit rise;
    bit fall;
    bit master_phase;
    bit [2:0] bit_index;
    // verilator lint_on UNUSEDSIGNAL
    if (q.cs_n && !p.cs_n) begin
      in_frame = 1'b1;
      selected = 1'b0;
      frame_error = 1'b0;
      rises = 0;
      falls = 0;
      shift_reg = '0;
      pending_msgs.delete();
      cur = '{part: name, high_min: '1, low_min: '1, default: '0};
      cur.start_cycle = cycle;
      if (p.sclk) frame_fault("SCLK high when chip select falls (mode 0 idles low)");
      if (seen_cs_rise && cycle - cs_rise_cycle < longint'(half_period))
        frame_fault($sformatf(
                    "chip select high for %0d cycles between frames, minimum %0d",
                    cycle - cs_rise_cycle,
                    half_period
                    ));
    end
    if (in_frame && !p.cs_n) begin
      rise = !q.sclk && p.sclk;
      fall = q.sclk && !p.sclk;
      // Mode 0: the master changes SDIO only after falling edges, never with a rising edge.
      if (p.sclk && !q.cs_n && ((p.oe && q.oe && p.sdio_m != q.sdio_m) || p.oe != q.oe))
        frame_fault($sformatf("SDIO or its enable changed while SCLK high (bit %0d)", rises));
      if (rise) begin
        if (rises == 0) cur.setup_cycles = int'(cycle - cur.start_cycle);
        else update_minmax(int'(cycle - last_fall_cycle), cur.low_min, cur.low_max);
        if (rises >= SPI_FRAME_BITS) begin
          frame_fault($sformatf("rising edge %0d: more than 24 bits", rises));
        end else begin
          master_phase = rises < SPI_HEAD_BITS || !cur.rw;
          if (master_phase && !p.oe)
            frame_fault($sformatf("master does not drive SDIO at rising edge %0d", rises));
          shift_reg = {shift_reg[6:0], p.line};
        end
        rises++;
        last_rise_cycle = cycle;
        if (rises == SPI_PRESEL_BITS) begin
          cur.presel = shift_reg[7:0];
          selected   = shift_reg[7:0] == presel;
          if (selected) begin
            foreach (pending_msgs[index]) report(pending_msgs[index]);
          end
          pending_msgs.delete();
        end
        if (rises == SPI_PRESEL_BITS + 1) cur.rw = shift_reg[0];
        if (rises == SPI_HEAD_BITS) cur.addr = shift_reg[6:0];
      end
      if (fall) begin
        update_minmax(int'(cycle - last_rise_cycle), cur.high_min, cur.high_max);
        falls++;
        last_fall_cycle = cycle;
        // Read: the part drives the data byte from falling edge 15, one bit per falling edge,
        // and keeps the last bit until chip select rises.
        if (selected && cur.rw && falls >= SPI_HEAD_BITS && falls < SPI_FRAME_BITS) begin
          bit_index = 3'(SPI_FRAME_BITS - 1 - falls);
          if (falls == SPI_HEAD_BITS) cur.rvalue = regs[cur.addr];
          drive_en = 1'b1;
          next_bit = cur.rvalue[bit_index];
          tco_left = tco_cycles;
        end
      end
      if (drive_en) begin
        if (fall) past_rise = 1'b0;
        if (rise && strict_sampling) past_rise = 1'b1;
        if (tco_left > 0 || past_rise) drive_val = junk_rng.next32() % 2 == 1;
        else drive_val = next_bit;
        if (tco_left > 0) tco_left--;
      end
      if (selected && cur.rw && falls >= SPI_HEAD_BITS && p.oe) cur.oe_read_phase++;
      if (drive_en && p.oe) frame_fault("contention: the master drives SDIO while the part does");
    end
    if (!q.cs_n && p.cs_n && in_frame) begin
      drive_en = 1'b0;
      cur.bits = rises;
      cur.end_cycle = cycle;
      cur.hold_cycles = falls > 0 ? int'(cycle - last_fall_cycle) : 0;
      if (rises != SPI_FRAME_BITS || falls != SPI_FRAME_BITS)
        frame_fault($sformatf("frame of %0d rising and %0d falling edges, expected 24", rises, falls
                    ));
      if (rises > 0 && cur.setup_cycles < half_period)
        frame_fault($sformatf(
                    "chip-select setup %0d cycles, minimum %0d", cur.setup_cycles, half_period));
      if (falls > 0 && cur.hold_cycles < half_period)
        frame_fault($sformatf(
                    "chip-select hold %0d cycles, minimum %0d", cur.hold_cycles, half_period));
      if (rises >= SPI_FRAME_BITS) cur.data = shift_reg[7:0];
      cur.ok = !frame_error && rises == SPI_FRAME_BITS;
      if (selected) begin
        if (!cur.rw && cur.ok) regs[cur.addr] = cur.data;
        frames.push_back(cur);
      end
      last_frame = cur;
      last_selected = selected;
      in_frame = 1'b0;
      selected = 1'b0;
      seen_cs_rise = 1'b1;
      cs_rise_cycle = cycle;
      pending_msgs.delete();
    end
  endfunction
endclass

// verilator lint_off DECLFILENAME
// The bus shares the part model's file: the two are one API.
class cedar_spi_bus;
  virtual cedar_spi_if vif;
  cedar_spi_part_model parts[SPI_PARTS];  // ADCs, clock manager, offset DAC
  spi_frame_t frames[$];  // every frame, answered or not
  int unsigned errors;  // bus-level errors
  int unsigned unmatched;  // frames that no part answered
  bit fatal_on_error;
  longint unsigned cycle;
  bit enabled;
  local spi_pins_t prev;

  function new(virtual cedar_spi_if spi_vif, byte unsigned presel_adc, byte unsigned presel_clk,
               byte unsigned presel_dac, int unsigned half_period = 1, int unsigned seed = 1);
    vif = spi_vif;
    parts[SPI_PART_ADC] = new("adc", presel_adc, vif, seed, half_period);
    parts[SPI_PART_CLK] = new("clk", presel_clk, vif, seed, half_period);
    parts[SPI_PART_DAC] = new("dac", presel_dac, vif, seed, half_period);
    fatal_on_error = 1'b1;
    enabled = 1'b0;
  endfunction

  function void set_fatal_on_error(bit on);
    fatal_on_error = on;
    foreach (parts[index]) parts[index].fatal_on_error = on;
  endfunction

  // Off: pins are ignored and any frame in progress is forgotten (hold it off during reset).
  // On: the pins as they are now are the starting point; chip select must be high.
  function void enable(bit on);
    enabled = on;
    foreach (parts[index]) parts[index].abort();
    if (on) begin
      prev = sample_pins();
      if (!prev.cs_n) report("chip select low when the bus is enabled");
    end
  endfunction

  // The part answering a preselection byte, or null.
  function cedar_spi_part_model part_for(byte unsigned presel);
    foreach (parts[index]) if (parts[index].presel == presel) return parts[index];
    return null;
  endfunction

  function int unsigned error_count();
    int unsigned total = errors;
    foreach (parts[index]) total += parts[index].errors;
    return total;
  endfunction

  function bit pins_idle();
    return vif.cs_n === 1'b1 && vif.sclk === 1'b0 && vif.sdio_oe === 1'b0;
  endfunction

  local function void report(string msg);
    errors++;
    if (fatal_on_error) $fatal(1, "SPI bus: %s", msg);
    else $display("SPI bus: ERROR %s", msg);
  endfunction

  local function bit resolve(bit oe, bit sdio_m);
    foreach (parts[index]) if (parts[index].drive_en) return parts[index].drive_val;
    return oe ? sdio_m : 1'b1;
  endfunction

  local function spi_pins_t sample_pins();
    spi_pins_t pins;
    pins.sclk = vif.sclk;
    pins.cs_n = vif.cs_n;
    pins.sdio_m = vif.sdio_m;
    pins.oe = vif.sdio_oe;
    pins.line = resolve(pins.oe, pins.sdio_m);
    return pins;
  endfunction

  task run();
    vif.sdio_s = 1'b1;
    fork
      forever begin
        @(negedge vif.clk_i);
        step();
      end
    join_none
  endtask

  local function void step();
    spi_pins_t pins;
    int unsigned drivers;
    bit answered;
    cycle++;
    pins = sample_pins();
    if (enabled) begin
      if (pins.cs_n && pins.sclk) report("SCLK high while chip select is high");
      if (pins.cs_n && pins.oe) report("SDIO driven by the master outside a frame");
      foreach (parts[index]) parts[index].sample(cycle, pins, prev);
      drivers = 0;
      foreach (parts[index]) if (parts[index].drive_en) drivers++;
      if (drivers > 1) report("more than one part drives SDIO");
      if (!prev.cs_n && pins.cs_n) begin
        answered = 1'b0;
        foreach (parts[index]) begin
          if (parts[index].last_selected) begin
            frames.push_back(parts[index].last_frame);
            answered = 1'b1;
          end
        end
        if (!answered) begin
          spi_frame_t frame = parts[0].last_frame;
          frame.part = "none";
          frame.ok   = 1'b0;
          frames.push_back(frame);
          unmatched++;
          report($sformatf(
                 "frame of %0d bits to preselection byte 0x%02h that no part answers",
                 frame.bits,
                 frame.presel
                 ));
        end
      end
    end
    prev = pins;
    vif.sdio_s = resolve(pins.oe, pins.sdio_m);
  endfunction
endclass
// verilator lint_on DECLFILENAME
