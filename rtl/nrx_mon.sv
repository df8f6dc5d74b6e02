// Lane monitor: PRBS checker, counters, histograms, SNR sums and eye margin.
module nrx_mon
  import nrx_pkg::*;
#(
    parameter nrx_cfg_t CFG        = NRX_CFG_LL,
    parameter type      y_word_t   = logic,
    parameter type      dec_word_t = logic,
    parameter type      pcs_word_t = logic
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             dp_rst_ni,
    input  y_word_t          y_i,
    input  dec_word_t        dec_i,
    input  nrx_level_table_t table_i,
    input  pcs_word_t        pcs_i,
    input  nrx_event_t       event_i,
    input  nrx_mon_ctrl_t    ctrl_i,
    input  nrx_mon_access_t  access_i,
    output nrx_mon_stat_t    stat_o
);

  localparam int unsigned Par = CFG.par;
  localparam int unsigned IncW = 9;  // up to 256 bit errors a word, and the 8-bit event counts

  typedef logic [NRX_SYM_W-1:0] symbol_t;
  typedef logic [NRX_LEVELS-1:0][NRX_LEVELS-2:0][NRX_THR_W-1:0] spec_table_t;
  typedef logic [NRX_LEVELS-1:0][NRX_LEVELS-1:0][NRX_THR_W-1:0] reference_table_t;

  // ALIGNMENT
  // y and the table of a word are registered at edge 6, with the table that
  // the DFE slices the word with, and delayed to meet the decisions of edge 7.
  typedef logic [Par-1:0][NRX_Y_W-1:0] samples_t;

  samples_t         y_first_q;
  samples_t         y_second_q;
  logic             y_first_valid_q;
  logic             y_second_valid_q;
  spec_table_t      spec_first_q;
  reference_table_t reference_first_q;
  reference_table_t reference_second_q;

  always_ff @(posedge clk_i) begin
    y_first_q          <= y_i.sample;
    y_second_q         <= y_first_q;
    spec_first_q       <= table_i.spec_threshold;
    reference_first_q  <= table_i.reference;
    reference_second_q <= reference_first_q;
  end

  always_ff @(posedge clk_i or negedge dp_rst_ni) begin
    if (!dp_rst_ni) begin
      y_first_valid_q  <= 1'b0;
      y_second_valid_q <= 1'b0;
    end else begin
      y_first_valid_q  <= y_i.valid;
      y_second_valid_q <= y_first_valid_q;
    end
  end

  // PREVIOUS DECISIONS
  symbol_t                          last_symbol_q;
  logic    [Par-1:0][NRX_SYM_W-1:0] previous;

  always_ff @(posedge clk_i or negedge dp_rst_ni) begin
    if (!dp_rst_ni) begin
      last_symbol_q <= '0;
    end else if (dec_i.valid) begin
      last_symbol_q <= dec_i.symbol[Par-1];
    end
  end

  always_comb begin
    previous[0] = last_symbol_q;
    for (int k = 1; k < Par; k++) begin
      previous[k] = dec_i.symbol[k-1];
    end
  end

  // EYE MARGIN
  logic [$clog2(Par+1)-1:0] eye_count;

  nrx_mon_eye #(
      .PAR(Par)
  ) u_eye (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .dp_rst_ni       (dp_rst_ni),
      .spec_threshold_i(spec_first_q),
      .offset_i        (ctrl_i.eye_offset),
      .valid_i         (dec_i.valid),
      .y_i             (y_second_q),
      .symbol_i        (dec_i.symbol),
      .previous_i      (previous),
      .count_o         (eye_count)
  );

  // SNR SUMS
  nrx_mon_snr #(
      .PAR(Par)
  ) u_snr (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .dp_rst_ni  (dp_rst_ni),
      .valid_i    (dec_i.valid),
      .y_i        (y_second_q),
      .symbol_i   (dec_i.symbol),
      .previous_i (previous),
      .reference_i(reference_second_q),
      .start_i    (ctrl_i.snr_start),
      .window_i   (ctrl_i.snr_window),
      .signal_o   (stat_o.signal_power),
      .error_o    (stat_o.error_power),
      .running_o  (stat_o.snr_running),
      .done_o     (stat_o.snr_done)
  );

  // HISTOGRAMS
  nrx_mon_hist #(
      .PAR(Par)
  ) u_hist (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .dp_rst_ni  (dp_rst_ni),
      .valid_i    (dec_i.valid),
      .y_i        (y_second_q),
      .symbol_i   (dec_i.symbol),
      .enable_i   (ctrl_i.hist_enable),
      .slot_i     (ctrl_i.hist_slot),
      .clear_i    (ctrl_i.hist_clear),
      .read_i     (access_i.hist_read),
      .read_addr_i(access_i.hist_addr),
      .read_data_o(stat_o.hist_data),
      .busy_o     (stat_o.hist_busy)
  );

  // PRBS CHECKER
  logic [$clog2(2*Par+1)-1:0] bit_errors;
  logic [  $clog2(Par+1)-1:0] symbol_errors;
  logic                       word_error;

  nrx_mon_prbs #(
      .PAR(Par)
  ) u_prbs (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .dp_rst_ni      (dp_rst_ni),
      .valid_i        (pcs_i.valid),
      .data_i         (pcs_i.data),
      .slip_i         (pcs_i.slip),
      .enable_i       (ctrl_i.prbs_enable),
      .poly_i         (ctrl_i.prbs_poly),
      .invert_i       (ctrl_i.prbs_invert),
      .lock_words_i   (ctrl_i.lock_words),
      .unlock_errors_i(ctrl_i.unlock_errors),
      .bit_errors_o   (bit_errors),
      .symbol_errors_o(symbol_errors),
      .word_error_o   (word_error),
      .locked_o       (stat_o.prbs_locked),
      .lost_o         (stat_o.prbs_lost),
      .building_o     (stat_o.prbs_building)
  );

  // COUNTERS
  logic [NRX_MON_COUNTERS-1:0][IncW-1:0] increment;

  always_comb begin
    increment                                              = '0;
    increment[NRX_COUNT_BIT_ERR][$bits(bit_errors)-1:0]    = bit_errors;
    increment[NRX_COUNT_SYM_ERR][$bits(symbol_errors)-1:0] = symbol_errors;
    increment[NRX_COUNT_WORD_ERR][0]                       = word_error;
    increment[NRX_COUNT_SLIP][0]                           = event_i.slip;
    increment[NRX_COUNT_FLAG][$bits(event_i.flag)-1:0]     = event_i.flag;
    increment[NRX_COUNT_CLIP][$bits(event_i.clip)-1:0]     = event_i.clip;
    increment[NRX_COUNT_SWAP][0]                           = event_i.swap;
    increment[NRX_COUNT_WRAP][0]                           = event_i.wrap;
    increment[NRX_COUNT_EYE][$bits(eye_count)-1:0]         = eye_count;
  end

  nrx_mon_count #(
      .COUNTERS(NRX_MON_COUNTERS),
      .INC_W   (IncW)
  ) u_count (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .inc_i           (increment),
      .read_clear_i    (access_i.read_clear),
      .capture_i       (access_i.capture),
      .clear_i         (access_i.clear),
      .count_o         (stat_o.count),
      .snap_o          (stat_o.snap),
      .saturated_o     (stat_o.saturated),
      .saturate_event_o(stat_o.saturate_event)
  );

  // Only the slices, references and the valid bit of the delayed y are read
  logic unused_inputs;

  assign unused_inputs = ^{pcs_i.flag, pcs_i.slip_repeat, dec_i.flag, table_i.level,
                           table_i.target, table_i.threshold};

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (Par <= 128)
    else $error("nrx_mon: P above the width of the counter increments");
  end

  y_meets_decisions_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !dp_rst_ni) dec_i.valid |-> y_second_valid_q)
  else $error("nrx_mon: a valid decision word without its y");

  stat_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        stat_o.count,
        stat_o.snap,
        stat_o.saturated,
        stat_o.prbs_locked,
        stat_o.prbs_lost,
        stat_o.hist_busy,
        stat_o.snr_running,
        stat_o.snr_done
      }
  ))
  else $error("nrx_mon: unknown status");
`endif

endmodule
