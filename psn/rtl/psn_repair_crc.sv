// One 32-bit word of the image CRC-32 (IEEE 802.3, reflected, bytes least significant first)
module psn_repair_crc
  import psn_pkg::*;
(
    input  logic [WORD_BITS-1:0] i_crc,
    input  logic [WORD_BITS-1:0] i_word,
    output logic [WORD_BITS-1:0] o_crc
);

  localparam logic [WORD_BITS-1:0] POLY = 32'hEDB8_8320;
  localparam int unsigned IN_BITS = 2 * WORD_BITS;

  // Row i lists the bits of {word, crc} that feed CRC bit i. A reflected CRC over the bytes of a
  // word, least significant byte first, takes the word's bits from bit 0 up.
  function automatic logic [WORD_BITS-1:0][IN_BITS-1:0] crc_matrix();
    logic [WORD_BITS-1:0][IN_BITS-1:0] matrix;
    logic [WORD_BITS-1:0] crc;
    logic [WORD_BITS-1:0] word;
    matrix = '0;
    for (int in = 0; in < IN_BITS; in++) begin
      {word, crc} = IN_BITS'(1) << in;
      for (int bit_idx = 0; bit_idx < WORD_BITS; bit_idx++) begin
        crc = (crc >> 1) ^ ((crc[0] ^ word[bit_idx]) ? POLY : '0);
      end
      for (int out = 0; out < WORD_BITS; out++) begin
        matrix[out][in] = crc[out];
      end
    end
    return matrix;
  endfunction

  localparam logic [WORD_BITS-1:0][IN_BITS-1:0] MATRIX = crc_matrix();

  always_comb begin
    for (int out = 0; out < WORD_BITS; out++) begin
      o_crc[out] = ^(MATRIX[out] &{i_word, i_crc});
    end
  end

endmodule
