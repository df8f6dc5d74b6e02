// Demap alone at P of 128 between port registers, for unit synthesis.
`include "nrx_typedef.svh"

module nrx_syn_demap
  import nrx_pkg::*;
#(
    localparam nrx_cfg_t Cfg = NRX_CFG_LR
) (
    input logic clk_i,
    input logic rst_ni,
    input logic dec_valid_i,
    input logic [Cfg.par-1:0][NRX_SYM_W-1:0] dec_symbol_i,
    input logic [Cfg.par-1:0] dec_flag_i,
    input nrx_wrap_t wrap_i,
    input nrx_demap_ctrl_t ctrl_i,
    output logic pcs_valid_o,
    output logic [2*Cfg.par-1:0] pcs_data_o,
    output logic [Cfg.par-1:0] pcs_flag_o,
    output logic pcs_slip_o,
    output logic pcs_slip_repeat_o
);

  `NRX_TYPEDEF_ALL(Cfg)

  // INPUT REGISTERS
  nrx_dec_word_t dec_q;
  nrx_wrap_t wrap_q;
  nrx_demap_ctrl_t ctrl_q;

  always_ff @(posedge clk_i) begin
    dec_q.valid <= dec_valid_i;
    dec_q.symbol <= dec_symbol_i;
    dec_q.flag <= dec_flag_i;
    wrap_q <= wrap_i;
    ctrl_q <= ctrl_i;
  end

  // UNIT
  nrx_pcs_word_t unit_pcs;

  nrx_demap #(
      .CFG(Cfg),
      .dec_word_t(nrx_dec_word_t),
      .pcs_word_t(nrx_pcs_word_t)
  ) u_unit (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .dec_i (dec_q),
      .wrap_i(wrap_q),
      .ctrl_i(ctrl_q),
      .pcs_o (unit_pcs)
  );

  // OUTPUT REGISTERS
  always_ff @(posedge clk_i) begin
    pcs_valid_o <= unit_pcs.valid;
    pcs_data_o <= unit_pcs.data;
    pcs_flag_o <= unit_pcs.flag;
    pcs_slip_o <= unit_pcs.slip;
    pcs_slip_repeat_o <= unit_pcs.slip_repeat;
  end

endmodule
