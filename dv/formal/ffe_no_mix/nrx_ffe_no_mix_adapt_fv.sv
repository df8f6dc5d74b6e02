// Formal harness: the FFE at P=8 with the adaptation engine as its adaptation writer.
`include "nrx_typedef.svh"

module nrx_ffe_no_mix_adapt_fv
  import nrx_pkg::*;
(
    input logic                                                    clk_i,
    input logic                                                    rst_ni,
    input logic                                                    dp_rst_ni,
    input logic                                                    x_valid_i,
    input logic             [NRX_CFG_LL_P8.par-1:0][  NRX_X_W-1:0] x_sample_i,
    input logic                                                    y_valid_i,
    input logic             [NRX_CFG_LL_P8.par-1:0][  NRX_Y_W-1:0] y_sample_i,
    input logic                                                    dec_valid_i,
    input logic             [NRX_CFG_LL_P8.par-1:0][NRX_SYM_W-1:0] dec_symbol_i,
    input nrx_level_table_t                                        table_i,
    input logic                                                    low_density_i,
    input nrx_adapt_ctrl_t                                         ctrl_i,
    input logic             [       NRX_GROUPS-1:0]                seq_freeze_i,
    input logic                                                    data_step_i,
    input nrx_bank_req_t                                           bank_apb_i,
    input nrx_preset_cmd_t                                         preset_i,
    input logic             [     NRX_PRESET_W-1:0]                tie_preset_i
);

  localparam nrx_cfg_t CFG = NRX_CFG_LL_P8;

  `NRX_TYPEDEF_ALL(CFG)

  // RESET ASSUMPTIONS
  // The run starts in reset, and the datapath is in reset whenever the port
  // reset is, as at the top level.
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_ni);
    end
    if (!rst_ni) begin
      assume (!dp_rst_ni);
    end
  end

  // ENGINE
  // Its x word is the FFE's, and everything else it reads is free.
  nrx_sample_word_t                  x_word;
  nrx_eq_word_t                      y_word;
  nrx_dec_word_t                     dec_word;
  nrx_eq_word_t                      ffe_y;
  nrx_ffe_stat_t                     stat;
  nrx_bank_req_t                     bank_adapt;
  nrx_levels_ctrl_t                  levels_adapt;
  logic             [NRX_GROUPS-1:0] owns;
  logic                              bank_owned;
  nrx_adapt_stat_t                   adapt_stat;

  assign x_word.valid    = x_valid_i;
  assign x_word.sample   = x_sample_i;
  assign y_word.valid    = y_valid_i;
  assign y_word.sample   = y_sample_i;
  assign dec_word.valid  = dec_valid_i;
  assign dec_word.symbol = dec_symbol_i;
  assign dec_word.flag   = '0;

  nrx_adapt #(
      .CFG       (CFG),
      .x_word_t  (nrx_sample_word_t),
      .y_word_t  (nrx_eq_word_t),
      .dec_word_t(nrx_dec_word_t)
  ) u_adapt (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .dp_rst_ni    (dp_rst_ni),
      .x_i          (x_word),
      .y_i          (y_word),
      .dec_i        (dec_word),
      .table_i      (table_i),
      .low_density_i(low_density_i),
      .active_i     (stat.active),
      .ctrl_i       (ctrl_i),
      .seq_freeze_i (seq_freeze_i),
      .data_step_i  (data_step_i),
      .preset_i     (tie_preset_i),
      .bank_o       (bank_adapt),
      .levels_o     (levels_adapt),
      .owns_o       (owns),
      .stat_o       (adapt_stat)
  );

  // FFE
  // The FFE and gain groups share the bank.
  assign bank_owned = owns[NRX_GROUP_FFE] || owns[NRX_GROUP_GAIN];

  nrx_ffe #(
      .CFG     (CFG),
      .x_word_t(nrx_sample_word_t),
      .y_word_t(nrx_eq_word_t)
  ) u_ffe (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .dp_rst_ni   (dp_rst_ni),
      .x_i         (x_word),
      .y_o         (ffe_y),
      .bank_apb_i  (bank_apb_i),
      .bank_adapt_i(bank_adapt),
      .adapt_owns_i(bank_owned),
      .preset_i    (preset_i),
      .stat_o      (stat)
  );

  nrx_ffe_no_mix_check #(
      .CFG(CFG)
  ) u_check (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .dp_rst_ni   (dp_rst_ni),
      .x_valid_i   (x_valid_i),
      .x_sample_i  (x_sample_i),
      .bank_apb_i  (bank_apb_i),
      .bank_adapt_i(bank_adapt),
      .adapt_owns_i(bank_owned),
      .preset_i    (preset_i),
      .y_valid_i   (ffe_y.valid),
      .y_sample_i  (ffe_y.sample),
      .stat_i      (stat)
  );

  // ENGINE WRITES ARE TAKEN
  // Every write the engine presents reaches the shadow bank: it is owned on
  // both edges the FFE looks at.
  logic owned_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q <= 1'b0;
    end else begin
      owned_q <= bank_owned;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && bank_adapt.write) begin
      assert (bank_owned && owned_q);
      assert (32'(bank_adapt.tap) < CFG.taps);
    end
  end

endmodule
