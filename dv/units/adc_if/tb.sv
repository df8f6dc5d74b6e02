// Unit testbench of the ADC interface against a word-level reference of its unit note.
`timescale 1ns / 1ps
`include "nrx_typedef.svh"

module tb;
  import nrx_pkg::*;

`ifdef NRX_ADC_IF_TB_SMALL
  localparam nrx_cfg_t CFG = NRX_CFG_LL_P4;
`else
  localparam nrx_cfg_t CFG = NRX_CFG_LR;
`endif
  localparam int Par = CFG.par;
  localparam int Subs = CFG.sub_adcs;
  localparam int RandomWords = 400;
  localparam int LoopWords = 3000;
  localparam int HoldWords = 100;
  localparam int GainWords = 600;
  localparam int OutlierWords = 1400;  // the far-off gain needs 1,022 updates at step 15
  localparam int Outlier = 1;
  // An offset below one LSB of x barely changes x, so a sub-ADC without error
  // rests anywhere within about one ADC LSB. The band is twice that.
  localparam int OffsetBand = 8;  // quarter LSB
  localparam int GainBand = 16;  // about 3% of 512
  localparam int WatchdogCycles = 20000;
  localparam real Pi = 3.14159265358979;
  localparam real SkewStep = 1.0 / 256.0;  // front-end model: UI earlier a code step

  `NRX_TYPEDEF_ALL(CFG)

  // CLOCK, RESETS AND DESIGN
  logic clk = 1'b0;
  logic rst_n;
  logic dp_rst_n;

  always #1.2045 clk = !clk;

  nrx_sample_word_t                            adc_word;
  nrx_sample_word_t                            x_word;
  logic             [Subs-1:0][NRX_SKEW_W-1:0] skew_code;
  logic             [     7:0]                 clip;
  nrx_adcif_ctrl_t                             ctrl;
  nrx_adcif_stat_t                             stat;
  logic                                        hold;

  nrx_adc_if #(
      .CFG   (CFG),
      .word_t(nrx_sample_word_t)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .dp_rst_ni  (dp_rst_n),
      .adc_i      (adc_word),
      .x_o        (x_word),
      .skew_code_o(skew_code),
      .clip_o     (clip),
      .ctrl_i     (ctrl),
      .hold_i     (hold),
      .stat_o     (stat)
  );

  // REFERENCE
  // State after the last edge, in plain integers. Loop g is 0 offset, 1 gain, 2 skew.
  typedef struct {
    bit valid;
    int sample[Par];
  } word_t;

  typedef struct {
    bit     valid;
    longint level[Subs];
    longint magnitude[Subs];
    longint skew[Subs];
  } sums_t;

  typedef struct {
    bit valid;
    int request[Subs][3];
  } requests_t;

  localparam longint LoopLow[3] = '{-(64'sd1 <<< 23), 0, -(64'sd1 <<< 21)};
  localparam longint LoopHigh[3] = '{(64'sd1 <<< 23) - 1, (64'sd1 <<< 26) - 1, (64'sd1 <<< 21) - 1};

  int        ref_value   [3][Subs];
  longint    ref_fraction[3][Subs];
  int        copy_offset [Subs];
  int        copy_gain   [Subs];
  bit        ref_run     [3];
  word_t     ref_adc;
  word_t     ref_x;
  word_t     ref_x_before;  // x one edge earlier, for x(-1)
  int        ref_clip;
  sums_t     ref_sums;
  requests_t ref_requests;
  int        checks = 0;
  int        mismatches = 0;
  int        updates = 0;
  int        held = 0;

  function automatic int correct(int sample, int offset, int gain);
    int value = ((4 * sample - offset) * gain + 1024) >>> 11;
    if (value > 127) return 127;
    if (value < -128) return -128;
    return value;
  endfunction

  function automatic int sign_of(longint value);
    return (value > 0) ? 1 : (value < 0) ? -1 : 0;
  endfunction

  function automatic longint clamp(longint value, longint low, longint high);
    return (value < low) ? low : (value > high) ? high : value;
  endfunction

  function automatic sums_t sums_of(word_t word, word_t previous);
    sums_t sums;
    sums.valid = word.valid;
    for (int j = 0; j < Subs; j++) begin
      sums.level[j] = 0;
      sums.magnitude[j] = 0;
      sums.skew[j] = 0;
    end
    for (int k = 0; k < Par; k++) begin
      int     x = word.sample[k];
      int     earlier;
      longint pair;
      sums.level[k%Subs] += x;
      sums.magnitude[k%Subs] += (x < 0) ? -x : x;
      if (k == 0) earlier = previous.valid ? previous.sample[Par-1] : 0;
      else earlier = word.sample[k-1];
      pair = longint'(earlier) * x;
      sums.skew[(k+Subs-1)%Subs] += pair;
      sums.skew[k%Subs] -= pair;
    end
    return sums;
  endfunction

  // Sub-ADC 0 is the reference of the gain and skew loops
  function automatic requests_t requests_of(sums_t sums);
    requests_t requests;
    requests.valid = sums.valid;
    for (int j = 0; j < Subs; j++) begin
      requests.request[j][0] = sign_of(sums.level[j]);
      requests.request[j][1] = sign_of(sums.magnitude[0] - sums.magnitude[j]);
      requests.request[j][2] = (j == 0) ? 0 : sign_of(sums.skew[j]);
    end
    return requests;
  endfunction

  function automatic int signed_field(logic [31:0] value, int width);
    return int'(value << (32 - width)) >>> (32 - width);
  endfunction

  task automatic fail(string what);
    mismatches++;
    $error("tb: %s", what);
  endtask

  always @(posedge clk) begin
    bit        freeze[3];
    int        step[3];
    int        value_before[3][Subs];
    word_t     x_next;

    // Outputs after the previous edge
    // The datapath reset clears the valid bits as soon as it asserts
    if (!dp_rst_n) begin
      ref_x.valid = 0;
      ref_clip = 0;
    end
    if (rst_n) begin
      if (x_word.valid !== ref_x.valid) fail("x valid");
      if (ref_x.valid) begin
        for (int k = 0; k < Par; k++) begin
          if (signed_field(32'(x_word.sample[k]), 8) != ref_x.sample[k]) begin
            fail($sformatf(
                 "x slot %0d: %0d, expected %0d",
                 k,
                 signed_field(
                     32'(x_word.sample[k]), 8
                 ),
                 ref_x.sample[k]
                 ));
          end
        end
      end
      if (int'(clip) != ref_clip) fail($sformatf("clip %0d, expected %0d", clip, ref_clip));
      for (int j = 0; j < Subs; j++) begin
        if (signed_field(
                32'(stat.offset[j]), 8
            ) != ref_value[0][j] || int'(stat.gain[j]) != ref_value[1][j] || signed_field(
                32'(stat.skew[j]), 6
            ) != ref_value[2][j] || signed_field(
                32'(skew_code[j]), 6
            ) != ref_value[2][j]) begin
          fail($sformatf(
               "sub-ADC %0d: offset %0d gain %0d skew %0d, expected %0d %0d %0d",
               j,
               signed_field(
                   32'(stat.offset[j]), 8
               ),
               stat.gain[j],
               signed_field(
                   32'(skew_code[j]), 6
               ),
               ref_value[0][j],
               ref_value[1][j],
               ref_value[2][j]
               ));
        end
      end
      checks++;
    end

    // State after this edge
    value_before = ref_value;
    freeze = '{ctrl.offset_freeze, ctrl.gain_freeze, ctrl.skew_freeze};
    step = '{ctrl.offset_step, ctrl.gain_step, ctrl.skew_step};

    if (!rst_n || !dp_rst_n) begin
      ref_adc.valid = 0;
      ref_x.valid = 0;
      ref_x_before.valid = 0;
      ref_clip = 0;
      ref_sums.valid = 0;
      ref_requests.valid = 0;
      ref_run = '{0, 0, 0};
    end else begin
      // Loop updates from the requests of the word that entered x three edges ago
      for (int g = 0; g < 3; g++) begin
        if (!freeze[g] && !ref_run[g]) begin
          for (int j = 0; j < Subs; j++) ref_fraction[g][j] = 0;
        end else if (!freeze[g] && ref_requests.valid && !hold) begin
          updates++;
          for (int j = 0; j < Subs; j++) begin
            automatic longint total = (longint'(ref_value[g][j]) <<< 16) + ref_fraction[g][j] +
                (longint'(ref_requests.request[j][g]) <<< step[g]);
            total = clamp(total, LoopLow[g], LoopHigh[g]);
            ref_value[g][j] = int'(total >>> 16);
            ref_fraction[g][j] = total & 64'hFFFF;
          end
        end else if (!freeze[g] && ref_requests.valid) begin
          held++;
        end
        ref_run[g] = !freeze[g];
      end

      // Requests, sums and the corrected word move down the pipeline
      ref_requests = requests_of(ref_sums);
      ref_sums = sums_of(ref_x, ref_x_before);
      x_next.valid = ref_adc.valid;
      ref_clip = 0;
      for (int k = 0; k < Par; k++) begin
        x_next.sample[k] = correct(ref_adc.sample[k], copy_offset[k%Subs], copy_gain[k%Subs]);
        if (ref_adc.valid && (ref_adc.sample[k] == -128 || ref_adc.sample[k] == 127)) ref_clip++;
      end
      ref_x_before = ref_x;
      ref_x = x_next;
      ref_adc.valid = adc_word.valid;
      for (int k = 0; k < Par; k++) ref_adc.sample[k] = signed_field(32'(adc_word.sample[k]), 8);
    end

    // The correction copies take the values held before this edge
    for (int j = 0; j < Subs; j++) begin
      copy_offset[j] = value_before[0][j];
      copy_gain[j]   = value_before[1][j];
    end

    // Writes load at this edge and meet no update, since the loop is frozen
    for (int j = 0; j < Subs; j++) begin
      if (rst_n && ctrl.offset_write[j]) ref_value[0][j] = signed_field(32'(ctrl.offset[j]), 8);
      if (rst_n && ctrl.gain_write[j]) ref_value[1][j] = int'(ctrl.gain[j]);
    end

    if (!rst_n) begin
      for (int j = 0; j < Subs; j++) begin
        ref_value[0][j] = 0;
        ref_value[1][j] = 512;
        ref_value[2][j] = 0;
        copy_offset[j]  = 0;
        copy_gain[j]    = 512;
      end
    end
  end

  // STIMULUS
  // Sub-ADC errors of the front-end model
  typedef enum {
    RandomWords_e,
    ToneWords_e,
    BalancedWords_e
  } stimulus_e;

  real adc_offset[Subs];  // ADC LSB
  real adc_gain[Subs];
  real adc_late[Subs];  // UI
  real tone_frequency[3] = '{0.0709, 0.1718, 0.2965};  // away from multiples of 1/32
  real tone_phase[3] = '{0.3, 1.7, 4.1};
  longint word_index = 0;
  stimulus_e stimulus = RandomWords_e;
  bit close_skew = 0;
  int hold_percent = 0;

  function automatic int quantize(real value);
    int level = $rtoi(value + ((value >= 0.0) ? 0.5 : -0.5));
    return (level > 127) ? 127 : (level < -128) ? -128 : level;
  endfunction

  // Dither of up to one LSB either way
  function automatic real dither();
    return (real'($urandom_range(2000)) - 1000.0) / 1000.0;
  endfunction

  // One word: random raw samples, tones sampled through the sub-ADC errors, or
  // samples of magnitude 64 of which half of each sub-ADC's are positive
  task automatic drive_word(bit valid);
    bit positive[Par];
    if (stimulus == BalancedWords_e) begin
      for (int j = 0; j < Subs; j++) begin
        int signs[Par/Subs];
        for (int i = 0; i < Par / Subs; i++) signs[i] = (i < Par / Subs / 2) ? 1 : 0;
        signs.shuffle();
        for (int i = 0; i < Par / Subs; i++) positive[j+i*Subs] = signs[i];
      end
    end
    for (int k = 0; k < Par; k++) begin
      int j = k % Subs;
      if (stimulus == ToneWords_e) begin
        real t = real'(word_index * Par + k) + adc_late[j] -
            (close_skew ? SkewStep * real'(signed_field(
            32'(skew_code[j]), 6
        )) : 0.0);
        real v = 0.0;
        for (int i = 0; i < 3; i++)
        v += 30.0 * $sin(2.0 * Pi * tone_frequency[i] * t + tone_phase[i]);
        adc_word.sample[k] = 8'(quantize(adc_gain[j] * v + adc_offset[j]));
      end else if (stimulus == BalancedWords_e) begin
        real v = positive[k] ? 64.0 : -64.0;
        adc_word.sample[k] = 8'(quantize(adc_gain[j] * v + adc_offset[j] + dither()));
      end else begin
        adc_word.sample[k] = 8'($urandom());
        if ($urandom_range(15) == 0) adc_word.sample[k] = $urandom_range(1) ? 8'h7F : 8'h80;
      end
    end
    adc_word.valid = valid;
    hold = $urandom_range(99) < hold_percent;
    word_index++;
  endtask

  task automatic write_values();
    @(negedge clk);
    for (int j = 0; j < Subs; j++) begin
      ctrl.offset[j] = 8'($urandom());
      ctrl.gain[j]   = NRX_GAIN_W'($urandom_range(300, 800));
    end
    ctrl.offset_write = Subs'($urandom());
    ctrl.gain_write   = Subs'($urandom());
    @(negedge clk);
    ctrl.offset_write = '0;
    ctrl.gain_write   = '0;
  endtask

  task automatic run_words(int words, int valid_percent);
    for (int n = 0; n < words; n++) begin
      @(negedge clk);
      drive_word($urandom_range(99) < valid_percent);
    end
  endtask

  task automatic freeze_loops();
    @(negedge clk);
    ctrl.offset_freeze = 1'b1;
    ctrl.gain_freeze   = 1'b1;
    ctrl.skew_freeze   = 1'b1;
  endtask

  // Every value written to offset 0 and gain 512
  task automatic write_neutral();
    @(negedge clk);
    for (int j = 0; j < Subs; j++) begin
      ctrl.offset[j] = '0;
      ctrl.gain[j]   = NRX_GAIN_W'(512);
    end
    ctrl.offset_write = '1;
    ctrl.gain_write   = '1;
    @(negedge clk);
    ctrl.offset_write = '0;
    ctrl.gain_write   = '0;
  endtask

  initial begin
    static int watchdog = 0;
    real others;
    int relative;
    int offset_before[Subs];
    int gain_before[Subs];
    int worst_offset;
    int worst_gain;

    rst_n              = 1'b0;
    dp_rst_n           = 1'b0;
    adc_word           = '0;
    hold               = 1'b0;
    ctrl               = '0;
    ctrl.offset_freeze = 1'b1;
    ctrl.gain_freeze   = 1'b1;
    ctrl.skew_freeze   = 1'b1;
    for (int j = 0; j < Subs; j++) begin
      adc_offset[j] = 0.0;
      adc_gain[j]   = 1.0;
      adc_late[j]   = 0.0;
    end

    fork
      forever begin
        @(posedge clk);
        watchdog++;
        if (watchdog > WatchdogCycles) $fatal(1, "tb: watchdog after %0d cycles", watchdog);
      end
    join_none

    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    dp_rst_n = 1'b1;

    // Correction and clip count, loops frozen, values written between words
    for (int n = 0; n < 8; n++) begin
      write_values();
      run_words(RandomWords / 8, 85);
    end

    // Unfreeze with written values: the load never steps them
    @(negedge clk);
    for (int j = 0; j < Subs; j++) begin
      ctrl.offset[j] = 8'(j);
      ctrl.gain[j]   = NRX_GAIN_W'(512);
    end
    ctrl.offset_write = '1;
    ctrl.gain_write   = '1;
    @(negedge clk);
    ctrl.offset_write = '0;
    ctrl.gain_write = '0;
    ctrl.offset_step = 4'd15;
    ctrl.gain_step = 4'd15;
    ctrl.skew_step = 4'd14;
    ctrl.offset_freeze = 1'b0;
    ctrl.skew_freeze = 1'b0;

    // Offset and skew directions against known sub-ADC errors. The gain loop
    // waits for the balanced words, because the magnitude sums of two sub-ADCs
    // in one word of these tones differ by a few percent on average, and that
    // gain error would pull the skew codes.
    stimulus = ToneWords_e;
    close_skew = 1;
    adc_offset[Subs-1] = 3.0;  // reads high: its offset must rise
    adc_late[Subs/2] = 0.1;  // samples late: its code must rise
    run_words(LoopWords / 2, 100);

    // Datapath reset in the middle of the loops: values hold, loops reload
    @(negedge clk);
    dp_rst_n = 1'b0;
    run_words(5, 100);
    dp_rst_n = 1'b1;
    hold_percent = 25;
    run_words(LoopWords / 2, 95);
    hold_percent = 0;

    others = 0.0;
    for (int j = 0; j < Subs - 1; j++) others += real'(signed_field(32'(stat.offset[j]), 8));
    others /= real'(Subs - 1);
    relative = signed_field(32'(stat.offset[Subs-1]), 8) - $rtoi(others);
    $display("tb: offset of sub-ADC %0d is %0d above the others (model error 12 quarter LSB)",
             Subs - 1, relative);
    if (relative < 6) fail("offset loop did not move toward the sub-ADC error");

    others = 0.0;
    for (int j = 0; j < Subs; j++) begin
      if (j != Subs / 2) others += real'(signed_field(32'(skew_code[j]), 6));
    end
    others /= real'(Subs - 1);
    relative = signed_field(32'(skew_code[Subs/2]), 6) - $rtoi(others);
    $display("tb: skew code of sub-ADC %0d is %0d above the others (model error %0.1f codes)",
             Subs / 2, relative, adc_late[Subs/2] / SkewStep);
    if (relative < 4) fail("skew loop did not move toward the sub-ADC error");
    if (skew_code[0] != 0) fail("the skew reference sub-ADC moved");

    // Hold on every word: nothing moves while the loops run
    ctrl.gain_freeze = 1'b0;
    hold_percent = 100;
    run_words(2, 100);
    for (int j = 0; j < Subs; j++) begin
      offset_before[j] = signed_field(32'(stat.offset[j]), 8);
      gain_before[j]   = int'(stat.gain[j]);
    end
    run_words(HoldWords, 100);
    for (int j = 0; j < Subs; j++) begin
      if (signed_field(32'(stat.offset[j]), 8) != offset_before[j] ||
          int'(stat.gain[j]) != gain_before[j]) begin
        fail($sformatf("sub-ADC %0d moved under hold", j));
      end
    end
    hold_percent = 0;

    // Freeze: values hold
    freeze_loops();
    run_words(50, 100);

    // Gain direction on words of equal magnitude
    write_neutral();
    stimulus = BalancedWords_e;
    for (int j = 0; j < Subs; j++) begin
      adc_offset[j] = 0.0;
      adc_late[j]   = 0.0;
    end
    adc_gain[Subs-1] = 1.25;  // too much gain: its gain must fall
    ctrl.offset_freeze = 1'b0;
    ctrl.gain_freeze = 1'b0;
    run_words(GainWords, 100);
    others = 0.0;
    for (int j = 0; j < Subs - 1; j++) others += real'(stat.gain[j]);
    others /= real'(Subs - 1);
    $display("tb: gain of sub-ADC %0d is %0d against %0.1f for the others (ratio expected 0.80)",
             Subs - 1, stat.gain[Subs-1], others);
    if (real'(stat.gain[Subs-1]) > 0.9 * others)
      fail("gain loop did not move toward the sub-ADC error");
    if (stat.gain[0] != NRX_GAIN_W'(512)) fail("the gain reference sub-ADC moved");
    freeze_loops();

    // One sub-ADC beyond the reach of its offset and gain
    write_neutral();
    stimulus = BalancedWords_e;
    for (int j = 0; j < Subs; j++) begin
      adc_offset[j] = 0.0;
      adc_gain[j]   = 1.0;
      adc_late[j]   = 0.0;
    end
    adc_offset[Outlier] = 40.0;
    adc_gain[Outlier] = 0.45;
    ctrl.offset_freeze = 1'b0;
    ctrl.gain_freeze = 1'b0;
    worst_offset = 0;
    worst_gain = 0;
    for (int n = 0; n < OutlierWords; n++) begin
      run_words(1, 100);
      for (int j = 0; j < Subs; j++) begin
        int offset_error;
        int gain_error;
        if (j == Outlier) continue;
        offset_error = signed_field(32'(stat.offset[j]), 8);
        gain_error   = int'(stat.gain[j]) - 512;
        if (offset_error < 0) offset_error = -offset_error;
        if (gain_error < 0) gain_error = -gain_error;
        if (offset_error > worst_offset) worst_offset = offset_error;
        if (gain_error > worst_gain) worst_gain = gain_error;
      end
    end
    $display("tb: sub-ADC %0d ends at offset %0d and gain %0d, the others within %0d and %0d",
             Outlier, signed_field(32'(stat.offset[Outlier]), 8), stat.gain[Outlier],
             worst_offset, worst_gain);
    if (signed_field(32'(stat.offset[Outlier]), 8) != 127 || stat.gain[Outlier] != 1023)
      fail("the far-off sub-ADC did not reach its offset and gain limits");
    if (worst_offset > OffsetBand || worst_gain > GainBand)
      fail($sformatf("the other sub-ADCs left the band of %0d and %0d", OffsetBand, GainBand));

    freeze_loops();
    repeat (8) @(posedge clk);
    $display("tb: %0d cycles checked, %0d loop updates, %0d held, %0d mismatches", checks,
             updates, held, mismatches);
    if (checks < LoopWords || updates < LoopWords || held < HoldWords)
      $error("tb: too few checks");
    if (mismatches != 0) $error("tb: %0d mismatches", mismatches);
    $finish;
  end

endmodule
