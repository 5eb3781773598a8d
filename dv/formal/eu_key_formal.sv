// Formal harness of the STS key path: the register block with the STS generator behind it.
module eu_key_formal
  import eu_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [APB_STRB_W-1:0] pstrb,
    input logic [           2:0] pprot,
    input logic                  tx_start,
    input logic                  tx_stop,
    input logic                  tx_ready,
    input logic                  rx_start,
    input logic                  rx_stop,
    input logic                  rx_ready
);

  logic [APB_DATA_W-1:0] prdata;
  logic                  pready;
  logic                  pslverr;
  logic                  irq;

  // Unit status, answers and the other ranges are free in every cycle.
  eu_csr_if csr ();
  eu_tap_rd_if tap_rd ();
  eu_sts_rd_if sts_rd ();
  eu_reg_bus_if loop_bus ();
  eu_reg_bus_if sts_bus ();
  eu_reg_bus_if relay_bus ();
  eu_reg_bus_if key_bus ();
  eu_reg_bus_if round_bus ();
  eu_reg_bus_if fifo_bus ();
  eu_round_if round ();
  eu_sts_if tx ();
  eu_sts_if rx ();

  assign tx.start = tx_start;
  assign tx.stop  = tx_stop;
  assign tx.ready = tx_ready && tx.valid;
  assign rx.start = rx_start;
  assign rx.stop  = rx_stop;
  assign rx.ready = rx_ready && rx.valid;

  eu_regs u_regs (
      .clk      (clk),
      .rst_n    (rst_n),
      .psel     (psel),
      .penable  (penable),
      .pwrite   (pwrite),
      .paddr    (paddr),
      .pwdata   (pwdata),
      .pstrb    (pstrb),
      .pprot    (pprot),
      .prdata   (prdata),
      .pready   (pready),
      .pslverr  (pslverr),
      .irq      (irq),
      .csr      (csr),
      .tap_rd   (tap_rd),
      .sts_rd   (sts_rd),
      .loop_bus (loop_bus),
      .sts_bus  (sts_bus),
      .relay_bus(relay_bus),
      .key_bus  (key_bus),
      .round_bus(round_bus),
      .fifo_bus (fifo_bus),
      .round    (round)
  );

  eu_sts_gen u_gen (
      .clk    (clk),
      .rst_n  (rst_n),
      .csr    (csr),
      .key_bus(key_bus),
      .tx     (tx),
      .rx     (rx)
  );

  // RESET FIRST
  logic initialized = 1'b0;

  always_ff @(posedge clk) initialized <= 1'b1;

  always_comb begin
    if (!initialized) assume (!rst_n);
  end

  // ZEROIZE WRITES
  // A CTRL write that completes with bit 3 in a strobed lane
  logic zeroize_write;
  logic [1:0] zeroize_age;

  assign zeroize_write = psel && penable && pready && !pslverr && pwrite && paddr == 16'h0004 &&
      pstrb[0] && pwdata[3];

  always_ff @(posedge clk) begin
    if (!rst_n) zeroize_age <= '0;
    else if (zeroize_write) zeroize_age <= 2'd1;
    else if (zeroize_age != '0) zeroize_age <= zeroize_age + 1'b1;
  end

  // INDUCTION LEMMAS
  always_ff @(posedge clk) begin
    if (initialized && rst_n) begin
      if (zeroize_age == 2'd1) assert (csr.zeroize);
    end
  end

  // PROPERTIES
  logic key_range;

  assign key_range = paddr >= 16'h0500 && paddr <= 16'h05FF;

  always_ff @(posedge clk) begin
    if (initialized && rst_n) begin
      // Key reads return zero
      if (psel && penable && !pwrite && key_range) assert (prdata == '0);

      // ZEROIZE clears the key, its valid flag and the keystream state
      if (zeroize_age == 2'd2) begin
        assert (u_gen.key == '0 && !csr.key_valid);
        assert (u_gen.u_aes.state == '0 && u_gen.u_aes.round_key == '0);
        assert (u_gen.cur_block == '0 && u_gen.next_block == '0 && u_gen.counter == '0);
        assert (!tx.valid && !rx.valid);
      end
    end
  end

endmodule
