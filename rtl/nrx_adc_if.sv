// Sub-ADC offset and gain correction with background calibration and skew codes.
module nrx_adc_if
  import nrx_pkg::*;
  import nrx_csa_pkg::*;
#(
    parameter nrx_cfg_t CFG    = NRX_CFG_LR,
    parameter type      word_t = logic
) (
    input logic clk_i,
    input logic rst_ni,  // keeps the corrections
    input logic dp_rst_ni,  // pipeline and loops
    input word_t adc_i,
    output word_t x_o,
    output logic [CFG.sub_adcs-1:0][NRX_SKEW_W-1:0] skew_code_o,
    output logic [7:0] clip_o,
    input nrx_adcif_ctrl_t ctrl_i,
    input logic hold_i,  // skip the loop updates of this edge
    output nrx_adcif_stat_t stat_o
);

  localparam int unsigned Par = CFG.par;
  localparam int unsigned Subs = CFG.sub_adcs;
  localparam int unsigned Per = Par / Subs;  // samples of one sub-ADC in a word
  localparam int unsigned RoundShift = 11;  // gain 1.0 = 512 on a quarter-LSB difference
  localparam int unsigned DiffW = 21;  // 4 * s * gain + bias
  localparam int unsigned LevelW = NRX_X_W + $clog2(Per + 1);
  localparam int unsigned MagnitudeW = NRX_X_W + $clog2(Per + 1);
  localparam int unsigned PairW = 2 * NRX_X_W;  // one neighbour product
  localparam int unsigned SkewW = PairW + $clog2(Per) + 2;  // 2 * Per products

  typedef logic signed [DiffW-1:0] diff_t;
  typedef logic signed [LevelW-1:0] level_t;
  typedef logic [MagnitudeW-1:0] magnitude_t;
  typedef logic signed [SkewW-1:0] skew_sum_t;

  // EDGE 1: ADC INPUT REGISTER
  // The register holds each sample as its radix-4 digits and a clip flag, so
  // the recoding sits ahead of edge 1 and edge 2 starts at the row selects.
  localparam int unsigned SampleDigits = (NRX_ADC_W + 1) / 2;

  typedef logic [SampleDigits-1:0][2:0] sample_digits_t;

  logic                     adc_valid_q;
  sample_digits_t [Par-1:0] sample_digits;
  sample_digits_t [Par-1:0] adc_digits_q;
  logic           [Par-1:0] adc_clip_q;

  for (genvar k = 0; k < Par; k++) begin : g_recode
    nrx_csa_digits #(
        .FactorW(NRX_ADC_W)
    ) u_digits (
        .factor_i(adc_i.sample[k]),
        .digit_o (sample_digits[k])
    );
  end

  always_ff @(posedge clk_i or negedge dp_rst_ni) begin
    if (!dp_rst_ni) begin
      adc_valid_q <= 1'b0;
    end else begin
      adc_valid_q <= adc_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    adc_digits_q <= sample_digits;
    for (int k = 0; k < Par; k++) begin
      adc_clip_q[k] <= adc_i.sample[k] == 8'h80 || adc_i.sample[k] == 8'h7F;
    end
  end

  // CORRECTION COPIES
  // Each sub-ADC's gain and its bias 1024 - off * gain are registered once
  // from the values, so a slot adds one bias row to the multiples of four
  // times the gain that its sample digits select. The bias also carries the
  // constant row of the slot sums. The copies load at every edge and are not
  // reset, because no valid word reaches the correction before the first edge
  // after a reset.
  localparam int unsigned ProductW = NRX_GAIN_W + 2;  // four times the gain
  localparam logic [DiffW-1:0] BiasConstant =
      (DiffW'(1) << (RoundShift - 1)) -
      DiffW'(nrx_csa_sign_offset(
      1, NRX_ADC_W, ProductW, 1'b0
  ));

  logic [Subs-1:0][ NRX_OFF_W-1:0] offset;
  logic [Subs-1:0][NRX_GAIN_W-1:0] gain;
  logic [Subs-1:0][NRX_GAIN_W-1:0] copy_gain_q;
  logic [Subs-1:0][     DiffW-1:0] copy_bias_q;
  logic [Subs-1:0][     DiffW-1:0] bias;

  for (genvar j = 0; j < Subs; j++) begin : g_copy
    logic [DiffW-1:0] bias_sum;
    logic [DiffW-1:0] bias_carry;

    nrx_csa_sum #(
        .Terms             (1),
        .FactorW           (NRX_OFF_W),
        .MultiplicandW     (NRX_GAIN_W),
        .MultiplicandSigned(1'b0),
        .Negate            (1'b1),
        .SumW              (DiffW),
        .Constant          (BiasConstant)
    ) u_bias (
        .factor_i      (offset[j]),
        .digit_i       ('0),
        .multiplicand_i(gain[j]),
        .addend_i      ('0),
        .sum_o         (bias_sum),
        .carry_o       (bias_carry)
    );

    assign bias[j] = bias_sum + bias_carry;
  end

  always_ff @(posedge clk_i) begin
    copy_gain_q <= gain;
    copy_bias_q <= bias;
  end

  // EDGE 2: CORRECTION AND CLIP COUNT
  logic                        x_valid_q;
  logic [Par-1:0][NRX_X_W-1:0] x_sample_q;
  logic [Par-1:0][NRX_X_W-1:0] x_sample;
  logic [    7:0]              clip_q;
  logic [    7:0]              clip_count;

  for (genvar k = 0; k < Par; k++) begin : g_slot
    logic  [DiffW-1:0] slot_sum;
    logic  [DiffW-1:0] slot_carry;
    diff_t             rounded;

    nrx_csa_sum #(
        .FactorW           (NRX_ADC_W),
        .MultiplicandW     (ProductW),
        .MultiplicandSigned(1'b0),
        .UseAddend         (1'b1),
        .SumW              (DiffW),
        .DigitInput        (1'b1),
        .ConstantInAddend  (1'b1)
    ) u_product (
        .factor_i      ('0),
        .digit_i       (adc_digits_q[k]),
        .multiplicand_i({copy_gain_q[k%Subs], 2'b00}),
        .addend_i      (copy_bias_q[k%Subs]),
        .sum_o         (slot_sum),
        .carry_o       (slot_carry)
    );

    always_comb begin
      rounded = $signed(slot_sum + slot_carry) >>> RoundShift;
      if (rounded > diff_t'(127)) x_sample[k] = 8'sd127;
      else if (rounded < -diff_t'(128)) x_sample[k] = -8'sd128;
      else x_sample[k] = rounded[NRX_X_W-1:0];
    end
  end

  always_comb begin
    clip_count = '0;
    for (int k = 0; k < Par; k++) begin
      clip_count = clip_count + 8'(adc_clip_q[k]);
    end
  end

  always_ff @(posedge clk_i or negedge dp_rst_ni) begin
    if (!dp_rst_ni) begin
      x_valid_q <= 1'b0;
      clip_q    <= '0;
    end else begin
      x_valid_q <= adc_valid_q;
      clip_q    <= adc_valid_q ? clip_count : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    x_sample_q <= x_sample;
  end

  always_comb begin
    x_o        = '0;
    x_o.valid  = x_valid_q;
    x_o.sample = x_sample_q;
  end

  assign clip_o = clip_q;

  // EDGE 3: SUB-ADC SUMS
  // The pair across the word boundary is used only when the previous word was
  // valid. Its first sample comes from sub-ADC S-1.
  logic                                  last_valid_q;
  logic       [NRX_X_W-1:0]              last_sample_q;
  logic       [    Par-1:0][NRX_X_W-1:0] earlier;  // x(k-1) of every slot
  logic                                  sum_valid_q;
  level_t     [   Subs-1:0]              level_sum;
  magnitude_t [   Subs-1:0]              magnitude_sum;
  level_t     [   Subs-1:0]              level_sum_q;
  magnitude_t [   Subs-1:0]              magnitude_sum_q;
  skew_sum_t  [   Subs-1:0]              skew_sum_q;
  skew_sum_t  [   Subs-1:0]              skew_carry_q;

  always_comb begin
    level_t sample;
    level_sum     = '0;
    magnitude_sum = '0;
    for (int k = 0; k < Par; k++) begin
      sample = LevelW'($signed(x_sample_q[k]));
      level_sum[k%Subs] = level_sum[k%Subs] + sample;
      magnitude_sum[k%Subs] = magnitude_sum[k%Subs] + $unsigned((sample < 0) ? -sample : sample);
      if (k == 0) earlier[k] = last_valid_q ? last_sample_q : '0;
      else earlier[k] = x_sample_q[k-1];
    end
  end

  // Sub-ADC j adds the products of the pairs it starts and subtracts those it
  // ends. The first Per terms start at j, the last Per end at j.
  for (genvar j = 0; j < Subs; j++) begin : g_skew
    logic [2*Per-1:0][NRX_X_W-1:0] factor;
    logic [2*Per-1:0][NRX_X_W-1:0] multiplicand;
    logic [SkewW-1:0]              skew_sum;
    logic [SkewW-1:0]              skew_carry;

    for (genvar i = 0; i < Per; i++) begin : g_pair
      assign factor[i]           = earlier[(j+1)%Subs+i*Subs];
      assign multiplicand[i]     = x_sample_q[(j+1)%Subs+i*Subs];
      assign factor[Per+i]       = earlier[j+i*Subs];
      assign multiplicand[Per+i] = x_sample_q[j+i*Subs];
    end

    nrx_csa_sum #(
        .Terms        (2 * Per),
        .FactorW      (NRX_X_W),
        .MultiplicandW(NRX_X_W),
        .Negate       ({{Per{1'b1}}, {Per{1'b0}}}),
        .SumW         (SkewW)
    ) u_pairs (
        .factor_i      (factor),
        .digit_i       ('0),
        .multiplicand_i(multiplicand),
        .addend_i      ('0),
        .sum_o         (skew_sum),
        .carry_o       (skew_carry)
    );

    always_ff @(posedge clk_i) begin
      skew_sum_q[j]   <= skew_sum;
      skew_carry_q[j] <= skew_carry;
    end
  end

  always_ff @(posedge clk_i or negedge dp_rst_ni) begin
    if (!dp_rst_ni) begin
      sum_valid_q  <= 1'b0;
      last_valid_q <= 1'b0;
    end else begin
      sum_valid_q  <= x_valid_q;
      last_valid_q <= x_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    last_sample_q   <= x_sample_q[Par-1];
    level_sum_q     <= level_sum;
    magnitude_sum_q <= magnitude_sum;
  end

  // EDGE 4: REQUESTS
  // Sub-ADC 0 is the reference of the gain and skew loops and is never
  // stepped by them. The gains follow its magnitude in the same word, so the
  // loop equalizes the sub-ADCs and leaves the common scale to the VGA and the
  // adaptation.
  logic            request_valid_q;
  logic [Subs-1:0] offset_up_q;
  logic [Subs-1:0] offset_down_q;
  logic [Subs-1:0] gain_up_q;
  logic [Subs-1:0] gain_down_q;
  logic [Subs-1:0] skew_up_q;
  logic [Subs-1:0] skew_down_q;

  always_ff @(posedge clk_i or negedge dp_rst_ni) begin
    if (!dp_rst_ni) begin
      request_valid_q <= 1'b0;
    end else begin
      request_valid_q <= sum_valid_q;
    end
  end

  skew_sum_t [Subs-1:0] skew_total;

  always_comb begin
    for (int j = 0; j < Subs; j++) begin
      skew_total[j] = skew_sum_q[j] + skew_carry_q[j];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < Subs; j++) begin
      offset_up_q[j]   <= level_sum_q[j] > 0;
      offset_down_q[j] <= level_sum_q[j] < 0;
      gain_up_q[j]     <= (j != 0) && (magnitude_sum_q[j] < magnitude_sum_q[0]);
      gain_down_q[j]   <= (j != 0) && (magnitude_sum_q[j] > magnitude_sum_q[0]);
      skew_up_q[j]     <= (j != 0) && (skew_total[j] > 0);
      skew_down_q[j]   <= (j != 0) && (skew_total[j] < 0);
    end
  end

  // EDGE 5: VALUES
  logic [Subs-1:0][NRX_SKEW_W-1:0] skew;
  logic                            offset_run;
  logic                            gain_run;
  logic                            skew_run;

  nrx_adc_if_loop #(
      .Subs      (Subs),
      .ValueW    (NRX_OFF_W),
      .Signed    (1'b1),
      .ResetValue('0)
  ) u_offset (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .dp_rst_ni      (dp_rst_ni),
      .freeze_i       (ctrl_i.offset_freeze),
      .step_i         (ctrl_i.offset_step),
      .hold_i         (hold_i),
      .request_valid_i(request_valid_q),
      .up_i           (offset_up_q),
      .down_i         (offset_down_q),
      .write_i        (ctrl_i.offset_write[Subs-1:0]),
      .write_value_i  (ctrl_i.offset[Subs-1:0]),
      .value_o        (offset),
      .run_o          (offset_run)
  );

  nrx_adc_if_loop #(
      .Subs      (Subs),
      .ValueW    (NRX_GAIN_W),
      .Signed    (1'b0),
      .ResetValue(NRX_GAIN_W'(512))
  ) u_gain (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .dp_rst_ni      (dp_rst_ni),
      .freeze_i       (ctrl_i.gain_freeze),
      .step_i         (ctrl_i.gain_step),
      .hold_i         (hold_i),
      .request_valid_i(request_valid_q),
      .up_i           (gain_up_q),
      .down_i         (gain_down_q),
      .write_i        (ctrl_i.gain_write[Subs-1:0]),
      .write_value_i  (ctrl_i.gain[Subs-1:0]),
      .value_o        (gain),
      .run_o          (gain_run)
  );

  nrx_adc_if_loop #(
      .Subs      (Subs),
      .ValueW    (NRX_SKEW_W),
      .Signed    (1'b1),
      .ResetValue('0)
  ) u_skew (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .dp_rst_ni      (dp_rst_ni),
      .freeze_i       (ctrl_i.skew_freeze),
      .step_i         (ctrl_i.skew_step),
      .hold_i         (hold_i),
      .request_valid_i(request_valid_q),
      .up_i           (skew_up_q),
      .down_i         (skew_down_q),
      .write_i        ('0),
      .write_value_i  ('0),
      .value_o        (skew),
      .run_o          (skew_run)
  );

  // OUTPUTS
  assign skew_code_o = skew;

  always_comb begin
    stat_o = '0;
    for (int j = 0; j < Subs; j++) begin
      stat_o.offset[j] = offset[j];
      stat_o.gain[j]   = gain[j];
      stat_o.skew[j]   = skew[j];
    end
  end

  // Strobes and values of the sub-ADCs the build does not have
  logic unused_ctrl;

  assign unused_ctrl = ^{ctrl_i.offset, ctrl_i.gain, ctrl_i.offset_write, ctrl_i.gain_write,
                         offset_run, gain_run, skew_run};

  // ASSERTIONS
`ifndef SYNTHESIS
  logic alive_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) alive_q <= 1'b0;
    else alive_q <= 1'b1;
  end

  a_clip_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !alive_q)
      clip_o <= 8'(Par) && (!x_o.valid -> clip_o == '0))
  else $error("nrx_adc_if: clip count out of range");

  a_skew_reference :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !alive_q) !skew_up_q[0] && !skew_down_q[0])
  else $error("nrx_adc_if: the skew reference sub-ADC was stepped");

  a_gain_reference :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !alive_q) !gain_up_q[0] && !gain_down_q[0])
  else $error("nrx_adc_if: the gain reference sub-ADC was stepped");

  a_frozen_offset_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni || !alive_q) ctrl_i.offset_freeze && $past(
      ctrl_i.offset_freeze
  ) && !$past(
      |ctrl_i.offset_write
  ) |-> $stable(
      offset
  ))
  else $error("nrx_adc_if: frozen offsets moved");
`endif

endmodule
