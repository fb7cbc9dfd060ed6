// tsync_reg_master: the bench's master on the block's APB-style register port (Companion
// blocks: shared conventions, register port). One transfer at a time: a setup cycle, then an
// access phase held until ready, which must come within the stated four cycles.

class tsync_reg_master;
  localparam int unsigned READY_BOUND = 4;

  int unsigned transfers;
  int unsigned slverrs;
  int unsigned max_wait;
  bit garbage_idle;  // random fields while sel is low: the slave must ignore them

  protected virtual tsync_if vif;
  protected cedar_rng_pkg::cedar_rng rng;

  function new(virtual tsync_if tsync_vif, int unsigned seed);
    vif = tsync_vif;
    rng = new(64'h6A09_E667_F3BC_C908 ^ {32'h0, seed});
    transfers = 0;
    slverrs = 0;
    max_wait = 0;
    garbage_idle = 1'b1;
  endfunction

  function void drive_idle();
    reg_req_t idle;
    idle.sel = 1'b0;
    idle.enable = 1'b0;
    idle.write = garbage_idle ? rng.next32() % 2 == 1 : 1'b0;
    idle.addr = garbage_idle ? REG_BUS_ADDR_W'(rng.next32()) : '0;
    idle.wdata = garbage_idle ? rng.next32() : '0;
    vif.reg_req <= idle;
  endfunction

  // Drives the request after a rising edge; samples ready at the edges of the access phase.
  task transfer(bit write, logic [REG_ADDR_W-1:0] addr, logic [31:0] wdata, output bit slverr,
                output logic [31:0] rdata);
    reg_req_t req;
    int unsigned waited = 0;
    @(posedge vif.clk_i);
    req.sel = 1'b1;
    req.enable = 1'b0;
    req.write = write;
    req.addr = {REG_BLOCK_W'(rng.next32()), addr};  // block bits are the decoder's
    req.wdata = write ? wdata : rng.next32();
    vif.reg_req <= req;
    @(posedge vif.clk_i);
    if (vif.reg_rsp.ready !== 1'b0) begin
      $fatal(1, "tsync_reg_master: ready %b in the setup phase of register 0x%02h",
             vif.reg_rsp.ready, addr);
    end
    req.enable = 1'b1;
    vif.reg_req <= req;
    forever begin
      @(posedge vif.clk_i);
      if ($isunknown(vif.reg_rsp.ready)) begin
        $fatal(1, "tsync_reg_master: ready unknown in the access phase of register 0x%02h", addr);
      end
      if (vif.reg_rsp.ready) break;
      waited++;
      if (waited >= READY_BOUND) begin
        $fatal(1, "tsync_reg_master: %s of register 0x%02h: no ready within %0d access cycles",
               write ? "write" : "read", addr, READY_BOUND);
      end
    end
    if ($isunknown(vif.reg_rsp.slverr)) begin
      $fatal(1, "tsync_reg_master: slverr unknown with ready (register 0x%02h)", addr);
    end
    slverr = vif.reg_rsp.slverr;
    rdata  = vif.reg_rsp.rdata;
    if (!write && !slverr && $isunknown(rdata)) begin
      $fatal(1, "tsync_reg_master: read of register 0x%02h returned unknown data %h", addr, rdata);
    end
    drive_idle();
    transfers++;
    if (slverr) slverrs++;
    if (waited > max_wait) max_wait = waited;
  endtask

  task write(logic [REG_ADDR_W-1:0] addr, logic [31:0] data, bit expect_err = 1'b0);
    bit slverr;
    logic [31:0] rdata;
    transfer(1'b1, addr, data, slverr, rdata);
    if (slverr != expect_err) begin
      $fatal(1, "tsync_reg_master: write 0x%08h to register 0x%02h: slverr %0b, expected %0b",
             data, addr, slverr, expect_err);
    end
  endtask

  task read(logic [REG_ADDR_W-1:0] addr, output logic [31:0] data, input bit expect_err = 1'b0);
    bit slverr;
    transfer(1'b0, addr, 32'h0, slverr, data);
    if (slverr != expect_err) begin
      $fatal(1, "tsync_reg_master: read of register 0x%02h: slverr %0b, expected %0b", addr,
             slverr, expect_err);
    end
  endtask

  task read_expect(logic [REG_ADDR_W-1:0] addr, logic [31:0] want, string what);
    logic [31:0] data;
    read(addr, data);
    if (data !== want) begin
      $fatal(1, "tsync_reg_master: %s (register 0x%02h) reads 0x%08h, expected 0x%08h", what, addr,
             data, want);
    end
  endtask

endclass
