// Formal harness of the STS key path: the register block with the STS generator behind it.
module eu_key_formal
  import eu_pkg::*;
  import eu_regs_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       psel,
    input logic                       penable,
    input logic                       pwrite,
    input logic      [APB_ADDR_W-1:0] paddr,
    input logic      [APB_DATA_W-1:0] pwdata,
    input logic      [APB_STRB_W-1:0] pstrb,
    input logic      [           2:0] pprot,
    input logic                       tx_start,
    input logic                       tx_stop,
    input logic                       tx_ready,
    input logic                       rx_start,
    input logic                       rx_stop,
    input logic                       rx_ready,
    input logic                       tap_ack,
    input logic                       tap_err,
    input tap_t                       tap_data,
    input logic                       sts_ack,
    input logic                       sts_err,
    input sts_tap_t                   sts_data,
    input logic      [           4:0] range_ready,  // loop, STS, relay, round and FIFO ranges
    input logic      [           4:0] range_err,
    input apb_data_t                  range_rdata
);

  logic [APB_DATA_W-1:0] prdata;
  logic                  pready;
  logic                  pslverr;
  logic                  irq;

  // Unit status is free in every cycle, and so are the answers of the tap
  // units and the other ranges, which are inputs so that they are free.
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

  assign tap_rd.ack = tap_ack;
  assign tap_rd.err = tap_err;
  assign tap_rd.data = tap_data;
  assign sts_rd.ack = sts_ack;
  assign sts_rd.err = sts_err;
  assign sts_rd.data = sts_data;

  assign loop_bus.ready = range_ready[0];
  assign sts_bus.ready = range_ready[1];
  assign relay_bus.ready = range_ready[2];
  assign round_bus.ready = range_ready[3];
  assign fifo_bus.ready = range_ready[4];
  assign loop_bus.err = range_err[0];
  assign sts_bus.err = range_err[1];
  assign relay_bus.err = range_err[2];
  assign round_bus.err = range_err[3];
  assign fifo_bus.err = range_err[4];
  assign loop_bus.rdata = range_rdata;
  assign sts_bus.rdata = range_rdata;
  assign relay_bus.rdata = range_rdata;
  assign round_bus.rdata = range_rdata;
  assign fifo_bus.rdata = range_rdata;

  assign tx.start = tx_start;
  assign tx.stop = tx_stop;
  assign tx.ready = tx_ready && tx.valid;
  assign rx.start = rx_start;
  assign rx.stop = rx_stop;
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

  // APB MASTER
  // The transfer fields are held from the setup phase to the completing cycle.
  logic                  was_reset;
  logic                  held_psel;
  logic                  held_penable;
  logic                  held_ready;
  logic                  held_pwrite;
  logic [APB_ADDR_W-1:0] held_paddr;
  logic [APB_DATA_W-1:0] held_pwdata;
  logic [APB_STRB_W-1:0] held_pstrb;
  logic [           2:0] held_pprot;
  logic                  held_fields;

  assign held_fields = pwrite == held_pwrite && paddr == held_paddr && pwdata == held_pwdata &&
      pstrb == held_pstrb && pprot == held_pprot;

  always_ff @(posedge clk) begin
    was_reset    <= !rst_n;
    held_psel    <= psel && rst_n;
    held_penable <= penable;
    held_ready   <= pready;
    held_pwrite  <= pwrite;
    held_paddr   <= paddr;
    held_pwdata  <= pwdata;
    held_pstrb   <= pstrb;
    held_pprot   <= pprot;
  end

  always_comb begin
    if (penable) assume (psel);
    if (initialized && !held_psel && !was_reset) assume (!penable);
    if (initialized && held_psel && !(held_penable && held_ready)) begin
      assume (psel && penable && held_fields);
    end
    if (initialized && held_psel && held_penable && held_ready) assume (!penable);
  end

  // ZEROIZE WRITES
  // A CTRL write that completes with bit 3 in a strobed lane. The command
  // pulses in the completing cycle.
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
  // The transfer that the block holds is the one on the pins, and only the
  // selected range and the tap read of a window answer it.
  logic held_transfer;

  assign held_transfer = u_regs.pending || u_regs.done;

  always_ff @(posedge clk) begin
    if (initialized && rst_n) begin
      if (zeroize_write) assert (csr.zeroize);
      if (u_regs.pending || u_regs.done) assert (psel && penable);
      if (held_transfer) begin
        assert (u_regs.addr == paddr && u_regs.write == pwrite && u_regs.sel == u_regs.setup_sel);
        assert (u_regs.wdata == pwdata && u_regs.strb == pstrb && u_regs.secure == !pprot[1]);
        assert (u_regs.u_cfg.cfg_hit == u_regs.u_cfg.setup_hit);
      end
      assert (u_regs.window_sel == (u_regs.sel inside {SEL_TAP, SEL_STS_TAP}));
      assert (u_regs.range_sel ==
          (u_regs.sel inside {SEL_LOOP, SEL_STS, SEL_RELAY, SEL_KEY, SEL_ROUND, SEL_FIFO}));
      if (u_regs.u_tap.tap_state == 1'b1) assert (u_regs.pending && u_regs.window_sel);
      if (u_regs.u_loop_range.selected) assert (u_regs.pending && u_regs.sel == SEL_LOOP);
      if (u_regs.u_sts_range.selected) assert (u_regs.pending && u_regs.sel == SEL_STS);
      if (u_regs.u_relay_range.selected) assert (u_regs.pending && u_regs.sel == SEL_RELAY);
      if (u_regs.u_key_range.selected) assert (u_regs.pending && u_regs.sel == SEL_KEY);
      if (u_regs.u_round_range.selected) assert (u_regs.pending && u_regs.sel == SEL_ROUND);
      if (u_regs.u_fifo_range.selected) assert (u_regs.pending && u_regs.sel == SEL_FIFO);
      if (u_regs.done && u_regs.sel == SEL_KEY) assert (u_regs.read_q == '0);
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
      if (zeroize_age == 2'd1) begin
        assert (u_gen.key == '0 && !csr.key_valid);
        assert (u_gen.u_aes.state == '0 && u_gen.u_aes.round_key == '0);
        assert (u_gen.cur_block == '0 && u_gen.next_block == '0 && u_gen.counter == '0);
        assert (!tx.valid && !rx.valid);
      end
    end
  end

endmodule
