// Sub-ADC correction alone at P of 128 between port registers, for unit synthesis.
`include "nrx_typedef.svh"

module nrx_syn_adc_if
  import nrx_pkg::*;
#(
    localparam nrx_cfg_t Cfg = NRX_CFG_LR
) (
    input logic clk_i,
    input logic rst_ni,
    input logic adc_valid_i,
    input logic [Cfg.par-1:0][NRX_X_W-1:0] adc_sample_i,
    input nrx_adcif_ctrl_t ctrl_i,
    input logic hold_i,
    output logic x_valid_o,
    output logic [Cfg.par-1:0][NRX_X_W-1:0] x_sample_o,
    output logic [Cfg.sub_adcs-1:0][NRX_SKEW_W-1:0] skew_code_o,
    output logic [7:0] clip_o,
    output nrx_adcif_stat_t stat_o
);

  `NRX_TYPEDEF_ALL(Cfg)

  // INPUT REGISTERS
  nrx_sample_word_t adc_q;
  nrx_adcif_ctrl_t  ctrl_q;
  logic             hold_q;

  always_ff @(posedge clk_i) begin
    adc_q.valid <= adc_valid_i;
    adc_q.sample <= adc_sample_i;
    ctrl_q <= ctrl_i;
    hold_q <= hold_i;
  end

  // UNIT
  nrx_sample_word_t unit_x;
  logic [Cfg.sub_adcs-1:0][NRX_SKEW_W-1:0] unit_skew_code;
  logic [7:0] unit_clip;
  nrx_adcif_stat_t unit_stat;

  nrx_adc_if #(
      .CFG(Cfg),
      .word_t(nrx_sample_word_t)
  ) u_unit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .dp_rst_ni(rst_ni),
      .adc_i(adc_q),
      .ctrl_i(ctrl_q),
      .hold_i(hold_q),
      .x_o(unit_x),
      .skew_code_o(unit_skew_code),
      .clip_o(unit_clip),
      .stat_o(unit_stat)
  );

  // OUTPUT REGISTERS
  always_ff @(posedge clk_i) begin
    x_valid_o <= unit_x.valid;
    x_sample_o <= unit_x.sample;
    skew_code_o <= unit_skew_code;
    clip_o <= unit_clip;
    stat_o <= unit_stat;
  end

endmodule
