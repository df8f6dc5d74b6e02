// Gain loop alone at P of 128 between port registers, for unit synthesis.
`include "nrx_typedef.svh"

module nrx_syn_agc
  import nrx_pkg::*;
#(
    localparam nrx_cfg_t Cfg = NRX_CFG_LR
) (
    input logic clk_i,
    input logic rst_ni,
    input logic dp_rst_ni,
    input logic adc_valid_i,
    input logic [Cfg.par-1:0][NRX_ADC_W-1:0] adc_sample_i,
    input logic run_i,
    input logic hold_i,
    input logic data_mode_i,
    input logic band_down_i,
    input nrx_agc_ctrl_t ctrl_i,
    output logic [NRX_VGA_W-1:0] vga_code_o,
    output logic [NRX_CTLE_W-1:0] ctle_code_o,
    output nrx_agc_stat_t stat_o
);

  `NRX_TYPEDEF_ALL(Cfg)

  // INPUT REGISTERS
  logic dp_rst_q;
  nrx_sample_word_t adc_q;
  logic run_q;
  logic hold_q;
  logic data_mode_q;
  logic band_down_q;
  nrx_agc_ctrl_t ctrl_q;

  always_ff @(posedge clk_i) begin
    dp_rst_q <= dp_rst_ni;
    adc_q.valid <= adc_valid_i;
    adc_q.sample <= adc_sample_i;
    run_q <= run_i;
    hold_q <= hold_i;
    data_mode_q <= data_mode_i;
    band_down_q <= band_down_i;
    ctrl_q <= ctrl_i;
  end

  // UNIT
  logic [NRX_VGA_W-1:0] unit_vga;
  logic [NRX_CTLE_W-1:0] unit_ctle;
  nrx_agc_stat_t unit_stat;

  nrx_agc #(
      .CFG(Cfg),
      .word_t(nrx_sample_word_t)
  ) u_unit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .dp_rst_ni(dp_rst_q),
      .adc_i(adc_q),
      .run_i(run_q),
      .hold_i(hold_q),
      .data_mode_i(data_mode_q),
      .band_down_i(band_down_q),
      .ctrl_i(ctrl_q),
      .vga_code_o(unit_vga),
      .ctle_code_o(unit_ctle),
      .stat_o(unit_stat)
  );

  // OUTPUT REGISTERS
  always_ff @(posedge clk_i) begin
    vga_code_o <= unit_vga;
    ctle_code_o <= unit_ctle;
    stat_o <= unit_stat;
  end

endmodule
