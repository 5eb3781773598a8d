// Running power peak of the window taps, lowest index on equal powers.
module eu_fp_peak
  import eu_pkg::*;
(
    input  logic     clk,
    input  logic     rst_n,
    input  logic     clear,
    input  logic     in_valid,
    input  power_t   in_power,
    input  cir_idx_t in_idx,
    output logic     peak_valid,
    output power_t   peak_power,
    output cir_idx_t peak_idx
);

  localparam int unsigned LO_W = POWER_W / 2;

  typedef struct packed {
    logic hi_gt;
    logic hi_eq;
    logic lo_gt;
    logic lo_eq;
    logic idx_lt;
  } order_t;

  function automatic order_t compare(power_t a, cir_idx_t a_idx, power_t b, cir_idx_t b_idx);
    order_t o;
    o.hi_gt  = a[POWER_W-1:LO_W] > b[POWER_W-1:LO_W];
    o.hi_eq  = a[POWER_W-1:LO_W] == b[POWER_W-1:LO_W];
    o.lo_gt  = a[LO_W-1:0] > b[LO_W-1:0];
    o.lo_eq  = a[LO_W-1:0] == b[LO_W-1:0];
    o.idx_lt = a_idx < b_idx;
    return o;
  endfunction

  function automatic logic beats(order_t o);
    return o.hi_gt | (o.hi_eq & (o.lo_gt | (o.lo_eq & o.idx_lt)));
  endfunction

  // The 57-bit compare takes two cycles. A tap is compared in its first cycle
  // with both the stored peak and the tap one stage ahead, and the second
  // cycle picks the result that matches whether that tap won.
  logic     stage_valid;
  power_t   stage_power;
  cir_idx_t stage_idx;
  order_t   versus_peak;
  order_t   versus_ahead;
  logic     ahead_won;
  logic     stage_won;

  assign stage_won = stage_valid & (ahead_won ? beats(
      versus_ahead
  ) : (!peak_valid || beats(
      versus_peak
  )));

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      stage_valid <= 1'b0;
      ahead_won   <= 1'b0;
      peak_valid  <= 1'b0;
    end else begin
      stage_valid <= in_valid;
      ahead_won   <= stage_won;
      if (stage_won) peak_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    stage_power  <= in_power;
    stage_idx    <= in_idx;
    versus_peak  <= compare(in_power, in_idx, peak_power, peak_idx);
    versus_ahead <= compare(in_power, in_idx, stage_power, stage_idx);
    if (stage_won) begin
      peak_power <= stage_power;
      peak_idx   <= stage_idx;
    end
  end

endmodule
