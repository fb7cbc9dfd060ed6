// top_channel_model: one channel of the C datapath model; the scoreboard gives it each sample
// with the active set the switching rule selects for that sample.
class top_channel_model;
  int channel;
  int unsigned long_pulse_limit;

  function new(int channel, int unsigned long_pulse_limit);
    this.channel = channel;
    this.long_pulse_limit = long_pulse_limit;
  endfunction

  function void reset();
    dpi_dp_init(channel);
  endfunction

  // Returns 1 when the sample emits a record.
  function bit step(bit [31:0] k1, bit [31:0] k2, bit [31:0] threshold, bit [31:0] cfg_word,
                    bit [cedar_pkg::SAMPLE_W-1:0] code, longint unsigned ts, bit running,
                    output bit [31:0] word0, output bit [31:0] word1);
    int d;
    int y1;
    int y2;
    int rec_valid;
    int rec_w0;
    int rec_w1;
    dpi_dp_step(channel, int'(k1), int'(k2), int'(threshold), int'(cfg_word),
                int'(long_pulse_limit), int'(code), longint'(ts), int'(running), d, y1, y2,
                rec_valid, rec_w0, rec_w1);
    word0 = rec_w0;
    word1 = rec_w1;
    return rec_valid != 0;
  endfunction
endclass
