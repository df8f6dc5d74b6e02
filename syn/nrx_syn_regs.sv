// Register block alone at P of 128 between port registers, for unit synthesis.
module nrx_syn_regs
  import nrx_pkg::*;
#(
    localparam nrx_cfg_t Cfg = NRX_CFG_LR
) (
    input logic clk_i,
    input logic rst_ni,
    input nrx_apb_req_t apb_req_i,
    input nrx_adcif_stat_t adcif_stat_i,
    input nrx_agc_stat_t agc_stat_i,
    input nrx_ffe_stat_t ffe_stat_i,
    input logic ffe_owned_i,
    input nrx_adapt_stat_t adapt_stat_i,
    input nrx_levels_stat_t levels_stat_i,
    input logic levels_owned_i,
    input logic target_owned_i,
    input nrx_level_table_t table_i,
    input nrx_cdr_ctrl_t cdr_effective_i,
    input nrx_cdr_stat_t cdr_stat_i,
    input nrx_mon_stat_t mon_stat_i,
    input nrx_seq_cmd_t seq_cmd_i,
    input nrx_seq_stat_t seq_stat_i,
    input nrx_event_t event_i,
    output nrx_apb_rsp_t apb_rsp_o,
    output logic dp_reset_o,
    output logic irq_o,
    output nrx_adcif_ctrl_t adcif_ctrl_o,
    output nrx_agc_ctrl_t agc_ctrl_o,
    output nrx_ffe_ctrl_t ffe_ctrl_o,
    output nrx_adapt_ctrl_t adapt_ctrl_o,
    output nrx_levels_ctrl_t levels_ctrl_o,
    output nrx_dfe_ctrl_t dfe_ctrl_o,
    output nrx_mlse_ctrl_t mlse_ctrl_o,
    output nrx_cdr_ctrl_t cdr_ctrl_o,
    output nrx_demap_ctrl_t demap_ctrl_o,
    output nrx_mon_ctrl_t mon_ctrl_o,
    output nrx_mon_access_t mon_access_o,
    output nrx_seq_ctrl_t seq_ctrl_o
);

  // INPUT REGISTERS
  nrx_apb_req_t apb_req_q;
  nrx_adcif_stat_t adcif_stat_q;
  nrx_agc_stat_t agc_stat_q;
  nrx_ffe_stat_t ffe_stat_q;
  logic ffe_owned_q;
  nrx_adapt_stat_t adapt_stat_q;
  nrx_levels_stat_t levels_stat_q;
  logic levels_owned_q;
  logic target_owned_q;
  nrx_level_table_t table_q;
  nrx_cdr_ctrl_t cdr_effective_q;
  nrx_cdr_stat_t cdr_stat_q;
  nrx_mon_stat_t mon_stat_q;
  nrx_seq_cmd_t seq_cmd_q;
  nrx_seq_stat_t seq_stat_q;
  nrx_event_t event_q;

  always_ff @(posedge clk_i) begin
    apb_req_q <= apb_req_i;
    adcif_stat_q <= adcif_stat_i;
    agc_stat_q <= agc_stat_i;
    ffe_stat_q <= ffe_stat_i;
    ffe_owned_q <= ffe_owned_i;
    adapt_stat_q <= adapt_stat_i;
    levels_stat_q <= levels_stat_i;
    levels_owned_q <= levels_owned_i;
    target_owned_q <= target_owned_i;
    table_q <= table_i;
    cdr_effective_q <= cdr_effective_i;
    cdr_stat_q <= cdr_stat_i;
    mon_stat_q <= mon_stat_i;
    seq_cmd_q <= seq_cmd_i;
    seq_stat_q <= seq_stat_i;
    event_q <= event_i;
  end

  // UNIT
  nrx_apb_rsp_t unit_apb_rsp;
  logic unit_dp_reset;
  logic unit_irq;
  nrx_adcif_ctrl_t unit_adcif_ctrl;
  nrx_agc_ctrl_t unit_agc_ctrl;
  nrx_ffe_ctrl_t unit_ffe_ctrl;
  nrx_adapt_ctrl_t unit_adapt_ctrl;
  nrx_levels_ctrl_t unit_levels_ctrl;
  nrx_dfe_ctrl_t unit_dfe_ctrl;
  nrx_mlse_ctrl_t unit_mlse_ctrl;
  nrx_cdr_ctrl_t unit_cdr_ctrl;
  nrx_demap_ctrl_t unit_demap_ctrl;
  nrx_mon_ctrl_t unit_mon_ctrl;
  nrx_mon_access_t unit_mon_access;
  nrx_seq_ctrl_t unit_seq_ctrl;

  nrx_regs #(
      .CFG(Cfg),
      .apb_req_t(nrx_apb_req_t),
      .apb_rsp_t(nrx_apb_rsp_t)
  ) u_unit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .dp_rst_ni(rst_ni),
      .apb_req_i(apb_req_q),
      .adcif_stat_i(adcif_stat_q),
      .agc_stat_i(agc_stat_q),
      .ffe_stat_i(ffe_stat_q),
      .ffe_owned_i(ffe_owned_q),
      .adapt_stat_i(adapt_stat_q),
      .levels_stat_i(levels_stat_q),
      .levels_owned_i(levels_owned_q),
      .target_owned_i(target_owned_q),
      .table_i(table_q),
      .cdr_effective_i(cdr_effective_q),
      .cdr_stat_i(cdr_stat_q),
      .mon_stat_i(mon_stat_q),
      .seq_cmd_i(seq_cmd_q),
      .seq_stat_i(seq_stat_q),
      .event_i(event_q),
      .apb_rsp_o(unit_apb_rsp),
      .dp_reset_o(unit_dp_reset),
      .irq_o(unit_irq),
      .adcif_ctrl_o(unit_adcif_ctrl),
      .agc_ctrl_o(unit_agc_ctrl),
      .ffe_ctrl_o(unit_ffe_ctrl),
      .adapt_ctrl_o(unit_adapt_ctrl),
      .levels_ctrl_o(unit_levels_ctrl),
      .dfe_ctrl_o(unit_dfe_ctrl),
      .mlse_ctrl_o(unit_mlse_ctrl),
      .cdr_ctrl_o(unit_cdr_ctrl),
      .demap_ctrl_o(unit_demap_ctrl),
      .mon_ctrl_o(unit_mon_ctrl),
      .mon_access_o(unit_mon_access),
      .seq_ctrl_o(unit_seq_ctrl)
  );

  // OUTPUT REGISTERS
  always_ff @(posedge clk_i) begin
    apb_rsp_o <= unit_apb_rsp;
    dp_reset_o <= unit_dp_reset;
    irq_o <= unit_irq;
    adcif_ctrl_o <= unit_adcif_ctrl;
    agc_ctrl_o <= unit_agc_ctrl;
    ffe_ctrl_o <= unit_ffe_ctrl;
    adapt_ctrl_o <= unit_adapt_ctrl;
    levels_ctrl_o <= unit_levels_ctrl;
    dfe_ctrl_o <= unit_dfe_ctrl;
    mlse_ctrl_o <= unit_mlse_ctrl;
    cdr_ctrl_o <= unit_cdr_ctrl;
    demap_ctrl_o <= unit_demap_ctrl;
    mon_ctrl_o <= unit_mon_ctrl;
    mon_access_o <= unit_mon_access;
    seq_ctrl_o <= unit_seq_ctrl;
  end

endmodule
