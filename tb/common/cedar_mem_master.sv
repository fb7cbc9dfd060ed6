// cedar_mem_master: a random memory master obeying the port protocol, for arbiter tests. It
// writes and reads a region it alone writes and reads a region preset by backdoor, keeps its
// own image of both, and checks every response it receives against that image, in order.

class cedar_mem_master;

  // ---- knobs ----
  bit enable;  // issue new requests
  int unsigned req_pct;  // chance per free cycle of a new request
  int unsigned write_pct;  // chance that a new request is a write
  int unsigned max_pending_reads;  // own read pipelining limit; 0: none

  // ---- statistics ----
  string name;
  int unsigned writes_accepted;
  int unsigned reads_accepted;
  int unsigned responses_checked;
  longint unsigned accept_cycles[$];

  protected virtual cedar_mem_if vif;
  protected cedar_sram_model sram;
  protected cedar_addr_t own_base;
  protected int unsigned own_words;
  protected cedar_addr_t preset_base;
  protected int unsigned preset_words;
  protected cedar_data_t image[cedar_addr_t];
  protected cedar_data_t expected[$];
  protected cedar_addr_t expected_addr[$];
  protected bit req_q;
  protected bit we_q;
  protected cedar_addr_t addr_q;
  protected cedar_data_t wdata_q;
  protected bit in_reset;
  protected longint unsigned cycle;
  protected cedar_rng_pkg::cedar_rng rng;

  function new(string master_name, virtual cedar_mem_if mem_vif, cedar_sram_model sram_model,
               int unsigned seed);
    name = master_name;
    vif = mem_vif;
    sram = sram_model;
    enable = 1'b0;
    req_pct = 50;
    write_pct = 50;
    max_pending_reads = 0;
    writes_accepted = 0;
    reads_accepted = 0;
    responses_checked = 0;
    own_words = 0;
    preset_words = 0;
    req_q = 1'b0;
    in_reset = 1'b0;
    cycle = 0;
    rng = new(64'hA076_1D64_78BD_642F ^ {32'h0, seed});
  endfunction

  function int unsigned rand32();
    return rng.next32();
  endfunction

  // Region written and read by this master only, and a region it only reads. Both get random
  // contents through the backdoor.
  function void set_regions(cedar_addr_t own_region, int unsigned own_size,
                            cedar_addr_t preset_region, int unsigned preset_size);
    own_base = cedar_addr_clean(own_region);
    own_words = own_size;
    preset_base = cedar_addr_clean(preset_region);
    preset_words = preset_size;
    for (int unsigned index = 0; index < own_words; index++) begin
      image[own_base+cedar_addr_t'(index)] = rand32();
      sram.write_word(own_base + cedar_addr_t'(index), image[own_base+cedar_addr_t'(index)]);
    end
    for (int unsigned index = 0; index < preset_words; index++) begin
      image[preset_base+cedar_addr_t'(index)] = rand32();
      sram.write_word(preset_base + cedar_addr_t'(index), image[preset_base+cedar_addr_t'(index)]);
    end
  endfunction

  function int unsigned pending_reads();
    return expected.size();
  endfunction

  function bit idle();
    return !req_q && expected.size() == 0;
  endfunction

  // Reset of the design: the request vanishes and answers still due are lost.
  function void set_reset(bit active);
    in_reset = active;
    if (active) begin
      req_q = 1'b0;
      expected.delete();
      expected_addr.delete();
    end
  endfunction

  task start();
    vif.req <= 1'b0;
    vif.we <= 1'b0;
    vif.addr <= '0;
    vif.wdata <= '0;
    fork
      run();
    join_none
  endtask

  protected task run();
    forever begin
      @(posedge vif.clk_i);
      step();
    end
  endtask

  protected function void step();
    cedar_data_t want;
    cedar_addr_t want_addr;
    cycle++;
    if (in_reset) begin
      vif.req <= 1'b0;
      return;
    end
    if ($isunknown(vif.gnt) || $isunknown(vif.rvalid)) begin
      $fatal(1, "%s: cycle %0d: gnt or rvalid unknown", name, cycle);
    end
    if (vif.gnt && !req_q) begin
      $fatal(1, "%s: cycle %0d: gnt without a request", name, cycle);
    end
    if (vif.rvalid) begin
      if (expected.size() == 0) begin
        $fatal(1, "%s: cycle %0d: rvalid with no read outstanding (rdata %08h)", name, cycle,
               vif.rdata);
      end
      want = expected.pop_front();
      want_addr = expected_addr.pop_front();
      if (vif.rdata !== want) begin
        $fatal(1, "%s: cycle %0d: read of %06h returned %08h, expected %08h", name, cycle,
               want_addr, vif.rdata, want);
      end
      responses_checked++;
    end
    if (req_q && vif.gnt) begin
      accept_cycles.push_back(cycle);
      if (we_q) begin
        image[addr_q] = wdata_q;
        writes_accepted++;
      end else begin
        expected.push_back(image[addr_q]);
        expected_addr.push_back(addr_q);
        reads_accepted++;
      end
      req_q = 1'b0;
    end
    if (!req_q && enable && (rand32() % 100) < req_pct) begin
      we_q = (rand32() % 100) < write_pct;
      if (we_q || preset_words == 0 || rand32() [0]) begin
        addr_q = own_base + cedar_addr_t'(rand32() % own_words);
      end else begin
        addr_q = preset_base + cedar_addr_t'(rand32() % preset_words);
      end
      if (!we_q && max_pending_reads != 0 && expected.size() >= max_pending_reads) begin
        we_q   = 1'b1;
        addr_q = own_base + cedar_addr_t'(rand32() % own_words);
      end
      wdata_q = rand32();
      req_q   = 1'b1;
    end
    vif.req <= req_q;
    vif.we <= we_q;
    vif.addr <= addr_q;
    vif.wdata <= wdata_q;
  endfunction

endclass
