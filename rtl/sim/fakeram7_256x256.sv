// fakeram7_256x256: simulation model of the ASAP7 one-port 256 x 256 RAM macro, with the
// macro's own port list. With ce_in high a cycle writes wd_in (we_in high) or registers the
// addressed word on rd_out (we_in low). Unwritten bits, and rd_out after a cycle without a
// read, are unknown: X where the simulator has it, random values under Verilator.
module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  localparam int unsigned WORDS = 256;
  localparam int unsigned BITS = 256;

  logic [BITS-1:0] mem    [WORDS];
  // One flag per word: set once the word has been written (the macro has no write mask).
  logic            written[WORDS];

  function automatic logic [BITS-1:0] unknown_word();
    logic [BITS-1:0] word;
`ifdef VERILATOR
    for (int part = 0; part < BITS / 32; part++) begin
      word[part*32+:32] = $urandom;
    end
`else
    word = 'x;
`endif
    return word;
  endfunction

  // Random power-up contents; none of them is ever returned as valid data.
  initial begin
    for (int word = 0; word < WORDS; word++) begin
      mem[word] = unknown_word();
      written[word] = 1'b0;
    end
  end

  always @(posedge clk) begin
    if ($isunknown(ce_in) || (ce_in && $isunknown({we_in, addr_in}))) begin
      // An unknown access corrupts the whole array, as the real macro may.
      for (int word = 0; word < WORDS; word++) begin
        written[word] <= 1'b0;
      end
      rd_out <= unknown_word();
    end else if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
      written[addr_in] <= 1'b1;
      rd_out <= unknown_word();
    end else if (ce_in) begin
      rd_out <= written[addr_in] ? mem[addr_in] : unknown_word();
    end else begin
      rd_out <= unknown_word();
    end
  end

endmodule
