// Quad sequencer of the STS correlator: pulse slots, polarity pops and the polarity window.
module eu_sts_corr_seq
  import eu_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic                               clear,
    input logic                               spacing8,
    input logic [             STS_SEGS_W-1:0] segs,
    input logic [       STS_SEG_KCHIPS_W-1:0] seg_kchips,
    input logic [STS_GAP_W-STS_GAP_ALIGN-1:0] gap_blocks,  // gap in 8-chip blocks

    // SAMPLE FIFO
    input  logic                 fifo_empty,
    input  csample_t [LANES-1:0] fifo_quad,
    output logic                 pop,

    // RING HEADS
    input logic [1:0] ring_phase,

    // POLARITIES
    input logic run,  // the correlator owns the taps
    input logic pol_valid,
    input logic pol,
    output logic pol_ready,

    // ACCUMULATE
    output logic                    acc_valid,
    output logic     [         1:0] acc_phase,
    output csample_t [   LANES-1:0] acc_sample,
    output logic     [STS_ROWS-1:0] row_valid,
    output logic     [STS_ROWS-1:0] row_pol,

    // STATUS
    output logic                    idle,   // no quad in flight
    output logic [STS_PULSES_W-1:0] pulses
);

  localparam int unsigned SLOT_W = STS_SEG_KCHIPS_W + 8;

  typedef enum logic [1:0] {
    SLOT_SEG,
    SLOT_GAP,
    SLOT_END
  } slot_e;

  typedef logic [SLOT_W-1:0] slot_cnt_t;

  // LAYOUT IN PULSE SLOTS
  slot_cnt_t seg_slots;
  slot_cnt_t gap_slots;

  assign seg_slots = spacing8 ? slot_cnt_t'({seg_kchips, 7'd0}) : slot_cnt_t'({seg_kchips, 8'd0});
  assign gap_slots = spacing8 ? slot_cnt_t'(gap_blocks) : slot_cnt_t'({gap_blocks, 1'b0});

  // POLARITY BUFFER STATE
  localparam int unsigned HOLD = 4;
  localparam int unsigned HOLD_W = $clog2(HOLD + 1);

  logic      [        HOLD-1:0] hold_q;  // oldest polarity in bit 0
  logic      [      HOLD_W-1:0] held_q;
  logic      [STS_PULSES_W-1:0] fetched_q;
  logic      [STS_PULSES_W-1:0] frame_pulses;
  logic                         take;
  logic                         use_pol;
  logic                         next_pol;

  // QUAD COUNT
  logic      [             1:0] phase_q;
  slot_e                        mode_q;
  slot_cnt_t                    slots_left_q;
  logic      [  STS_SEGS_W-1:0] segs_left_q;
  logic                         enter;
  logic                         pulse;
  logic      [             1:0] last_phase;

  assign last_phase = spacing8 ? 2'd3 : 2'd1;

  // A quad reaches the lanes two cycles after its pop, and its phase must then
  // be at the ring heads.
  logic [1:0] head_phase;
  logic       aligned;

  assign head_phase = spacing8 ? ring_phase + 2'd2 : {1'b0, ring_phase[0]};
  assign aligned    = phase_q == head_phase;
  assign enter      = phase_q == '0;
  assign pulse      = enter && mode_q == SLOT_SEG;
  assign pop        = !fifo_empty && aligned && (!pulse || held_q != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q      <= '0;
      mode_q       <= SLOT_END;
      slots_left_q <= '0;
      segs_left_q  <= '0;
      pulses       <= '0;
    end else if (clear) begin
      phase_q      <= '0;
      mode_q       <= SLOT_SEG;
      slots_left_q <= seg_slots;
      segs_left_q  <= segs;
      pulses       <= '0;
    end else if (pop) begin
      phase_q <= (phase_q == last_phase) ? '0 : phase_q + 2'd1;
      if (pulse) begin
        pulses <= pulses + STS_PULSES_W'(1);
      end
      if (enter && mode_q != SLOT_END) begin
        slots_left_q <= slots_left_q - slot_cnt_t'(1);
        if (slots_left_q == slot_cnt_t'(1)) begin
          if (mode_q == SLOT_GAP) begin
            mode_q       <= SLOT_SEG;
            slots_left_q <= seg_slots;
          end else if (segs_left_q == STS_SEGS_W'(1)) begin
            mode_q <= SLOT_END;
          end else if (gap_slots == '0) begin
            slots_left_q <= seg_slots;
            segs_left_q  <= segs_left_q - STS_SEGS_W'(1);
          end else begin
            mode_q       <= SLOT_GAP;
            slots_left_q <= gap_slots;
            segs_left_q  <= segs_left_q - STS_SEGS_W'(1);
          end
        end
      end
    end
  end

  // POLARITY BUFFER
  // Polarities are fetched ahead of their slots, so a short gap in the
  // generator output does not cost the sequencer a ring turn.
  assign frame_pulses = STS_PULSES_W'(segs) * (spacing8 ? STS_PULSES_W'({seg_kchips, 7'd0}) :
      STS_PULSES_W'({seg_kchips, 8'd0}));
  assign pol_ready = run && pol_valid && held_q != HOLD_W'(HOLD) && fetched_q != frame_pulses;
  assign take = pol_ready;
  assign use_pol = pop && pulse;
  assign next_pol = hold_q[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q    <= '0;
      fetched_q <= '0;
    end else if (clear) begin
      held_q    <= '0;
      fetched_q <= '0;
    end else begin
      held_q <= held_q + HOLD_W'(take) - HOLD_W'(use_pol);
      if (take) begin
        fetched_q <= fetched_q + STS_PULSES_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    logic [HOLD-1:0] shifted;

    shifted = use_pol ? (hold_q >> 1) : hold_q;
    if (take) begin
      shifted[$clog2(HOLD)'(held_q-HOLD_W'(use_pol))] = pol;
    end
    hold_q <= shifted;
  end

  // PIPELINE, pop then RAM read then accumulate
  logic       s1_valid;
  logic [1:0] s1_phase;
  logic       s1_enter;
  logic       s1_pulse;
  logic       s1_pol;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid  <= 1'b0;
      acc_valid <= 1'b0;
    end else begin
      s1_valid  <= pop && !clear;
      acc_valid <= s1_valid && !clear;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      s1_phase <= phase_q;
      s1_enter <= enter;
      s1_pulse <= pulse;
      s1_pol   <= next_pol;
    end
    if (s1_valid) begin
      acc_phase  <= s1_phase;
      acc_sample <= fifo_quad;
    end
  end

  // POLARITY WINDOW, row k holds the slot k periods back
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_valid <= '0;
      row_pol   <= '0;
    end else if (clear) begin
      row_valid <= '0;
      row_pol   <= '0;
    end else if (s1_valid && s1_enter) begin
      row_valid <= {row_valid[STS_ROWS-2:0], s1_pulse};
      row_pol   <= {row_pol[STS_ROWS-2:0], s1_pulse && s1_pol};
    end
  end

  assign idle = !s1_valid && !acc_valid;

endmodule
