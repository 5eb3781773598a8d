// Iterative restoring divider that settles one quotient bit per SLICES cycles.
module eu_div_iter #(
    parameter int unsigned NUM_W   = 68,
    parameter int unsigned DEN_W   = 58,
    parameter int unsigned QUO_W   = 12,
    parameter int unsigned SLICE_W = 32
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             start,
    input  logic [NUM_W-1:0] num,       // num >> QUO_W must be below den
    input  logic [DEN_W-1:0] den,
    output logic             busy,
    output logic             done,
    output logic [QUO_W-1:0] quotient,
    output logic [DEN_W-1:0] remainder
);

  localparam int unsigned TRIAL_W = DEN_W + 1;
  localparam int unsigned SLICES = (TRIAL_W + SLICE_W - 1) / SLICE_W;
  localparam int unsigned PAD_W = SLICES * SLICE_W;
  localparam int unsigned SLICE_SEL_W = SLICES > 1 ? $clog2(SLICES) : 1;
  localparam int unsigned ITER_W = $clog2(QUO_W + 1);

  logic [      QUO_W-1:0] pending;  // numerator bits still to shift in
  logic [      DEN_W-1:0] divisor;
  logic [      PAD_W-1:0] partial;  // trial difference of the finished slices
  logic                   borrow;
  logic [SLICE_SEL_W-1:0] slice;
  logic [     ITER_W-1:0] iter;

  logic [      PAD_W-1:0] trial;
  logic [      PAD_W-1:0] divisor_pad;
  logic [      SLICE_W:0] slice_diff;
  logic [      PAD_W-1:0] full_diff;
  logic                   last_slice;
  logic                   fits;

  // TRIAL SUBTRACTION
  assign trial = PAD_W'({remainder, pending[QUO_W-1]});
  assign divisor_pad = PAD_W'(divisor);
  assign slice_diff = {1'b0, trial[slice*SLICE_W+:SLICE_W]} -
      {1'b0, divisor_pad[slice*SLICE_W+:SLICE_W]} - (SLICE_W + 1)'(borrow);
  assign last_slice = slice == SLICE_SEL_W'(SLICES - 1);
  assign fits = !slice_diff[SLICE_W];

  always_comb begin
    full_diff = partial;
    full_diff[slice*SLICE_W+:SLICE_W] = slice_diff[SLICE_W-1:0];
  end

  // Bits above the remainder are zero whenever the trial fits
  logic [PAD_W-DEN_W-1:0] unused_pad;

  assign unused_pad = full_diff[PAD_W-1:DEN_W];

  // CONTROL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy  <= 1'b0;
      done  <= 1'b0;
      slice <= '0;
      iter  <= '0;
    end else begin
      done <= 1'b0;
      if (start && !busy) begin
        busy  <= 1'b1;
        slice <= '0;
        iter  <= '0;
      end else if (busy) begin
        if (last_slice) begin
          slice <= '0;
          iter  <= iter + 1'b1;
          if (iter == ITER_W'(QUO_W - 1)) begin
            busy <= 1'b0;
            done <= 1'b1;
          end
        end else begin
          slice <= slice + 1'b1;
        end
      end
    end
  end

  // DATAPATH
  always_ff @(posedge clk) begin
    if (start && !busy) begin
      remainder <= DEN_W'(num >> QUO_W);
      pending   <= num[QUO_W-1:0];
      divisor   <= den;
      quotient  <= '0;
      borrow    <= 1'b0;
    end else if (busy) begin
      if (last_slice) begin
        remainder <= fits ? full_diff[DEN_W-1:0] : trial[DEN_W-1:0];
        quotient  <= {quotient[QUO_W-2:0], fits};
        pending   <= pending << 1;
        borrow    <= 1'b0;
      end else begin
        partial[slice*SLICE_W+:SLICE_W] <= slice_diff[SLICE_W-1:0];
        borrow <= slice_diff[SLICE_W];
      end
    end
  end

endmodule
