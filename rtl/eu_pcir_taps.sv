// Shadow register, tap stream and tap RAM access of the preamble CIR.
module eu_pcir_taps
  import eu_pkg::*;
#(
    localparam int unsigned TAP_BANKS  = 4,
    localparam int unsigned TAP_BANK_W = $clog2(TAP_BANKS),
    localparam int unsigned TAP_ROW_W  = CIR_IDX_W - TAP_BANK_W,
    localparam int unsigned TAP_WORD_W = 64,
    localparam int unsigned COUNT_W    = $clog2(PCIR_LANES) + 1,
    localparam int unsigned GROUP_W    = 4,                       // adder group of a lane
    localparam int unsigned CARRY_W    = TAP_W / GROUP_W - 1,
    localparam int unsigned PART_W     = TAP_W + CARRY_W
) (
    input logic clk,
    input logic rst_n,

    input sym_len_t sym_samples,
    input logic     busy,         // the unit owns the tap RAM
    input logic     job_taken,
    input logic     hold,         // stream done, neighbourhood reads open

    // BLOCKS FROM THE LANES
    input  logic                                    block_valid,
    input  logic     [PCIR_LANES-1:0][2*PART_W-1:0] block_taps,   // sums and group carries
    input  cir_idx_t                                block_start,
    input  logic     [   COUNT_W-1:0]               block_count,
    input  logic                                    block_final,
    output logic                                    shadow_empty,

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
  typedef struct packed {
    logic [CARRY_W-1:0] carry;  // into groups 1 and up
    logic [TAP_W-1:0]   value;
  } part_t;

  typedef struct packed {
    part_t q;
    part_t i;
  } lane_t;

  function automatic logic signed [TAP_W-1:0] resolve(part_t part);
    logic [TAP_W-1:0] carries;
    carries = '0;
    for (int g = 1; g <= CARRY_W; g++) begin
      carries[g*GROUP_W] = part.carry[g-1];
    end
    return part.value + carries;
  endfunction

  lane_t    [PCIR_LANES-1:0] shadow_q;
  lane_t                     head;
  logic     [   COUNT_W-1:0] count_q;
  logic     [PCIR_LANES-1:0] read_q;  // one-hot, next tap of the block
  cir_idx_t                  index_q;
  logic                      final_q;

  logic                      take;

  assign shadow_empty = count_q == '0;
  assign tap_valid = !shadow_empty && job_taken;
  assign tap_idx = index_q;
  // The shadow register is read and loaded through AND-OR terms with one-hot selects, which map
  // to far fewer cells than an indexed multiplexer.
  always_comb begin
    head = '0;
    for (int j = 0; j < PCIR_LANES; j++) begin
      head = head | (shadow_q[j] & {$bits(lane_t) {read_q[j]}});
    end
  end

  assign tap = '{i: resolve(head.i), q: resolve(head.q)};
  assign tap_last = final_q && count_q == COUNT_W'(1);
  assign take = tap_valid && tap_ready;
  assign stream_done = take && tap_last;

  always_ff @(posedge clk) begin
    for (int j = 0; j < PCIR_LANES; j++) begin
      shadow_q[j] <= (lane_t'(block_taps[j]) & {$bits(lane_t) {block_valid}}) |
          (shadow_q[j] & {$bits(lane_t) {!block_valid}});
    end
    if (block_valid) begin
      read_q  <= PCIR_LANES'(1'b1);
      index_q <= block_start;
      final_q <= block_final;
    end else if (take) begin
      read_q  <= read_q << 1;
      index_q <= (SYM_LEN_W'(index_q) + 1'b1 == sym_samples) ? '0 : index_q + 1'b1;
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
