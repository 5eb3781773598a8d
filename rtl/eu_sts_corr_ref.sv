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
    input logic                    acc_valid,
    input logic     [         1:0] acc_phase,
    input csample_t [   LANES-1:0] acc_sample,
    input logic     [STS_ROWS-1:0] row_valid,
    input logic     [STS_ROWS-1:0] row_pol,

    eu_sts_ref_if.corr sts_ref
);

  localparam int unsigned BLOCK_PULSES = 16;
  localparam int unsigned BLOCK_W = $clog2(BLOCK_PULSES);
  localparam int unsigned PICK_BLOCKS = 2;  // blocks that choose the tap
  localparam int unsigned PICK_W = $clog2(PICK_BLOCKS + 1);
  localparam int unsigned REACH = 2;  // candidates from w - 2 to w + 2
  localparam int unsigned CANDIDATES = 2 * REACH + 1;
  localparam int unsigned CAND_W = $clog2(CANDIDATES);
  localparam int unsigned INDEX_W = STS_TAP_IDX_W + 1;

  // A block adds 16 samples of at most 128 and the choice adds two blocks, so
  // the sums are held narrow and widened to soft_t at the output.
  localparam int unsigned BLOCK_SUM_W = SAMPLE_W + BLOCK_W + 1;
  localparam int unsigned PICK_SUM_W = BLOCK_SUM_W + 1;

  typedef logic signed [BLOCK_SUM_W-1:0] block_sum_t;
  typedef logic signed [PICK_SUM_W-1:0] pick_sum_t;
  typedef logic [PICK_SUM_W-1:0] mag_t;

  function automatic mag_t absolute(pick_sum_t value);
    return value[PICK_SUM_W-1] ? mag_t'(-value) : mag_t'(value);
  endfunction

  // The magnitude is max + min / 2, as in the loop.
  function automatic mag_t magnitude(pick_sum_t re, pick_sum_t im);
    mag_t a;
    mag_t b;
    a = absolute(re);
    b = absolute(im);
    return a > b ? a + (b >> 1) : b + (a >> 1);
  endfunction

  // CANDIDATE TAPS w + c - REACH, each in row t / P, phase (t mod P) / 4, lane t mod 4
  logic       [CANDIDATES-1:0]                cand_ok;
  logic       [CANDIDATES-1:0][STS_ROW_W-1:0] cand_row;
  logic       [CANDIDATES-1:0][          1:0] cand_phase;
  lane_t      [CANDIDATES-1:0]                cand_lane;
  logic       [CANDIDATES-1:0]                cand_take;
  logic       [CANDIDATES-1:0]                cand_last;  // last pulse of a block
  block_sum_t [CANDIDATES-1:0]                next_re;
  block_sum_t [CANDIDATES-1:0]                next_im;
  block_sum_t [CANDIDATES-1:0]                sum_re_q;
  block_sum_t [CANDIDATES-1:0]                sum_im_q;
  logic       [CANDIDATES-1:0][  BLOCK_W-1:0] count_q;
  logic       [CANDIDATES-1:0][   PICK_W-1:0] blocks_q;
  pick_sum_t  [CANDIDATES-1:0]                pick_re_q;
  pick_sum_t  [CANDIDATES-1:0]                pick_im_q;
  logic       [   INDEX_W-1:0]                window_taps;

  assign window_taps = spacing8 ? INDEX_W'(STS_TAPS_MAX) : INDEX_W'(STS_TAPS_MAX / 2);

  for (genvar c = 0; c < CANDIDATES; c++) begin : g_cand
    logic signed [  INDEX_W:0] tap;
    logic        [INDEX_W-1:0] index;
    csample_t                  sample;
    logic                      pol;

    assign tap = (INDEX_W + 1)'(lead) + (INDEX_W + 1)'(c) - (INDEX_W + 1)'(REACH);
    assign index = INDEX_W'(tap);
    assign cand_ok[c] = !tap[INDEX_W] && index < window_taps;
    assign cand_row[c] = spacing8 ? index[7:4] : index[6:3];
    assign cand_phase[c] = spacing8 ? index[3:2] : {1'b0, index[2]};
    assign cand_lane[c] = index[1:0];

    assign cand_take[c] = cand_ok[c] && acc_valid && acc_phase == cand_phase[c] &&
        row_valid[cand_row[c]];
    assign cand_last[c] = cand_take[c] && count_q[c] == BLOCK_W'(BLOCK_PULSES - 1);
    assign sample = acc_sample[cand_lane[c]];
    assign pol = row_pol[cand_row[c]];
    assign next_re[c] = pol ? sum_re_q[c] + BLOCK_SUM_W'(sample.i) :
        sum_re_q[c] - BLOCK_SUM_W'(sample.i);
    assign next_im[c] = pol ? sum_im_q[c] + BLOCK_SUM_W'(sample.q) :
        sum_im_q[c] - BLOCK_SUM_W'(sample.q);

    // BLOCK SUMS
    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        count_q[c]   <= '0;
        sum_re_q[c]  <= '0;
        sum_im_q[c]  <= '0;
        blocks_q[c]  <= '0;
        pick_re_q[c] <= '0;
        pick_im_q[c] <= '0;
      end else if (cand_take[c]) begin
        count_q[c]  <= count_q[c] + BLOCK_W'(1);
        sum_re_q[c] <= cand_last[c] ? '0 : next_re[c];
        sum_im_q[c] <= cand_last[c] ? '0 : next_im[c];
        if (blocks_q[c] != PICK_W'(PICK_BLOCKS)) begin
          pick_re_q[c] <= pol ? pick_re_q[c] + PICK_SUM_W'(sample.i) :
              pick_re_q[c] - PICK_SUM_W'(sample.i);
          pick_im_q[c] <= pol ? pick_im_q[c] + PICK_SUM_W'(sample.q) :
              pick_im_q[c] - PICK_SUM_W'(sample.q);
          if (cand_last[c]) blocks_q[c] <= blocks_q[c] + PICK_W'(1);
        end
      end
    end
  end

  // TAP CHOICE
  // Acquisition places the reference path to a chip, and the rake follows it
  // a chip either side, so the path can lie up to two samples from w. The
  // first PICK_BLOCKS blocks of every candidate are summed, and the strongest
  // sum chooses the reference tap. The scan starts once every valid
  // candidate has its sum, because higher taps end their blocks later, and
  // takes one candidate a cycle. A tie goes to the earlier tap.
  localparam int unsigned SCAN_W = $clog2(CANDIDATES + 1);

  logic              pick_ready;
  logic              picked;
  logic              scanning;
  logic [SCAN_W-1:0] scan;
  logic [CAND_W-1:0] chosen;
  mag_t              chosen_mag;
  mag_t              scan_mag;

  // The centre tap always lies in the window during an STS, so its sums also
  // keep a lead left from before the first STS from starting a choice.
  always_comb begin
    pick_ready = blocks_q[REACH] == PICK_W'(PICK_BLOCKS);
    for (int c = 0; c < CANDIDATES; c++) begin
      if (cand_ok[c] && blocks_q[c] != PICK_W'(PICK_BLOCKS)) pick_ready = 1'b0;
    end
  end

  logic [SCAN_W-1:0] scan_index;
  logic [SCAN_W-1:0] last_index;

  assign scan_index = scan < SCAN_W'(CANDIDATES) ? scan : '0;
  assign last_index = scan - SCAN_W'(1);

  always_ff @(posedge clk) begin
    scan_mag <= magnitude(pick_re_q[scan_index], pick_im_q[scan_index]);
  end

  // The magnitude of candidate k is compared in the cycle after scan = k.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      scanning   <= 1'b0;
      picked     <= 1'b0;
      scan       <= '0;
      chosen     <= CAND_W'(REACH);
      chosen_mag <= '0;
    end else if (!picked) begin
      if (!scanning && pick_ready) begin
        scanning <= 1'b1;
        scan     <= SCAN_W'(1);
      end else if (scanning) begin
        if (cand_ok[last_index] && (scan == SCAN_W'(1) || scan_mag > chosen_mag)) begin
          chosen     <= last_index;
          chosen_mag <= scan_mag;
        end
        if (scan == SCAN_W'(CANDIDATES)) begin
          scanning <= 1'b0;
          picked   <= 1'b1;
        end else begin
          scan <= scan + SCAN_W'(1);
        end
      end
    end
  end

  // REFERENCE TAP OUTPUT
  logic [STS_ROW_W-1:0] ref_row;
  logic [1:0] ref_phase;

  assign ref_row   = cand_row[chosen];
  assign ref_phase = cand_phase[chosen];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      sts_ref.active <= 1'b0;
      sts_ref.valid  <= 1'b0;
    end else begin
      sts_ref.valid <= picked && cand_last[chosen];
      if (acc_valid && acc_phase == ref_phase) begin
        sts_ref.active <= row_valid[ref_row];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (picked && cand_last[chosen]) begin
      sts_ref.re <= SOFT_W'($signed(next_re[chosen]));
      sts_ref.im <= SOFT_W'($signed(next_im[chosen]));
    end
  end

endmodule
