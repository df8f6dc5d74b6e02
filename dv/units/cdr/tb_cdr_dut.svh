`NRX_TYPEDEF_ALL(CFG)

// DESIGN
logic                              clk;
logic                              rst_n;
logic                              dp_rst_n;
nrx_eq_word_t                      y_word;
nrx_dec_word_t                     dec_word;
nrx_level_table_t                  level_table;
nrx_cdr_ctrl_t                     ctrl;
logic             [NRX_CODE_W-1:0] code;
nrx_wrap_t                         wrap;
nrx_cdr_stat_t                     stat;

nrx_cdr #(
    .CFG       (CFG),
    .y_word_t  (nrx_eq_word_t),
    .dec_word_t(nrx_dec_word_t)
) u_dut (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .dp_rst_ni(dp_rst_n),
    .y_i      (y_word),
    .dec_i    (dec_word),
    .table_i  (level_table),
    .ctrl_i   (ctrl),
    .code_o   (code),
    .wrap_o   (wrap),
    .stat_o   (stat)
);
