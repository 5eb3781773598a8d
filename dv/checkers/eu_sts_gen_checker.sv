// Handshake, zeroize and key-read invariants of eu_sts_gen.
module eu_sts_gen_checker
  import eu_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic zeroize,

    // KEY RANGE
    input logic      key_sel,
    input apb_data_t key_rdata,
    input logic      key_valid,

    // USERS
    input logic tx_start,
    input logic tx_stop,
    input logic tx_ready,
    input logic tx_valid,
    input logic tx_pol,
    input logic rx_start,
    input logic rx_stop,
    input logic rx_ready,
    input logic rx_valid,
    input logic rx_pol,

    // INTERNAL STATE
    input aes_key_t         key,
    input logic       [3:0] key_written,
    input aes_block_t       counter,
    input aes_block_t       aes_state,
    input aes_key_t         aes_round_key,
    input logic       [3:0] aes_round,
    input aes_block_t       cur_block,
    input aes_block_t       next_block,
    input logic             cur_full,
    input logic             next_full,
    input logic       [6:0] bit_idx,
    input logic             active,
    input logic             owner_rx
);

  default clocking cb @(posedge clk);
  endclocking

  logic state_clear;

  assign state_clear = key == '0 && key_written == '0 && counter == '0 && aes_state == '0 &&
      aes_round_key == '0 && aes_round == '0 && cur_block == '0 && next_block == '0 && !cur_full &&
      !next_full && bit_idx == '0 && !active && !owner_rx;

  // WIPE
  a_reset_clears :
  assert property (!rst_n |=> state_clear && !key_valid && !tx_valid && !rx_valid);
  a_zeroize_clears :
  assert property (rst_n && zeroize |=> state_clear && !key_valid && !tx_valid && !rx_valid);

  // KEY READS
  a_key_rdata_zero :
  assert property (key_rdata == '0);
  a_key_read_zero :
  assert property (key_sel |-> key_rdata == '0);

  // FRAMES
  logic tx_frame;
  logic rx_frame;

  always_ff @(posedge clk) begin
    if (!rst_n || zeroize) begin
      tx_frame <= 1'b0;
      rx_frame <= 1'b0;
    end else if (rx_start) begin
      tx_frame <= 1'b0;
      rx_frame <= 1'b1;
    end else if (tx_start) begin
      tx_frame <= 1'b1;
      rx_frame <= 1'b0;
    end else begin
      tx_frame <= tx_frame && !tx_stop;
      rx_frame <= rx_frame && !rx_stop;
    end
  end

  a_tx_valid_in_frame :
  assert property (disable iff (!rst_n) tx_valid |-> tx_frame);
  a_rx_valid_in_frame :
  assert property (disable iff (!rst_n) rx_valid |-> rx_frame);
  a_one_user :
  assert property (disable iff (!rst_n) !(tx_valid && rx_valid));
  a_tx_pol_quiet :
  assert property (disable iff (!rst_n) !tx_valid |-> !tx_pol);
  a_rx_pol_quiet :
  assert property (disable iff (!rst_n) !rx_valid |-> !rx_pol);

  // HANDSHAKE
  a_tx_start_not_stop :
  assert property (disable iff (!rst_n) !(tx_start && tx_stop));
  a_rx_start_not_stop :
  assert property (disable iff (!rst_n) !(rx_start && rx_stop));
  a_tx_ready_needs_valid :
  assert property (disable iff (!rst_n) tx_ready |-> tx_valid);
  a_rx_ready_needs_valid :
  assert property (disable iff (!rst_n) rx_ready |-> rx_valid);
  a_tx_hold :
  assert property (disable iff (!rst_n)
      tx_valid && !tx_ready && !tx_stop && !tx_start && !rx_start && !zeroize |=>
      tx_valid && $stable(
      tx_pol
  ));
  a_rx_hold :
  assert property (disable iff (!rst_n)
      rx_valid && !rx_ready && !rx_stop && !rx_start && !tx_start && !zeroize |=>
      rx_valid && $stable(
      rx_pol
  ));
  a_stop_empties :
  assert property (disable iff (!rst_n)
      (tx_stop && tx_frame || rx_stop && rx_frame) && !tx_start && !rx_start |=>
      !tx_valid && !rx_valid);

  // COVER POINTS
  c_zeroize_active :
  cover property (@(posedge clk) disable iff (!rst_n) zeroize && active);

endmodule

bind eu_sts_gen eu_sts_gen_checker u_sts_gen_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .zeroize      (csr.zeroize),
    .key_sel      (key_bus.sel),
    .key_rdata    (key_bus.rdata),
    .key_valid    (csr.key_valid),
    .tx_start     (tx.start),
    .tx_stop      (tx.stop),
    .tx_ready     (tx.ready),
    .tx_valid     (tx.valid),
    .tx_pol       (tx.pol),
    .rx_start     (rx.start),
    .rx_stop      (rx.stop),
    .rx_ready     (rx.ready),
    .rx_valid     (rx.valid),
    .rx_pol       (rx.pol),
    .key          (key),
    .key_written  (key_written),
    .counter      (counter),
    .aes_state    (u_aes.state),
    .aes_round_key(u_aes.round_key),
    .aes_round    (u_aes.round),
    .cur_block    (cur_block),
    .next_block   (next_block),
    .cur_full     (cur_full),
    .next_full    (next_full),
    .bit_idx      (bit_idx),
    .active       (active),
    .owner_rx     (owner_rx)
);
