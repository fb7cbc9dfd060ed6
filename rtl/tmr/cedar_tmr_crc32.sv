// cedar_tmr_crc32: CRC-32 (zlib, reflected polynomial) of one 32-bit word taken least
// significant byte first, bit 0 first. The loop unrolls into an XOR network of at most 64
// inputs per output bit.
module cedar_tmr_crc32 (
    input  logic [31:0] crc_i,
    input  logic [31:0] word_i,
    output logic [31:0] crc_o
);

  function automatic logic [31:0] crc32_next(input logic [31:0] crc, input logic [31:0] word);
    logic [31:0] state;
    state = crc;
    for (int bit_index = 0; bit_index < 32; bit_index++) begin
      state = (state >> 1) ^ ({32{state[0] ^ word[bit_index]}} & cedar_pkg::CRC_POLY_REFLECTED);
    end
    return state;
  endfunction

  assign crc_o = crc32_next(crc_i, word_i);

  // zlib's CRC-32 of four zero bytes is 0x2144DF1C: the network must reproduce it.
  localparam logic [31:0] ZERO_WORD_CRC = 32'h2144_DF1C;
  if ((crc32_next(
          cedar_pkg::CRC_INIT, 32'h0
      ) ^ cedar_pkg::CRC_XOR_OUT) != ZERO_WORD_CRC) begin : gen_crc_check
    $error("cedar_tmr_crc32: CRC of a zero word differs from zlib's");
  end

endmodule
