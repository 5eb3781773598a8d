// Frame-start latch and the boundary time T(B) of the frame after the SFD.
module eu_sfd_boundary
  import eu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CONTROL
    input logic     clear,     // detection, drop or abort
    input logic     request,   // SFD found
    input sym_cnt_t req_count, // frame that starts at B

    // FRAME START AT THE TIMEBASE OUTPUT
    input logic     start_valid,
    input lane_t    start_lane,
    input frac_t    start_phase,
    input logic     start_gap,
    input sym_cnt_t start_count,
    input ts_t      counter,

    // BOUNDARY
    output logic finishing,  // boundary follows in the next cycle
    output logic boundary,
    output ts_t boundary_time
);

  localparam int unsigned OFFSET_W = 14;
  localparam int unsigned HALF_W = TS_W / 2;
  localparam int signed PORT_UNITS = int'(UNITS_PER_CYCLE * RX_PORT_LATENCY);

  typedef logic signed [OFFSET_W-1:0] offset_t;

  // MARK
  offset_t  start_offset;
  logic     mark_valid_q;
  sym_cnt_t mark_count_q;
  ts_t      mark_time_q;
  offset_t  mark_offset_q;

  // 64 lane + phase is the concatenation of the two fields.
  assign start_offset = offset_t'({start_lane, start_phase}) - offset_t'(PORT_UNITS) -
      (start_gap ? offset_t'(UNITS_PER_SAMPLE) : offset_t'(0));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mark_valid_q <= 1'b0;
    end else if (clear) begin
      mark_valid_q <= 1'b0;
    end else if (start_valid) begin
      mark_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start_valid) begin
      mark_count_q  <= start_count;
      mark_time_q   <= counter;
      mark_offset_q <= start_offset;
    end
  end

  // PENDING REQUEST
  logic     pending_q;
  sym_cnt_t pending_count_q;
  logic     fire;

  assign fire = pending_q && mark_valid_q && (mark_count_q == pending_count_q) && !clear;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
    end else if (clear || fire) begin
      pending_q <= 1'b0;
    end else if (request) begin
      pending_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (request) begin
      pending_count_q <= req_count;
    end
  end

  // SPLIT SUM
  ts_t               offset_ext;
  logic              sum_valid_q;
  logic [  HALF_W:0] sum_lo_q;
  logic [HALF_W-1:0] time_hi_q;
  logic [HALF_W-1:0] offset_hi_q;

  assign offset_ext = ts_t'(mark_offset_q);
  assign finishing  = sum_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_valid_q <= 1'b0;
      boundary    <= 1'b0;
    end else begin
      sum_valid_q <= fire;
      boundary    <= sum_valid_q && !clear;
    end
  end

  always_ff @(posedge clk) begin
    if (fire) begin
      sum_lo_q    <= {1'b0, mark_time_q[HALF_W-1:0]} + {1'b0, offset_ext[HALF_W-1:0]};
      time_hi_q   <= mark_time_q[TS_W-1:HALF_W];
      offset_hi_q <= offset_ext[TS_W-1:HALF_W];
    end
    if (sum_valid_q) begin
      boundary_time <= {time_hi_q + offset_hi_q + HALF_W'(sum_lo_q[HALF_W]), sum_lo_q[HALF_W-1:0]};
    end
  end

endmodule
