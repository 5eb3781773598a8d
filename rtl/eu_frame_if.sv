// Frame timebase and symbol decisions shared by the receive units.
interface eu_frame_if;
  import eu_pkg::*;

  // TIMEBASE
  logic                  valid;  // samples present this cycle
  csample_t  [LANES-1:0] sample;
  logic      [LANES-1:0] lane_valid;
  sym_addr_t [LANES-1:0] addr;  // frame address 0 to N-1 of each lane
  logic      [LANES-1:0] sym_start;  // lane holds address 0
  sym_cnt_t              sym_count;  // frame number of lane 0, zero at detection
  logic                  detect;  // timebase phase set this cycle, a new frame starts
  rx_state_e             state;

  // DECISIONS
  logic                  dec_valid;  // decision for code symbol dec_sym
  sym_cnt_t              dec_sym;
  trit_t                 dec;
  logic                  dec_last;  // last SFD symbol, committed with its pattern value

  modport timer(
      output valid, sample, lane_valid, addr, sym_start, sym_count, detect, state,
                dec_valid, dec_sym, dec, dec_last
  );
  modport snk(
      input valid, sample, lane_valid, addr, sym_start, sym_count, detect, state,
              dec_valid, dec_sym, dec, dec_last
  );
endinterface
