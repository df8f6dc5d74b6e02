// Level tables alone between port registers, for unit synthesis.
module nrx_syn_levels
  import nrx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input nrx_levels_ctrl_t apb_i,
    input nrx_levels_ctrl_t adapt_i,
    input nrx_preset_cmd_t preset_i,
    output nrx_level_table_t table_o,
    output nrx_levels_stat_t stat_o
);

  // INPUT REGISTERS
  nrx_levels_ctrl_t apb_q;
  nrx_levels_ctrl_t adapt_q;
  nrx_preset_cmd_t  preset_q;

  always_ff @(posedge clk_i) begin
    apb_q    <= apb_i;
    adapt_q  <= adapt_i;
    preset_q <= preset_i;
  end

  // UNIT
  nrx_level_table_t unit_table;
  nrx_levels_stat_t unit_stat;

  nrx_levels #(
      .CFG(NRX_CFG_LR)
  ) u_unit (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .apb_i   (apb_q),
      .adapt_i (adapt_q),
      .preset_i(preset_q),
      .table_o (unit_table),
      .stat_o  (unit_stat)
  );

  // OUTPUT REGISTERS
  always_ff @(posedge clk_i) begin
    table_o <= unit_table;
    stat_o  <= unit_stat;
  end

endmodule
