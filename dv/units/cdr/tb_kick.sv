// Unit testbench of the search's retry kick against a line at a known frequency.
`timescale 1ns / 1ps
`include "nrx_typedef.svh"

module tb_kick;
  import nrx_pkg::*;

  localparam nrx_cfg_t CFG = NRX_CFG_LR;
  localparam int Par = CFG.par;
  localparam int CodeSpan = 1 << NRX_CODE_W;  // code steps in one UI

  // SEARCH SCHEDULE
  // The grid is 0, +s, ... , +6s, -6s, ... , -s with s = 50 ppm, each point
  // held for Dwell edges from edge SearchStart + 1 on. Only the line's point
  // has clean words in the survey. The approach's dwell on it is noisy, so the
  // retry kick follows, and the retry dwell is clean and locks.
  localparam int SearchStep = int'((longint'(Par) * 50 * 64 * 65536) / 1000000);
  localparam int GridPoints = 13;
  localparam int Dwell = 64;
  localparam int SearchStart = 100;
  localparam int LockLimit = 40;
  localparam int LockError = 24;
  localparam int NoiseClean = 4;
  localparam int NoiseFailing = 70;
  localparam int FailDelay = 6;  // the slicer errors of word w reach the search at edge w + 6

  // The window starts in the failed dwell and ends well after the kick. With
  // the detector frozen the code outside the kick moves with f alone, as the
  // line does.
  localparam int WindowBefore = 16;
  localparam int WindowAfter = 48;
  localparam real KickExpected = CodeSpan / 2;  // half a UI against the line
  // The code floors the phase, so a movement of the code is within one step
  // of the movement of the phase. The line's grid point is within 0.01 step
  // of the line over the window at +-200 ppm. Two steps are allowed.
  localparam real KickTolerance = 2.0;

  `include "tb_cdr_dut.svh"

  // LINE
  // A fast line (positive ppm) needs an earlier instant every word, so its
  // eye centre moves by -ppm x P x 64 / 10^6 code steps a word.
  int  ppm;
  real line_steps;  // code steps a word of the line
  int  line_point;  // grid index nearest the line
  int  line_value;  // frequency of that grid point
  int  retry_dwell;  // dwell index of the retry
  int  kick_edge;  // last edge of the failed dwell, the kick follows
  int  lock_edge;
  int  cycles;

  // The longest run, for the line's point at the end of the grid
  localparam int MaxCycles = SearchStart + (2 * GridPoints + 1) * Dwell + 200;

  function automatic int point_index(int multiple);
    return (multiple >= 0) ? multiple : GridPoints + multiple;
  endfunction

  function automatic int dwell_number(int g);
    if (g <= SearchStart) return -1;
    return (g - SearchStart - 1) / Dwell;
  endfunction

  // Noise of the word whose slicer errors reach the search at edge g
  function automatic int search_noise(int g);
    int k;
    k = dwell_number(g);
    if (k == line_point || k == retry_dwell) return NoiseClean;
    return NoiseFailing;
  endfunction

  // STIMULUS
  localparam int Levels[4] = '{-90, -30, 30, 90};

  int word_y  [MaxCycles][Par];
  int word_sym[MaxCycles][Par];

  function automatic void build_words();
    for (int w = 0; w < cycles; w++) begin
      int noise;
      noise = search_noise(w + FailDelay);
      for (int k = 0; k < Par; k++) begin
        int y;
        word_sym[w][k] = int'($urandom_range(3));
        y = Levels[word_sym[w][k]] + int'($urandom_range(2 * noise)) - noise;
        word_y[w][k] = (y > 127) ? 127 : (y < -128) ? -128 : y;
      end
    end
  endfunction

  function automatic nrx_cdr_ctrl_t edge_ctrl(int g);
    nrx_cdr_ctrl_t c;
    c = '0;
    c.freeze = 1'b1;
    c.search = (g >= SearchStart);
    c.search_step = 16'(SearchStep);
    c.search_dwell = 16'(Dwell);
    c.lock_error = 8'(LockError);
    c.lock_limit = 16'(LockLimit);
    c.phase_window = 4'd3;
    return c;
  endfunction

  // CLOCK AND DRIVE
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Word w is on y_i before edge w+1 and on dec_i before edge w+3.
  task automatic drive(int g);
    nrx_eq_word_t  y_next;
    nrx_dec_word_t dec_next;
    y_next   = '0;
    dec_next = '0;
    if (g >= 1 && g - 1 < cycles) begin
      y_next.valid = 1'b1;
      for (int k = 0; k < Par; k++) y_next.sample[k] = NRX_Y_W'(word_y[g-1][k]);
    end
    if (g >= 3 && g - 3 < cycles) begin
      dec_next.valid = 1'b1;
      for (int k = 0; k < Par; k++) dec_next.symbol[k] = NRX_SYM_W'(word_sym[g-3][k]);
    end
    y_word   = y_next;
    dec_word = dec_next;
    ctrl     = edge_ctrl(g);
    rst_n    = (g >= 3);
    dp_rst_n = (g >= 6);
  endtask

  // RUN AND MEASUREMENT
  initial begin
    int  errors;
    int  code_before;
    int  step;
    int  moved;  // code steps over the window, unwrapped
    int  locked_at;
    int  locked_freq;
    real against;

    if (!$value$plusargs("ppm=%d", ppm)) $fatal(1, "+ppm=<line offset> is required");
    line_steps = -real'(ppm) * 1.0e-6 * real'(Par) * real'(CodeSpan);
    if (ppm % 50 != 0 || ppm > 300 || ppm < -300 || ppm == 0) begin
      $fatal(1, "the line must sit on a nonzero grid point, not %0d ppm", ppm);
    end
    line_point = point_index(-ppm / 50);
    line_value = -(ppm / 50) * SearchStep;
    retry_dwell = GridPoints + line_point + 1;
    kick_edge = SearchStart + retry_dwell * Dwell;
    lock_edge = SearchStart + (retry_dwell + 1) * Dwell;
    cycles = lock_edge + 200;

    build_words();
    for (int i = 0; i < 4; i++) begin
      for (int j = 0; j < 4; j++) level_table.reference[i][j] = NRX_THR_W'(Levels[j]);
    end
    level_table.level = '0;
    level_table.target = '0;
    level_table.threshold = '0;
    level_table.spec_threshold = '0;

    errors = 0;
    moved = 0;
    locked_at = -1;
    locked_freq = 0;
    drive(0);
    for (int g = 1; g < cycles; g++) begin
      code_before = int'(code);
      @(posedge clk);
      #0.1;
      step = ((int'(code) - code_before + CodeSpan + CodeSpan / 2) % CodeSpan) - CodeSpan / 2;
      if (g > 6 && (step > 4 || step < -4)) begin
        errors++;
        $error("edge %0d: code stepped by %0d", g, step);
      end
      if (g > kick_edge - WindowBefore && g <= kick_edge + WindowAfter) begin
        moved += step;
      end
      if (stat.search_locked && locked_at < 0) begin
        locked_at   = g;
        locked_freq = $signed(stat.freq);
      end
      @(negedge clk);
      drive(g + 1);
    end

    // Movement of the sampling instant against the line over the window
    against = real'(moved) - line_steps * real'(WindowBefore + WindowAfter);
    $display("retry kick at %0d ppm, P = %0d: line %0.4f steps a word, grid point %0d (%0d)", ppm,
             Par, line_steps, line_point, line_value);
    $display(
        "  window of edges %0d to %0d: code moved %0d steps, the line %0.2f, against the line %0.2f steps (%0.3f UI), expected %0.1f +- %0.1f",
        kick_edge - WindowBefore + 1, kick_edge + WindowAfter, moved,
        line_steps * real'(WindowBefore + WindowAfter), against, against / real'(CodeSpan),
        KickExpected, KickTolerance);
    $display("  search locked at edge %0d on frequency %0d, expected edge %0d and %0d", locked_at,
             locked_freq, lock_edge, line_value);
    if (against > KickExpected + KickTolerance || against < KickExpected - KickTolerance) begin
      errors++;
      $error(
          "the retry kick moved the sampling instant %0.2f steps against the line, expected %0.1f +- %0.1f",
          against, KickExpected, KickTolerance);
    end
    if (locked_at != lock_edge || locked_freq != line_value) begin
      errors++;
      $error("the search locked at edge %0d on %0d, expected edge %0d on the line's point %0d",
             locked_at, locked_freq, lock_edge, line_value);
    end
    if (errors == 0) $display("PASS");
    else $error("FAIL: %0d errors", errors);
    $finish;
  end

  initial begin
    #(2 * (MaxCycles + 1000));
    $error("watchdog: the run did not end within %0d cycles", MaxCycles + 1000);
    $finish;
  end

endmodule
