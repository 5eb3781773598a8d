// Forwarding of APB accesses to the unit register ranges.
module eu_regs_range_checker
  import eu_pkg::*;
#(
    parameter int unsigned RANGES = 6
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               psel,
    input logic                               penable,
    input logic                               pready,
    input logic                               pslverr,
    input logic                               start,            // the block takes a setup phase
    input logic                               frame_active,
    input logic                               round_active,
    input logic [RANGES-1:0]                  sel,
    input logic [RANGES-1:0]                  ready,
    input logic [RANGES-1:0]                  err,
    input logic [RANGES-1:0]                  locked,
    input logic [RANGES-1:0]                  frame_lock_only,  // the unit keeps its round lock
    input logic [RANGES-1:0][REG_RANGE_W-1:0] offset,
    input logic [RANGES-1:0][REG_RANGE_W-1:0] last              // highest offset of the range
);

  // LOCK OF THE SETUP CYCLE
  logic setup_frame_active;
  logic setup_round_active;

  always_ff @(posedge clk) begin
    if (start) begin
      setup_frame_active <= frame_active;
      setup_round_active <= round_active;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // SELECTION
  a_one_range :
  assert property ($onehot0(sel));
  a_sel_in_access :
  assert property (sel != '0 |-> psel && penable);

  for (genvar r = 0; r < RANGES; r++) begin : g_range
    a_offset_in_range :
    assert property (sel[r] |-> offset[r] <= last[r]);
    a_no_ready_while_selected :
    assert property (sel[r] |-> !pready);
    a_unit_answers :
    assert property (sel[r] && ready[r] |=> pready && pslverr == $past(err[r]));
    a_waits_for_unit :
    assert property (sel[r] && !ready[r] |=> !pready);
    a_held_until_ready :
    assert property (sel[r] && !ready[r] |=> sel[r] && $stable(offset[r]));
    a_seen_once :
    assert property (sel[r] && ready[r] |=> !sel[r]);
    a_lock :
    assert property (sel[r] |-> locked[r] == (setup_frame_active ||
        (!frame_lock_only[r] && setup_round_active)));
  end

  // COVERAGE
  c_range_waits :
  cover property (sel != '0 && !pready ##1 pready);

endmodule

bind eu_regs eu_regs_range_checker u_range_checker (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pready(pready),
    .pslverr(pslverr),
    .start(start),
    .frame_active(frame_active),
    .round_active(round.active),
    .sel({fifo_bus.sel, round_bus.sel, key_bus.sel, relay_bus.sel, sts_bus.sel, loop_bus.sel}),
    .ready({
      fifo_bus.ready, round_bus.ready, key_bus.ready, relay_bus.ready, sts_bus.ready, loop_bus.ready
    }),
    .err({fifo_bus.err, round_bus.err, key_bus.err, relay_bus.err, sts_bus.err, loop_bus.err}),
    .locked({
      fifo_bus.locked,
      round_bus.locked,
      key_bus.locked,
      relay_bus.locked,
      sts_bus.locked,
      loop_bus.locked
    }),
    .frame_lock_only(6'b110000),
    .offset({
      fifo_bus.offset,
      round_bus.offset,
      key_bus.offset,
      relay_bus.offset,
      sts_bus.offset,
      loop_bus.offset
    }),
    .last({8'hFF, 8'hFF, 8'hFF, 8'h7F, 8'h3F, 8'h3F})
);
