// Job arbiter that grants the two CIR sources in arrival order.
module eu_fp_arb
  import eu_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    input  logic idle,
    input  logic pre_valid,
    input  logic sts_valid,
    output logic pre_grant,
    output logic sts_grant
);

  // Source whose request is older, preamble when both rose together
  cir_src_e older;

  // A source that is granted while the other waits becomes the younger one,
  // even if it offers its next job at once.
  always_ff @(posedge clk) begin
    if (!rst_n) older <= CIR_PRE;
    else if (pre_grant) older <= sts_valid ? CIR_STS : CIR_PRE;
    else if (sts_grant) older <= CIR_PRE;
    else if (sts_valid && !pre_valid) older <= CIR_STS;
    else if (!sts_valid) older <= CIR_PRE;
  end

  assign pre_grant = idle && pre_valid && (!sts_valid || older == CIR_PRE);
  assign sts_grant = idle && sts_valid && (!pre_valid || older == CIR_STS);

endmodule
