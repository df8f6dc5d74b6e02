// Digital gain loop and signal detect on the raw ADC word.
module nrx_agc
  import nrx_pkg::*;
#(
    parameter nrx_cfg_t CFG    = NRX_CFG_LR,
    parameter type      word_t = logic
) (
    input logic clk_i,
    input logic rst_ni,  // keeps nothing
    input logic dp_rst_ni,  // statistics and signal detect, the codes hold
    input word_t adc_i,
    input logic run_i,
    input logic hold_i,
    input logic data_mode_i,
    input logic band_down_i,  // lane in data mode, so a window above the band steps down
    input nrx_agc_ctrl_t ctrl_i,
    output logic [NRX_VGA_W-1:0] vga_code_o,
    output logic [NRX_CTLE_W-1:0] ctle_code_o,
    output nrx_agc_stat_t stat_o
);

  localparam int unsigned Par = CFG.par;
  localparam int unsigned ParLog = $clog2(Par);
  localparam int unsigned Group = (Par < 16) ? Par : 16;
  localparam int unsigned Groups = Par / Group;
  localparam int unsigned MagW = NRX_ADC_W;  // |s| up to 128
  localparam int unsigned GroupAmpW = MagW + $clog2(Group);
  localparam int unsigned GroupClipW = $clog2(Group) + 1;
  localparam int unsigned AmpW = MagW + ParLog;
  localparam int unsigned ClipW = ParLog + 1;
  localparam int unsigned WindowMax = 15;
  localparam int unsigned AmpAccW = AmpW + WindowMax;
  localparam int unsigned ClipAccW = ClipW + WindowMax;
  localparam int unsigned CountW = WindowMax + 1;
  localparam int unsigned DelayStages = 6;  // edges 4 to 9
  localparam int unsigned HighRunW = 16;
  localparam int unsigned LowRunW = 17;
  localparam int unsigned LossMinimum = 2048;
  localparam int unsigned StatW = 16;
  localparam int unsigned TableLog = $clog2(NRX_CTLE_TABLE);
  localparam int unsigned ShiftedW = AmpAccW + 8;
  localparam int unsigned BandW = 18;
  localparam int unsigned CleanW = 3;  // clean windows in a row that release the clip hold
  localparam int unsigned ExcessW = 9;  // clip excess, at most twice the largest clip limit
  localparam int unsigned SumW = StatW + 2;

  typedef logic [MagW-1:0] magnitude_t;
  typedef logic [GroupAmpW-1:0] group_amp_t;
  typedef logic [GroupClipW-1:0] group_clip_t;

  typedef struct packed {
    logic             valid;
    logic [AmpW-1:0]  amp;
    logic [ClipW-1:0] clip;
  } word_stat_t;

  // EDGE 1: MAGNITUDES AND CLIP FLAGS
  magnitude_t [Par-1:0] magnitude;
  logic       [Par-1:0] clip;
  logic                 valid_s1_q;
  magnitude_t [Par-1:0] magnitude_s1_q;
  logic       [Par-1:0] clip_s1_q;

  always_comb begin
    for (int k = 0; k < Par; k++) begin
      magnitude[k] = adc_i.sample[k][NRX_ADC_W-1] ? magnitude_t'(-adc_i.sample[k]) :
          magnitude_t'(adc_i.sample[k]);
      clip[k] = (adc_i.sample[k] == 8'h80) || (adc_i.sample[k] == 8'h7f);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s1_q <= 1'b0;
    end else begin
      valid_s1_q <= dp_rst_ni && adc_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    magnitude_s1_q <= magnitude;
    clip_s1_q      <= clip;
  end

  // EDGE 2: GROUP SUMS
  group_amp_t  [Groups-1:0] group_amp;
  group_clip_t [Groups-1:0] group_clip;
  logic                     valid_s2_q;
  group_amp_t  [Groups-1:0] group_amp_s2_q;
  group_clip_t [Groups-1:0] group_clip_s2_q;

  always_comb begin
    for (int g = 0; g < Groups; g++) begin
      group_amp[g]  = '0;
      group_clip[g] = '0;
      for (int k = 0; k < Group; k++) begin
        group_amp[g]  = group_amp[g] + group_amp_t'(magnitude_s1_q[g*Group+k]);
        group_clip[g] = group_clip[g] + group_clip_t'(clip_s1_q[g*Group+k]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s2_q <= 1'b0;
    end else begin
      valid_s2_q <= dp_rst_ni && valid_s1_q;
    end
  end

  always_ff @(posedge clk_i) begin
    group_amp_s2_q  <= group_amp;
    group_clip_s2_q <= group_clip;
  end

  // EDGE 3: WORD SUMS
  logic [ AmpW-1:0] word_amp;
  logic [ClipW-1:0] word_clip;

  always_comb begin
    word_amp  = '0;
    word_clip = '0;
    for (int g = 0; g < Groups; g++) begin
      word_amp  = word_amp + AmpW'(group_amp_s2_q[g]);
      word_clip = word_clip + ClipW'(group_clip_s2_q[g]);
    end
  end

  // EDGES 3 TO 9: ALIGN WITH THE LOW-DENSITY FLAG
  // Stage 0 is edge 3, and the last stage is the word beside the clock
  // recovery's low-density flag of edge 9.
  logic       [DelayStages:0]            delay_valid_q;
  logic       [DelayStages:0][ AmpW-1:0] delay_amp_q;
  logic       [DelayStages:0][ClipW-1:0] delay_clip_q;
  word_stat_t                            word_s9;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      delay_valid_q <= '0;
    end else begin
      delay_valid_q <= {delay_valid_q[DelayStages-1:0], valid_s2_q} & {(DelayStages + 1) {dp_rst_ni}};
    end
  end

  always_ff @(posedge clk_i) begin
    delay_amp_q  <= {delay_amp_q[DelayStages-1:0], word_amp};
    delay_clip_q <= {delay_clip_q[DelayStages-1:0], word_clip};
  end

  assign word_s9.valid = delay_valid_q[DelayStages];
  assign word_s9.amp   = delay_amp_q[DelayStages];
  assign word_s9.clip  = delay_clip_q[DelayStages];

  // EDGE 10: WINDOW
  logic                counted;
  logic [ AmpAccW-1:0] amp_sum;
  logic [ClipAccW-1:0] clip_sum;
  logic [  CountW-1:0] count_next;
  logic                window_end;
  logic [ AmpAccW-1:0] amp_acc_q;
  logic [ClipAccW-1:0] clip_acc_q;
  logic [  CountW-1:0] count_q;
  logic [ AmpAccW-1:0] amp_total_q;
  logic [ClipAccW-1:0] clip_total_q;
  logic [         3:0] window_total_q;
  logic                window_end_q;

  assign counted    = dp_rst_ni && word_s9.valid && !hold_i;
  assign amp_sum    = amp_acc_q + AmpAccW'(word_s9.amp);
  assign clip_sum   = clip_acc_q + ClipAccW'(word_s9.clip);
  assign count_next = count_q + CountW'(1);
  assign window_end = counted && (count_next >= (CountW'(1) << ctrl_i.window));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      amp_acc_q      <= '0;
      clip_acc_q     <= '0;
      count_q        <= '0;
      window_end_q   <= 1'b0;
      amp_total_q    <= '0;
      clip_total_q   <= '0;
      window_total_q <= '0;
    end else if (!dp_rst_ni) begin
      amp_acc_q    <= '0;
      clip_acc_q   <= '0;
      count_q      <= '0;
      window_end_q <= 1'b0;
    end else begin
      window_end_q <= window_end;
      if (window_end) begin
        amp_acc_q      <= '0;
        clip_acc_q     <= '0;
        count_q        <= '0;
        amp_total_q    <= amp_sum;
        clip_total_q   <= clip_sum;
        window_total_q <= ctrl_i.window;
      end else if (counted) begin
        amp_acc_q  <= amp_sum;
        clip_acc_q <= clip_sum;
        count_q    <= count_next;
      end
    end
  end

  // EDGE 10: SIGNAL DETECT
  logic                high_word;
  logic                low_word;
  logic [HighRunW-1:0] high_run_next;
  logic [ LowRunW-1:0] low_run_next;
  logic [ LowRunW-1:0] loss_words;
  logic                detect;
  logic                loss;
  logic [HighRunW-1:0] high_run_q;
  logic [ LowRunW-1:0] low_run_q;
  logic                signal_detect_q;

  assign high_word = word_s9.amp >= (AmpW'(ctrl_i.detect_level) << ParLog);
  assign low_word = word_s9.amp < (AmpW'(ctrl_i.loss_level) << ParLog);
  assign high_run_next = (high_run_q == '1) ? high_run_q : high_run_q + HighRunW'(1);
  assign low_run_next = (low_run_q == '1) ? low_run_q : low_run_q + LowRunW'(1);
  assign loss_words = (ctrl_i.loss_time > 16'(LossMinimum)) ? LowRunW'(ctrl_i.loss_time) :
      LowRunW'(LossMinimum);
  assign detect = high_word && (high_run_next >= ctrl_i.detect_time);
  assign loss = low_word && (low_run_next > loss_words);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      high_run_q      <= '0;
      low_run_q       <= '0;
      signal_detect_q <= 1'b0;
    end else if (!dp_rst_ni) begin
      high_run_q      <= '0;
      low_run_q       <= '0;
      signal_detect_q <= 1'b0;
    end else if (word_s9.valid) begin
      high_run_q <= high_word ? high_run_next : (low_word ? '0 : high_run_q);
      low_run_q  <= low_word ? low_run_next : '0;
      if (loss) begin
        signal_detect_q <= 1'b0;
      end else if (detect) begin
        signal_detect_q <= 1'b1;
      end
    end
  end

  // EDGE 11: WINDOW RESULT
  logic [ShiftedW-1:0] shifted;
  logic [   StatW-1:0] amplitude;
  logic [   StatW-1:0] clips;
  logic [   StatW-1:0] amplitude_q;
  logic [   StatW-1:0] clips_q;
  logic                result_q;

  assign shifted = {amp_total_q, 8'b0} >> (5'(window_total_q) + 5'(ParLog));
  assign amplitude = (shifted > ShiftedW'({StatW{1'b1}})) ? '1 : StatW'(shifted);
  assign clips = (clip_total_q > ClipAccW'({StatW{1'b1}})) ? '1 : StatW'(clip_total_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      amplitude_q <= '0;
      clips_q     <= '0;
      result_q    <= 1'b0;
    end else if (!dp_rst_ni) begin
      amplitude_q <= '0;
      clips_q     <= '0;
      result_q    <= 1'b0;
    end else begin
      result_q <= window_end_q;
      if (window_end_q) begin
        amplitude_q <= amplitude;
        clips_q     <= clips;
      end
    end
  end

  // EDGE 12: DECISION
  // The clip count saturates far above any clip limit, so the saturated count
  // compares as the full one. Under the data-mode rule the code only steps
  // down, because a step up and down again is two scale steps that the
  // adaptation must remove. From the preset step on it steps on the clip
  // alarm, and in data mode also above the band. Before data mode the
  // sampling phase still turns, and on a flat line the window mean follows
  // it above the band, so the band would walk the code down there.
  logic [    BandW-1:0] target_high;
  logic [    BandW-1:0] target_low;
  logic                 high;
  logic                 over;
  logic [     SumW-1:0] excess_raw;
  logic [     SumW-1:0] excess_sum;
  logic                 persists;
  logic                 clip_alarm;
  logic                 step_down;
  logic                 step_up;
  logic                 decide;
  logic                 clear;
  logic                 loop_runs;
  logic                 settled_q;
  logic                 skip_q;
  logic                 clip_hold_q;
  logic [NRX_VGA_W-1:0] vga_q;
  logic [   CleanW-1:0] clean_q;
  logic [  ExcessW-1:0] excess_q;

  assign target_high = (BandW'(ctrl_i.target) << 8) + (BandW'(ctrl_i.target) << 3);
  assign target_low = (BandW'(ctrl_i.target) << 8) - (BandW'(ctrl_i.target) << 3);
  assign high = BandW'(amplitude_q) > target_high;
  assign over = clips_q > StatW'(ctrl_i.clip_limit);
  assign excess_raw = SumW'(excess_q) + SumW'(clips_q);
  assign excess_sum = (excess_raw > SumW'(ctrl_i.clip_limit)) ? excess_raw - SumW'(ctrl_i.clip_limit) : '0;
  assign persists = excess_sum > (SumW'(ctrl_i.clip_limit) << 1);
  assign clip_alarm = clips_q > (StatW'(ctrl_i.clip_limit) << 2);
  assign step_down = data_mode_i ? (clip_alarm || (band_down_i && high)) :
      ((over && persists) || high);
  assign clear = clips_q == '0;
  assign step_up = !data_mode_i && !over && !clip_hold_q && (BandW'(amplitude_q) < target_low);
  assign decide = dp_rst_ni && result_q && !skip_q;

  // The flag clears while the loop does not run, so the sequencer's gain step
  // waits for a window decided with the loop running. A window decided before
  // the step under a manual data mode, where only the clip alarm steps, would
  // otherwise end it at once.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q <= 1'b0;
    end else if (!dp_rst_ni || !loop_runs) begin
      settled_q <= 1'b0;
    end else if (decide) begin
      settled_q <= !(step_down && (vga_q != '0)) && !(step_up && (vga_q != '1));
    end
  end

  // CODES
  logic                 vga_manual;
  logic                 ctle_manual;
  logic                 loop_step;
  logic [NRX_VGA_W-1:0] vga_next;

  assign vga_manual  = !ctrl_i.enable || ctrl_i.vga_manual;
  assign ctle_manual = !ctrl_i.enable || ctrl_i.ctle_manual;

  always_comb begin
    vga_next = vga_q;
    if (step_down && (vga_q != '0)) begin
      vga_next = vga_q - NRX_VGA_W'(1);
    end else if (step_up && (vga_q != '1)) begin
      vga_next = vga_q + NRX_VGA_W'(1);
    end
  end

  assign loop_runs = run_i && !vga_manual;
  assign loop_step = decide && loop_runs && (vga_next != vga_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vga_q <= '0;
    end else if (vga_manual) begin
      vga_q <= ctrl_i.vga_code;
    end else if (loop_step) begin
      vga_q <= vga_next;
    end
  end

  // The window that ends first after a step holds words sampled with the old
  // code, so it is measured but not decided on.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skip_q <= 1'b0;
    end else if (!dp_rst_ni) begin
      skip_q <= 1'b0;
    end else if (loop_step) begin
      skip_q <= 1'b1;
    end else if (result_q) begin
      skip_q <= 1'b0;
    end
  end

  // CLIP HOLD AND EXCESS
  // A window over the clip limit blocks the steps up until eight clean windows
  // in a row, so a high-crest signal cannot pull the code back into clipping
  // every second window. The step down waits for the excess over the limit to
  // build up, so a chance window near the clipping level does not walk the
  // code down. Data mode keeps no excess.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clip_hold_q <= 1'b0;
      clean_q     <= '0;
    end else if (!dp_rst_ni || !loop_runs) begin
      clip_hold_q <= 1'b0;
      clean_q     <= '0;
    end else if (decide) begin
      if (over) begin
        clip_hold_q <= 1'b1;
        clean_q     <= '0;
      end else if (!clear) begin
        clean_q <= '0;
      end else if (clean_q == '1) begin
        clip_hold_q <= 1'b0;
        clean_q     <= '0;
      end else begin
        clean_q <= clean_q + CleanW'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      excess_q <= '0;
    end else if (!dp_rst_ni || !loop_runs || data_mode_i) begin
      excess_q <= '0;
    end else if (decide) begin
      if (step_down || step_up) begin
        excess_q <= '0;
      end else begin
        excess_q <= ExcessW'(excess_sum);
      end
    end
  end

  assign vga_code_o = vga_manual ? ctrl_i.vga_code : vga_q;
  assign ctle_code_o = ctle_manual ? ctrl_i.ctle_code :
      ctrl_i.ctle_table[vga_code_o[NRX_VGA_W-1-:TableLog]];

  // STATUS
  always_comb begin
    stat_o               = '0;
    stat_o.vga_code      = vga_code_o;
    stat_o.ctle_code     = ctle_code_o;
    stat_o.amplitude     = amplitude_q;
    stat_o.clips         = clips_q;
    stat_o.signal_detect = signal_detect_q;
    stat_o.settled       = vga_manual || settled_q;
    stat_o.clip_hold     = clip_hold_q;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  vga_step_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !vga_manual && $past(
      !vga_manual
  ) |-> (vga_q == $past(
      vga_q
  )) || (vga_q == $past(
      vga_q
  ) + NRX_VGA_W'(1)) || (vga_q == $past(
      vga_q
  ) - NRX_VGA_W'(1)));

  vga_steps_after_window_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !vga_manual && $past(
      !vga_manual
  ) && (vga_q != $past(
      vga_q
  )) |-> $past(
      result_q && run_i && dp_rst_ni
  ));

  window_count_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q < (CountW'(1) << WindowMax));

  no_step_up_in_clip_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !vga_manual && $past(
      !vga_manual && clip_hold_q
  ) |-> vga_q <= $past(
      vga_q
  ));

  data_mode_steps_down_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !vga_manual && $past(
      !vga_manual && data_mode_i
  ) && (vga_q != $past(
      vga_q
  )) |-> $past(
      clip_alarm || (band_down_i && high)
  ) && (vga_q == $past(
      vga_q
  ) - NRX_VGA_W'(1)));

  settled_in_loop_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(!loop_runs) |-> !settled_q);

  excess_bounded_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) excess_q <= ExcessW'(510));

  codes_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {vga_code_o, ctle_code_o, signal_detect_q}
  ));
`endif

endmodule
