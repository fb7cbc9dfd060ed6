// fakeregfile_128x64: simulation model of the ASAP7 1R1W register-file macro, with the
// macro's own port list. Read data is registered on rclk; a same-cycle read of the word
// being written returns the old contents. Unwritten bits, and the output after an rclk edge
// without ren_in, are unknown: X where the simulator has it, random values under Verilator.
module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  localparam int unsigned WORDS = 128;

  logic [63:0] mem[WORDS];
  // One bit per memory bit: set once that bit has been written.
  logic [63:0] written[WORDS];

  function automatic logic [63:0] unknown_word();
`ifdef VERILATOR
    return {$urandom, $urandom};
`else
    return 'x;
`endif
  endfunction

  // Random power-up contents; none of them is ever returned as valid data.
  initial begin
    for (int word = 0; word < WORDS; word++) begin
      mem[word] = {$urandom, $urandom};
      written[word] = '0;
    end
  end

  always @(posedge wclk) begin
    if ($isunknown(wen_in) || (wen_in && $isunknown(waddr_in))) begin
      // An unknown write corrupts the whole array, as the real macro may.
      for (int word = 0; word < WORDS; word++) begin
        written[word] <= '0;
      end
    end else if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
      written[waddr_in] <= written[waddr_in] | wmask_in;
    end
  end

  // Non-blocking assignments on both ports: a read sees the contents before this edge's write.
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && !$isunknown(raddr_in)) begin
      rdata_out <= (mem[raddr_in] & written[raddr_in]) | (unknown_word() & ~written[raddr_in]);
    end else begin
      rdata_out <= unknown_word();
    end
  end

endmodule
