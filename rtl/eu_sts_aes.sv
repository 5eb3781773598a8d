// Iterative AES-128 encryption, one round a cycle with the round key expanded alongside.
module eu_sts_aes
  import eu_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       wipe,   // clear the state and round key
    input  logic       abort,  // drop the block in progress
    input  logic       load,   // begin a block
    input  aes_block_t block,
    input  aes_key_t   key,
    output logic       busy,
    output logic       done,   // result holds the ciphertext in this cycle
    output aes_block_t result
);

  localparam int unsigned ROUNDS = 10;
  localparam int unsigned ROUND_W = 4;

  typedef logic [ROUND_W-1:0] round_t;

  round_t           round;  // round computed in this cycle, 0 when idle
  aes_block_t       state;
  aes_key_t         round_key;
  aes_key_t         next_key;
  logic       [7:0] rcon;

  always_comb begin
    case (round)
      round_t'(1): rcon = 8'h01;
      round_t'(2): rcon = 8'h02;
      round_t'(3): rcon = 8'h04;
      round_t'(4): rcon = 8'h08;
      round_t'(5): rcon = 8'h10;
      round_t'(6): rcon = 8'h20;
      round_t'(7): rcon = 8'h40;
      round_t'(8): rcon = 8'h80;
      round_t'(9): rcon = 8'h1b;
      round_t'(10): rcon = 8'h36;
      default: rcon = 8'h00;
    endcase
  end

  // ROUND LOGIC
  eu_sts_aes_key u_key (
      .round_key(round_key),
      .rcon     (rcon),
      .next_key (next_key)
  );

  eu_sts_aes_round u_round (
      .state    (state),
      .round_key(next_key),
      .last     (done),
      .result   (result)
  );

  // STATE
  always_ff @(posedge clk) begin
    if (!rst_n || wipe) begin
      round     <= '0;
      state     <= '0;
      round_key <= '0;
    end else if (abort) begin
      round <= '0;
    end else if (load) begin
      round     <= round_t'(1);
      state     <= block ^ key;
      round_key <= key;
    end else if (busy) begin
      round     <= done ? '0 : round + round_t'(1);
      state     <= result;
      round_key <= next_key;
    end
  end

  assign busy = round != '0;
  assign done = round == round_t'(ROUNDS);

endmodule
