// Monitor alone at P of 128 between port registers, for unit synthesis.
`include "nrx_typedef.svh"

module nrx_syn_mon
  import nrx_pkg::*;
#(
    localparam nrx_cfg_t Cfg = NRX_CFG_LR
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            dp_rst_ni,
    input  logic                                            y_valid_i,
    input  logic             [  Cfg.par-1:0][  NRX_Y_W-1:0] y_sample_i,
    input  logic                                            dec_valid_i,
    input  logic             [  Cfg.par-1:0][NRX_SYM_W-1:0] dec_symbol_i,
    input  nrx_level_table_t                                table_i,
    input  logic                                            pcs_valid_i,
    input  logic             [2*Cfg.par-1:0]                pcs_data_i,
    input  logic                                            pcs_slip_i,
    input  nrx_event_t                                      event_i,
    input  nrx_mon_ctrl_t                                   ctrl_i,
    input  nrx_mon_access_t                                 access_i,
    output nrx_mon_stat_t                                   stat_o
);

  `NRX_TYPEDEF_ALL(Cfg)

  // INPUT REGISTERS
  // The access strobes and the histogram address come straight from the bus
  // decode in the lane, so they are not registered here.
  nrx_eq_word_t     y_q;
  nrx_dec_word_t    dec_q;
  nrx_pcs_word_t    pcs_q;
  nrx_level_table_t table_q;
  nrx_event_t       event_q;
  nrx_mon_ctrl_t    ctrl_q;

  always_ff @(posedge clk_i) begin
    y_q.valid    <= y_valid_i;
    y_q.sample   <= y_sample_i;
    dec_q.valid  <= dec_valid_i;
    dec_q.symbol <= dec_symbol_i;
    dec_q.flag   <= '0;
    pcs_q        <= '0;
    pcs_q.valid  <= pcs_valid_i;
    pcs_q.data   <= pcs_data_i;
    pcs_q.slip   <= pcs_slip_i;
    table_q      <= table_i;
    event_q      <= event_i;
    ctrl_q       <= ctrl_i;
  end

  // UNIT
  nrx_mon_stat_t unit_stat;

  nrx_mon #(
      .CFG       (Cfg),
      .y_word_t  (nrx_eq_word_t),
      .dec_word_t(nrx_dec_word_t),
      .pcs_word_t(nrx_pcs_word_t)
  ) u_unit (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .dp_rst_ni(dp_rst_ni),
      .y_i      (y_q),
      .dec_i    (dec_q),
      .table_i  (table_q),
      .pcs_i    (pcs_q),
      .event_i  (event_q),
      .ctrl_i   (ctrl_q),
      .access_i (access_i),
      .stat_o   (unit_stat)
  );

  // OUTPUT REGISTERS
  always_ff @(posedge clk_i) begin
    stat_o <= unit_stat;
  end

endmodule
