// Plain flop model of the ASAP7 DFFHQx4 cell for Verilator.
module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);

  // The library model clocks D through nets that only its specify block
  // drives, and Verilator ignores specify blocks.
  always @(posedge CLK) Q <= D;

endmodule
