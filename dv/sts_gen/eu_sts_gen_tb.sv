// Flat-port wrapper of the STS generator for its unit testbench.
module eu_sts_gen_tb
  import eu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CSR
    input  logic       zeroize,
    input  aes_block_t sts_ctr,
    output logic       key_valid,

    // KEY RANGE
    input  logic                        key_sel,
    input  logic                        key_write,
    input  logic      [REG_RANGE_W-1:0] key_offset,
    input  apb_data_t                   key_wdata,
    input  logic      [ APB_STRB_W-1:0] key_strb,
    input  logic                        key_secure,
    input  logic                        key_locked,
    output logic                        key_ready,
    output logic                        key_err,
    output apb_data_t                   key_rdata,

    // USERS
    input  logic tx_start,
    input  logic tx_stop,
    input  logic tx_ready,
    output logic tx_valid,
    output logic tx_pol,
    input  logic rx_start,
    input  logic rx_stop,
    input  logic rx_ready,
    output logic rx_valid,
    output logic rx_pol,

    // STATE, read through the hierarchy
    output aes_key_t         state_key,
    output logic       [3:0] state_key_written,
    output aes_block_t       state_counter,
    output aes_block_t       state_aes,
    output aes_key_t         state_round_key,
    output logic       [3:0] state_round,
    output aes_block_t       state_cur,
    output aes_block_t       state_next,
    output logic       [6:0] state_bit_idx,
    output logic       [3:0] state_flags
);

  eu_csr_if csr ();
  eu_reg_bus_if key_bus ();
  eu_sts_if tx ();
  eu_sts_if rx ();

  assign csr.zeroize = zeroize;
  assign csr.sts_ctr = sts_ctr;
  assign key_valid = csr.key_valid;

  assign key_bus.sel = key_sel;
  assign key_bus.write = key_write;
  assign key_bus.offset = key_offset;
  assign key_bus.wdata = key_wdata;
  assign key_bus.strb = key_strb;
  assign key_bus.secure = key_secure;
  assign key_bus.locked = key_locked;
  assign key_ready = key_bus.ready;
  assign key_err = key_bus.err;
  assign key_rdata = key_bus.rdata;

  assign tx.start = tx_start;
  assign tx.stop = tx_stop;
  assign tx.ready = tx_ready;
  assign tx_valid = tx.valid;
  assign tx_pol = tx.pol;
  assign rx.start = rx_start;
  assign rx.stop = rx_stop;
  assign rx.ready = rx_ready;
  assign rx_valid = rx.valid;
  assign rx_pol = rx.pol;

  eu_sts_gen u_gen (
      .clk    (clk),
      .rst_n  (rst_n),
      .csr    (csr.gen),
      .key_bus(key_bus.unit),
      .tx     (tx.gen),
      .rx     (rx.gen)
  );

  assign state_key = u_gen.key;
  assign state_key_written = u_gen.key_written;
  assign state_counter = u_gen.counter;
  assign state_aes = u_gen.u_aes.state;
  assign state_round_key = u_gen.u_aes.round_key;
  assign state_round = u_gen.u_aes.round;
  assign state_cur = u_gen.cur_block;
  assign state_next = u_gen.next_block;
  assign state_bit_idx = u_gen.bit_idx;
  assign state_flags = {u_gen.cur_full, u_gen.next_full, u_gen.active, u_gen.owner_rx};

endmodule
