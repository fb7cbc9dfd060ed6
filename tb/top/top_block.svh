// top_block: one exposed block as the payload computer read it, with the capture count at
// the moment it was seen, and the header fields the scoreboard needs.
class top_block;
  cedar_block raw;
  longint unsigned seen_ts;
  int unsigned number;  // block number P: blocks the consumer took before it since reset
  longint unsigned record_cycle[cedar_pkg::RECORDS_PER_BLOCK];  // grant cycle of word 1

  function new(cedar_block raw, longint unsigned seen_ts, int unsigned number);
    this.raw = raw;
    this.seen_ts = seen_ts;
    this.number = number;
  endfunction

  function bit [31:0] word(int unsigned index);
    return raw.words[index];
  endfunction

  function int unsigned seq_number();
    return number;
  endfunction

  function bit [7:0] block_type();
    return raw.words[cedar_pkg::HDR_MAGIC][7:0];
  endfunction

  function int unsigned count();
    return raw.words[cedar_pkg::HDR_COUNT];
  endfunction

  function bit [31:0] flags();
    return raw.words[cedar_pkg::HDR_FLAGS];
  endfunction

  function longint unsigned header_ts();
    return {raw.words[cedar_pkg::HDR_TS_HIGH][15:0], raw.words[cedar_pkg::HDR_TS_LOW]};
  endfunction

  // Full 48-bit timestamp of record index, formed as the specification tells a consumer to.
  function longint unsigned record_ts(int unsigned index);
    longint unsigned th = header_ts();
    bit [31:0] delta = raw.words[cedar_pkg::HEADER_WORDS+2*index+1] - th[31:0];
    return (th + longint'(int'(delta))) & 64'hFFFF_FFFF_FFFF;
  endfunction

  function bit [31:0] record_word(int unsigned index, int unsigned half);
    return raw.words[cedar_pkg::HEADER_WORDS+2*index+half];
  endfunction
endclass
