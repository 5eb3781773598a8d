// Shadow register, tap stream and tap RAM access of the preamble CIR.
module eu_pcir_taps
  import eu_pkg::*;
#(
    localparam int unsigned TAP_BANKS  = 4,
    localparam int unsigned TAP_BANK_W = $clog2(TAP_BANKS),
    localparam int unsigned TAP_ROW_W  = CIR_IDX_W - TAP_BANK_W,
    localparam int unsigned TAP_WORD_W = 64,
    localparam int unsigned COUNT_W    = $clog2(PCIR_LANES) + 1
) (
    input logic clk,
    input logic rst_n,

    input sym_len_t sym_samples,
    input logic     busy,         // the unit owns the tap RAM
    input logic     job_taken,
    input logic     hold,         // stream done, neighbourhood reads open

    // BLOCKS FROM THE LANES
    input  logic                      block_valid,
    input  tap_t     [PCIR_LANES-1:0] block_taps,
    input  cir_idx_t                  block_start,
    input  logic     [   COUNT_W-1:0] block_count,
    input  logic                      block_final,
    output logic                      shadow_empty,

    // TAP STREAM
    output logic     tap_valid,
    input  logic     tap_ready,
    output cir_idx_t tap_idx,
    output tap_t     tap,
    output logic     tap_last,
    output logic     stream_done,

    // NEIGHBOURHOOD READS
    input  logic     rd_valid,
    output logic     rd_ready,
    input  cir_idx_t rd_addr,
    output logic     rd_data_valid,
    output tap_t     rd_data,

    // APB READS
    input  logic     apb_req,
    input  cir_idx_t apb_addr,
    output logic     apb_ack,
    output logic     apb_err,
    output tap_t     apb_data,

    // TAP RAM
    output logic [TAP_BANKS-1:0]                 ram_enable,
    output logic [TAP_BANKS-1:0]                 ram_write_enable,
    output logic [TAP_BANKS-1:0][ TAP_ROW_W-1:0] ram_addr,
    output logic [TAP_BANKS-1:0][TAP_WORD_W-1:0] ram_write_data,
    input  logic [TAP_BANKS-1:0][TAP_WORD_W-1:0] ram_read_data
);

  // SHADOW REGISTER
  tap_t     [PCIR_LANES-1:0] shadow_q;
  logic     [   COUNT_W-1:0] count_q;
  cir_idx_t                  index_q;
  logic                      final_q;

  logic                      take;

  assign shadow_empty = count_q == '0;
  assign tap_valid = !shadow_empty && job_taken;
  assign tap_idx = index_q;
  assign tap = shadow_q[0];
  assign tap_last = final_q && count_q == COUNT_W'(1);
  assign take = tap_valid && tap_ready;
  assign stream_done = take && tap_last;

  // A block is loaded only into an empty register, so a load and a take never meet. A take
  // rotates the register by one tap.
  always_ff @(posedge clk) begin
    if (block_valid) begin
      shadow_q <= block_taps;
      index_q  <= block_start;
      final_q  <= block_final;
    end else if (take) begin
      shadow_q <= {shadow_q[0], shadow_q[PCIR_LANES-1:1]};
      index_q  <= (SYM_LEN_W'(index_q) + 1'b1 == sym_samples) ? '0 : index_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (block_valid) begin
      count_q <= block_count;
    end else if (take) begin
      count_q <= count_q - 1'b1;
    end
  end

  // RAM PORT
  logic rd_take;
  logic apb_take;
  logic apb_pending_q;
  logic apb_err_q;
  logic [TAP_BANK_W-1:0] read_bank_q;

  assign rd_ready = hold;
  assign rd_take  = rd_valid && hold;
  assign apb_take = apb_req && !apb_pending_q;

  always_comb begin
    ram_enable       = '0;
    ram_write_enable = '0;
    ram_addr         = '0;
    ram_write_data   = '0;
    for (int b = 0; b < TAP_BANKS; b++) begin
      ram_write_data[b] = TAP_WORD_W'(tap);
    end
    if (take) begin
      ram_enable[index_q[TAP_BANK_W-1:0]]       = 1'b1;
      ram_write_enable[index_q[TAP_BANK_W-1:0]] = 1'b1;
      ram_addr[index_q[TAP_BANK_W-1:0]]         = index_q[CIR_IDX_W-1:TAP_BANK_W];
    end else if (rd_take) begin
      ram_enable[rd_addr[TAP_BANK_W-1:0]] = 1'b1;
      ram_addr[rd_addr[TAP_BANK_W-1:0]]   = rd_addr[CIR_IDX_W-1:TAP_BANK_W];
    end else if (apb_take && !busy) begin
      ram_enable[apb_addr[TAP_BANK_W-1:0]] = 1'b1;
      ram_addr[apb_addr[TAP_BANK_W-1:0]]   = apb_addr[CIR_IDX_W-1:TAP_BANK_W];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_data_valid <= 1'b0;
      apb_pending_q <= 1'b0;
      apb_err_q     <= 1'b0;
    end else begin
      rd_data_valid <= rd_take;
      apb_pending_q <= apb_take;
      apb_err_q     <= apb_take && busy;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_take) begin
      read_bank_q <= rd_addr[TAP_BANK_W-1:0];
    end else if (apb_take) begin
      read_bank_q <= apb_addr[TAP_BANK_W-1:0];
    end
  end

  assign rd_data  = tap_t'(ram_read_data[read_bank_q][2*TAP_W-1:0]);
  assign apb_ack  = apb_pending_q;
  assign apb_err  = apb_err_q;
  assign apb_data = apb_err_q ? '0 : tap_t'(ram_read_data[read_bank_q][2*TAP_W-1:0]);

endmodule
