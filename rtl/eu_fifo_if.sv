// Round controller to the result FIFO: whole-record push and word pop.
interface eu_fifo_if;
  import eu_pkg::*;

  logic                         push;
  record_t                      record;  // word 0 is the header
  logic                         pop;
  apb_data_t                    pop_data;  // head word, valid when not empty
  logic                         empty;
  logic      [FIFO_LEVEL_W-1:0] level;  // words held
  logic                         overflow;  // the record pushed in the last cycle was dropped

  modport user(output push, record, pop, input pop_data, empty, level, overflow);
  modport fifo(input push, record, pop, output pop_data, empty, level, overflow);
endinterface
