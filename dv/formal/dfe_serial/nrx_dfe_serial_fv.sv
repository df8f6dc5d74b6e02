// Proof harness: the look-ahead DFE against a serial DFE on every input.
`include "nrx_typedef.svh"

module nrx_dfe_serial_fv
  import nrx_pkg::*;
#(
    parameter int unsigned PAR = 8
) (
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic                                     y_valid_i,
    input logic             [         PAR-1:0][7:0] y_i,
    input nrx_level_table_t                         table_i,
    input logic             [NRX_MARGIN_W-1:0]      margin_i
);

  localparam nrx_cfg_t CFG = (PAR == 4) ? NRX_CFG_LL_P4 : NRX_CFG_LL_P8;

  `NRX_TYPEDEF_ALL(CFG)

  // START IN RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // DESIGN
  nrx_eq_word_t  y_word;
  nrx_dfe_ctrl_t ctrl;
  nrx_dec_word_t dec;

  assign y_word.valid  = y_valid_i;
  assign y_word.sample = y_i;
  assign ctrl.margin   = margin_i;

  nrx_dfe_la #(
      .CFG       (CFG),
      .y_word_t  (nrx_eq_word_t),
      .dec_word_t(nrx_dec_word_t)
  ) u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .y_i    (y_word),
      .table_i(table_i),
      .ctrl_i (ctrl),
      .dec_o  (dec)
  );

  // SERIAL REFERENCE
  // The word, table and margin are taken on the edge at which the design
  // takes them, and the serial result is registered one edge later.
  logic [         PAR-1:0][7:0]      y_q;
  logic [             3:0][2:0][9:0] threshold_q;
  logic [NRX_MARGIN_W-1:0]           margin_q;
  logic                              valid_q;
  logic [             1:0]           seed_q;
  logic [         PAR-1:0][1:0]      symbol;
  logic [         PAR-1:0]           flag;
  logic [         PAR-1:0][1:0]      symbol_q;
  logic [         PAR-1:0]           flag_q;
  logic                              out_valid_q;

  always_ff @(posedge clk_i) begin
    y_q         <= y_i;
    threshold_q <= table_i.spec_threshold;
    margin_q    <= margin_i;
    symbol_q    <= symbol;
    flag_q      <= flag;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q     <= 1'b0;
      out_valid_q <= 1'b0;
      seed_q      <= '0;
    end else begin
      valid_q     <= y_valid_i;
      out_valid_q <= valid_q;
      if (valid_q) begin
        seed_q <= symbol[PAR-1];
      end
    end
  end

  nrx_dfe_serial_ref #(
      .PAR(PAR)
  ) u_ref (
      .seed_i          (seed_q),
      .y_i             (y_q),
      .spec_threshold_i(threshold_q),
      .margin_i        (margin_q),
      .symbol_o        (symbol),
      .flag_o          (flag)
  );

  // EQUALITY
  always_comb begin
    if (started_q && rst_ni) begin
      assert (dec.valid == out_valid_q);
      assert (u_dut.seed_q == seed_q);
      if (out_valid_q) begin
        assert (dec.symbol == symbol_q);
        assert (dec.flag == flag_q);
      end
    end
  end

endmodule
