// top_reply: one command as the payload computer sent it and the reply it read back, with the
// capture counts and cycles at the doorbell and at the reply interrupt.
class top_reply;
  bit [31:0] mailbox[cedar_pkg::MAILBOX_WORDS];
  bit [31:0] words[cedar_pkg::REPLY_WORDS];  // reply area as read at the interrupt
  bit [7:0] status;
  int unsigned payload_words;
  longint unsigned ts_doorbell;  // capture count (timestamp of the next capture) at the doorbell
  longint unsigned ts_irq;  // capture count at the reply interrupt
  longint unsigned cycle_doorbell;
  longint unsigned cycle_irq;
  int unsigned producer_doorbell;  // producer index in memory at the doorbell
  int unsigned producer_irq;
  int unsigned consumer_irq;  // consumer index in memory at the interrupt
  int unsigned consumer_read;  // consumer index the chip last read before the interrupt
  int unsigned consumer_read_before;  // the read before that one
  int unsigned frames_before;  // SPI frames seen before the doorbell
  longint unsigned spi_activity_before;  // SPI pin activity counter before the doorbell
  int unsigned xfers_before[$];  // transfers each register slave had seen before the doorbell
  bit aborted;  // a reset came before the reply

  function bit [7:0] opcode();
    return mailbox[0][7:0];
  endfunction

  function longint unsigned reply_ts();
    return {words[2][15:0], words[1]};
  endfunction

  function int unsigned latency();
    return int'(cycle_irq - cycle_doorbell);
  endfunction
endclass
