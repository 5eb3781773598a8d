// First-path results, one pulse per finished job.
interface eu_fp_res_if;
  import eu_pkg::*;

  logic       valid;
  fp_result_t result;

  modport fp(output valid, result);
  modport snk(input valid, result);
endinterface
