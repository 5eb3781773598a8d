// Streaming pass over the STS taps for the early energy and the aliasing crossings.
module eu_relay_scan
  import eu_pkg::*;
  import eu_relay_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic stop,  // ends the pass after the read in flight
    input logic [STS_TAP_IDX_W:0] region_lo,
    input logic [STS_TAP_IDX_W:0] region_hi,  // exclusive
    input logic [STS_TAP_IDX_W:0] alias_lo,
    input logic alias_on,
    input logic [STS_TAP_IDX_W:0] window_last,
    input scaled_t alias_thresh,
    eu_sts_rd_if.user rd,
    output logic [RAW_W-1:0] energy,
    output logic alias_hit,
    output logic read_err,
    output logic busy
);

  localparam int unsigned MAG_W = STS_TAP_W;
  localparam int unsigned LO_W = 13;
  localparam int unsigned HI_W = MAG_W - LO_W;
  localparam int unsigned TAP_POWER_W = 2 * MAG_W;
  localparam int unsigned ENERGY_LO_W = 32;
  localparam int unsigned ENERGY_HI_W = RAW_W - ENERGY_LO_W;

  // READ SEQUENCE
  logic                   issuing;
  logic                   in_region;
  logic [STS_TAP_IDX_W:0] addr;
  logic                   answer;
  logic                   region_end;
  logic                   window_end;

  assign answer     = rd.req && (rd.ack || rd.err);
  assign region_end = in_region && (addr + 1'b1 == region_hi);
  assign window_end = !in_region && (addr == window_last);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issuing   <= 1'b0;
      in_region <= 1'b0;
      addr      <= '0;
      read_err  <= 1'b0;
    end else if (start) begin
      read_err <= 1'b0;
      if (region_hi > region_lo) begin
        issuing   <= 1'b1;
        in_region <= 1'b1;
        addr      <= region_lo;
      end else begin
        issuing   <= alias_on;
        in_region <= 1'b0;
        addr      <= alias_lo;
      end
    end else if (answer) begin
      if (rd.err) begin
        read_err <= 1'b1;
        issuing  <= 1'b0;
      end else if (stop || window_end || (region_end && !alias_on)) begin
        issuing <= 1'b0;
      end else if (region_end) begin
        in_region <= 1'b0;
        addr      <= alias_lo;
      end else begin
        addr <= addr + 1'b1;
      end
    end else if (stop && !rd.req) begin
      issuing <= 1'b0;
    end
  end

  assign rd.req  = issuing;
  assign rd.addr = addr[STS_TAP_IDX_W-1:0];

  // TAP POWER
  // The square of each 25-bit magnitude is split into 12- and 13-bit halves,
  // and the partial sums are joined over two stages to keep every add short.
  logic                              tap_valid;
  logic                              tap_region;
  sts_tap_t                          tap;
  logic                              mag_valid;
  logic                              mag_region;
  logic     [             MAG_W-1:0] mag_i;
  logic     [             MAG_W-1:0] mag_q;
  logic                              part_valid;
  logic                              part_region;
  logic     [            2*HI_W-1:0] hh_i;
  logic     [            2*HI_W-1:0] hh_q;
  logic     [         HI_W+LO_W-1:0] hl_i;
  logic     [         HI_W+LO_W-1:0] hl_q;
  logic     [            2*LO_W-1:0] ll_i;
  logic     [            2*LO_W-1:0] ll_q;
  logic                              sum_valid;
  logic                              sum_region;
  logic     [            2*HI_W-1:0] sum_hh;
  logic     [           HI_W+LO_W:0] sum_hl;
  logic     [              2*LO_W:0] sum_ll;
  logic                              join_valid;
  logic                              join_region;
  logic     [TAP_POWER_W-2*LO_W-1:0] join_hi;
  logic     [            2*LO_W+1:0] join_lo;
  logic                              power_valid;
  logic                              power_region;
  logic     [       TAP_POWER_W-1:0] power;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tap_valid   <= 1'b0;
      mag_valid   <= 1'b0;
      part_valid  <= 1'b0;
      sum_valid   <= 1'b0;
      join_valid  <= 1'b0;
      power_valid <= 1'b0;
    end else begin
      tap_valid   <= answer && !rd.err;
      mag_valid   <= tap_valid;
      part_valid  <= mag_valid;
      sum_valid   <= part_valid;
      join_valid  <= sum_valid;
      power_valid <= join_valid;
    end
  end

  always_ff @(posedge clk) begin
    tap <= rd.data;
    tap_region <= in_region;
    mag_i <= tap.i[MAG_W-1] ? -tap.i : tap.i;
    mag_q <= tap.q[MAG_W-1] ? -tap.q : tap.q;
    mag_region <= tap_region;
    hh_i <= mag_i[MAG_W-1:LO_W] * mag_i[MAG_W-1:LO_W];
    hh_q <= mag_q[MAG_W-1:LO_W] * mag_q[MAG_W-1:LO_W];
    hl_i <= mag_i[MAG_W-1:LO_W] * mag_i[LO_W-1:0];
    hl_q <= mag_q[MAG_W-1:LO_W] * mag_q[LO_W-1:0];
    ll_i <= mag_i[LO_W-1:0] * mag_i[LO_W-1:0];
    ll_q <= mag_q[LO_W-1:0] * mag_q[LO_W-1:0];
    part_region <= mag_region;
    sum_hh <= hh_i + hh_q;
    sum_hl <= hl_i + hl_q;
    sum_ll <= ll_i + ll_q;
    sum_region <= part_region;
    join_lo <= (2 * LO_W + 2)'(sum_ll) + (2 * LO_W + 2)'({sum_hl[LO_W-2:0], LO_W'(0), 1'b0});
    join_hi <= sum_hh + (TAP_POWER_W - 2 * LO_W)'(sum_hl[HI_W+LO_W:LO_W-1]);
    join_region <= sum_region;
    power <= {join_hi + (TAP_POWER_W - 2 * LO_W)'(join_lo[2*LO_W+1:2*LO_W]), join_lo[2*LO_W-1:0]};
    power_region <= join_region;
  end

  // ENERGY AND ALIASING
  // The carry of the low word is added to the high word one cycle later, and
  // the high word keeps adding it after the last tap, so the sum settles
  // before busy falls.
  logic    [ENERGY_LO_W-1:0] energy_lo;
  logic    [ENERGY_HI_W-1:0] energy_hi;
  logic                      carry;
  logic    [  ENERGY_LO_W:0] lo_sum;
  logic    [TAP_POWER_W-1:0] region_power;
  logic                      scaled_valid;
  scaled_t                   scaled_power;

  assign region_power = (power_valid && power_region) ? power : '0;
  assign lo_sum = {1'b0, energy_lo} + (ENERGY_LO_W + 1)'(region_power[ENERGY_LO_W-1:0]);

  always_ff @(posedge clk) begin
    scaled_power <= scale_shift(scale_raw(RAW_W'(power)), EXP_W'(4));
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      energy_lo    <= '0;
      energy_hi    <= '0;
      carry        <= 1'b0;
      alias_hit    <= 1'b0;
      scaled_valid <= 1'b0;
    end else begin
      energy_lo <= lo_sum[ENERGY_LO_W-1:0];
      carry <= lo_sum[ENERGY_LO_W];
      energy_hi    <= energy_hi + ENERGY_HI_W'(region_power[TAP_POWER_W-1:ENERGY_LO_W])
          + ENERGY_HI_W'(carry);
      scaled_valid <= power_valid && !power_region;
      if (scaled_valid && !scaled_less(scaled_power, alias_thresh)) begin
        alias_hit <= 1'b1;
      end
    end
  end

  assign energy = {energy_hi, energy_lo};
  assign busy = issuing || tap_valid || mag_valid || part_valid || sum_valid || join_valid
      || power_valid || scaled_valid || carry;

endmodule
