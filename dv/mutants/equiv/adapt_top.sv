// Adaptation engine with the word types of its configuration, for the proofs.
`include "nrx_typedef.svh"

module nrx_adapt_proof_top
  import nrx_pkg::*;
#(
    parameter nrx_cfg_t CFG = NRX_CFG_LR_P8
) (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  logic                                                dp_rst_ni,
    input  logic             [CFG.par*NRX_X_W:0]               x_i,
    input  logic             [CFG.par*NRX_Y_W:0]               y_i,
    input  logic             [CFG.par*(NRX_SYM_W+1):0]         dec_i,
    input  nrx_level_table_t                                    table_i,
    input  logic                                                low_density_i,
    input  logic             [NRX_MAX_TAPS-1:0][NRX_COEF_W-1:0] active_i,
    input  nrx_adapt_ctrl_t                                     ctrl_i,
    input  logic             [  NRX_GROUPS-1:0]                 seq_freeze_i,
    input  logic                                                data_step_i,
    input  logic             [NRX_PRESET_W-1:0]                 preset_i,
    output nrx_bank_req_t                                       bank_o,
    output nrx_levels_ctrl_t                                    levels_o,
    output logic             [  NRX_GROUPS-1:0]                 owns_o,
    output nrx_adapt_stat_t                                     stat_o
);
  `NRX_TYPEDEF_ALL(CFG)

  nrx_adapt #(
      .CFG       (CFG),
      .x_word_t  (nrx_sample_word_t),
      .y_word_t  (nrx_eq_word_t),
      .dec_word_t(nrx_dec_word_t)
  ) u_adapt (
      .clk_i,
      .rst_ni,
      .dp_rst_ni,
      .x_i          (nrx_sample_word_t'(x_i)),
      .y_i          (nrx_eq_word_t'(y_i)),
      .dec_i        (nrx_dec_word_t'(dec_i)),
      .table_i,
      .low_density_i,
      .active_i,
      .ctrl_i,
      .seq_freeze_i,
      .data_step_i,
      .preset_i,
      .bank_o,
      .levels_o,
      .owns_o,
      .stat_o
  );
endmodule
