// Tail class sums of the preamble CIR and the class mean that cancels its code copies.
module eu_fp_copy
  import eu_pkg::*;
#(
    parameter int unsigned CLASS_W = 3  // up to eight classes, a lag of 8 taps
) (
    input  logic               clk,
    input  logic               clear,
    input  logic [        3:0] tail_log2,     // already clamped to the CIR size
    input  logic [        1:0] lag_log2,      // classes 2^lag_log2, 0 with no cancellation
    input  logic               add_valid,     // tail tap
    input  logic [CLASS_W-1:0] add_class,
    input  tap_t               add_tap,
    input  logic [CLASS_W-1:0] select_class,
    output tap_t               mean           // of select_class, one cycle later
);

  localparam int unsigned CLASSES = 1 << CLASS_W;
  localparam int unsigned MEMBERS_LOG2_MAX = 9;  // a 1,024-tap tail over two classes
  localparam int unsigned SUM_W = TAP_W + MEMBERS_LOG2_MAX + 1;
  localparam int unsigned LO_W = 19;
  localparam int unsigned MEAN_W = TAP_W + 1;
  localparam int unsigned HI_W = SUM_W - LO_W;

  typedef logic signed [TAP_W-1:0] part_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  // CLASS SUMS
  // The low half adds in the cycle of the tap and the high half with its carry
  // one cycle later. Each half is its own read-modify-write, so two taps of one
  // class in a row still add up exactly.
  logic [   LO_W-1:0] lo_i       [CLASSES];
  logic [   LO_W-1:0] lo_q       [CLASSES];
  logic [   HI_W-1:0] hi_i       [CLASSES];
  logic [   HI_W-1:0] hi_q       [CLASSES];
  logic [   LO_W-1:0] lo_now_i;
  logic [   LO_W-1:0] lo_now_q;
  logic [   HI_W-1:0] hi_now_i;
  logic [   HI_W-1:0] hi_now_q;
  logic [     LO_W:0] lo_next_i;
  logic [     LO_W:0] lo_next_q;
  logic [   HI_W-1:0] hi_next_i;
  logic [   HI_W-1:0] hi_next_q;
  logic               carry_i;
  logic               carry_q;
  logic               late_valid;
  logic [CLASS_W-1:0] late_class;
  logic [   HI_W-1:0] late_hi_i;
  logic [   HI_W-1:0] late_hi_q;

  always_comb begin
    lo_now_i = '0;
    lo_now_q = '0;
    hi_now_i = '0;
    hi_now_q = '0;
    for (int r = 0; r < CLASSES; r++) begin
      if (add_class == CLASS_W'(r)) begin
        lo_now_i = lo_i[r];
        lo_now_q = lo_q[r];
      end
      if (late_class == CLASS_W'(r)) begin
        hi_now_i = hi_i[r];
        hi_now_q = hi_q[r];
      end
    end
    lo_next_i = (LO_W + 1)'(lo_now_i) + (LO_W + 1)'(add_tap.i[LO_W-1:0]);
    lo_next_q = (LO_W + 1)'(lo_now_q) + (LO_W + 1)'(add_tap.q[LO_W-1:0]);
    hi_next_i = hi_now_i + late_hi_i + HI_W'(carry_i);
    hi_next_q = hi_now_q + late_hi_q + HI_W'(carry_q);
  end

  always_ff @(posedge clk) begin
    if (clear) begin
      for (int r = 0; r < CLASSES; r++) begin
        lo_i[r] <= '0;
        lo_q[r] <= '0;
        hi_i[r] <= '0;
        hi_q[r] <= '0;
      end
      late_valid <= 1'b0;
    end else begin
      for (int r = 0; r < CLASSES; r++) begin
        if (add_valid && add_class == CLASS_W'(r)) begin
          lo_i[r] <= lo_next_i[LO_W-1:0];
          lo_q[r] <= lo_next_q[LO_W-1:0];
        end
        if (late_valid && late_class == CLASS_W'(r)) begin
          hi_i[r] <= hi_next_i;
          hi_q[r] <= hi_next_q;
        end
      end
      late_valid <= add_valid;
    end
  end

  always_ff @(posedge clk) begin
    carry_i    <= lo_next_i[LO_W];
    carry_q    <= lo_next_q[LO_W];
    late_class <= add_class;
    late_hi_i  <= HI_W'($signed(add_tap.i[TAP_W-1:LO_W]));
    late_hi_q  <= HI_W'($signed(add_tap.q[TAP_W-1:LO_W]));
  end

  // CLASS MEAN
  // A class holds 2^(tail_log2 - lag_log2) tail taps when the CIR size is a
  // multiple of the lag, as every preamble CIR is. The clamp only serves a tail
  // that wraps a CIR of another size, where a class can hold one tap more.
  typedef logic signed [MEAN_W-1:0] wide_t;

  function automatic part_t clamp(wide_t value);
    if (value[MEAN_W-1] != value[MEAN_W-2])
      return {value[MEAN_W-1], {(TAP_W - 1) {!value[MEAN_W-1]}}};
    return part_t'(value);
  endfunction

  logic [3:0] members_log2;
  sum_t       chosen_i;
  sum_t       chosen_q;

  assign members_log2 = tail_log2 - 4'(lag_log2);

  always_comb begin
    chosen_i = '0;
    chosen_q = '0;
    for (int r = 0; r < CLASSES; r++) begin
      if (select_class == CLASS_W'(r)) begin
        chosen_i = {hi_i[r], lo_i[r]};
        chosen_q = {hi_q[r], lo_q[r]};
      end
    end
  end

  always_ff @(posedge clk) begin
    mean.i <= clamp(wide_t'(chosen_i >>> members_log2));
    mean.q <= clamp(wide_t'(chosen_q >>> members_log2));
  end

endmodule
