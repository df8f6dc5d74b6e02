// Sub-ADC offset and gain correction with background calibration and skew codes.
module nrx_adc_if
  import nrx_pkg::*;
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
  localparam int unsigned Frac = 16;  // accumulator bits below the value LSB
  localparam int unsigned SumW = 24;  // every per-word sum of the loops fits
  localparam int unsigned TreeLevels = (Subs > 1) ? $clog2(Subs) : 1;
  localparam int unsigned TreeWidth = 1 << TreeLevels;
  localparam int unsigned DiffW = 21;  // (4*s - off) * gain
  localparam int unsigned OffAccW = NRX_OFF_W + Frac;
  localparam int unsigned GainAccW = NRX_GAIN_W + Frac;
  localparam int unsigned SkewAccW = NRX_SKEW_W + Frac;
  localparam int unsigned GainReset = 512;

  localparam int unsigned RoundShift = 11;  // gain 1.0 = 512 on a quarter-LSB difference
  localparam int unsigned MultipleW = NRX_GAIN_W + 2;  // twice the gain, signed
  localparam int unsigned SampleDigits = NRX_ADC_W / 2;
  localparam int unsigned OffsetDigits = NRX_OFF_W / 2;
  localparam int unsigned ProductRows = SampleDigits + OffsetDigits + 3;
  localparam int unsigned WorkRows = 3 * ((ProductRows + 2) / 3);

  typedef logic signed [SumW-1:0] sum_t;
  typedef logic signed [MultipleW-1:0] multiple_t;
  typedef logic [DiffW-1:0] row_t;
  typedef row_t [ProductRows-1:0] product_rows_t;
  typedef row_t [WorkRows-1:0] work_rows_t;
  typedef row_t [1:0] row_pair_t;

  // One radix-4 digit times the gain, negated on request
  typedef struct packed {
    multiple_t multiple;
    logic      negative;
  } digit_row_t;

  // Up or down request of one loop for one sub-ADC
  typedef struct packed {
    logic up;
    logic down;
  } step_dir_t;

  // ARITHMETIC
  function automatic int unsigned compress_levels(int unsigned rows);
    int unsigned count;
    int unsigned levels;
    count  = rows;
    levels = 0;
    while (count > 2) begin
      count  = 2 * (count / 3) + count % 3;
      levels = levels + 1;
    end
    return levels;
  endfunction

  localparam int unsigned CompressLevels = compress_levels(ProductRows);

  // Each digit row holds its multiple with the sign bit inverted, which adds
  // 2^(MultipleW-1) at the row's place. The bias row takes these back and
  // adds the rounding half.
  function automatic row_t correction_bias();
    row_t bias;
    bias = row_t'(1) << (RoundShift - 1);
    for (int i = 0; i < SampleDigits; i++) begin
      bias = bias - (row_t'(1) << (MultipleW - 1 + 2 * i + 2));
    end
    for (int i = 0; i < OffsetDigits; i++) begin
      bias = bias - (row_t'(1) << (MultipleW - 1 + 2 * i));
    end
    return bias;
  endfunction

  localparam row_t CorrectionBias = correction_bias();

  function automatic digit_row_t digit_row(logic [2:0] triple, logic negate,
                                           logic [NRX_GAIN_W-1:0] gain);
    multiple_t  single;
    digit_row_t row;
    single = multiple_t'({1'b0, gain});
    case (triple)
      3'b001, 3'b010: row = '{multiple: single, negative: negate};
      3'b011:         row = '{multiple: single <<< 1, negative: negate};
      3'b100:         row = '{multiple: single <<< 1, negative: !negate};
      3'b101, 3'b110: row = '{multiple: single, negative: !negate};
      default:        row = '{multiple: '0, negative: 1'b0};
    endcase
    if (row.negative) row.multiple = ~row.multiple;
    return row;
  endfunction

  // Wallace reduction by full adders to a sum and a carry row
  function automatic row_pair_t compress(product_rows_t rows);
    work_rows_t  work;
    work_rows_t  next;
    int unsigned count;
    int unsigned next_count;
    work  = work_rows_t'(rows);
    count = ProductRows;
    for (int level = 0; level < CompressLevels; level++) begin
      next       = '0;
      next_count = 0;
      for (int t = 0; t < WorkRows / 3; t++) begin
        if (3 * t + 2 < count) begin
          next[2*t] = work[3*t] ^ work[3*t+1] ^ work[3*t+2];
          next[2*t+1] = ((work[3*t] & work[3*t+1]) | (work[3*t] & work[3*t+2]) |
                         (work[3*t+1] & work[3*t+2])) << 1;
          next_count = next_count + 2;
        end else if (3 * t < count) begin
          next[2*t]   = work[3*t];
          next[2*t+1] = work[3*t+1];
          next_count  = next_count + count - 3 * t;
        end
      end
      work  = next;
      count = next_count;
    end
    return {work[1], work[0]};
  endfunction

  // (4s - off) * gain + 1024 is summed in carry-save form: the digits of the
  // sample weigh 4 * gain and those of the offset weigh -gain. No subtraction
  // comes before the product, and only the gain fans out to the rows.
  function automatic logic signed [NRX_X_W-1:0] correct(logic signed [NRX_ADC_W-1:0] sample,
                                                        logic signed [NRX_OFF_W-1:0] offset,
                                                        logic [NRX_GAIN_W-1:0] gain);
    logic          [NRX_ADC_W:0] sample_bits;
    logic          [NRX_OFF_W:0] offset_bits;
    digit_row_t                  digit;
    product_rows_t               rows;
    row_pair_t                   pair;
    logic signed   [  DiffW-1:0] rounded;
    sample_bits = {sample, 1'b0};
    offset_bits = {offset, 1'b0};
    rows = '0;
    for (int i = 0; i < SampleDigits; i++) begin
      digit = digit_row(sample_bits[2*i+:3], 1'b0, gain);
      rows[i] = row_t'({~digit.multiple[MultipleW-1], digit.multiple[MultipleW-2:0]}) << (2 * i + 2);
      rows[ProductRows-3][2*i+2] = digit.negative;
    end
    for (int i = 0; i < OffsetDigits; i++) begin
      digit = digit_row(offset_bits[2*i+:3], 1'b1, gain);
      rows[SampleDigits+i] = row_t'({~digit.multiple[MultipleW-1], digit.multiple[MultipleW-2:0]})
          << (2 * i);
      rows[ProductRows-2][2*i] = digit.negative;
    end
    rows[ProductRows-1] = CorrectionBias;

    pair = compress(rows);
    rounded = $signed(pair[0] + pair[1]) >>> RoundShift;
    if (rounded > DiffW'(127)) return 8'sd127;
    if (rounded < -DiffW'(128)) return -8'sd128;
    return rounded[NRX_X_W-1:0];
  endfunction

  function automatic step_dir_t compare(sum_t scaled, sum_t total);
    step_dir_t dir;
    dir.up   = scaled > total;
    dir.down = scaled < total;
    return dir;
  endfunction

  // A step of 2^step accumulator LSBs, up or down
  function automatic logic signed [SumW+3:0] step_delta(step_dir_t dir, logic [3:0] step);
    logic signed [SumW+3:0] size;
    size = (SumW + 4)'(1) <<< step;
    if (dir.up) return size;
    if (dir.down) return -size;
    return '0;
  endfunction

  // EDGE 1: ADC INPUT REGISTER
  logic                          adc_valid_q;
  logic [Par-1:0][NRX_ADC_W-1:0] adc_sample_q;

  always_ff @(posedge clk_i or negedge dp_rst_ni) begin
    if (!dp_rst_ni) begin
      adc_valid_q <= 1'b0;
    end else begin
      adc_valid_q <= adc_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    adc_sample_q <= adc_i.sample;
  end

  // EDGE 2: CORRECTION AND CLIP COUNT
  logic [Subs-1:0][ NRX_OFF_W-1:0] offset_q;
  logic [Subs-1:0][NRX_GAIN_W-1:0] gain_q;
  logic [Subs-1:0][NRX_SKEW_W-1:0] skew_q;

  logic                            x_valid_q;
  logic [ Par-1:0][   NRX_X_W-1:0] x_sample_q;
  logic [ Par-1:0][   NRX_X_W-1:0] x_sample;
  logic [     7:0]                 clip_q;
  logic [     7:0]                 clip_count;

  always_comb begin
    clip_count = '0;
    for (int k = 0; k < Par; k++) begin
      x_sample[k] = correct(adc_sample_q[k], offset_q[k%Subs], gain_q[k%Subs]);
      if (adc_sample_q[k] == 8'h80 || adc_sample_q[k] == 8'h7F) clip_count = clip_count + 8'd1;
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
  // Each neighbouring pair (k-1, k) adds its product to the skew sum of the
  // earlier sample's sub-ADC and subtracts it from the later one's. The pair
  // across the word boundary is used only when the previous word was valid.
  logic               last_valid_q;
  logic [NRX_X_W-1:0] last_sample_q;
  logic               sum_valid_q;
  sum_t [   Subs-1:0] level_sum;
  sum_t [   Subs-1:0] magnitude_sum;
  sum_t [   Subs-1:0] skew_sum;
  sum_t [   Subs-1:0] level_sum_q;
  sum_t [   Subs-1:0] magnitude_sum_q;
  sum_t [   Subs-1:0] skew_sum_q;

  always_comb begin
    logic signed [NRX_X_W-1:0] previous;
    logic signed [NRX_X_W-1:0] current;
    sum_t                      product;
    level_sum     = '0;
    magnitude_sum = '0;
    skew_sum      = '0;
    for (int k = 0; k < Par; k++) begin
      current = x_sample_q[k];
      level_sum[k%Subs] = level_sum[k%Subs] + SumW'(current);
      magnitude_sum[k%Subs] = magnitude_sum[k%Subs] +
          ((current < 0) ? -SumW'(current) : SumW'(current));
      if (k == 0) previous = last_valid_q ? last_sample_q : '0;
      else previous = x_sample_q[k-1];
      product = SumW'(previous) * SumW'(current);
      skew_sum[(k+Subs-1)%Subs] = skew_sum[(k+Subs-1)%Subs] + product;
      skew_sum[k%Subs] = skew_sum[k%Subs] - product;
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
    skew_sum_q      <= skew_sum;
  end

  // EDGE 4: LANE TOTALS
  sum_t [TreeLevels:0][TreeWidth-1:0] level_tree;
  sum_t [TreeLevels:0][TreeWidth-1:0] magnitude_tree;

  always_comb begin
    level_tree     = '0;
    magnitude_tree = '0;
    for (int j = 0; j < Subs; j++) begin
      level_tree[0][j]     = level_sum_q[j];
      magnitude_tree[0][j] = magnitude_sum_q[j];
    end
    for (int l = 1; l <= TreeLevels; l++) begin
      for (int n = 0; n < (TreeWidth >> l); n++) begin
        level_tree[l][n]     = level_tree[l-1][2*n] + level_tree[l-1][2*n+1];
        magnitude_tree[l][n] = magnitude_tree[l-1][2*n] + magnitude_tree[l-1][2*n+1];
      end
    end
  end

  logic                 total_valid_q;
  sum_t                 level_total_q;
  sum_t                 magnitude_total_q;
  sum_t      [Subs-1:0] level_own_q;
  sum_t      [Subs-1:0] magnitude_own_q;
  step_dir_t [Subs-1:0] skew_dir_q;

  always_ff @(posedge clk_i or negedge dp_rst_ni) begin
    if (!dp_rst_ni) begin
      total_valid_q <= 1'b0;
    end else begin
      total_valid_q <= sum_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    level_total_q     <= level_tree[TreeLevels][0];
    magnitude_total_q <= magnitude_tree[TreeLevels][0];
    for (int j = 0; j < Subs; j++) begin
      level_own_q[j]     <= level_sum_q[j] * SumW'(Subs);
      magnitude_own_q[j] <= magnitude_sum_q[j] * SumW'(Subs);
      skew_dir_q[j]      <= compare(skew_sum_q[j], '0);
    end
  end

  // EDGE 5: DIRECTIONS
  logic                 dir_valid_q;
  step_dir_t [Subs-1:0] offset_dir_q;
  step_dir_t [Subs-1:0] gain_dir_q;
  step_dir_t [Subs-1:0] skew_dir_delay_q;

  always_ff @(posedge clk_i or negedge dp_rst_ni) begin
    if (!dp_rst_ni) begin
      dir_valid_q <= 1'b0;
    end else begin
      dir_valid_q <= total_valid_q;
    end
  end

  // A sub-ADC above the lane average needs more offset and less gain. Sub-ADC 0
  // is never stepped, because the loops compare against the lane average and
  // would otherwise let the common mode of all values walk away.
  always_ff @(posedge clk_i) begin
    for (int j = 0; j < Subs; j++) begin
      if (j == 0) begin
        offset_dir_q[j]     <= '0;
        gain_dir_q[j]       <= '0;
        skew_dir_delay_q[j] <= '0;
      end else begin
        offset_dir_q[j]     <= compare(level_own_q[j], level_total_q);
        gain_dir_q[j]       <= compare(magnitude_total_q, magnitude_own_q[j]);
        skew_dir_delay_q[j] <= skew_dir_q[j];
      end
    end
  end

  // EDGE 6: ACCUMULATORS AND VALUES
  // A loop that starts running loads its accumulators from the values with the
  // fraction cleared, so an unfreeze or a datapath reset never steps a value.
  logic offset_run_q;
  logic gain_run_q;
  logic skew_run_q;
  logic offset_load;
  logic gain_load;
  logic skew_load;
  logic offset_update;
  logic gain_update;
  logic skew_update;

  always_ff @(posedge clk_i or negedge dp_rst_ni) begin
    if (!dp_rst_ni) begin
      offset_run_q <= 1'b0;
      gain_run_q   <= 1'b0;
      skew_run_q   <= 1'b0;
    end else begin
      offset_run_q <= !ctrl_i.offset_freeze;
      gain_run_q   <= !ctrl_i.gain_freeze;
      skew_run_q   <= !ctrl_i.skew_freeze;
    end
  end

  assign offset_load   = !ctrl_i.offset_freeze && !offset_run_q;
  assign gain_load     = !ctrl_i.gain_freeze && !gain_run_q;
  assign skew_load     = !ctrl_i.skew_freeze && !skew_run_q;
  assign offset_update = !ctrl_i.offset_freeze && offset_run_q && dir_valid_q && !hold_i;
  assign gain_update   = !ctrl_i.gain_freeze && gain_run_q && dir_valid_q && !hold_i;
  assign skew_update   = !ctrl_i.skew_freeze && skew_run_q && dir_valid_q && !hold_i;

  logic signed [Subs-1:0][ OffAccW-1:0] offset_acc_q;
  logic        [Subs-1:0][GainAccW-1:0] gain_acc_q;
  logic signed [Subs-1:0][SkewAccW-1:0] skew_acc_q;
  logic signed [Subs-1:0][ OffAccW-1:0] offset_acc_next;
  logic        [Subs-1:0][GainAccW-1:0] gain_acc_next;
  logic signed [Subs-1:0][SkewAccW-1:0] skew_acc_next;

  typedef logic signed [SumW+3:0] acc_sum_t;

  localparam acc_sum_t OffMax = (acc_sum_t'(1) <<< (OffAccW - 1)) - 1;
  localparam acc_sum_t OffMin = -(acc_sum_t'(1) <<< (OffAccW - 1));
  localparam acc_sum_t GainMax = (acc_sum_t'(1) <<< GainAccW) - 1;
  localparam acc_sum_t SkewMax = (acc_sum_t'(1) <<< (SkewAccW - 1)) - 1;
  localparam acc_sum_t SkewMin = -(acc_sum_t'(1) <<< (SkewAccW - 1));

  always_comb begin
    acc_sum_t sum;
    for (int j = 0; j < Subs; j++) begin
      sum = acc_sum_t'($signed(offset_acc_q[j])) + step_delta(offset_dir_q[j], ctrl_i.offset_step);
      if (sum > OffMax) sum = OffMax;
      if (sum < OffMin) sum = OffMin;
      offset_acc_next[j] = sum[OffAccW-1:0];

      sum = acc_sum_t'({1'b0, gain_acc_q[j]}) + step_delta(gain_dir_q[j], ctrl_i.gain_step);
      if (sum > GainMax) sum = GainMax;
      if (sum < 0) sum = '0;
      gain_acc_next[j] = sum[GainAccW-1:0];

      sum = acc_sum_t'($signed(skew_acc_q[j])) + step_delta(skew_dir_delay_q[j], ctrl_i.skew_step);
      if (sum > SkewMax) sum = SkewMax;
      if (sum < SkewMin) sum = SkewMin;
      skew_acc_next[j] = sum[SkewAccW-1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < Subs; j++) begin
      if (offset_load) offset_acc_q[j] <= {offset_q[j], Frac'(0)};
      else if (offset_update) offset_acc_q[j] <= offset_acc_next[j];
      if (gain_load) gain_acc_q[j] <= {gain_q[j], Frac'(0)};
      else if (gain_update) gain_acc_q[j] <= gain_acc_next[j];
      if (skew_load) skew_acc_q[j] <= {skew_q[j], Frac'(0)};
      else if (skew_update) skew_acc_q[j] <= skew_acc_next[j];
    end
  end

  // The values survive a datapath reset; writes come only while a loop is frozen
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offset_q <= '0;
      gain_q   <= {Subs{NRX_GAIN_W'(GainReset)}};
      skew_q   <= '0;
    end else begin
      for (int j = 0; j < Subs; j++) begin
        if (ctrl_i.offset_write[j]) offset_q[j] <= ctrl_i.offset[j];
        else if (offset_update) offset_q[j] <= offset_acc_next[j][OffAccW-1-:NRX_OFF_W];
        if (ctrl_i.gain_write[j]) gain_q[j] <= ctrl_i.gain[j];
        else if (gain_update) gain_q[j] <= gain_acc_next[j][GainAccW-1-:NRX_GAIN_W];
        if (skew_update) skew_q[j] <= skew_acc_next[j][SkewAccW-1-:NRX_SKEW_W];
      end
    end
  end

  // OUTPUTS
  assign skew_code_o = skew_q;

  always_comb begin
    stat_o = '0;
    for (int j = 0; j < Subs; j++) begin
      stat_o.offset[j] = offset_q[j];
      stat_o.gain[j]   = gain_q[j];
      stat_o.skew[j]   = skew_q[j];
    end
  end

  // Strobes of the sub-ADCs the build does not have
  logic unused_ctrl;

  assign unused_ctrl = ^{ctrl_i.offset, ctrl_i.gain, ctrl_i.offset_write, ctrl_i.gain_write,
                       ctrl_i.gain_target};

  // ASSERTIONS
`ifndef SYNTHESIS
  logic alive_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) alive_q <= 1'b0;
    else alive_q <= 1'b1;
  end

  for (genvar j = 0; j < Subs; j++) begin : g_checks
    a_offset_write_frozen :
    assert property (@(posedge clk_i) disable iff (!alive_q)
        ctrl_i.offset_write[j] |-> !offset_run_q)
    else $error("nrx_adc_if: offset %0d written while its loop runs", j);

    a_gain_write_frozen :
    assert property (@(posedge clk_i) disable iff (!alive_q) ctrl_i.gain_write[j] |-> !gain_run_q)
    else $error("nrx_adc_if: gain %0d written while its loop runs", j);

    // The step is at most half a value LSB, so a code moves by one at most
    a_skew_slew :
    assert property (@(posedge clk_i) disable iff (!alive_q) $signed(
        skew_q[j] - $past(skew_q[j])
    ) inside {-6'sd1, 6'sd0, 6'sd1})
    else $error("nrx_adc_if: skew code %0d stepped by more than one", j);

    a_offset_slew :
    assert property (@(posedge clk_i) disable iff (!alive_q) !$past(
        ctrl_i.offset_write[j]
    ) |-> $signed(
        offset_q[j] - $past(offset_q[j])
    ) inside {-8'sd1, 8'sd0, 8'sd1})
    else $error("nrx_adc_if: offset %0d stepped by more than one", j);
  end

  a_clip_range :
  assert property (@(posedge clk_i) disable iff (!alive_q)
      clip_o <= 8'(Par) && (!x_o.valid -> clip_o == '0))
  else $error("nrx_adc_if: clip count out of range");

  a_frozen_offset_holds :
  assert property (@(posedge clk_i) disable iff (!alive_q) ctrl_i.offset_freeze && $past(
      ctrl_i.offset_freeze
  ) && !$past(
      |ctrl_i.offset_write
  ) |-> $stable(
      offset_q
  ))
  else $error("nrx_adc_if: frozen offsets moved");
`endif

endmodule
