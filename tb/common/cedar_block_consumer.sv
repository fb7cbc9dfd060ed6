// cedar_block_consumer: the payload computer's side of the block ring. At each producer-index
// write it checks that the exposed block is complete (every word written since its slot was
// released) and hands it to a checker; after a random delay it checks that nothing wrote the
// block meanwhile and releases the slot by writing the consumer index through the backdoor.

// One exposed block as read from memory at its exposure.
class cedar_block;
  int unsigned block_number;  // P of the block (producer index written minus one)
  cedar_addr_t address;  // first word of the ring slot
  cedar_data_t words[cedar_pkg::BLOCK_WORDS];
  longint unsigned exposed_cycle;  // grant cycle of the producer-index write
  cedar_mem_access_t first_payload;  // the last write of payload word 0 (block word 8)
  cedar_mem_access_t header;  // the last write of header word 0
endclass

// A bench derives from this class to compare each block against the block model.
virtual class cedar_block_checker;
  pure virtual function void check_block(cedar_block blk);
endclass

class cedar_block_consumer;

  // ---- knobs ----
  int unsigned delay_min;  // cycles from exposure to the consumer-index write
  int unsigned delay_max;
  bit hold;  // while set no slot is released (ring-full tests)
  bit verbose;

  // ---- state and statistics ----
  int unsigned exposed;  // blocks exposed (last producer index seen)
  int unsigned consumed;  // blocks released (consumer index written)
  longint unsigned consumer_reads[$];  // grant cycles of reads of the consumer index
  cedar_block blocks[$];  // every checked block, when no checker is set
  cedar_block_checker block_check;

  protected cedar_sram_model sram;
  protected cedar_addr_t ctrl_base;
  protected cedar_addr_t ring_base;
  protected int unsigned ring_blocks;
  protected longint unsigned released_cycle[];
  protected cedar_block release_queue[$];
  protected longint unsigned release_due[$];
  protected mailbox #(cedar_mem_access_t) producer_mbx;
  protected mailbox #(cedar_mem_access_t) consumer_mbx;
  protected longint unsigned reset_cycle;
  protected cedar_rng_pkg::cedar_rng rng;

  function new(cedar_sram_model sram_model, cedar_addr_t ctrl_base_addr,
               cedar_addr_t ring_base_addr, int unsigned ring_slots, int unsigned seed);
    sram = sram_model;
    ctrl_base = cedar_addr_clean(ctrl_base_addr);
    ring_base = cedar_addr_clean(ring_base_addr);
    ring_blocks = ring_slots;
    delay_min = 0;
    delay_max = 64;
    hold = 1'b0;
    verbose = 1'b0;
    block_check = null;
    rng = new(64'hD1B5_4A32_D192_ED03 ^ {32'h0, seed});
    released_cycle = new[ring_blocks];
    producer_mbx = sram.watch(ctrl_base + cedar_pkg::PRODUCER_OFFSET);
    consumer_mbx = sram.watch(ctrl_base + cedar_pkg::CONSUMER_OFFSET);
    reset();
  endfunction

  function int unsigned rand32();
    return rng.next32();
  endfunction

  // Payload computer restarts with the chip: indices 0, every slot free, nothing pending.
  function void reset();
    reset_cycle = sram.cycle;
    exposed = 0;
    consumed = 0;
    release_queue.delete();
    release_due.delete();
    foreach (released_cycle[slot]) released_cycle[slot] = sram.cycle;
    sram.write_word(ctrl_base + cedar_pkg::CONSUMER_OFFSET, '0);
  endfunction

  function cedar_addr_t slot_address(int unsigned block_number);
    return ring_base + cedar_addr_t'(cedar_pkg::BLOCK_WORDS * (block_number % ring_blocks));
  endfunction

  // Ring words written since their slot was released that belong to no exposed block: a
  // partial block. After a flush this must be zero.
  function int unsigned unexposed_words();
    int unsigned count = 0;
    for (int unsigned slot = 0; slot < ring_blocks; slot++) begin
      bit slot_exposed = 1'b0;
      for (int unsigned block_number = consumed; block_number != exposed; block_number++) begin
        if (block_number % ring_blocks == slot) slot_exposed = 1'b1;
      end
      if (slot_exposed) continue;
      for (int unsigned word = 0; word < cedar_pkg::BLOCK_WORDS; word++) begin
        cedar_addr_t addr = ring_base + cedar_addr_t'(cedar_pkg::BLOCK_WORDS * slot + word);
        if (sram.last_write.exists(
                addr
            ) && sram.last_write[addr].cycle > released_cycle[slot]) begin
          count++;
        end
      end
    end
    return count;
  endfunction

  // Blocks exposed and not yet released: nothing wrote them after their exposure. Called at
  // the end of a test.
  function void final_check();
    foreach (release_queue[index]) begin
      cedar_block blk = release_queue[index];
      for (int unsigned word = 0; word < cedar_pkg::BLOCK_WORDS; word++) begin
        cedar_addr_t addr = blk.address + cedar_addr_t'(word);
        if (sram.last_write[addr].cycle > blk.exposed_cycle || sram.read_word(
                addr
            ) != blk.words[word]) begin
          $fatal(1,
                 "cedar_block_consumer: word %06h of exposed block %0d written after its exposure",
                 addr, blk.block_number);
        end
      end
    end
  endfunction

  task start();
    fork
      watch_producer();
      watch_consumer_reads();
      release_slots();
    join_none
  endtask

  protected task watch_consumer_reads();
    cedar_mem_access_t access;
    forever begin
      consumer_mbx.get(access);
      if (!access.we) consumer_reads.push_back(access.cycle);
    end
  endtask

  protected task watch_producer();
    cedar_mem_access_t access;
    forever begin
      producer_mbx.get(access);
      if (access.we) expose(access);
    end
  endtask

  protected function void expose(cedar_mem_access_t access);
    cedar_block  blk;
    int unsigned slot;
    int unsigned missing;
    cedar_addr_t first_missing;
    int unsigned delay;
    // A write granted before the last reset belongs to the previous run.
    if (access.cycle <= reset_cycle) return;
    if (access.data != cedar_data_t'(exposed + 1)) begin
      $fatal(1, "cedar_block_consumer: cycle %0d: producer index %0d written, expected %0d",
             access.cycle, access.data, exposed + 1);
    end
    if (exposed - consumed >= ring_blocks) begin
      $fatal(1,
             "cedar_block_consumer: cycle %0d: block %0d exposed with the ring full (%0d consumed)",
             access.cycle, exposed, consumed);
    end
    blk = new();
    blk.block_number = exposed;
    blk.address = slot_address(exposed);
    blk.exposed_cycle = access.cycle;
    slot = exposed % ring_blocks;
    missing = 0;
    first_missing = '0;
    for (int unsigned word = 0; word < cedar_pkg::BLOCK_WORDS; word++) begin
      cedar_addr_t addr = blk.address + cedar_addr_t'(word);
      if (!sram.last_write.exists(
              addr
          ) || sram.last_write[addr].cycle <= released_cycle[slot] ||
              sram.last_write[addr].cycle > access.cycle) begin
        if (missing == 0) first_missing = addr;
        missing++;
      end
      blk.words[word] = sram.read_word(addr);
    end
    if (missing != 0) begin
      $fatal(
          1,
          "cedar_block_consumer: cycle %0d: block %0d exposed with %0d words not written since its slot was released (first %06h)",
          access.cycle, exposed, missing, first_missing);
    end
    blk.first_payload = sram.last_write[blk.address+cedar_addr_t'(cedar_pkg::HEADER_WORDS)];
    blk.header = sram.last_write[blk.address];
    if (verbose) begin
      $display("cedar_block_consumer: cycle %0d: block %0d exposed at %06h", access.cycle, exposed,
               blk.address);
    end
    exposed++;
    if (block_check != null) block_check.check_block(blk);
    else blocks.push_back(blk);
    release_queue.push_back(blk);
    delay = delay_min + rand32() % (delay_max - delay_min + 1);
    release_due.push_back(access.cycle + longint'(delay));
  endfunction

  protected task release_slots();
    forever begin
      sram.wait_clock();
      if (release_queue.size() > 0 && !hold && release_due[0] <= sram.cycle) begin
        release_one();
      end
    end
  endtask

  // The slot is released only if no write reached the block after its exposure.
  protected function void release_one();
    cedar_block  blk = release_queue.pop_front();
    int unsigned slot = blk.block_number % ring_blocks;
    void'(release_due.pop_front());
    for (int unsigned word = 0; word < cedar_pkg::BLOCK_WORDS; word++) begin
      cedar_addr_t addr = blk.address + cedar_addr_t'(word);
      if (sram.last_write[addr].cycle > blk.exposed_cycle) begin
        $fatal(
            1,
            "cedar_block_consumer: cycle %0d: word %06h of exposed block %0d written at cycle %0d, after its exposure at %0d",
            sram.cycle, addr, blk.block_number, sram.last_write[addr].cycle, blk.exposed_cycle);
      end
      if (sram.read_word(addr) != blk.words[word]) begin
        $fatal(1, "cedar_block_consumer: word %06h of exposed block %0d changed", addr,
               blk.block_number);
      end
    end
    consumed++;
    released_cycle[slot] = sram.cycle;
    sram.write_word(ctrl_base + cedar_pkg::CONSUMER_OFFSET, cedar_data_t'(consumed));
    if (verbose) begin
      $display("cedar_block_consumer: cycle %0d: block %0d released", sram.cycle, blk.block_number);
    end
  endfunction

endclass
