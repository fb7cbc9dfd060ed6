// cedar_reg_slave_model: the register port of one companion block, as the shared conventions
// of the companion blocks describe it: identity at 0x00, read-write and read-only registers,
// slave error (and no change) on an unmapped address or a write to a read-only one. Answers
// after a programmable number of access cycles, or never; can raise a late ready after the
// master has given up. Checks the master's side of the protocol and logs every transfer.

// One transfer as the slave saw it. access_cycles counts the access phase's cycles, the one
// with ready included; an abandoned transfer ended without ready.
typedef struct {
  bit              write;
  bit [11:0]       addr;
  bit [31:0]       wdata;
  bit [31:0]       rdata;
  bit              slverr;
  bit              completed;
  bit              abandoned;
  int unsigned     access_cycles;
  int unsigned     ready_at;       // access cycle in which the slave meant to answer; 0: never
  longint unsigned setup_cycle;
  longint unsigned end_cycle;
} cedar_reg_xfer_t;

class cedar_reg_slave_model;
  localparam int unsigned RW_LOW_FIRST = 8'h01;  // read-write registers 0x01 .. 0x0F
  localparam int unsigned RW_LOW_LAST = 8'h0F;
  localparam int unsigned RO_FIRST = 8'h10;  // read-only status 0x10 .. 0x13
  localparam int unsigned RO_LAST = 8'h13;
  localparam int unsigned RW_HIGH_FIRST = 8'h20;  // read-write registers 0x20 .. 0x27
  localparam int unsigned RW_HIGH_LAST = 8'h27;

  // ---- knobs ----
  int unsigned wait_min;  // access cycles without ready before the one with it
  int unsigned wait_max;
  bit never_answer;  // no ready at all
  // When non-zero: a transfer the master abandons gets a one-cycle ready this many cycles
  // after the access phase ended (a slave that answers too late).
  int unsigned late_ready_delay;

  // ---- identity, state and statistics ----
  string name;
  bit [7:0] block_type;
  longint unsigned cycle;
  cedar_reg_xfer_t log[$];
  int unsigned late_readies;

  protected virtual cedar_reg_if vif;
  protected bit [31:0] regs[int unsigned];
  protected bit in_reset;
  protected bit open;  // a setup cycle was seen and its transfer has not ended
  protected cedar_reg_xfer_t current;
  protected bit ready_driven;
  protected longint unsigned late_due;
  protected cedar_rng_pkg::cedar_rng rng;

  function new(string slave_name, virtual cedar_reg_if reg_vif, bit [7:0] type_byte,
               int unsigned seed);
    name = slave_name;
    vif = reg_vif;
    block_type = type_byte;
    rng = new(64'hC2B2_AE3D_27D4_EB4F ^ {32'h0, seed});
    wait_min = 0;
    wait_max = 3;
    never_answer = 1'b0;
    late_ready_delay = 0;
    cycle = 0;
    late_readies = 0;
    in_reset = 1'b0;
    reset_registers();
  endfunction

  function int unsigned rand32();
    return rng.next32();
  endfunction

  function int unsigned rand_range(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return low + rand32() % (high - low + 1);
  endfunction

  // Register contents after the companion's reset: identity, then arbitrary values.
  function void reset_registers();
    regs.delete();
    regs[0] = {cedar_pkg::BLOCK_ID_MAGIC, block_type, cedar_pkg::BLOCK_VERSION_1_0};
    for (int unsigned addr = RW_LOW_FIRST; addr <= RW_LOW_LAST; addr++) regs[addr] = rand32();
    for (int unsigned addr = RO_FIRST; addr <= RO_LAST; addr++) regs[addr] = rand32();
    for (int unsigned addr = RW_HIGH_FIRST; addr <= RW_HIGH_LAST; addr++) regs[addr] = rand32();
  endfunction

  function bit mapped(bit [7:0] addr);
    return regs.exists(int'(addr));
  endfunction

  function bit writable(bit [7:0] addr);
    return (addr >= RW_LOW_FIRST && addr <= RW_LOW_LAST) ||
        (addr >= RW_HIGH_FIRST && addr <= RW_HIGH_LAST);
  endfunction

  function bit [31:0] value(bit [7:0] addr);
    return mapped(addr) ? regs[int'(addr)] : 32'h0;
  endfunction

  // The answer a transfer gets: slave error for an unmapped address or a write to a
  // read-only register.
  function bit refuses(bit write, bit [7:0] addr);
    return !mapped(addr) || (write && !writable(addr));
  endfunction

  // The port as the master leaves it outside a transfer: sel and enable low.
  function bit port_idle();
    return vif.sel === 1'b0 && vif.enable === 1'b0;
  endfunction

  // A transfer is open: its setup cycle was seen and it has not ended.
  function bit busy();
    return open;
  endfunction

  function int unsigned transfers();
    return log.size();
  endfunction

  function void fail(string msg);
    $fatal(1, "%s: cycle %0d: %s", name, cycle, msg);
  endfunction

  // The master's reset: no transfer open. Registers keep their values (the companion has its
  // own reset).
  function void set_reset(bit active);
    in_reset = active;
    if (active) begin
      open = 1'b0;
      late_due = 0;
    end
  endfunction

  task start();
    vif.ready  <= 1'b0;
    vif.rdata  <= '0;
    vif.slverr <= 1'b0;
    fork
      forever begin
        @(posedge vif.clk_i);
        step();
      end
    join_none
  endtask

  // At each rising edge: the pins of the cycle that ends, then the answer for the next one.
  protected function void step();
    bit next_ready = 1'b0;
    bit [31:0] next_rdata = rand32();
    bit next_slverr = rand32() [0];
    cycle++;
    if (in_reset) begin
      ready_driven = 1'b0;
      vif.ready  <= 1'b0;
      vif.rdata  <= next_rdata;
      vif.slverr <= 1'b0;
      return;
    end
    if ($isunknown({vif.sel, vif.enable})) fail("sel or enable unknown");
    if (vif.enable && !vif.sel) fail("enable without sel");
    if (!open) begin
      if (vif.sel && vif.enable) fail("access phase without a setup cycle");
      if (vif.sel) begin
        if ($isunknown({vif.write, vif.addr}) || (vif.write && $isunknown(vif.wdata)))
          fail("request field unknown in the setup cycle");
        open = 1'b1;
        current.rdata = 32'h0;
        current.slverr = 1'b0;
        current.completed = 1'b0;
        current.abandoned = 1'b0;
        current.access_cycles = 0;
        current.end_cycle = 0;
        current.write = vif.write;
        current.addr = vif.addr;
        current.wdata = vif.write ? vif.wdata : 32'h0;
        current.setup_cycle = cycle;
        current.ready_at = never_answer ? 0 : rand_range(wait_min, wait_max) + 1;
        late_due = 0;
        next_ready = current.ready_at == 1;
      end
    end else if (!vif.sel) begin
      // The master gave up: sel and enable fell together, before any ready.
      if (current.access_cycles == 0) fail("setup cycle not followed by an access phase");
      current.abandoned = 1'b1;
      current.end_cycle = cycle;
      log.push_back(current);
      open = 1'b0;
      if (late_ready_delay != 0) late_due = cycle + longint'(late_ready_delay) - 1;
    end else begin
      if (!vif.enable) fail("setup cycle repeated before the access phase");
      if (vif.write !== current.write || vif.addr !== current.addr ||
          (current.write && vif.wdata !== current.wdata))
        fail("request changed during the access phase");
      current.access_cycles++;
      if (ready_driven) begin
        // Answered in this cycle: the transfer takes effect.
        current.completed = 1'b1;
        current.slverr = vif.slverr;
        current.rdata = vif.rdata;
        current.end_cycle = cycle;
        if (!current.slverr && current.write) regs[int'(current.addr[7:0])] = current.wdata;
        log.push_back(current);
        open = 1'b0;
      end else begin
        next_ready = current.ready_at == current.access_cycles + 1;
      end
    end
    if (next_ready) begin
      next_slverr = refuses(current.write, current.addr[7:0]);
      if (!next_slverr && !current.write) next_rdata = value(current.addr[7:0]);
    end
    // A late answer to an abandoned transfer, when no new one is open.
    if (!open && late_due != 0 && cycle >= late_due) begin
      late_due = 0;
      next_ready = 1'b1;
      next_slverr = 1'b0;
      late_readies++;
    end
    ready_driven = next_ready;
    vif.ready  <= next_ready;
    vif.rdata  <= next_rdata;
    vif.slverr <= next_ready ? next_slverr : rand32() [0];
  endfunction
endclass
