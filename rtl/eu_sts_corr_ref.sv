// Reference-tap sums of the STS correlator for the carrier and timing loop.
module eu_sts_corr_ref
  import eu_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     clear,
    input logic                     spacing8,
    input logic [STS_TAP_IDX_W-1:0] lead,

    // ACCUMULATE STAGE
    input logic                           acc_valid,
    input logic     [                1:0] acc_phase,
    input csample_t [          LANES-1:0] acc_sample,
    input logic     [STS_LANES/LANES-1:0] row_valid,
    input logic     [STS_LANES/LANES-1:0] row_pol,

    eu_sts_ref_if.corr sts_ref
);

  localparam int unsigned BLOCK_PULSES = 16;
  localparam int unsigned BLOCK_W = $clog2(BLOCK_PULSES);

  // REFERENCE TAP w, row w / P, residue w mod P
  logic  [3:0] row;
  logic  [1:0] phase;
  lane_t       lane;

  assign row   = spacing8 ? lead[7:4] : lead[6:3];
  assign phase = spacing8 ? lead[3:2] : {1'b0, lead[2]};
  assign lane  = lead[1:0];

  // BLOCK SUMS
  // A block adds 16 samples of at most 128, so the sums can't overflow soft_t.
  logic                   take;
  logic                   add_pol;
  csample_t               sample;
  soft_t                  sum_re_q;
  soft_t                  sum_im_q;
  soft_t                  next_re;
  soft_t                  next_im;
  logic     [BLOCK_W-1:0] count_q;

  assign take    = acc_valid && acc_phase == phase && row_valid[row];
  assign add_pol = row_pol[row];
  assign sample  = acc_sample[lane];
  assign next_re = add_pol ? sum_re_q + soft_t'(sample.i) : sum_re_q - soft_t'(sample.i);
  assign next_im = add_pol ? sum_im_q + soft_t'(sample.q) : sum_im_q - soft_t'(sample.q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q        <= '0;
      sum_re_q       <= '0;
      sum_im_q       <= '0;
      sts_ref.active <= 1'b0;
      sts_ref.valid  <= 1'b0;
    end else if (clear) begin
      count_q        <= '0;
      sum_re_q       <= '0;
      sum_im_q       <= '0;
      sts_ref.active <= 1'b0;
      sts_ref.valid  <= 1'b0;
    end else begin
      sts_ref.valid <= take && count_q == BLOCK_W'(BLOCK_PULSES - 1);
      if (acc_valid && acc_phase == phase) begin
        sts_ref.active <= row_valid[row];
      end
      if (take) begin
        count_q  <= count_q + BLOCK_W'(1);
        sum_re_q <= (count_q == BLOCK_W'(BLOCK_PULSES - 1)) ? '0 : next_re;
        sum_im_q <= (count_q == BLOCK_W'(BLOCK_PULSES - 1)) ? '0 : next_im;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take && count_q == BLOCK_W'(BLOCK_PULSES - 1)) begin
      sts_ref.re <= next_re;
      sts_ref.im <= next_im;
    end
  end

endmodule
