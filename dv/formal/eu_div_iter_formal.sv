// Formal harness of the iterative divider against long division stepped alongside it.
module eu_div_iter_formal #(
    parameter int unsigned NUM_W         = 16,
    parameter int unsigned DEN_W         = 8,
    parameter int unsigned QUO_W         = 8,
    parameter int unsigned SLICE_W       = 4,
    parameter bit          PRODUCT_CHECK = 1'b0
) (
    input logic             clk,
    input logic             rst_n,
    input logic             start,
    input logic [NUM_W-1:0] num,
    input logic [DEN_W-1:0] den
);

  localparam int unsigned SLICES = (DEN_W + 1 + SLICE_W - 1) / SLICE_W;
  localparam int unsigned PHASE_W = $clog2(SLICES + 1);
  localparam int unsigned STEP_W = $clog2(QUO_W + 1);

  logic             busy;
  logic             done;
  logic [QUO_W-1:0] quotient;
  logic [DEN_W-1:0] remainder;

  eu_div_iter #(
      .NUM_W  (NUM_W),
      .DEN_W  (DEN_W),
      .QUO_W  (QUO_W),
      .SLICE_W(SLICE_W)
  ) u_div (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (start),
      .num      (num),
      .den      (den),
      .busy     (busy),
      .done     (done),
      .quotient (quotient),
      .remainder(remainder)
  );

  // RESET FIRST
  logic initialized = 1'b0;

  always_ff @(posedge clk) initialized <= 1'b1;

  always_comb begin
    if (!initialized) assume (!rst_n);
  end

  // REFERENCE
  // Long division that settles one quotient bit every SLICES cycles.
  logic               running;
  logic               finished;
  logic [PHASE_W-1:0] phase;
  logic [ STEP_W-1:0] steps;
  logic [  NUM_W-1:0] held_num;
  logic [  DEN_W-1:0] held_den;
  logic [  DEN_W-1:0] rest;
  logic [  QUO_W-1:0] pending;
  logic [  QUO_W-1:0] digits;
  logic [    DEN_W:0] trial;
  logic               digit;

  assign trial = {rest, pending[QUO_W-1]};
  assign digit = trial >= {1'b0, held_den};

  always_comb begin
    if (start && !running) assume ((num >> QUO_W) < NUM_W'(den));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running  <= 1'b0;
      finished <= 1'b0;
    end else begin
      finished <= 1'b0;
      if (start && !running) begin
        running  <= 1'b1;
        phase    <= '0;
        steps    <= '0;
        held_num <= num;
        held_den <= den;
        rest     <= DEN_W'(num >> QUO_W);
        pending  <= num[QUO_W-1:0];
        digits   <= '0;
      end else if (running) begin
        if (phase == PHASE_W'(SLICES - 1)) begin
          phase   <= '0;
          steps   <= steps + 1'b1;
          rest    <= digit ? DEN_W'(trial - {1'b0, held_den}) : DEN_W'(trial);
          pending <= pending << 1;
          digits  <= {digits[QUO_W-2:0], digit};
          if (steps == STEP_W'(QUO_W - 1)) begin
            running  <= 1'b0;
            finished <= 1'b1;
          end
        end else begin
          phase <= phase + 1'b1;
        end
      end
    end
  end

  // LOCKSTEP
  always_ff @(posedge clk) begin
    if (initialized && rst_n) begin
      assert (busy == running);
      assert (done == finished);
      assert (!running || (phase < PHASE_W'(SLICES) && steps < STEP_W'(QUO_W)));
      if ((running && phase == '0 && steps != '0) || finished) begin
        assert (quotient == digits);
        assert (remainder == rest);
      end
    end
  end

  // PRODUCT IDENTITY
  // Only small widths close this check, so it is compiled in on request.
  if (PRODUCT_CHECK) begin : g_product
    logic [NUM_W:0] rebuilt;

    assign rebuilt = (NUM_W + 1)'(quotient) * (NUM_W + 1)'(held_den) + (NUM_W + 1)'(remainder);

    always_ff @(posedge clk) begin
      if (initialized && rst_n && done) begin
        assert (rebuilt == (NUM_W + 1)'(held_num));
        assert (remainder < held_den);
      end
    end
  end

endmodule
