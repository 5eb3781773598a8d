// Round controller to the register block and to the STS counter block.
interface eu_round_if;
  import eu_pkg::*;

  // ROUND TO REGISTERS
  logic active;  // locks the configuration and refuses the CTRL starts
  logic rx_start;  // one-cycle requests, passed on as CTRL commands are
  logic tx_start;
  ts_t tx_time;  // RMARKER time of the round's TX, held while active
  logic frame_abort;  // end the active frame as CTRL ABORT does
  logic arm_error;  // START refused
  logic round_done;  // a round ended or was aborted
  logic record;  // a record went into the FIFO
  logic fifo_ovf;  // a record found no room

  // REGISTERS TO ROUND
  logic start_ok;  // legal pair, STS layout and key, RX_WINDOW set, nothing busy

  // ROUND TO STS COUNTER BLOCK
  logic [STS_BLOCK_OFFSET_W-1:0] block_offset;  // B i for the frame in progress
  logic advance;  // add block_offset to STS_CTR, with the round still active

  modport round(
      output active, rx_start, tx_start, tx_time, frame_abort, arm_error, round_done, record, fifo_ovf,
      output block_offset, advance,
      input start_ok
  );
  modport regs(
      input active, rx_start, tx_start, tx_time, frame_abort, arm_error, round_done, record, fifo_ovf,
      output start_ok
  );
  modport regs_cfg(input active, tx_time);
  modport regs_ctrl(input active, rx_start, tx_start, frame_abort, output start_ok);
  modport regs_status(input arm_error, round_done, record, fifo_ovf);
  modport sts(input block_offset, advance);
endinterface
