// tb_tmr_pkg: classes of the configuration store bench: register transfers, the cycle-stepped
// register master and an independent CRC-32 of a word list. The model's DPI-C imports are
// part of the package.
package tb_tmr_pkg;

  `include "cedar_tmr_dpi.svh"

  // Indices of ctm_dpi_stat.
  localparam int unsigned STAT_STEPS = 0;
  localparam int unsigned STAT_CORRECTED = 1;
  localparam int unsigned STAT_BLOCKED = 2;
  localparam int unsigned STAT_WORD_WRITES = 3;
  localparam int unsigned STAT_INJECTIONS = 4;
  localparam int unsigned STAT_SLVERR = 5;
  localparam int unsigned STAT_PASSES = 6;

  // CRC-32 as zlib, bit by bit, words least significant byte first: written from the pass CRC
  // definition, apart from the C model's.
  function automatic logic [31:0] crc32_words(input logic [31:0] words[$]);
    logic [31:0] crc = 32'hFFFF_FFFF;
    foreach (words[index]) begin
      for (int bit_index = 0; bit_index < 32; bit_index++) begin
        logic feedback = crc[0] ^ words[index][bit_index];
        crc = {1'b0, crc[31:1]} ^ (feedback ? 32'hEDB8_8320 : 32'h0);
      end
    end
    return ~crc;
  endfunction

  // One register transfer and, once done, its answer.
  class tmr_txn;
    bit write;
    logic [11:0] addr;
    logic [31:0] wdata;
    bit setup_only;  // a setup cycle with no access phase after it
    bit done;
    bit aborted;
    bit slverr;
    logic [31:0] rdata;
    longint unsigned a0_cycle;

    function new(bit write, logic [11:0] addr, logic [31:0] wdata);
      this.write = write;
      this.addr  = addr;
      this.wdata = wdata;
    endfunction
  endclass

  // Register master, one call per cycle: drive() gives this cycle's request from what was
  // seen up to the previous cycle; observe() then takes this cycle's response.
  class tmr_reg_driver;
    typedef enum {
      DRV_IDLE,
      DRV_SETUP,
      DRV_ACCESS
    } drv_state_e;

    // The slave answers within four cycles of the start of the access phase.
    localparam int unsigned ACCESS_LIMIT = 4;

    drv_state_e state = DRV_IDLE;
    tmr_txn queue[$];
    tmr_txn current;
    int unsigned access_cycles;
    longint unsigned completed;
    bit late;  // an access phase outlasted ACCESS_LIMIT

    function bit idle();
      return state == DRV_IDLE && queue.size() == 0;
    endfunction

    function void push(tmr_txn txn);
      queue.push_back(txn);
    endfunction

    function cedar_pkg::reg_req_t drive(longint unsigned cycle);
      cedar_pkg::reg_req_t request = '0;
      if (state == DRV_IDLE && queue.size() != 0) begin
        current = queue.pop_front();
        state = DRV_SETUP;
        request.sel = 1'b1;
      end else if (state == DRV_SETUP && current.setup_only) begin
        current.done = 1'b1;
        current = null;
        state = DRV_IDLE;
        completed++;
      end else if (state == DRV_SETUP) begin
        state = DRV_ACCESS;
        access_cycles = 0;
        current.a0_cycle = cycle;
        request.sel = 1'b1;
        request.enable = 1'b1;
      end else if (state == DRV_ACCESS) begin
        request.sel = 1'b1;
        request.enable = 1'b1;
      end
      if (state != DRV_IDLE) begin
        request.write = current.write;
        request.addr  = current.addr;
        request.wdata = current.wdata;
      end
      return request;
    endfunction

    // Returns the transfer that ended in this cycle, or null.
    function tmr_txn observe(bit ready, logic [31:0] rdata, bit slverr);
      tmr_txn finished = null;
      if (state != DRV_ACCESS) return null;
      access_cycles++;
      if (ready) begin
        current.done = 1'b1;
        current.rdata = rdata;
        current.slverr = slverr;
        finished = current;
        current = null;
        state = DRV_IDLE;
        completed++;
      end else if (access_cycles > ACCESS_LIMIT) begin
        late = 1'b1;
      end
      return finished;
    endfunction

    // Reset of the slave: the transfer under way and the queued ones are dropped.
    function void abort();
      if (current != null) begin
        current.aborted = 1'b1;
        current.done = 1'b1;
      end
      foreach (queue[index]) begin
        queue[index].aborted = 1'b1;
        queue[index].done = 1'b1;
      end
      queue.delete();
      current = null;
      state   = DRV_IDLE;
    endfunction
  endclass

endpackage
