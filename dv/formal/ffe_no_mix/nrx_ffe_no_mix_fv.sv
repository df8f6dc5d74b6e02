// Formal harness: the FFE at P=8 with free words, bank requests, preset loads and resets.
`include "nrx_typedef.svh"

module nrx_ffe_no_mix_fv
  import nrx_pkg::*;
(
    input logic                                               clk_i,
    input logic                                               rst_ni,
    input logic                                               dp_rst_ni,
    input logic                                               x_valid_i,
    input logic          [NRX_CFG_LL_P8.par-1:0][NRX_X_W-1:0] x_sample_i,
    input nrx_bank_req_t                                      bank_apb_i,
    input nrx_bank_req_t                                      bank_adapt_i,
    input logic                                               adapt_owns_i,
    input nrx_preset_cmd_t                                    preset_i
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

  nrx_sample_word_t x_word;
  nrx_eq_word_t     y_word;
  nrx_ffe_stat_t    stat;

  assign x_word.valid  = x_valid_i;
  assign x_word.sample = x_sample_i;

  nrx_ffe #(
      .CFG     (CFG),
      .x_word_t(nrx_sample_word_t),
      .y_word_t(nrx_eq_word_t)
  ) u_ffe (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .dp_rst_ni   (dp_rst_ni),
      .x_i         (x_word),
      .y_o         (y_word),
      .bank_apb_i  (bank_apb_i),
      .bank_adapt_i(bank_adapt_i),
      .adapt_owns_i(adapt_owns_i),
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
      .bank_adapt_i(bank_adapt_i),
      .adapt_owns_i(adapt_owns_i),
      .preset_i    (preset_i),
      .y_valid_i   (y_word.valid),
      .y_sample_i  (y_word.sample),
      .stat_i      (stat)
  );

endmodule
