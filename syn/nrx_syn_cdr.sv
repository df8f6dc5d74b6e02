// Clock recovery alone at P of 128 between port registers, for unit synthesis.
`include "nrx_typedef.svh"

module nrx_syn_cdr
  import nrx_pkg::*;
#(
    localparam nrx_cfg_t Cfg = NRX_CFG_LR
) (
    input logic clk_i,
    input logic rst_ni,
    input logic y_valid_i,
    input logic [Cfg.par-1:0][NRX_Y_W-1:0] y_sample_i,
    input logic dec_valid_i,
    input logic [Cfg.par-1:0][NRX_SYM_W-1:0] dec_symbol_i,
    input logic [Cfg.par-1:0] dec_flag_i,
    input nrx_level_table_t table_i,
    input nrx_cdr_ctrl_t ctrl_i,
    output logic [NRX_CODE_W-1:0] code_o,
    output nrx_wrap_t wrap_o,
    output nrx_cdr_stat_t stat_o
);

  `NRX_TYPEDEF_ALL(Cfg)

  // INPUT REGISTERS
  nrx_eq_word_t y_q;
  nrx_dec_word_t dec_q;
  nrx_level_table_t table_q;
  nrx_cdr_ctrl_t ctrl_q;

  always_ff @(posedge clk_i) begin
    y_q.valid <= y_valid_i;
    y_q.sample <= y_sample_i;
    dec_q.valid <= dec_valid_i;
    dec_q.symbol <= dec_symbol_i;
    dec_q.flag <= dec_flag_i;
    table_q <= table_i;
    ctrl_q <= ctrl_i;
  end

  // UNIT
  logic [NRX_CODE_W-1:0] unit_code;
  nrx_wrap_t unit_wrap;
  nrx_cdr_stat_t unit_stat;

  nrx_cdr #(
      .CFG(Cfg),
      .y_word_t(nrx_eq_word_t),
      .dec_word_t(nrx_dec_word_t)
  ) u_unit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .dp_rst_ni(rst_ni),
      .y_i(y_q),
      .dec_i(dec_q),
      .table_i(table_q),
      .ctrl_i(ctrl_q),
      .code_o(unit_code),
      .wrap_o(unit_wrap),
      .stat_o(unit_stat)
  );

  // OUTPUT REGISTERS
  always_ff @(posedge clk_i) begin
    code_o <= unit_code;
    wrap_o <= unit_wrap;
    stat_o <= unit_stat;
  end

endmodule
