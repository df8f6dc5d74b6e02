// Proof harness of the sequencer: acquisition bound, freezes while disabled and preset loads.
module nrx_seq_progress_fv
  import nrx_pkg::*;
#(
    parameter int unsigned LIMIT_MAX = 8
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic                              dp_rst_ni,
    input nrx_seq_ctrl_t                     ctrl_i,
    input nrx_cdr_ctrl_t                     cdr_ctrl_i,
    input logic                              manual_data_mode_i,
    input logic             [NRX_GROUPS-1:0] adapt_freeze_i,
    input logic          [NRX_ADC_LOOPS-1:0] adc_freeze_i,
    input nrx_agc_stat_t                     agc_stat_i,
    input nrx_cdr_stat_t                     cdr_stat_i,
    input nrx_adapt_stat_t                   adapt_stat_i,
    input logic                              low_density_i
);

  // RESET SEQUENCE AND TIMER VALUES
  // The port reset is asserted in the first cycle only. Every other input is
  // free on every edge, signal detect, every lock indication, the failure
  // count and the manual fields included, and the acquisition limit may
  // change on any edge within 0 to LIMIT_MAX.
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
    assume (ctrl_i.acq_limit <= 32'(LIMIT_MAX));
  end

  // DUT
  nrx_cdr_ctrl_t cdr_ctrl;
  nrx_seq_cmd_t  cmd;
  nrx_seq_stat_t stat;

  nrx_seq u_seq (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .dp_rst_ni         (dp_rst_ni),
      .ctrl_i            (ctrl_i),
      .cdr_ctrl_i        (cdr_ctrl_i),
      .manual_data_mode_i(manual_data_mode_i),
      .adapt_freeze_i    (adapt_freeze_i),
      .adc_freeze_i      (adc_freeze_i),
      .agc_stat_i        (agc_stat_i),
      .cdr_stat_i        (cdr_stat_i),
      .adapt_stat_i      (adapt_stat_i),
      .low_density_i     (low_density_i),
      .cdr_ctrl_o        (cdr_ctrl),
      .cmd_o             (cmd),
      .stat_o            (stat)
  );

  nrx_seq_progress_check u_check (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .dp_rst_ni     (dp_rst_ni),
      .enable_i      (ctrl_i.enable),
      .restart_i     (ctrl_i.restart),
      .adapt_manual_i(ctrl_i.adapt_manual),
      .adc_manual_i  (ctrl_i.adc_manual),
      .acq_limit_i   (ctrl_i.acq_limit),
      .state_i       (stat.state),
      .adapt_freeze_i(cmd.adapt_freeze),
      .agc_run_i     (cmd.agc_run),
      .adc_software_i(adc_freeze_i),
      .adc_freeze_i  (cmd.adc_freeze),
      .preset_load_i (cmd.preset.load)
  );

  // REACHABILITY
  // A failure at the full limit, a relock, a return from failure, a phase
  // timeout that searches again, an AGC timeout that goes on to the presets,
  // and a forced preset that ends the scan at once.
  nrx_seq_state_e previous_q;
  logic           settled_q;

  always_ff @(posedge clk_i) begin
    previous_q <= stat.state;
    settled_q  <= agc_stat_i.settled;
  end

  always_comb begin
    cover (rst_ni && stat.fail_event && stat.fail_cause == NRX_FAIL_LIMIT &&
           stat.acq_timer == 32'(LIMIT_MAX + 1));
    cover (rst_ni && stat.relock && stat.acq_timer != '0);
    cover (rst_ni && stat.state == NRX_SEQ_AGC && stat.fail_cause == NRX_FAIL_LIMIT);
    cover (rst_ni && !first_q && previous_q == NRX_SEQ_PHASE && stat.state == NRX_SEQ_FREQ);
    cover (rst_ni && !first_q && previous_q == NRX_SEQ_AGC && stat.state == NRX_SEQ_PRESET &&
           !settled_q);
    cover (rst_ni && !first_q && previous_q == NRX_SEQ_PRESET && stat.state == NRX_SEQ_FREQ &&
           cmd.preset.load && cmd.preset.index == 2'd3);
  end

endmodule
