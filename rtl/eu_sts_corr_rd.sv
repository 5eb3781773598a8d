// Tap stream and reads of the STS correlator through one shared tap read.
module eu_sts_corr_rd
  import eu_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       owned,      // accumulation runs, readers get err
    input logic       spacing8,
    input logic [1:0] ring_phase,

    // TAP STREAM
    input  logic           stream_start,
    input  cir_idx_t       tail_start,
    input  logic     [3:0] tail_log2,
    input  logic           tap_ready,
    output logic           tap_valid,
    output cir_idx_t       tap_idx,
    output tap_t           tap,
    output logic           tap_last,

    // NEIGHBOURHOOD READS
    input  logic                     nbr_valid,
    output logic                     nbr_ready,
    input  logic [STS_TAP_IDX_W-1:0] nbr_addr,
    output logic                     nbr_data_valid,
    output tap_t                     nbr_data,

    // TAP WINDOW AND RELAY READS
    eu_sts_rd_if.corr apb_rd,
    eu_sts_rd_if.corr relay_rd,

    // RING HEADS
    output logic     [STS_ROW_W-1:0] head_row,
    input  sts_tap_t [    LANES-1:0] head_taps
);

  localparam int unsigned IDX_W = STS_TAP_IDX_W + 1;  // counts up to W

  typedef logic [IDX_W-1:0] idx_t;

  typedef enum logic [1:0] {
    OWNER_STREAM,
    OWNER_NBR,
    OWNER_RELAY,
    OWNER_APB
  } owner_e;

  // STREAM ORDER, tail first, then the other taps in increasing index
  idx_t taps;
  idx_t tail_len;
  idx_t tail_first;
  idx_t tail_end;
  idx_t rest_first;
  logic tail_wraps;

  always_comb begin
    logic [3:0] exponent;

    taps = spacing8 ? idx_t'(STS_TAPS_MAX) : idx_t'(STS_TAPS_MAX / 2);
    exponent   = spacing8 ? ((tail_log2 > 4'd8) ? 4'd8 : tail_log2) :
        ((tail_log2 > 4'd7) ? 4'd7 : tail_log2);
    tail_len = idx_t'(1) << exponent;
    tail_first = (tail_start >= cir_idx_t'(taps)) ? '0 : idx_t'(tail_start);
    tail_end = tail_first + tail_len;
    tail_wraps = tail_end > taps;
    rest_first = tail_wraps ? tail_end - taps : (tail_first == '0) ? tail_len : '0;
  end

  logic streaming_q;
  idx_t sent_q;
  idx_t index_q;
  logic stream_issue;
  idx_t index_next;

  always_comb begin
    idx_t step;

    step = index_q + idx_t'(1);
    if (sent_q + idx_t'(1) == tail_len) begin
      index_next = rest_first;
    end else if (sent_q + idx_t'(1) < tail_len) begin
      index_next = (step == taps) ? '0 : step;
    end else begin
      index_next = (step == tail_first) ? tail_end : step;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      streaming_q <= 1'b0;
      sent_q      <= '0;
      index_q     <= '0;
    end else if (stream_start) begin
      streaming_q <= 1'b1;
      sent_q      <= '0;
      index_q     <= tail_first;
    end else if (stream_issue) begin
      streaming_q <= sent_q + idx_t'(1) != taps;
      sent_q      <= sent_q + idx_t'(1);
      index_q     <= index_next;
    end
  end

  // READ ENGINE, one request at a time
  logic                       pending_q;
  owner_e                     owner_q;
  logic   [STS_TAP_IDX_W-1:0] tap_q;
  idx_t                       request_index_q;
  logic                       last_q;
  logic   [    STS_ROW_W-1:0] row;
  logic   [              1:0] phase;
  lane_t                      lane;
  logic                       hit;
  logic                       head_seen_q;  // the heads held the request's phase a cycle ago
  logic                       outside;  // index at or past W, answered with zero
  logic                       capture;
  logic                       done;
  logic                       accept;

  // Tap t sits in row t / P, phase (t mod P) / 4 and lane t mod 4.
  assign row      = spacing8 ? tap_q[7:4] : tap_q[6:3];
  assign phase    = spacing8 ? tap_q[3:2] : {1'b0, tap_q[2]};
  assign lane     = tap_q[1:0];
  assign head_row = row;

  // GROUP OF FOUR TAPS
  logic                     group_valid_q;
  logic     [STS_ROW_W-1:0] group_row_q;
  logic     [          1:0] group_phase_q;
  sts_tap_t [    LANES-1:0] group_q;

  assign hit    = group_valid_q && group_row_q == row && group_phase_q == phase;
  assign outside = idx_t'(tap_q) >= taps;
  assign capture = pending_q && !outside && !hit && head_seen_q;
  assign done   = pending_q && (outside || hit || head_seen_q);
  assign accept = !pending_q || done;

  // The ring heads arrive a cycle after the row leaves, so a request is served
  // in the cycle after its phase was at the heads.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_seen_q <= 1'b0;
    end else begin
      head_seen_q <= pending_q && !done && ring_phase == phase;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_valid_q <= 1'b0;
    end else if (owned) begin
      group_valid_q <= 1'b0;
    end else if (capture) begin
      group_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (capture) begin
      group_row_q   <= row;
      group_phase_q <= phase;
      group_q       <= head_taps;
    end
  end

  // ARBITRATION
  logic relay_wait_q;  // relay read taken, answer pending
  logic apb_wait_q;
  logic nbr_take;
  logic relay_take;
  logic apb_take;
  logic relay_refuse;
  logic apb_refuse;

  assign stream_issue = streaming_q && tap_ready && accept;
  assign nbr_ready = accept && !stream_issue;
  assign nbr_take = nbr_valid && nbr_ready;
  assign relay_take   = relay_rd.req && !relay_wait_q && !owned && accept && !stream_issue &&
      !nbr_valid;
  assign apb_take     = apb_rd.req && !apb_wait_q && !owned && accept && !stream_issue &&
      !nbr_valid && !relay_take;
  assign relay_refuse = relay_rd.req && !relay_wait_q && owned;
  assign apb_refuse = apb_rd.req && !apb_wait_q && owned;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
    end else if (accept) begin
      pending_q <= stream_issue || nbr_take || relay_take || apb_take;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      owner_q   <= stream_issue ? OWNER_STREAM : nbr_take ? OWNER_NBR :
          relay_take ? OWNER_RELAY : OWNER_APB;
      tap_q     <= stream_issue ? STS_TAP_IDX_W'(index_q) : nbr_take ? nbr_addr :
          relay_take ? relay_rd.addr : apb_rd.addr;
      request_index_q <= index_q;
      last_q <= sent_q + idx_t'(1) == taps;
    end
  end

  // ANSWERS, one cycle after the request is served
  logic     answer_q;
  owner_e   answer_owner_q;
  idx_t     answer_index_q;
  logic     answer_last_q;
  sts_tap_t answer_data_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      answer_q <= 1'b0;
    end else begin
      answer_q <= done;
    end
  end

  always_ff @(posedge clk) begin
    if (done) begin
      answer_owner_q <= owner_q;
      answer_index_q <= request_index_q;
      answer_last_q  <= last_q;
      answer_data_q  <= outside ? '0 : hit ? group_q[lane] : head_taps[lane];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      relay_wait_q <= 1'b0;
      apb_wait_q   <= 1'b0;
      relay_rd.err <= 1'b0;
      apb_rd.err   <= 1'b0;
    end else begin
      relay_rd.err <= relay_refuse;
      apb_rd.err   <= apb_refuse;
      if (relay_take || relay_refuse) begin
        relay_wait_q <= 1'b1;
      end else if (relay_rd.ack || relay_rd.err) begin
        relay_wait_q <= 1'b0;
      end
      if (apb_take || apb_refuse) begin
        apb_wait_q <= 1'b1;
      end else if (apb_rd.ack || apb_rd.err) begin
        apb_wait_q <= 1'b0;
      end
    end
  end

  function automatic tap_t widen(sts_tap_t value);
    return '{q: TAP_W'(value.q), i: TAP_W'(value.i)};
  endfunction

  assign tap_valid      = answer_q && answer_owner_q == OWNER_STREAM;
  assign tap_idx        = cir_idx_t'(answer_index_q);
  assign tap_last       = answer_last_q;
  assign tap            = widen(answer_data_q);
  assign nbr_data_valid = answer_q && answer_owner_q == OWNER_NBR;
  assign nbr_data       = widen(answer_data_q);
  assign relay_rd.ack   = answer_q && answer_owner_q == OWNER_RELAY;
  assign relay_rd.data  = relay_rd.ack ? answer_data_q : '0;
  assign apb_rd.ack     = answer_q && answer_owner_q == OWNER_APB;
  assign apb_rd.data    = apb_rd.ack ? answer_data_q : '0;

endmodule
