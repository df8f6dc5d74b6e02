// Flat-port wrapper of the ADC interface for the mutant equivalence proofs.
`include "nrx_typedef.svh"

module nrx_adc_if_equiv
  import nrx_pkg::*;
#(
    parameter nrx_cfg_t CFG = NRX_CFG_LR
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  logic                                               dp_rst_ni,
    input  logic                                               adc_valid_i,
    input  logic            [     CFG.par-1:0][ NRX_ADC_W-1:0] adc_sample_i,
    output logic                                               x_valid_o,
    output logic            [     CFG.par-1:0][   NRX_X_W-1:0] x_sample_o,
    output logic            [CFG.sub_adcs-1:0][NRX_SKEW_W-1:0] skew_code_o,
    output logic            [             7:0]                 clip_o,
    input  nrx_adcif_ctrl_t                                    ctrl_i,
    output nrx_adcif_stat_t                                    stat_o
);

  `NRX_TYPEDEF_ALL(CFG)

  nrx_sample_word_t adc_word;
  nrx_sample_word_t x_word;

  assign adc_word.valid  = adc_valid_i;
  assign adc_word.sample = adc_sample_i;
  assign x_valid_o       = x_word.valid;
  assign x_sample_o      = x_word.sample;

  nrx_adc_if #(
      .CFG   (CFG),
      .word_t(nrx_sample_word_t)
  ) u_adc_if (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .dp_rst_ni  (dp_rst_ni),
      .adc_i      (adc_word),
      .x_o        (x_word),
      .skew_code_o(skew_code_o),
      .clip_o     (clip_o),
      .ctrl_i     (ctrl_i),
      .stat_o     (stat_o)
  );

endmodule
