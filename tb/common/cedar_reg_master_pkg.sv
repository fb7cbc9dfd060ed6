// cedar_reg_master_pkg: bench master of a companion's register port (cedar_reg_if). One
// transfer at a time: a setup cycle, an access phase held until ready; checks that ready comes
// within the bound of the shared conventions, that no response field is unknown, and that
// slverr is as expected.
package cedar_reg_master_pkg;

  // Result of one transfer.
  typedef struct {
    bit              slverr;
    bit [31:0]       rdata;
    int unsigned     wait_cycles;  // access cycles before the one with ready
    longint unsigned done_cycle;   // cycle count at the rising edge that ended the transfer
  } reg_result_t;

  class cedar_reg_master;
    // A companion answers within this many cycles of the start of the access phase.
    localparam int unsigned READY_BOUND = 4;

    string name;
    int unsigned transfers;
    int unsigned slverrs;
    int unsigned max_wait;
    longint unsigned cycle;
    int unsigned idle_max;  // random idle cycles before a setup phase: 0 .. idle_max
    bit garbage_idle;  // random addr/wdata/write while sel is low

    protected virtual cedar_reg_if vif;
    protected cedar_rng_pkg::cedar_rng rng;
    protected bit in_reset;

    function new(string master_name, virtual cedar_reg_if reg_vif, int unsigned seed);
      name = master_name;
      vif = reg_vif;
      rng = new(64'hBF58_476D_1CE4_E5B9 ^ {32'h0, seed});
      idle_max = 3;
      garbage_idle = 1'b1;
      transfers = 0;
      slverrs = 0;
      max_wait = 0;
      cycle = 0;
      in_reset = 1'b0;
    endfunction

    function void fail(string msg);
      $fatal(1, "%s @%0d: %s", name, cycle, msg);
    endfunction

    // Idle bus: sel and enable low, other fields garbage (a slave must ignore them).
    function void drive_idle();
      vif.sel <= 1'b0;
      vif.enable <= 1'b0;
      vif.write <= garbage_idle ? rng.next32() [0] : 1'b0;
      vif.addr <= garbage_idle ? cedar_pkg::REG_BUS_ADDR_W'(rng.next32()) : '0;
      vif.wdata <= garbage_idle ? rng.next32() : '0;
    endfunction

    function void drive(cedar_pkg::reg_req_t req);
      vif.sel <= req.sel;
      vif.enable <= req.enable;
      vif.write <= req.write;
      vif.addr <= req.addr;
      vif.wdata <= req.wdata;
    endfunction

    task start();
      drive('0);
      fork
        forever begin
          @(posedge vif.clk_i);
          cycle++;
        end
      join_none
    endtask

    // While the block is in reset no transfer may be started or in flight.
    function void set_reset(bit active);
      in_reset = active;
    endfunction

    // One transfer. The request is driven just after a rising edge (nonblocking at the edge);
    // the response is sampled at the edges of the access phase.
    task transfer(bit write, bit [cedar_pkg::REG_ADDR_W-1:0] addr, bit [31:0] wdata,
                  output reg_result_t result, input bit [cedar_pkg::REG_BLOCK_W-1:0] block = 0);
      cedar_pkg::reg_req_t req;
      int unsigned waited = 0;
      int unsigned idle = (idle_max == 0) ? 0 : rng.next32() % (idle_max + 1);
      repeat (idle) begin
        @(posedge vif.clk_i);
        drive_idle();
      end
      @(posedge vif.clk_i);
      req.sel = 1'b1;
      req.enable = 1'b0;
      req.write = write;
      req.addr = {block, addr};
      req.wdata = write ? wdata : rng.next32();
      drive(req);
      @(posedge vif.clk_i);
      req.enable = 1'b1;
      drive(req);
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
      result.done_cycle = cycle;
      if (!write && !result.slverr && $isunknown(vif.rdata))
        fail($sformatf("read of register 0x%02h: rdata unknown (%h)", addr, vif.rdata));
      drive_idle();
      transfers++;
      if (result.slverr) slverrs++;
      if (waited > max_wait) max_wait = waited;
    endtask

    // Write that must succeed (expect_err = 0) or be refused with slverr (expect_err = 1).
    task write(bit [cedar_pkg::REG_ADDR_W-1:0] addr, bit [31:0] data, input bit expect_err = 0,
               output reg_result_t result);
      transfer(1'b1, addr, data, result);
      if (result.slverr != expect_err)
        fail($sformatf(
             "write 0x%08h to register 0x%02h: slverr %0b, expected %0b",
             data,
             addr,
             result.slverr,
             expect_err
             ));
    endtask

    task read(bit [cedar_pkg::REG_ADDR_W-1:0] addr, output bit [31:0] data,
              input bit expect_err = 0);
      reg_result_t result;
      transfer(1'b0, addr, 32'h0, result);
      if (result.slverr != expect_err)
        fail($sformatf(
             "read of register 0x%02h: slverr %0b, expected %0b", addr, result.slverr, expect_err));
      data = result.rdata;
    endtask

    // Short forms.
    task wr(bit [cedar_pkg::REG_ADDR_W-1:0] addr, bit [31:0] data);
      reg_result_t result;
      write(addr, data, 1'b0, result);
    endtask

    task rd_expect(bit [cedar_pkg::REG_ADDR_W-1:0] addr, bit [31:0] want,
                   bit [31:0] mask = 32'hFFFF_FFFF);
      bit [31:0] data;
      read(addr, data);
      if ((data & mask) != (want & mask))
        fail($sformatf(
             "register 0x%02h reads 0x%08h, expected 0x%08h (mask 0x%08h)", addr, data, want, mask
             ));
    endtask
  endclass

endpackage
