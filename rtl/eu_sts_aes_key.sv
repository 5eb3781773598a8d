// AES-128 key expansion step: the next round key from the current one.
module eu_sts_aes_key
  import eu_pkg::*;
(
    input aes_key_t round_key,
    input logic [7:0] rcon,
    output aes_key_t next_key
);

  typedef logic [31:0] word_t;

  word_t words[4];
  word_t rotated;
  word_t subbed;
  word_t chain[4];

  always_comb begin
    for (int unsigned w = 0; w < 4; w++) begin
      words[w] = round_key[AES_KEY_W-1-32*w-:32];
    end
  end

  // ROTWORD AND SUBWORD
  assign rotated = {words[3][23:0], words[3][31:24]};

  for (genvar b = 0; b < 4; b++) begin : g_sbox
    eu_sts_aes_sbox u_sbox (
        .in (rotated[31-8*b-:8]),
        .out(subbed[31-8*b-:8])
    );
  end

  // WORD CHAIN
  always_comb begin
    chain[0] = words[0] ^ subbed ^ {rcon, 24'h0};
    for (int unsigned w = 1; w < 4; w++) begin
      chain[w] = words[w] ^ chain[w-1];
    end
    for (int unsigned w = 0; w < 4; w++) begin
      next_key[AES_KEY_W-1-32*w-:32] = chain[w];
    end
  end

endmodule
