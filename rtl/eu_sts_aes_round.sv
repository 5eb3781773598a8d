// One AES-128 encryption round on a 16-byte state, byte 0 in bits 127:120.
module eu_sts_aes_round
  import eu_pkg::*;
(
    input  aes_block_t state,
    input  aes_block_t round_key,
    input  logic       last,       // final round, no MixColumns
    output aes_block_t result
);

  typedef logic [7:0] byte_t;

  function automatic byte_t xtime(byte_t value);
    return {value[6:0], 1'b0} ^ (value[7] ? 8'h1b : 8'h00);
  endfunction

  // SUBBYTES
  byte_t subbed[16];

  for (genvar b = 0; b < 16; b++) begin : g_sbox
    eu_sts_aes_sbox u_sbox (
        .in (state[AES_BLOCK_W-1-8*b-:8]),
        .out(subbed[b])
    );
  end

  // SHIFTROWS AND MIXCOLUMNS
  // Byte b sits in row b % 4 and column b / 4.
  byte_t shifted[16];
  byte_t mixed  [16];

  always_comb begin
    for (int unsigned row = 0; row < 4; row++) begin
      for (int unsigned col = 0; col < 4; col++) begin
        shifted[row+4*col] = subbed[row+4*((col+row)%4)];
      end
    end

    for (int unsigned col = 0; col < 4; col++) begin
      for (int unsigned row = 0; row < 4; row++) begin
        mixed[row+4*col] = xtime(shifted[row+4*col]) ^ xtime(shifted[(row+1)%4+4*col]) ^
            shifted[(row+1)%4+4*col] ^ shifted[(row+2)%4+4*col] ^ shifted[(row+3)%4+4*col];
      end
    end
  end

  // ADDROUNDKEY
  always_comb begin
    for (int unsigned b = 0; b < 16; b++) begin
      result[AES_BLOCK_W-1-8*b-:8] = (last ? shifted[b] : mixed[b]) ^
          round_key[AES_BLOCK_W-1-8*b-:8];
    end
  end

endmodule
