// Proof harness: code step limit, frequency range and wrap events of nrx_cdr.
`include "nrx_typedef.svh"

module nrx_cdr_step_harness
  import nrx_pkg::*;
#(
    parameter nrx_cfg_t CFG = NRX_CFG_LL_P4
) (
    input logic                                          clk_i,
    input logic                                          rst_ni,
    input logic                                          dp_rst_ni,
    input logic                                          y_valid_i,
    input logic             [CFG.par-1:0][  NRX_Y_W-1:0] y_sample_i,
    input logic                                          dec_valid_i,
    input logic             [CFG.par-1:0][NRX_SYM_W-1:0] dec_symbol_i,
    input nrx_level_table_t                              table_i,
    input nrx_cdr_ctrl_t                                 ctrl_i
);

  `NRX_TYPEDEF_ALL(CFG)

  localparam int signed FreqMax = int'((longint'(CFG.par) * 300 * 64 * 65536) / 1000000);  // 300 ppm

  // DUT
  nrx_eq_word_t                   y_word;
  nrx_dec_word_t                  dec_word;
  logic          [NRX_CODE_W-1:0] code;
  nrx_wrap_t                      wrap;
  nrx_cdr_stat_t                  stat;

  assign y_word.valid    = y_valid_i;
  assign y_word.sample   = y_sample_i;
  assign dec_word.valid  = dec_valid_i;
  assign dec_word.symbol = dec_symbol_i;
  assign dec_word.flag   = '0;

  nrx_cdr #(
      .CFG       (CFG),
      .y_word_t  (nrx_eq_word_t),
      .dec_word_t(nrx_dec_word_t)
  ) u_cdr (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .dp_rst_ni(dp_rst_ni),
      .y_i      (y_word),
      .dec_i    (dec_word),
      .table_i  (table_i),
      .ctrl_i   (ctrl_i),
      .code_o   (code),
      .wrap_o   (wrap),
      .stat_o   (stat)
  );

  // RESET SEQUENCE
  // The port reset is asserted in the first cycle only; every other input is free.
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end else begin
      assume (rst_ni);
    end
  end

  // SHADOW OF THE PREVIOUS EDGE
  logic                  checking_q = 1'b0;
  logic [NRX_CODE_W-1:0] code_previous_q;
  logic                  dp_rst_previous_q;
  logic                  sweep_previous_q;

  always_ff @(posedge clk_i) begin
    checking_q        <= rst_ni;
    code_previous_q   <= code;
    dp_rst_previous_q <= dp_rst_ni;
    sweep_previous_q  <= dp_rst_ni && ctrl_i.sweep && !ctrl_i.manual;
  end

  logic        [   NRX_CODE_W-1:0] code_step;
  logic                            step_up;
  logic                            step_down;
  logic                            crossed;
  logic signed [NRX_CDR_REG_W-1:0] freq;

  assign code_step = code - code_previous_q;
  assign step_up = (code_step >= 6'd1) && (code_step <= 6'd4);
  assign step_down = (code_step >= 6'd60);
  assign crossed = (step_up && (code < code_previous_q)) || (step_down && (code > code_previous_q));
  assign freq = $signed(stat.freq);

  // PROPERTIES
  always_comb begin
    if (rst_ni) begin
      assert (freq <= NRX_CDR_REG_W'(FreqMax) && freq >= -NRX_CDR_REG_W'(FreqMax));
    end
    if (checking_q) begin
      assert (code_step == '0 || step_up || step_down);
      assert (wrap.event_valid == crossed);
      assert (!wrap.event_valid || (wrap.repeat_dir == step_up));
      assert (dp_rst_previous_q || (code_step == '0 && !wrap.event_valid));
    end
  end

  // REACHABILITY
  always_comb begin
    cover (checking_q && wrap.event_valid && wrap.repeat_dir);
    cover (checking_q && wrap.event_valid && !wrap.repeat_dir);
    cover (checking_q && code_step == 6'd4);
    cover (checking_q && code_step == 6'd60);
    cover (checking_q && sweep_previous_q && wrap.event_valid);
  end

endmodule
