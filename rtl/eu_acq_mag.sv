// Magnitude approximation max + min/2 of both correlator outputs, two cycles.
module eu_acq_mag
  import eu_pkg::*;
  import eu_acq_pkg::*;
(
    input  logic                              clk,
    input  corr_t [CHIP_LANES-1:0]            y,
    output logic  [CHIP_LANES-1:0][MAG_W-1:0] mag
);

  logic [CHIP_LANES-1:0][ABS_W-1:0] abs_i;
  logic [CHIP_LANES-1:0][ABS_W-1:0] abs_q;

  // ABSOLUTE VALUES
  always_ff @(posedge clk) begin
    for (int o = 0; o < CHIP_LANES; o++) begin
      abs_i[o] <= ABS_W'(y[o].i < 0 ? -y[o].i : y[o].i);
      abs_q[o] <= ABS_W'(y[o].q < 0 ? -y[o].q : y[o].q);
    end
  end

  // MAX PLUS HALF MIN
  always_ff @(posedge clk) begin
    for (int o = 0; o < CHIP_LANES; o++) begin
      if (abs_i[o] >= abs_q[o]) begin
        mag[o] <= MAG_W'(abs_i[o]) + MAG_W'(abs_q[o] >> 1);
      end else begin
        mag[o] <= MAG_W'(abs_q[o]) + MAG_W'(abs_i[o] >> 1);
      end
    end
  end

endmodule
