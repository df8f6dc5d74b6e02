// Long-reach adaptation engine alone at P of 128 between port registers, for unit synthesis.
`include "nrx_typedef.svh"

module nrx_syn_adapt
  import nrx_pkg::*;
#(
    localparam nrx_cfg_t Cfg = NRX_CFG_LR
) (
    input logic clk_i,
    input logic rst_ni,
    input logic dp_rst_ni,
    input logic x_valid_i,
    input logic [Cfg.par-1:0][NRX_X_W-1:0] x_sample_i,
    input logic y_valid_i,
    input logic [Cfg.par-1:0][NRX_Y_W-1:0] y_sample_i,
    input logic dec_valid_i,
    input logic [Cfg.par-1:0][NRX_SYM_W-1:0] dec_symbol_i,
    input nrx_level_table_t table_i,
    input logic low_density_i,
    input logic [NRX_MAX_TAPS-1:0][NRX_COEF_W-1:0] active_i,
    input nrx_adapt_ctrl_t ctrl_i,
    input logic [NRX_GROUPS-1:0] seq_freeze_i,
    input logic data_step_i,
    input logic [NRX_PRESET_W-1:0] preset_i,
    output nrx_bank_req_t bank_o,
    output nrx_levels_ctrl_t levels_o,
    output logic [NRX_GROUPS-1:0] owns_o,
    output nrx_adapt_stat_t stat_o
);

  `NRX_TYPEDEF_ALL(Cfg)

  // INPUT REGISTERS
  logic dp_rst_q;
  nrx_sample_word_t x_q;
  nrx_eq_word_t y_q;
  nrx_dec_word_t dec_q;
  nrx_level_table_t table_q;
  logic low_density_q;
  logic [NRX_MAX_TAPS-1:0][NRX_COEF_W-1:0] active_q;
  nrx_adapt_ctrl_t ctrl_q;
  logic [NRX_GROUPS-1:0] seq_freeze_q;
  logic data_step_q;
  logic [NRX_PRESET_W-1:0] preset_q;

  always_ff @(posedge clk_i) begin
    dp_rst_q <= dp_rst_ni;
    x_q.valid <= x_valid_i;
    x_q.sample <= x_sample_i;
    y_q.valid <= y_valid_i;
    y_q.sample <= y_sample_i;
    dec_q.valid <= dec_valid_i;
    dec_q.symbol <= dec_symbol_i;
    dec_q.flag <= '0;
    table_q <= table_i;
    low_density_q <= low_density_i;
    active_q <= active_i;
    ctrl_q <= ctrl_i;
    seq_freeze_q <= seq_freeze_i;
    data_step_q <= data_step_i;
    preset_q <= preset_i;
  end

  // UNIT
  nrx_bank_req_t unit_bank;
  nrx_levels_ctrl_t unit_levels;
  logic [NRX_GROUPS-1:0] unit_owns;
  nrx_adapt_stat_t unit_stat;

  nrx_adapt #(
      .CFG(Cfg),
      .x_word_t(nrx_sample_word_t),
      .y_word_t(nrx_eq_word_t),
      .dec_word_t(nrx_dec_word_t)
  ) u_unit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .dp_rst_ni(dp_rst_q),
      .x_i(x_q),
      .y_i(y_q),
      .dec_i(dec_q),
      .table_i(table_q),
      .low_density_i(low_density_q),
      .active_i(active_q),
      .ctrl_i(ctrl_q),
      .seq_freeze_i(seq_freeze_q),
      .data_step_i(data_step_q),
      .preset_i(preset_q),
      .bank_o(unit_bank),
      .levels_o(unit_levels),
      .owns_o(unit_owns),
      .stat_o(unit_stat)
  );

  // OUTPUT REGISTERS
  always_ff @(posedge clk_i) begin
    bank_o   <= unit_bank;
    levels_o <= unit_levels;
    owns_o   <= unit_owns;
    stat_o   <= unit_stat;
  end

endmodule
