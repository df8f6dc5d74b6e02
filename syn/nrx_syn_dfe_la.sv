// Look-ahead DFE alone at P of 128 between port registers, for unit synthesis.
`include "nrx_typedef.svh"

module nrx_syn_dfe_la
  import nrx_pkg::*;
#(
    localparam nrx_cfg_t Cfg = NRX_CFG_LL
) (
    input logic clk_i,
    input logic rst_ni,
    input logic y_valid_i,
    input logic [Cfg.par-1:0][NRX_Y_W-1:0] y_sample_i,
    input nrx_level_table_t table_i,
    input nrx_dfe_ctrl_t ctrl_i,
    output logic dec_valid_o,
    output logic [Cfg.par-1:0][NRX_SYM_W-1:0] dec_symbol_o,
    output logic [Cfg.par-1:0] dec_flag_o
);

  `NRX_TYPEDEF_ALL(Cfg)

  // INPUT REGISTERS
  nrx_eq_word_t y_q;
  nrx_level_table_t table_q;
  nrx_dfe_ctrl_t ctrl_q;

  always_ff @(posedge clk_i) begin
    y_q.valid <= y_valid_i;
    y_q.sample <= y_sample_i;
    table_q <= table_i;
    ctrl_q <= ctrl_i;
  end

  // UNIT
  nrx_dec_word_t unit_dec;

  nrx_dfe_la #(
      .CFG(Cfg),
      .y_word_t(nrx_eq_word_t),
      .dec_word_t(nrx_dec_word_t)
  ) u_unit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .y_i(y_q),
      .table_i(table_q),
      .ctrl_i(ctrl_q),
      .dec_o(unit_dec)
  );

  // OUTPUT REGISTERS
  always_ff @(posedge clk_i) begin
    dec_valid_o  <= unit_dec.valid;
    dec_symbol_o <= unit_dec.symbol;
    dec_flag_o   <= unit_dec.flag;
  end

endmodule
