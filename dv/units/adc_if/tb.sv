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
  // State after the last edge, in plain integers.
  typedef struct {
    bit valid;
    int sample[Par];
  } word_t;

  int    ref_offset[Subs];
  int    ref_gain[Subs];
  int    ref_skew[Subs];
  longint ref_offset_acc[Subs];
  longint ref_gain_acc[Subs];
  longint ref_skew_acc[Subs];
  bit    ref_run[3];
  word_t ref_adc;
  word_t ref_x;
  int    ref_clip;
  word_t x_history[$];  // x after each edge, newest last
  bit    valid_pipe[3];  // sums, totals and directions of the loop pipeline
  int    dir_pipe[3][Subs][3];
  int    checks = 0;
  int    mismatches = 0;
  int    updates = 0;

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

  // Directions of one word: [j][0] offset, [j][1] gain, [j][2] skew
  task automatic directions(input word_t word, input word_t previous, output int dir[Subs][3]);
    longint level[Subs];
    longint magnitude[Subs];
    longint skew[Subs];
    longint level_total = 0;
    longint magnitude_total = 0;
    for (int j = 0; j < Subs; j++) begin
      level[j] = 0;
      magnitude[j] = 0;
      skew[j] = 0;
    end
    for (int k = 0; k < Par; k++) begin
      int     x = word.sample[k];
      int     earlier;
      longint pair;
      level[k%Subs] += x;
      magnitude[k%Subs] += (x < 0) ? -x : x;
      if (k == 0) earlier = previous.valid ? previous.sample[Par-1] : 0;
      else earlier = word.sample[k-1];
      pair = longint'(earlier) * x;
      skew[(k+Subs-1)%Subs] += pair;
      skew[k%Subs] -= pair;
    end
    for (int j = 0; j < Subs; j++) begin
      level_total += level[j];
      magnitude_total += magnitude[j];
    end
    for (int j = 0; j < Subs; j++) begin
      dir[j][0] = sign_of(Subs * level[j] - level_total);
      dir[j][1] = sign_of(magnitude_total - Subs * magnitude[j]);
      dir[j][2] = sign_of(skew[j]);
    end
    dir[0] = '{0, 0, 0};  // the reference sub-ADC
  endtask

  function automatic int signed_field(logic [31:0] value, int width);
    return int'(value << (32 - width)) >>> (32 - width);
  endfunction

  task automatic fail(string what);
    mismatches++;
    $error("tb: %s", what);
  endtask

  always @(posedge clk) begin
    int    dir[Subs][3];
    bit    freeze[3];
    int    step[3];
    word_t newest;
    word_t previous;
    int    offset_before[Subs];
    int    gain_before[Subs];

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
            ) != ref_offset[j] || int'(stat.gain[j]) != ref_gain[j] || signed_field(
                32'(stat.skew[j]), 6
            ) != ref_skew[j] || signed_field(
                32'(skew_code[j]), 6
            ) != ref_skew[j]) begin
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
               ref_offset[j],
               ref_gain[j],
               ref_skew[j]
               ));
        end
      end
      checks++;
    end

    // State after this edge
    if (!rst_n) begin
      for (int j = 0; j < Subs; j++) begin
        ref_offset[j] = 0;
        ref_gain[j]   = 512;
        ref_skew[j]   = 0;
      end
    end

    offset_before = ref_offset;
    gain_before = ref_gain;
    freeze = '{ctrl.offset_freeze, ctrl.gain_freeze, ctrl.skew_freeze};
    step = '{ctrl.offset_step, ctrl.gain_step, ctrl.skew_step};

    if (!rst_n || !dp_rst_n) begin
      ref_adc.valid = 0;
      ref_x.valid = 0;
      ref_clip = 0;
      valid_pipe = '{0, 0, 0};
      ref_run = '{0, 0, 0};
      newest.valid = 0;
      for (int k = 0; k < Par; k++) newest.sample[k] = 0;
      x_history.push_back(newest);
    end else begin
      // Loops, from the word that entered x four edges ago
      for (int g = 0; g < 3; g++) begin
        if (!freeze[g] && !ref_run[g]) begin
          for (int j = 0; j < Subs; j++) begin
            if (g == 0) ref_offset_acc[j] = longint'(ref_offset[j]) <<< 16;
            if (g == 1) ref_gain_acc[j] = longint'(ref_gain[j]) <<< 16;
            if (g == 2) ref_skew_acc[j] = longint'(ref_skew[j]) <<< 16;
          end
        end else if (!freeze[g] && valid_pipe[2] && !hold) begin
          updates++;
          for (int j = 0; j < Subs; j++) begin
            automatic longint delta = longint'(dir_pipe[2][j][g]) <<< step[g];
            if (g == 0) begin
              ref_offset_acc[j] =
                  clamp(ref_offset_acc[j] + delta, -(64'sd1 <<< 23), (64'sd1 <<< 23) - 1);
              ref_offset[j] = int'(ref_offset_acc[j] >>> 16);
            end
            if (g == 1) begin
              ref_gain_acc[j] = clamp(ref_gain_acc[j] + delta, 0, (64'sd1 <<< 26) - 1);
              ref_gain[j] = int'(ref_gain_acc[j] >>> 16);
            end
            if (g == 2) begin
              ref_skew_acc[j] =
                  clamp(ref_skew_acc[j] + delta, -(64'sd1 <<< 21), (64'sd1 <<< 21) - 1);
              ref_skew[j] = int'(ref_skew_acc[j] >>> 16);
            end
          end
        end
        ref_run[g] = !freeze[g];
      end

      // Directions move down the pipeline; the newest from x of the previous edge
      newest   = x_history[$];
      previous = x_history[$-1];
      directions(newest, previous, dir);
      valid_pipe[2] = valid_pipe[1];
      valid_pipe[1] = valid_pipe[0];
      valid_pipe[0] = newest.valid;
      dir_pipe[2] = dir_pipe[1];
      dir_pipe[1] = dir_pipe[0];
      dir_pipe[0] = dir;

      // Correction of the registered ADC word with the values before this edge
      ref_x.valid = ref_adc.valid;
      ref_clip = 0;
      for (int k = 0; k < Par; k++) begin
        ref_x.sample[k] = correct(ref_adc.sample[k], offset_before[k%Subs], gain_before[k%Subs]);
        if (ref_adc.valid && (ref_adc.sample[k] == -128 || ref_adc.sample[k] == 127)) ref_clip++;
      end
      x_history.push_back(ref_x);
      ref_adc.valid = adc_word.valid;
      for (int k = 0; k < Par; k++) ref_adc.sample[k] = signed_field(32'(adc_word.sample[k]), 8);
    end

    // Writes load at this edge and win over nothing, since the loop is frozen
    for (int j = 0; j < Subs; j++) begin
      if (rst_n && ctrl.offset_write[j]) ref_offset[j] = signed_field(32'(ctrl.offset[j]), 8);
      if (rst_n && ctrl.gain_write[j]) ref_gain[j] = int'(ctrl.gain[j]);
    end
    if (x_history.size() > 4) void'(x_history.pop_front());
  end

  // STIMULUS
  // Sub-ADC errors of the front-end model
  real adc_offset[Subs];  // ADC LSB
  real adc_gain[Subs];
  real adc_late[Subs];  // UI
  real tone_frequency[3] = '{0.0709, 0.1718, 0.2965};  // away from multiples of 1/32
  real tone_phase[3] = '{0.3, 1.7, 4.1};
  longint word_index = 0;
  bit tone_mode = 0;
  bit close_skew = 0;

  function automatic int quantize(real value);
    int level = $rtoi(value + ((value >= 0.0) ? 0.5 : -0.5));
    return (level > 127) ? 127 : (level < -128) ? -128 : level;
  endfunction

  // One word: random raw samples, or tones sampled through the sub-ADC errors
  task automatic drive_word(bit valid);
    for (int k = 0; k < Par; k++) begin
      int j = k % Subs;
      if (tone_mode) begin
        real t = real'(word_index * Par + k) + adc_late[j] -
            (close_skew ? SkewStep * real'(signed_field(
            32'(skew_code[j]), 6
        )) : 0.0);
        real v = 0.0;
        for (int i = 0; i < 3; i++)
        v += 30.0 * $sin(2.0 * Pi * tone_frequency[i] * t + tone_phase[i]);
        adc_word.sample[k] = 8'(quantize(adc_gain[j] * v + adc_offset[j]));
      end else begin
        adc_word.sample[k] = 8'($urandom());
        if ($urandom_range(15) == 0) adc_word.sample[k] = $urandom_range(1) ? 8'h7F : 8'h80;
      end
    end
    adc_word.valid = valid;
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

  initial begin
    static int watchdog = 0;
    real others;
    int relative;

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
    ctrl.gain_freeze = 1'b0;
    ctrl.skew_freeze = 1'b0;

    // Loop directions against known sub-ADC errors
    tone_mode = 1;
    close_skew = 1;
    adc_offset[Subs-1] = 3.0;  // reads high: its offset must rise
    adc_gain[Subs-1] = 1.25;  // too much gain: its gain must fall
    adc_late[Subs/2] = 0.05;  // samples late: its code must rise
    run_words(LoopWords / 2, 100);

    // Datapath reset in the middle of the loops: values hold, loops reload
    @(negedge clk);
    dp_rst_n = 1'b0;
    run_words(5, 100);
    dp_rst_n = 1'b1;
    run_words(LoopWords / 2, 95);

    others = 0.0;
    for (int j = 0; j < Subs - 1; j++) others += real'(signed_field(32'(stat.offset[j]), 8));
    others /= real'(Subs - 1);
    relative = signed_field(32'(stat.offset[Subs-1]), 8) - $rtoi(others);
    $display("tb: offset of sub-ADC %0d is %0d above the others (model error 12 quarter LSB)",
             Subs - 1, relative);
    if (relative < 6) fail("offset loop did not move toward the sub-ADC error");

    others = 0.0;
    for (int j = 0; j < Subs - 1; j++) others += real'(stat.gain[j]);
    others /= real'(Subs - 1);
    $display("tb: gain of sub-ADC %0d is %0d against %0.1f for the others (ratio expected 0.80)",
             Subs - 1, stat.gain[Subs-1], others);
    if (real'(stat.gain[Subs-1]) > 0.9 * others)
      fail("gain loop did not move toward the sub-ADC error");

    others = 0.0;
    for (int j = 0; j < Subs; j++) begin
      if (j != Subs / 2) others += real'(signed_field(32'(skew_code[j]), 6));
    end
    others /= real'(Subs - 1);
    relative = signed_field(32'(skew_code[Subs/2]), 6) - $rtoi(others);
    $display("tb: skew code of sub-ADC %0d is %0d above the others (model error %0.1f codes)",
             Subs / 2, relative, adc_late[Subs/2] / SkewStep);
    if (relative < 4) fail("skew loop did not move toward the sub-ADC error");

    if (signed_field(32'(stat.offset[0]), 8) != 0 || stat.gain[0] != 512 || skew_code[0] != 0) begin
      fail("the reference sub-ADC moved");
    end

    // Freeze: values hold
    @(negedge clk);
    ctrl.offset_freeze = 1'b1;
    ctrl.gain_freeze   = 1'b1;
    ctrl.skew_freeze   = 1'b1;
    run_words(50, 100);

    repeat (8) @(posedge clk);
    $display("tb: %0d cycles checked, %0d loop updates, %0d mismatches", checks, updates,
             mismatches);
    if (checks < LoopWords || updates < LoopWords) $error("tb: too few checks");
    if (mismatches != 0) $error("tb: %0d mismatches", mismatches);
    $finish;
  end

endmodule
