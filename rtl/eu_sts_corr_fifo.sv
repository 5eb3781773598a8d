// Sample FIFO of the STS correlator: two quads in, one quad out per cycle.
module eu_sts_corr_fifo
  import eu_pkg::*;
#(
    parameter int unsigned BANK_DEPTH = 128
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // WRITE
    input logic                 quad_valid,
    input csample_t [LANES-1:0] quad,
    input logic                 pair_valid,
    input csample_t [LANES-1:0] pair,

    // READ, data one cycle after pop
    input  logic                 pop,
    output csample_t [LANES-1:0] pop_quad,
    output logic                 empty
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned DEPTH = BANKS * BANK_DEPTH;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned ADDR_W = $clog2(BANK_DEPTH);
  localparam int unsigned COUNT_W = PTR_W + 1;
  localparam int unsigned WORD_W = LANES * 2 * SAMPLE_W;

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [COUNT_W-1:0] count_t;

  // POINTERS
  ptr_t   write_q;
  ptr_t   read_q;
  count_t count_q;
  count_t writes;
  logic   room;  // low when a quad would be dropped

  assign writes = count_t'(quad_valid) + count_t'(pair_valid);
  assign room   = count_q + writes <= count_t'(DEPTH) + count_t'(pop);
  assign empty  = count_q == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_q <= '0;
      read_q  <= '0;
      count_q <= '0;
    end else if (clear) begin
      write_q <= '0;
      read_q  <= '0;
      count_q <= '0;
    end else begin
      if (room) begin
        write_q <= write_q + ptr_t'(writes);
        count_q <= count_q + writes - count_t'(pop);
      end else begin
        count_q <= count_q - count_t'(pop);
      end
      if (pop) begin
        read_q <= read_q + ptr_t'(1);
      end
    end
  end

  // BANKS
  logic [ BANKS-1:0] bank_write;
  logic [ADDR_W-1:0] bank_write_addr[BANKS];
  logic [WORD_W-1:0] bank_write_data[BANKS];
  logic [WORD_W-1:0] bank_read_data [BANKS];
  logic              read_bank_q;
  logic [ADDR_W-1:0] pair_addr;

  assign pair_addr = write_q[PTR_W-1:1] + ADDR_W'(write_q[0]);

  // Quads alternate between the banks, so the two quads of one cycle never meet in a bank.
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_write[b]      = 1'b0;
      bank_write_addr[b] = write_q[PTR_W-1:1];
      bank_write_data[b] = quad;
      if (write_q[0] == 1'(b)) begin
        bank_write[b] = quad_valid && room;
      end else begin
        bank_write[b]      = pair_valid && room;
        bank_write_addr[b] = pair_addr;
        bank_write_data[b] = pair;
      end
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    eu_ram_1r1w #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk         (clk),
        .write_enable(bank_write[b]),
        .write_addr  (bank_write_addr[b]),
        .write_data  (bank_write_data[b]),
        .write_mask  ({WORD_W{1'b1}}),
        .read_enable (pop && read_q[0] == 1'(b)),
        .read_addr   (read_q[PTR_W-1:1]),
        .read_data   (bank_read_data[b])
    );
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      read_bank_q <= read_q[0];
    end
  end

  assign pop_quad = bank_read_data[read_bank_q];

endmodule
