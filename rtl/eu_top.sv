// Top level of the Eucryptite-UWB ranging baseband.
module eu_top
  import eu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // ADC
    input logic                   adc_valid,
    input logic [LANES*ADC_W-1:0] adc_i,
    input logic [LANES*ADC_W-1:0] adc_q,

    // FRONT END
    output logic [AGC_W-1:0] agc_code,
    output logic             rx_en,
    input  logic             pll_lock,

    // TRANSMIT
    output logic                    tx_en,
    output logic [CHIP_LANES*2-1:0] tx_chip,

    // APB4
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [APB_STRB_W-1:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    output logic irq
);

endmodule
