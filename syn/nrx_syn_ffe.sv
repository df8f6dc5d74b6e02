// Long-reach FFE alone at P of 128 between port registers, for unit synthesis.
`include "nrx_typedef.svh"

module nrx_syn_ffe
  import nrx_pkg::*;
#(
    localparam nrx_cfg_t Cfg = NRX_CFG_LR
) (
    input logic clk_i,
    input logic rst_ni,
    input logic x_valid_i,
    input logic [Cfg.par-1:0][NRX_X_W-1:0] x_sample_i,
    input nrx_bank_req_t bank_apb_i,
    input nrx_bank_req_t bank_adapt_i,
    input logic adapt_owns_i,
    input nrx_preset_cmd_t preset_i,
    output logic y_valid_o,
    output logic [Cfg.par-1:0][NRX_Y_W-1:0] y_sample_o,
    output nrx_ffe_stat_t stat_o
);

  `NRX_TYPEDEF_ALL(Cfg)

  // INPUT REGISTERS
  // The sample word is held as the sub-ADC correction holds it in the lane,
  // in a register for each sample bit and a valid bit with a reset, so the
  // unit's input paths see the drive they have there.
  logic                                        x_valid_q;
  logic             [Cfg.par-1:0][NRX_X_W-1:0] x_sample_q;
  nrx_sample_word_t                            x_word;
  nrx_bank_req_t                               bank_apb_q;
  nrx_bank_req_t                               bank_adapt_q;
  logic                                        adapt_owns_q;
  nrx_preset_cmd_t                             preset_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      x_valid_q <= 1'b0;
    end else begin
      x_valid_q <= x_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    x_sample_q   <= x_sample_i;
    bank_apb_q   <= bank_apb_i;
    bank_adapt_q <= bank_adapt_i;
    adapt_owns_q <= adapt_owns_i;
    preset_q     <= preset_i;
  end

  always_comb begin
    x_word        = '0;
    x_word.valid  = x_valid_q;
    x_word.sample = x_sample_q;
  end

  // UNIT
  nrx_eq_word_t  unit_y;
  nrx_ffe_stat_t unit_stat;

  nrx_ffe #(
      .CFG(Cfg),
      .x_word_t(nrx_sample_word_t),
      .y_word_t(nrx_eq_word_t)
  ) u_unit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .dp_rst_ni(rst_ni),
      .x_i(x_word),
      .bank_apb_i(bank_apb_q),
      .bank_adapt_i(bank_adapt_q),
      .adapt_owns_i(adapt_owns_q),
      .preset_i(preset_q),
      .y_o(unit_y),
      .stat_o(unit_stat)
  );

  // OUTPUT REGISTERS
  always_ff @(posedge clk_i) begin
    y_valid_o <= unit_y.valid;
    y_sample_o <= unit_y.sample;
    stat_o <= unit_stat;
  end

endmodule
