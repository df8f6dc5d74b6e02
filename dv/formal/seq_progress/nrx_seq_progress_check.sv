// Acquisition bound, holds while disabled, sub-ADC freezes and gain trim of a sequencer.
module nrx_seq_progress_check
  import nrx_pkg::*;
(
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic                                     dp_rst_ni,
    input logic                                     enable_i,
    input logic                                     restart_i,
    input logic                                     adapt_manual_i,
    input logic                                     trim_manual_i,
    input logic                                     adc_manual_i,
    input logic           [                   31:0] acq_limit_i,
    input nrx_seq_state_e                           state_i,
    input logic           [NRX_LEVELS-1:0][NRX_LVL_W-1:0] level_i,
    input logic           [         NRX_GROUPS-1:0] adapt_freeze_i,   // the sequencer's freeze command
    input logic                                     agc_run_i,        // the sequencer's gain-loop run command
    input logic           [      NRX_ADC_LOOPS-1:0] adc_software_i,   // sub-ADC freeze bits of the registers
    input logic           [      NRX_ADC_LOOPS-1:0] adc_freeze_i,     // sub-ADC freezes in use
    input logic           [                    3:0] trim_software_i,
    input logic           [                    3:0] trim_driven_i
);

  localparam int unsigned CountW = 33;
  localparam int unsigned SpacingW = NRX_LVL_W + 1;
  localparam int unsigned SquareW = 2 * SpacingW + 6;
  localparam logic [3:0] TrimReset = 4'd0;
  localparam logic [SpacingW-2:0] SpacingReset = (SpacingW - 1)'(64);
  localparam logic [3:0] TrimMax = 4'd15;

  // EDGES SINCE THE ACQUISITION STARTED
  // An acquisition starts at every edge taken outside DETECT to TARGET and at
  // every restart, so elapsed_q counts the edges of the current acquisition.
  // limit_q is the largest limit programmed since it started.
  logic              acquiring;
  logic              started;
  logic [CountW-1:0] elapsed_q = '0;
  logic [      31:0] limit_q = '0;

  assign acquiring = (state_i >= NRX_SEQ_DETECT) && (state_i <= NRX_SEQ_TARGET);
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

  // TRIM FROM THE RULE
  // The trim is rounded from (16 + trim) / 4 = 7.5 (48 / s)^2 directly, with a
  // division, so that it does not share the sequencer's ladder of bounds.
  // floor(69120 / s^2 - 16 + 1/2) = floor((138240 - 31 s^2) / (2 s^2)).
  // The spacing is registered first, so the rule follows the table of the
  // edge before the one that loads the trim.
  logic signed [SpacingW-1:0] spacing      [NRX_LEVELS-1];
  logic        [SpacingW-2:0] spacing_min;
  logic        [SpacingW-2:0] spacing_q = SpacingReset;
  logic        [ SquareW-1:0] square;
  logic        [ SquareW-1:0] quotient;
  logic        [         3:0] trim_rule;
  logic        [         3:0] trim_expected_q = TrimReset;
  logic                       trim_derived_q = 1'b0;  // the expected trim is the rule's

  always_comb begin
    for (int m = 0; m < NRX_LEVELS - 1; m++) begin
      spacing[m] = SpacingW'($signed(level_i[m+1])) - SpacingW'($signed(level_i[m]));
    end
    spacing_min = '1;
    for (int m = 0; m < NRX_LEVELS - 1; m++) begin
      if (spacing[m] < 0) begin
        spacing_min = '0;
      end else if ((SpacingW - 1)'(spacing[m]) < spacing_min) begin
        spacing_min = (SpacingW - 1)'(spacing[m]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spacing_q <= SpacingReset;
    end else begin
      spacing_q <= spacing_min;
    end
  end

  always_comb begin
    square   = SquareW'(spacing_q) * SquareW'(spacing_q);
    quotient = '0;
    if (SquareW'(31) * square < SquareW'(138240)) begin
      quotient = (SquareW'(138240) - SquareW'(31) * square) / (SquareW'(2) * square);
    end
    if ((spacing_q == '0) || (quotient > SquareW'(TrimMax))) begin
      trim_rule = TrimMax;
    end else begin
      trim_rule = 4'(quotient);
    end
  end

  // The driven trim comes from a register, so a register field or a change
  // of enable or trim-manual reaches it one edge later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trim_expected_q <= TrimReset;
      trim_derived_q  <= 1'b0;
    end else begin
      trim_expected_q <= (enable_i && !trim_manual_i) ? trim_rule : trim_software_i;
      trim_derived_q  <= enable_i && !trim_manual_i;
    end
  end

  // SUB-ADC FREEZES
  // Software's bits while disabled or in adc-manual, and always the gain
  // loop's. Otherwise the offset and skew loops are frozen outside
  // acquisition and data mode, the skew loop until phase lock.
  logic [NRX_ADC_LOOPS-1:0] adc_expected;

  always_comb begin
    adc_expected = adc_software_i;
    if (enable_i && !adc_manual_i) begin
      if ((state_i >= NRX_SEQ_FFE) && (state_i <= NRX_SEQ_DATA)) begin
        adc_expected[NRX_ADC_OFFSET] = 1'b0;
        adc_expected[NRX_ADC_SKEW]   = 1'b0;
      end else if ((state_i >= NRX_SEQ_AGC) && (state_i <= NRX_SEQ_PHASE)) begin
        adc_expected[NRX_ADC_OFFSET] = 1'b0;
        adc_expected[NRX_ADC_SKEW]   = 1'b1;
      end else begin
        adc_expected[NRX_ADC_OFFSET] = 1'b1;
        adc_expected[NRX_ADC_SKEW]   = 1'b1;
      end
    end
  end

  // PROPERTIES
  // After limit edges of acquisition the state must have left DETECT to TARGET,
  // so the lane is in data mode or failure by edge limit + 1. While disabled,
  // adapt-manual alone decides the freeze of every group and the gain loop's
  // run command.
  logic progress_ok;
  logic freeze_ok;
  logic trim_ok;
  logic adc_ok;

  assign progress_ok = !rst_ni || !dp_rst_ni || !acquiring || (elapsed_q <= CountW'(limit_q));
  assign freeze_ok = enable_i ||
      ((adapt_freeze_i == (adapt_manual_i ? {NRX_GROUPS{1'b0}} : {NRX_GROUPS{1'b1}})) &&
       (agc_run_i == adapt_manual_i));
  assign trim_ok = !rst_ni || (trim_driven_i == trim_expected_q);
  assign adc_ok = !rst_ni || (adc_freeze_i == adc_expected);

`ifdef FORMAL
  always_comb begin
    assert (progress_ok);
    assert (freeze_ok);
    assert (trim_ok);
    assert (adc_ok);
  end

  always_comb begin
    cover (rst_ni && dp_rst_ni && state_i == NRX_SEQ_DATA);
    cover (rst_ni && dp_rst_ni && acquiring && elapsed_q == CountW'(limit_q) && limit_q == 32'd8);
    cover (rst_ni && !enable_i && !adapt_manual_i && adapt_freeze_i == '1 && !agc_run_i);
    cover (rst_ni && !enable_i && adapt_manual_i && adapt_freeze_i == '0 && agc_run_i);
    cover (rst_ni && trim_derived_q && trim_driven_i == 4'd0);
    cover (rst_ni && trim_derived_q && trim_driven_i == 4'd7);
    cover (rst_ni && trim_derived_q && trim_driven_i == TrimMax);
    cover (rst_ni && !trim_derived_q && trim_driven_i == 4'd0);
    cover (rst_ni && enable_i && !adc_manual_i && state_i == NRX_SEQ_PHASE && adc_freeze_i == 3'b110);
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

  seq_gain_trim_a :
  assert property (@(posedge clk_i) trim_ok)
  else
    $error(
        "sequencer gain trim %0d, expected %0d",
        $sampled(trim_driven_i),
        $sampled(trim_expected_q)
    );
`endif

endmodule
