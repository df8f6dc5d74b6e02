// Acquisition bound, holds while disabled, sub-ADC freezes and preset loads of a sequencer.
module nrx_seq_progress_check
  import nrx_pkg::*;
(
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic                                     dp_rst_ni,
    input logic                                     enable_i,
    input logic                                     restart_i,
    input logic                                adapt_manual_i,
    input logic                                adc_manual_i,
    input logic           [              31:0] acq_limit_i,
    input nrx_seq_state_e                      state_i,
    input logic           [    NRX_GROUPS-1:0] adapt_freeze_i,  // the sequencer's freeze command
    input logic                                agc_run_i,       // the sequencer's gain-loop run command
    input logic           [ NRX_ADC_LOOPS-1:0] adc_software_i,  // sub-ADC freeze bits of the registers
    input logic           [ NRX_ADC_LOOPS-1:0] adc_freeze_i,    // sub-ADC freezes in use
    input logic                                preset_load_i    // the sequencer's preset load command
);

  localparam int unsigned CountW = 33;

  // EDGES SINCE THE ACQUISITION STARTED
  // An acquisition starts at every edge taken outside DETECT to ADAPT and at
  // every restart, so elapsed_q counts the edges of the current acquisition.
  // limit_q is the largest limit programmed since it started.
  logic              acquiring;
  logic              started;
  logic [CountW-1:0] elapsed_q = '0;
  logic [      31:0] limit_q = '0;

  assign acquiring = (state_i >= NRX_SEQ_DETECT) && (state_i <= NRX_SEQ_ADAPT);
  assign started   = restart_i || !acquiring;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elapsed_q <= '0;
      limit_q   <= '0;
    end else if (!dp_rst_ni || started) begin
      elapsed_q <= '0;
      limit_q   <= acq_limit_i;
    end else begin
      if (elapsed_q != '1) begin
        elapsed_q <= elapsed_q + 1'b1;
      end
      if (acq_limit_i > limit_q) begin
        limit_q <= acq_limit_i;
      end
    end
  end

  // SUB-ADC FREEZES
  // Software's bits while disabled or in adc-manual. Otherwise every loop is
  // frozen in IDLE, DETECT and FAIL, the offset and gain loops run from AGC
  // on, and the skew loop from ADAPT on.
  logic [NRX_ADC_LOOPS-1:0] adc_expected;

  always_comb begin
    adc_expected = adc_software_i;
    if (enable_i && !adc_manual_i) begin
      if ((state_i >= NRX_SEQ_ADAPT) && (state_i <= NRX_SEQ_DATA)) begin
        adc_expected = 3'b000;
      end else if ((state_i >= NRX_SEQ_AGC) && (state_i <= NRX_SEQ_PHASE)) begin
        adc_expected = 3'b100;
      end else begin
        adc_expected = 3'b111;
      end
    end
  end

  // PROPERTIES
  // After limit edges of acquisition the state must have left DETECT to ADAPT,
  // so the lane is in data mode or failure by edge limit + 1. While disabled,
  // adapt-manual alone decides the freeze of every group and the gain loop's
  // run command. A preset load comes only while every group is frozen.
  logic progress_ok;
  logic freeze_ok;
  logic load_ok;
  logic adc_ok;

  assign progress_ok = !rst_ni || !dp_rst_ni || !acquiring || (elapsed_q <= CountW'(limit_q));
  assign freeze_ok = enable_i ||
      ((adapt_freeze_i == (adapt_manual_i ? {NRX_GROUPS{1'b0}} : {NRX_GROUPS{1'b1}})) &&
       (agc_run_i == adapt_manual_i));
  assign load_ok = !rst_ni || !preset_load_i || (adapt_freeze_i == {NRX_GROUPS{1'b1}});
  assign adc_ok = !rst_ni || (adc_freeze_i == adc_expected);

`ifdef FORMAL
  always_comb begin
    assert (progress_ok);
    assert (freeze_ok);
    assert (load_ok);
    assert (adc_ok);
  end

  always_comb begin
    cover (rst_ni && dp_rst_ni && state_i == NRX_SEQ_DATA);
    cover (rst_ni && dp_rst_ni && acquiring && elapsed_q == CountW'(limit_q) && limit_q == 32'd8);
    cover (rst_ni && !enable_i && !adapt_manual_i && adapt_freeze_i == '1 && !agc_run_i);
    cover (rst_ni && !enable_i && adapt_manual_i && adapt_freeze_i == '0 && agc_run_i);
    cover (rst_ni && preset_load_i && state_i == NRX_SEQ_PRESET);
    cover (rst_ni && preset_load_i && state_i == NRX_SEQ_FREQ);
    cover (rst_ni && enable_i && !adc_manual_i && state_i == NRX_SEQ_PHASE && adc_freeze_i == 3'b100);
    cover (rst_ni && enable_i && adc_manual_i && state_i == NRX_SEQ_DATA && adc_freeze_i == 3'b111);
  end
`else
  seq_progress_a :
  assert property (@(posedge clk_i) progress_ok)
  else
    $error(
        "sequencer progress: still acquiring %0d edges after the start, limit %0d",
        elapsed_q,
        limit_q
    );

  seq_disabled_freeze_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) freeze_ok)
  else
    $error(
        "sequencer disabled: freeze %b and gain-loop run %b with adapt-manual %b",
        $sampled(adapt_freeze_i),
        $sampled(agc_run_i),
        $sampled(adapt_manual_i)
    );

  seq_adc_freeze_a :
  assert property (@(posedge clk_i) adc_ok)
  else
    $error(
        "sequencer sub-ADC freezes %b in state %0d, expected %b",
        $sampled(adc_freeze_i),
        $sampled(state_i),
        $sampled(adc_expected)
    );

  seq_load_frozen_a :
  assert property (@(posedge clk_i) load_ok)
  else $error("sequencer preset load while an adaptation group may run");
`endif

endmodule
