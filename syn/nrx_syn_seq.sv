// Sequencer alone between port registers, for unit synthesis.
module nrx_syn_seq
  import nrx_pkg::*;
#(
    localparam nrx_cfg_t Cfg = NRX_CFG_LR
) (
    input logic clk_i,
    input logic rst_ni,
    input logic dp_rst_ni,
    input nrx_seq_ctrl_t ctrl_i,
    input nrx_cdr_ctrl_t cdr_ctrl_i,
    input logic manual_data_mode_i,
    input logic [NRX_GROUPS-1:0] adapt_freeze_i,
    input logic [NRX_ADC_LOOPS-1:0] adc_freeze_i,
    input nrx_agc_stat_t agc_stat_i,
    input nrx_cdr_stat_t cdr_stat_i,
    input nrx_adapt_stat_t adapt_stat_i,
    input logic low_density_i,
    output nrx_cdr_ctrl_t cdr_ctrl_o,
    output nrx_seq_cmd_t cmd_o,
    output nrx_seq_stat_t stat_o
);

  // INPUT REGISTERS
  logic dp_rst_q;
  nrx_seq_ctrl_t ctrl_q;
  nrx_cdr_ctrl_t cdr_ctrl_q;
  logic manual_data_mode_q;
  logic [NRX_GROUPS-1:0] adapt_freeze_q;
  logic [NRX_ADC_LOOPS-1:0] adc_freeze_q;
  nrx_agc_stat_t agc_stat_q;
  nrx_cdr_stat_t cdr_stat_q;
  nrx_adapt_stat_t adapt_stat_q;
  logic low_density_q;

  always_ff @(posedge clk_i) begin
    dp_rst_q <= dp_rst_ni;
    ctrl_q <= ctrl_i;
    cdr_ctrl_q <= cdr_ctrl_i;
    manual_data_mode_q <= manual_data_mode_i;
    adapt_freeze_q <= adapt_freeze_i;
    adc_freeze_q <= adc_freeze_i;
    agc_stat_q <= agc_stat_i;
    cdr_stat_q <= cdr_stat_i;
    adapt_stat_q <= adapt_stat_i;
    low_density_q <= low_density_i;
  end

  // UNIT
  nrx_cdr_ctrl_t unit_cdr_ctrl;
  nrx_seq_cmd_t  unit_cmd;
  nrx_seq_stat_t unit_stat;

  nrx_seq #(
      .CFG(Cfg)
  ) u_unit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .dp_rst_ni(dp_rst_q),
      .ctrl_i(ctrl_q),
      .cdr_ctrl_i(cdr_ctrl_q),
      .manual_data_mode_i(manual_data_mode_q),
      .adapt_freeze_i(adapt_freeze_q),
      .adc_freeze_i(adc_freeze_q),
      .agc_stat_i(agc_stat_q),
      .cdr_stat_i(cdr_stat_q),
      .adapt_stat_i(adapt_stat_q),
      .low_density_i(low_density_q),
      .cdr_ctrl_o(unit_cdr_ctrl),
      .cmd_o(unit_cmd),
      .stat_o(unit_stat)
  );

  // OUTPUT REGISTERS
  always_ff @(posedge clk_i) begin
    cdr_ctrl_o <= unit_cdr_ctrl;
    cmd_o <= unit_cmd;
    stat_o <= unit_stat;
  end

endmodule
