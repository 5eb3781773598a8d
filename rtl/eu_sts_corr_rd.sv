// Tap stream and reads of the STS correlator through one shared tap read.
module eu_sts_corr_rd
  import eu_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic owned,    // accumulation runs, readers get err
    input logic spacing8,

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

    // SHARED TAP READ
    output logic                         rd_valid,
    output logic     [STS_TAP_IDX_W-1:0] rd_tap,
    input  logic                         rd_data_valid,
    input  sts_tap_t                     rd_data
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

  assign stream_issue = streaming_q && tap_ready;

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

  // ARBITRATION
  logic relay_wait_q;  // relay read issued, answer pending
  logic apb_wait_q;
  logic relay_take;
  logic apb_take;
  logic relay_refuse;
  logic apb_refuse;

  assign nbr_ready = !stream_issue;
  assign relay_take = relay_rd.req && !relay_wait_q && !owned && !stream_issue && !nbr_valid;
  assign apb_take     = apb_rd.req && !apb_wait_q && !owned && !stream_issue && !nbr_valid &&
      !relay_take;
  assign relay_refuse = relay_rd.req && !relay_wait_q && owned;
  assign apb_refuse = apb_rd.req && !apb_wait_q && owned;

  always_comb begin
    rd_valid = 1'b1;
    rd_tap   = STS_TAP_IDX_W'(index_q);
    if (stream_issue) begin
      rd_tap = STS_TAP_IDX_W'(index_q);
    end else if (nbr_valid) begin
      rd_tap = nbr_addr;
    end else if (relay_take) begin
      rd_tap = relay_rd.addr;
    end else if (apb_take) begin
      rd_tap = apb_rd.addr;
    end else begin
      rd_valid = 1'b0;
    end
  end

  // READ PIPELINE, two cycles
  owner_e [1:0] owner;
  idx_t [1:0] issued_idx;
  logic [1:0] issued_last;
  logic answer_relay;
  logic answer_apb;

  always_ff @(posedge clk) begin
    owner[0] <= stream_issue ? OWNER_STREAM : nbr_valid ? OWNER_NBR :
        relay_take ? OWNER_RELAY : OWNER_APB;
    issued_idx[0] <= index_q;
    issued_last[0] <= sent_q + idx_t'(1) == taps;
    owner[1] <= owner[0];
    issued_idx[1] <= issued_idx[0];
    issued_last[1] <= issued_last[0];
  end

  assign answer_relay = rd_data_valid && owner[1] == OWNER_RELAY;
  assign answer_apb   = rd_data_valid && owner[1] == OWNER_APB;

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

  // ANSWERS
  assign tap_valid      = rd_data_valid && owner[1] == OWNER_STREAM;
  assign tap_idx        = cir_idx_t'(issued_idx[1]);
  assign tap_last       = issued_last[1];
  assign tap            = widen(rd_data);
  assign nbr_data_valid = rd_data_valid && owner[1] == OWNER_NBR;
  assign nbr_data       = widen(rd_data);
  assign relay_rd.ack   = answer_relay;
  assign relay_rd.data  = answer_relay ? rd_data : '0;
  assign apb_rd.ack     = answer_apb;
  assign apb_rd.data    = answer_apb ? rd_data : '0;

endmodule
