// Realigner from timebase lanes to quads of consecutive window positions.
module eu_sts_corr_align
  import eu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // WINDOW POSITIONS
    input logic                 clear,
    input logic     [LANES-1:0] lane_valid,
    input logic     [LANES-1:0] skip,
    input csample_t [LANES-1:0] sample,
    input logic                 last,

    // QUADS, position 4h + l in lane l
    output logic                 quad_valid,
    output csample_t [LANES-1:0] quad,
    output logic                 pair_valid,  // a second quad follows the first this cycle
    output csample_t [LANES-1:0] pair,
    output logic                 flushed      // every position has left
);

  localparam int unsigned KEEP = LANES - 1;
  localparam int unsigned SLOTS = KEEP + 2 * LANES;
  localparam int unsigned COUNT_W = 4;

  typedef logic [COUNT_W-1:0] count_t;

  // RESIDUE
  csample_t [ KEEP-1:0] keep_q;
  count_t               kept_q;
  logic                 flush_q;

  // SLOT ASSIGNMENT
  csample_t [SLOTS-1:0] slot;
  count_t               total;

  always_comb begin
    count_t next;

    slot = '0;
    for (int j = 0; j < KEEP; j++) begin
      slot[j] = keep_q[j];
    end

    next = kept_q;
    for (int l = 0; l < LANES; l++) begin
      next = next + count_t'(skip[l]);
      if (lane_valid[l]) begin
        for (int j = 0; j < SLOTS; j++) begin
          if (next == count_t'(j)) begin
            slot[j] = sample[l];
          end
        end
      end
      next = next + count_t'(lane_valid[l]);
    end
    total = next;
  end

  // QUADS OUT
  logic   [1:0] quads;
  count_t       left;

  assign quads = (total >= count_t'(2 * LANES)) ? 2'd2 : (total >= count_t'(LANES)) ? 2'd1 : 2'd0;
  assign left  = total - count_t'({quads, 2'b00});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kept_q     <= '0;
      flush_q    <= 1'b0;
      quad_valid <= 1'b0;
      pair_valid <= 1'b0;
      flushed    <= 1'b0;
    end else if (clear) begin
      kept_q     <= '0;
      flush_q    <= 1'b0;
      quad_valid <= 1'b0;
      pair_valid <= 1'b0;
      flushed    <= 1'b0;
    end else if (flush_q) begin
      kept_q     <= '0;
      flush_q    <= 1'b0;
      quad_valid <= kept_q != '0;
      pair_valid <= 1'b0;
      flushed    <= 1'b1;
    end else begin
      kept_q     <= left;
      flush_q    <= last;
      quad_valid <= quads != '0;
      pair_valid <= quads == 2'd2;
    end
  end

  // Slots past the last position hold zero, so a flushed quad is padded with zeros.
  always_ff @(posedge clk) begin
    if (clear) begin
      keep_q <= '0;
    end else if (flush_q) begin
      keep_q <= '0;
      quad   <= {csample_t'(0), keep_q};
    end else begin
      quad <= slot[LANES-1:0];
      pair <= slot[2*LANES-1:LANES];
      for (int j = 0; j < KEEP; j++) begin
        keep_q[j] <= slot[j+LANES*quads];
      end
    end
  end

endmodule
