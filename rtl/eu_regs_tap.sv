// Reads of the preamble and STS tap windows for the register block.
module eu_regs_tap
  import eu_pkg::*;
  import eu_regs_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
          eu_regs_apb_if.tap apb,
          eu_tap_rd_if.regs  tap_rd,
          eu_sts_rd_if.user  sts_rd
);

  localparam int unsigned TAP_HALF_LSB = 2;  // I word, then Q word
  localparam int unsigned TAP_IDX_LSB = 3;

  typedef enum logic {
    TAP_IDLE,
    TAP_WAIT
  } tap_state_e;

  // One sequence serves both windows, so at most one tap read is in flight.
  tap_state_e tap_state;
  logic       window_sel;
  logic       tap_sts;  // the read goes to the STS taps
  logic       tap_q_half;
  logic       tap_start;
  logic       tap_answer;
  logic       tap_answer_err;
  apb_data_t  tap_word;

  assign window_sel = apb.sel == SEL_TAP || apb.sel == SEL_STS_TAP;
  assign tap_start = apb.access && !apb.write && window_sel && tap_state == TAP_IDLE;
  assign tap_answer = tap_sts ? (sts_rd.ack || sts_rd.err) : (tap_rd.ack || tap_rd.err);
  assign tap_answer_err = tap_sts ? sts_rd.err : tap_rd.err;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tap_state <= TAP_IDLE;
      tap_rd.req <= 1'b0;
      tap_rd.addr <= '0;
      sts_rd.req <= 1'b0;
      sts_rd.addr <= '0;
      tap_sts <= 1'b0;
      tap_q_half <= 1'b0;
    end else begin
      case (tap_state)
        TAP_IDLE: begin
          if (tap_start) begin
            tap_state   <= TAP_WAIT;
            tap_rd.req  <= apb.sel == SEL_TAP;
            tap_rd.addr <= apb.addr[TAP_IDX_LSB+:CIR_IDX_W];
            sts_rd.req  <= apb.sel == SEL_STS_TAP;
            sts_rd.addr <= apb.addr[TAP_IDX_LSB+:STS_TAP_IDX_W];
            tap_sts     <= apb.sel == SEL_STS_TAP;
            tap_q_half  <= apb.addr[TAP_HALF_LSB];
          end
        end
        TAP_WAIT: begin
          if (tap_answer) begin
            tap_state  <= TAP_IDLE;
            tap_rd.req <= 1'b0;
            sts_rd.req <= 1'b0;
          end
        end
      endcase
    end
  end

  // RESPONSE
  // The register block takes the word into its read data flops in the answer cycle.
  always_comb begin
    if (tap_state != TAP_WAIT || !tap_answer || tap_answer_err) begin
      tap_word = '0;
    end else if (tap_sts) begin
      tap_word = tap_q_half ? APB_DATA_W'(sts_rd.data.q) : APB_DATA_W'(sts_rd.data.i);
    end else begin
      tap_word = tap_q_half ? APB_DATA_W'(tap_rd.data.q) : APB_DATA_W'(tap_rd.data.i);
    end
  end

  assign apb.tap_done  = tap_state == TAP_WAIT && tap_answer;
  assign apb.tap_err   = tap_answer_err;
  assign apb.tap_rdata = tap_word;

endmodule
