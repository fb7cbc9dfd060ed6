// coinc_reg_master: bench master of the register port (cedar_reg_if). One transfer at a time:
// a setup cycle, then an access phase held until ready; checks that ready comes within the
// bound of the shared conventions and that no response field is unknown, and reports the
// bench cycle of the rising edge that ended the transfer (a write takes effect there).
typedef struct {
  bit              slverr;
  bit [31:0]       rdata;
  int unsigned     wait_cycles;  // access cycles before the one with ready
  longint unsigned done_cycle;   // bench cycle of the edge that ended the transfer
} coinc_reg_result_t;

class coinc_reg_master;
  // A companion answers within this many cycles of the start of the access phase.
  localparam int unsigned READY_BOUND = 4;

  string name;
  int unsigned transfers;
  int unsigned slverrs;
  int unsigned max_wait;
  int unsigned idle_max;  // random idle cycles before a setup phase: 0 .. idle_max

  protected virtual cedar_reg_if vif;
  protected cedar_rng_pkg::cedar_rng rng;

  function new(string master_name, virtual cedar_reg_if reg_vif, int unsigned seed);
    name = master_name;
    vif = reg_vif;
    rng = new(64'hBF58_476D_1CE4_E5B9 ^ {32'h0, seed});
    idle_max = 2;
    transfers = 0;
    slverrs = 0;
    max_wait = 0;
  endfunction

  function longint unsigned cycle();
    return bench_cycle();
  endfunction

  function void fail(string msg);
    $fatal(1, "%s @%0d: %s", name, cycle(), msg);
  endfunction

  // Idle bus: sel and enable low, the other fields garbage (a slave must ignore them).
  function void drive_idle();
    vif.sel <= 1'b0;
    vif.enable <= 1'b0;
    vif.write <= rng.next32() [0];
    vif.addr <= cedar_pkg::REG_BUS_ADDR_W'(rng.next32());
    vif.wdata <= rng.next32();
  endfunction

  task start();
    vif.sel <= 1'b0;
    vif.enable <= 1'b0;
    vif.write <= 1'b0;
    vif.addr <= '0;
    vif.wdata <= '0;
  endtask

  // One transfer; the request is driven just after a rising edge.
  task transfer(bit write, bit [7:0] addr, bit [31:0] wdata, output coinc_reg_result_t result);
    int unsigned waited = 0;
    int unsigned idle = (idle_max == 0) ? 0 : rng.next32() % (idle_max + 1);
    repeat (idle) begin
      @(posedge vif.clk_i);
      drive_idle();
    end
    @(posedge vif.clk_i);
    vif.sel <= 1'b1;
    vif.enable <= 1'b0;
    vif.write <= write;
    // The block number bits are the decoder's: a slave must ignore them.
    vif.addr <= {4'(rng.next32()), addr};
    vif.wdata <= write ? wdata : rng.next32();
    @(posedge vif.clk_i);
    vif.enable <= 1'b1;
    forever begin
      @(posedge vif.clk_i);
      if ($isunknown(vif.ready)) fail("ready is unknown in the access phase");
      if (vif.ready) break;
      waited++;
      if (waited >= READY_BOUND)
        fail($sformatf(
             "%s of register 0x%02h: no ready within %0d access cycles",
             write ? "write" : "read",
             addr,
             READY_BOUND
             ));
    end
    if ($isunknown(vif.slverr)) fail("slverr is unknown with ready");
    result.slverr = vif.slverr;
    result.rdata = vif.rdata;
    result.wait_cycles = waited;
    result.done_cycle = cycle();
    if (!write && !result.slverr && $isunknown(vif.rdata))
      fail($sformatf("read of register 0x%02h: rdata unknown (%h)", addr, vif.rdata));
    drive_idle();
    transfers++;
    if (result.slverr) slverrs++;
    if (waited > max_wait) max_wait = waited;
  endtask
endclass
