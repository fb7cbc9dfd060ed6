// top_block_checker: hands every block the consumer reads to the scoreboard, with the capture
// count at its exposure, and measures the writer's words per cycle from the SRAM write log.
class top_block_checker extends cedar_block_checker;
  top_scoreboard sb;
  // Per block: cycles from the last write of payload word 0 to the producer-index grant.
  int unsigned span_cycles[$];
  bit [7:0] span_type[$];
  int unsigned next_number;  // blocks taken since the last chip reset
  top_block recent[$];  // the last blocks taken, newest last
  localparam int unsigned RECENT_BLOCKS = 8;

  cedar_sram_model sram;

  function new(top_scoreboard sb, cedar_sram_model sram);
    this.sb   = sb;
    this.sram = sram;
  endfunction

  virtual function void check_block(cedar_block blk);
    top_block wrapped = new(blk, sb.captures, next_number);
    next_number++;
    // When each record reached memory, from the SRAM model's write log.
    for (int index = 0; index < int'(cedar_pkg::RECORDS_PER_BLOCK); index++) begin
      cedar_addr_t addr = blk.address + cedar_addr_t'(cedar_pkg::HEADER_WORDS + 2 * index + 1);
      wrapped.record_cycle[index] = sram.last_write.exists(addr) ? sram.last_write[addr].cycle : 0;
    end
    span_cycles.push_back(int'(blk.exposed_cycle - blk.first_payload.cycle) + 1);
    span_type.push_back(wrapped.block_type());
    recent.push_back(wrapped);
    if (recent.size() > RECENT_BLOCKS) void'(recent.pop_front());
    sb.add_block(wrapped);
  endfunction

  // Words the writer issues per block from its first payload word to the exposure.
  static function int unsigned block_issue_words();
    return cedar_pkg::BLOCK_WORDS + 1;
  endfunction
endclass
