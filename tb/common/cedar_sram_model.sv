// cedar_sram_model: the external SRAM behind the memory port, for every cedar-daq bench.
// Withholds grant at random, answers reads in order after a random latency, keeps a sparse
// memory with backdoor access, logs every accepted access with its cycle, and checks the
// port protocol of Record path, memory and blocks (memory port protocol) every cycle.

typedef logic [cedar_pkg::MEM_ADDR_W-1:0] cedar_addr_t;
typedef logic [cedar_pkg::MEM_DATA_W-1:0] cedar_data_t;

// The simulator can leave bits above the 24th set in the storage of an address taken from a
// packed configuration field; every address kept as a key or compared is rebuilt here.
function automatic cedar_addr_t cedar_addr_clean(cedar_addr_t addr);
  logic [31:0] wide;
  wide = 32'(addr) & 32'h00FF_FFFF;
  return wide[cedar_pkg::MEM_ADDR_W-1:0];
endfunction

// One access accepted at the port. cycle is the cycle of the grant (req && gnt), req_cycle
// the cycle in which that request was first presented; data is the write data, or for a
// read the data returned.
typedef struct {
  bit              we;
  cedar_addr_t     addr;
  cedar_data_t     data;
  longint unsigned cycle;
  longint unsigned req_cycle;
} cedar_mem_access_t;

// Every access to one address is copied into the mailbox of each watch on it.
class cedar_mem_watch;
  cedar_addr_t addr;
  mailbox #(cedar_mem_access_t) mbx;

  function new(cedar_addr_t watch_addr);
    addr = cedar_addr_clean(watch_addr);
    mbx  = new();
  endfunction
endclass

class cedar_sram_model;

  // ---- knobs, set per test ----
  int unsigned grant_pct;  // chance, in percent, that a cycle outside a burst grants
  int unsigned max_withhold;  // a withhold burst lasts 1 .. max_withhold cycles
  bit withhold_until;  // grant is low while this is set
  int unsigned rd_lat_min;  // read latency in cycles after the grant cycle, >= 1
  int unsigned rd_lat_max;
  int unsigned max_outstanding;  // reads granted and not answered allowed; 0: unchecked
  bit verbose;

  // ---- statistics ----
  longint unsigned cycle;  // rising edges seen since start
  longint unsigned write_count;
  longint unsigned read_count;
  longint unsigned withheld_cycles;  // cycles with req high and gnt low
  int unsigned outstanding;
  int unsigned max_outstanding_seen;
  int unsigned strays_injected;
  int unsigned unwritten_reads;

  // ---- logs ----
  cedar_mem_access_t write_log[$];
  cedar_mem_access_t read_log[$];
  cedar_mem_access_t last_write[cedar_addr_t];

  protected virtual cedar_mem_if vif;
  protected cedar_data_t mem[cedar_addr_t];
  protected cedar_mem_watch watches[$];
  protected cedar_data_t resp_data[$];
  protected longint unsigned resp_due[$];
  protected longint unsigned last_due;
  protected bit waiting;
  protected bit wait_we;
  protected cedar_addr_t wait_addr;
  protected cedar_data_t wait_wdata;
  protected longint unsigned req_first_cycle;
  protected bit in_reset;
  protected int unsigned withhold_left;
  protected bit gnt_driven;
  protected bit rvalid_driven;
  protected bit stray_driven;
  protected int unsigned strays_pending;
  protected cedar_rng_pkg::cedar_rng rng;

  function new(virtual cedar_mem_if mem_vif, int unsigned seed);
    vif = mem_vif;
    grant_pct = 100;
    max_withhold = 1;
    withhold_until = 1'b0;
    rd_lat_min = 1;
    rd_lat_max = 1;
    max_outstanding = 0;
    verbose = 1'b0;
    cycle = 0;
    write_count = 0;
    read_count = 0;
    withheld_cycles = 0;
    outstanding = 0;
    max_outstanding_seen = 0;
    strays_injected = 0;
    unwritten_reads = 0;
    last_due = 0;
    waiting = 1'b0;
    in_reset = 1'b0;
    withhold_left = 0;
    gnt_driven = 1'b0;
    rvalid_driven = 1'b0;
    stray_driven = 1'b0;
    strays_pending = 0;
    rng = new(64'h9E37_79B9_7F4A_7C15 ^ {32'h0, seed});
  endfunction

  // xorshift64*: a private generator keeps the memory's randomness independent of the
  // other threads' $urandom streams.
  function int unsigned rand32();
    return rng.next32();
  endfunction

  function int unsigned rand_range(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return low + (rand32() % (high - low + 1));
  endfunction

  // ---- knobs in one call ----
  function void set_grant(int unsigned percent, int unsigned withhold_burst);
    grant_pct = percent;
    max_withhold = (withhold_burst == 0) ? 1 : withhold_burst;
  endfunction

  function void set_read_latency(int unsigned latency_min, int unsigned latency_max);
    rd_lat_min = (latency_min == 0) ? 1 : latency_min;
    rd_lat_max = (latency_max < rd_lat_min) ? rd_lat_min : latency_max;
  endfunction

  // One rvalid with no read outstanding, at the first cycle with none pending.
  function void inject_stray();
    strays_pending++;
  endfunction

  // While the design is in reset: grant and rvalid low, pending responses discarded,
  // protocol checks suspended (a request may legally vanish with the reset).
  function void set_reset(bit active);
    in_reset = active;
    if (active) begin
      resp_data.delete();
      resp_due.delete();
      outstanding = 0;
      waiting = 1'b0;
      withhold_left = 0;
      strays_pending = 0;
    end
  endfunction

  // ---- backdoor ----
  function void write_word(cedar_addr_t addr, cedar_data_t data);
    mem[cedar_addr_clean(addr)] = data;
  endfunction

  function cedar_data_t read_word(cedar_addr_t addr);
    cedar_addr_t key = cedar_addr_clean(addr);
    if (mem.exists(key)) return mem[key];
    return '0;
  endfunction

  function bit has_word(cedar_addr_t addr);
    return mem.exists(cedar_addr_clean(addr)) ? 1'b1 : 1'b0;
  endfunction

  function bit written(cedar_addr_t addr);
    return last_write.exists(cedar_addr_clean(addr)) ? 1'b1 : 1'b0;
  endfunction

  // Garbage in a region, as after power-up; not logged as writes.
  function void fill_random(cedar_addr_t base, int unsigned words);
    for (int unsigned index = 0; index < words; index++) begin
      mem[cedar_addr_clean(base+cedar_addr_t'(index))] = rand32();
    end
  endfunction

  // Mailbox that receives every later access (read or write) to addr.
  function mailbox#(cedar_mem_access_t) watch(cedar_addr_t addr);
    cedar_mem_watch new_watch = new(addr);
    watches.push_back(new_watch);
    return new_watch.mbx;
  endfunction

  function void notify(cedar_mem_access_t access);
    foreach (watches[index]) begin
      if (cedar_addr_clean(watches[index].addr) == cedar_addr_clean(access.addr)) begin
        void'(watches[index].mbx.try_put(access));
      end
    end
  endfunction

  // ---- the port ----
  task start();
    vif.gnt <= 1'b0;
    vif.rvalid <= 1'b0;
    vif.rdata <= '0;
    fork
      run();
    join_none
  endtask

  task wait_clock();
    @(posedge vif.clk_i);
  endtask

  protected task run();
    forever begin
      @(posedge vif.clk_i);
      step();
    end
  endtask

  // Called at each rising edge: sees the values of the cycle that ends, drives the next.
  protected function void step();
    bit                req_s;
    bit                accepted;
    bit                next_gnt;
    bit                next_rvalid;
    cedar_data_t       next_rdata;
    cedar_mem_access_t access;
    int unsigned       latency;
    longint unsigned   due;

    cycle++;
    if (in_reset) begin
      gnt_driven = 1'b0;
      rvalid_driven = 1'b0;
      stray_driven = 1'b0;
      vif.gnt <= 1'b0;
      vif.rvalid <= 1'b0;
      vif.rdata <= cedar_data_t'(rand32());
      return;
    end

    if ($isunknown(vif.req)) begin
      $fatal(1, "cedar_sram_model: cycle %0d: req is unknown", cycle);
    end
    req_s = vif.req;
    if (waiting) begin
      if (!req_s) begin
        $fatal(1, "cedar_sram_model: cycle %0d: req fell before its grant (addr %06h)", cycle,
               wait_addr);
      end
      if (vif.we !== wait_we || vif.addr !== wait_addr || vif.wdata !== wait_wdata) begin
        $fatal(
            1,
            "cedar_sram_model: cycle %0d: request changed while waiting: we %b->%b addr %06h->%06h wdata %08h->%08h",
            cycle, wait_we, vif.we, wait_addr, vif.addr, wait_wdata, vif.wdata);
      end
    end
    if (req_s && ($isunknown(
            vif.we
        ) || $isunknown(
            vif.addr
        ) || (vif.we && $isunknown(
            vif.wdata
        )))) begin
      $fatal(1, "cedar_sram_model: cycle %0d: unknown request field", cycle);
    end
    if (req_s && !waiting) req_first_cycle = cycle;

    // The response driven for this cycle has now been delivered.
    if (rvalid_driven) begin
      void'(resp_data.pop_front());
      void'(resp_due.pop_front());
      outstanding--;
    end

    accepted = req_s && gnt_driven;
    if (accepted) begin
      access.we = vif.we;
      access.addr = vif.addr;
      access.cycle = cycle;
      access.req_cycle = req_first_cycle;
      if (vif.we) begin
        access.data = vif.wdata;
        mem[access.addr] = access.data;
        last_write[access.addr] = access;
        write_log.push_back(access);
        write_count++;
      end else begin
        if (mem.exists(access.addr)) begin
          access.data = mem[access.addr];
        end else begin
          access.data = cedar_data_t'(rand32());
          unwritten_reads++;
        end
        latency = rand_range(rd_lat_min, rd_lat_max);
        due = cycle + longint'(latency);
        if (due <= last_due) due = last_due + 1;
        last_due = due;
        resp_data.push_back(access.data);
        resp_due.push_back(due);
        read_log.push_back(access);
        read_count++;
        outstanding++;
        if (outstanding > max_outstanding_seen) max_outstanding_seen = outstanding;
        if (max_outstanding != 0 && outstanding > max_outstanding) begin
          $fatal(1, "cedar_sram_model: cycle %0d: %0d reads outstanding, limit %0d", cycle,
                 outstanding, max_outstanding);
        end
      end
      if (verbose) begin
        $display("cedar_sram_model: cycle %0d: %s %06h %08h", cycle, access.we ? "wr" : "rd",
                 access.addr, access.data);
      end
      notify(access);
    end else if (req_s) begin
      withheld_cycles++;
    end
    waiting = req_s && !accepted;
    if (waiting) begin
      wait_we = vif.we;
      wait_addr = vif.addr;
      wait_wdata = vif.wdata;
    end

    // Response for the next cycle: the oldest read once its latency has passed.
    next_rvalid  = 1'b0;
    next_rdata   = cedar_data_t'(rand32());
    stray_driven = 1'b0;
    if (resp_due.size() > 0 && resp_due[0] <= cycle + 1) begin
      next_rvalid = 1'b1;
      next_rdata  = resp_data[0];
    end else if (strays_pending > 0 && resp_due.size() == 0) begin
      next_rvalid  = 1'b1;
      stray_driven = 1'b1;
      strays_pending--;
      strays_injected++;
    end
    rvalid_driven = next_rvalid && !stray_driven;
    if (next_rvalid && last_due < cycle + 1) last_due = cycle + 1;

    // Grant for the next cycle, independent of req (a ready-style grant).
    if (withhold_until) begin
      next_gnt = 1'b0;
    end else if (withhold_left > 0) begin
      next_gnt = 1'b0;
      withhold_left--;
    end else if ((rand32() % 100) < grant_pct) begin
      next_gnt = 1'b1;
    end else begin
      next_gnt = 1'b0;
      withhold_left = rand32() % max_withhold;
    end
    gnt_driven = next_gnt;
    vif.gnt <= next_gnt;
    vif.rvalid <= next_rvalid;
    vif.rdata <= next_rdata;
  endfunction

endclass
