// Reads of the STS taps at the preamble instant and over the early and aliasing regions.
module eu_relay_scan
  import eu_pkg::*;
  import eu_relay_pkg::*;
#(
    parameter int unsigned POS_W = 28  // signed tap positions of the instant
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic at_on,  // read the taps at the preamble instant
    input logic signed [POS_W-1:0] at_tap,
    input logic [STS_TAP_IDX_W:0] spacing,  // samples per pulse period
    input logic [SPACE_COUNT_W-1:0] space_count,
    input logic space_early,
    input logic space_late,
    input logic [STS_TAP_IDX_W:0] region_lo,
    input logic [STS_TAP_IDX_W:0] region_hi,  // exclusive
    input logic [STS_TAP_IDX_W:0] alias_lo,
    input logic alias_on,
    input logic [STS_TAP_IDX_W:0] window_last,
    eu_sts_rd_if.user rd,
    output logic [RAW_W-1:0] at_power,
    output scaled_t at_scaled,  // the same power in scaled form
    output logic [RAW_W-1:0] nb_power,
    output logic [RAW_W-1:0] energy,
    output logic alias_seen,  // a tap past the aliasing limit was read
    output scaled_t alias_max,  // largest of their scaled powers times 2^4
    output logic read_err,
    output logic busy
);

  localparam int unsigned MAG_W = STS_TAP_W;
  localparam int unsigned LO_W = 13;
  localparam int unsigned HI_W = MAG_W - LO_W;
  localparam int unsigned TAP_POWER_W = 2 * MAG_W;
  localparam int unsigned ENERGY_LO_W = 32;
  localparam int unsigned ENERGY_HI_W = RAW_W - ENERGY_LO_W;

  typedef enum logic [2:0] {
    SC_IDLE,
    SC_AT,
    SC_EARLY,
    SC_LATE,
    SC_REGION,
    SC_ALIAS
  } scan_phase_e;

  typedef enum logic [1:0] {
    KIND_AT,
    KIND_NEIGHBOUR,
    KIND_REGION,
    KIND_ALIAS
  } tap_kind_e;

  // READ SEQUENCE
  scan_phase_e                     phase;
  logic signed [        POS_W-1:0] pos;
  logic        [SPACE_COUNT_W-1:0] spacings;
  logic                            early_inside;  // a tap of the early side lay inside the window
  logic        [  STS_TAP_IDX_W:0] addr;
  logic                            instant;
  logic                            pos_inside;
  logic                            wanted;
  logic                            answer;
  logic                            step;
  logic                            region_end;
  logic                            window_end;
  logic                            early_next;
  logic                            late_next;
  logic                            side_last;
  logic                            early_to_late;
  scan_phase_e                     pass_phase;
  logic        [  STS_TAP_IDX_W:0] pass_addr;
  tap_kind_e                       kind;

  assign instant    = phase == SC_AT || phase == SC_EARLY || phase == SC_LATE;
  assign wanted     = (instant && pos_inside) || phase == SC_REGION || phase == SC_ALIAS;
  assign answer     = rd.req && (rd.ack || rd.err);
  assign step       = wanted ? answer && !rd.err : instant;
  assign region_end = addr + 1'b1 == region_hi;
  assign window_end = addr == window_last;
  assign early_next = space_early && space_count != '0;
  assign late_next  = space_late && space_count != '0;

  always_comb begin
    if (region_hi > region_lo) begin
      pass_phase = SC_REGION;
      pass_addr  = region_lo;
    end else begin
      pass_phase = alias_on ? SC_ALIAS : SC_IDLE;
      pass_addr  = alias_lo;
    end
  end

  // SIDE END
  // The late side also follows when no tap of the early side lay inside the
  // window.
  assign side_last     = spacings == space_count;
  assign early_to_late = late_next || !(early_inside || pos_inside);

  // NEXT POSITION
  // The window test of each new position is registered with it, so the
  // request leaves a flop.
  logic signed [POS_W-1:0] pos_next;
  logic                    pos_load;

  function automatic logic tap_inside(logic signed [POS_W-1:0] at);
    return at >= 0 && at <= $signed(POS_W'(window_last));
  endfunction

  always_comb begin
    pos_load = 1'b0;
    pos_next = pos;
    if (start) begin
      pos_load = 1'b1;
      pos_next = at_tap;
    end else if (!(answer && rd.err) && step) begin
      case (phase)
        SC_AT: begin
          pos_load = early_next || late_next;
          pos_next = early_next ? pos - POS_W'(spacing) : pos + POS_W'(spacing);
        end
        SC_EARLY: begin
          pos_load = !side_last || early_to_late;
          pos_next = side_last ? at_tap + POS_W'(spacing) : pos - POS_W'(spacing);
        end
        SC_LATE: begin
          pos_load = !side_last;
          pos_next = pos + POS_W'(spacing);
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pos        <= '0;
      pos_inside <= 1'b0;
    end else if (pos_load) begin
      pos        <= pos_next;
      pos_inside <= tap_inside(pos_next);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase        <= SC_IDLE;
      spacings     <= '0;
      early_inside <= 1'b0;
      addr         <= '0;
      read_err     <= 1'b0;
    end else if (start) begin
      read_err     <= 1'b0;
      early_inside <= 1'b0;
      spacings     <= SPACE_COUNT_W'(1);
      if (at_on) begin
        phase <= SC_AT;
      end else begin
        phase <= pass_phase;
        addr  <= pass_addr;
      end
    end else if (answer && rd.err) begin
      read_err <= 1'b1;
      phase    <= SC_IDLE;
    end else if (step) begin
      case (phase)
        SC_AT: begin
          if (early_next) begin
            phase <= SC_EARLY;
          end else if (late_next) begin
            phase <= SC_LATE;
          end else begin
            phase <= pass_phase;
            addr  <= pass_addr;
          end
        end
        SC_EARLY: begin
          early_inside <= early_inside || pos_inside;
          if (!side_last) begin
            spacings <= spacings + 1'b1;
          end else if (early_to_late) begin
            phase    <= SC_LATE;
            spacings <= SPACE_COUNT_W'(1);
          end else begin
            phase <= pass_phase;
            addr  <= pass_addr;
          end
        end
        SC_LATE: begin
          if (!side_last) begin
            spacings <= spacings + 1'b1;
          end else begin
            phase <= pass_phase;
            addr  <= pass_addr;
          end
        end
        SC_REGION: begin
          if (!region_end) begin
            addr <= addr + 1'b1;
          end else begin
            phase <= alias_on ? SC_ALIAS : SC_IDLE;
            addr  <= alias_lo;
          end
        end
        SC_ALIAS: begin
          if (!window_end) begin
            addr <= addr + 1'b1;
          end else begin
            phase <= SC_IDLE;
          end
        end
        default: phase <= SC_IDLE;
      endcase
    end
  end

  always_comb begin
    case (phase)
      SC_AT:     kind = KIND_AT;
      SC_REGION: kind = KIND_REGION;
      SC_ALIAS:  kind = KIND_ALIAS;
      default:   kind = KIND_NEIGHBOUR;
    endcase
  end

  assign rd.req  = wanted;
  assign rd.addr = instant ? pos[STS_TAP_IDX_W-1:0] : addr[STS_TAP_IDX_W-1:0];

  // TAP POWER
  // The square of each 25-bit magnitude is split into 12- and 13-bit halves,
  // and the partial sums are joined over two stages to keep every add short.
  logic                               tap_valid;
  tap_kind_e                          tap_kind;
  sts_tap_t                           tap;
  logic                               mag_valid;
  tap_kind_e                          mag_kind;
  logic      [             MAG_W-1:0] mag_i;
  logic      [             MAG_W-1:0] mag_q;
  logic                               part_valid;
  tap_kind_e                          part_kind;
  logic      [            2*HI_W-1:0] hh_i;
  logic      [            2*HI_W-1:0] hh_q;
  logic      [         HI_W+LO_W-1:0] hl_i;
  logic      [         HI_W+LO_W-1:0] hl_q;
  logic      [            2*LO_W-1:0] ll_i;
  logic      [            2*LO_W-1:0] ll_q;
  logic                               sum_valid;
  tap_kind_e                          sum_kind;
  logic      [            2*HI_W-1:0] sum_hh;
  logic      [           HI_W+LO_W:0] sum_hl;
  logic      [              2*LO_W:0] sum_ll;
  logic                               join_valid;
  tap_kind_e                          join_kind;
  logic      [TAP_POWER_W-2*LO_W-1:0] join_hi;
  logic      [            2*LO_W+1:0] join_lo;
  logic                               power_valid;
  tap_kind_e                          power_kind;
  logic      [       TAP_POWER_W-1:0] power;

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
    tap_kind <= kind;
    mag_i <= tap.i[MAG_W-1] ? -tap.i : tap.i;
    mag_q <= tap.q[MAG_W-1] ? -tap.q : tap.q;
    mag_kind <= tap_kind;
    hh_i <= mag_i[MAG_W-1:LO_W] * mag_i[MAG_W-1:LO_W];
    hh_q <= mag_q[MAG_W-1:LO_W] * mag_q[MAG_W-1:LO_W];
    hl_i <= mag_i[MAG_W-1:LO_W] * mag_i[LO_W-1:0];
    hl_q <= mag_q[MAG_W-1:LO_W] * mag_q[LO_W-1:0];
    ll_i <= mag_i[LO_W-1:0] * mag_i[LO_W-1:0];
    ll_q <= mag_q[LO_W-1:0] * mag_q[LO_W-1:0];
    part_kind <= mag_kind;
    sum_hh <= hh_i + hh_q;
    sum_hl <= hl_i + hl_q;
    sum_ll <= ll_i + ll_q;
    sum_kind <= part_kind;
    join_lo <= (2 * LO_W + 2)'(sum_ll) + (2 * LO_W + 2)'({sum_hl[LO_W-2:0], LO_W'(0), 1'b0});
    join_hi <= sum_hh + (TAP_POWER_W - 2 * LO_W)'(sum_hl[HI_W+LO_W:LO_W-1]);
    join_kind <= sum_kind;
    power <= {join_hi + (TAP_POWER_W - 2 * LO_W)'(join_lo[2*LO_W+1:2*LO_W]), join_lo[2*LO_W-1:0]};
    power_kind <= join_kind;
  end

  // ENERGY AND ALIASING
  // The carry of the low word is added to the high word one cycle later, and
  // the high word keeps adding it after the last tap, so the sum settles
  // before busy falls. The aliasing taps keep only their largest scaled
  // power, because the threshold is compared once the products are done, so
  // the reads need not wait for it.
  logic    [ENERGY_LO_W-1:0] energy_lo;
  logic    [ENERGY_HI_W-1:0] energy_hi;
  logic                      carry;
  logic    [  ENERGY_LO_W:0] lo_sum;
  logic    [TAP_POWER_W-1:0] region_power;
  logic                      scaled_valid;
  scaled_t                   scaled_power;

  assign region_power = (power_valid && power_kind == KIND_REGION) ? power : '0;
  assign lo_sum = {1'b0, energy_lo} + (ENERGY_LO_W + 1)'(region_power[ENERGY_LO_W-1:0]);

  scaled_t power_scaled;

  assign power_scaled = scale_raw(RAW_W'(power));

  always_ff @(posedge clk) begin
    scaled_power <= scale_shift(power_scaled, EXP_W'(4));
  end

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      energy_lo    <= '0;
      energy_hi    <= '0;
      carry        <= 1'b0;
      alias_seen   <= 1'b0;
      alias_max    <= SCALED_ZERO;
      scaled_valid <= 1'b0;
      at_power     <= '0;
      at_scaled    <= SCALED_ZERO;
      nb_power     <= '0;
    end else begin
      energy_lo <= lo_sum[ENERGY_LO_W-1:0];
      carry <= lo_sum[ENERGY_LO_W];
      energy_hi    <= energy_hi + ENERGY_HI_W'(region_power[TAP_POWER_W-1:ENERGY_LO_W])
          + ENERGY_HI_W'(carry);
      scaled_valid <= power_valid && power_kind == KIND_ALIAS;
      if (scaled_valid) begin
        alias_seen <= 1'b1;
        if (scaled_less(alias_max, scaled_power)) begin
          alias_max <= scaled_power;
        end
      end
      if (power_valid && power_kind == KIND_AT) begin
        at_power  <= RAW_W'(power);
        at_scaled <= power_scaled;
      end
      if (power_valid && power_kind == KIND_NEIGHBOUR && RAW_W'(power) > nb_power) begin
        nb_power <= RAW_W'(power);
      end
    end
  end

  assign energy = {energy_hi, energy_lo};
  assign busy = phase != SC_IDLE || tap_valid || mag_valid || part_valid || sum_valid || join_valid
      || power_valid || scaled_valid || carry;

endmodule
