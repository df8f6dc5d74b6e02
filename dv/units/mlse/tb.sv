// Unit testbench of nrx_mlse against a serial Viterbi and exact window margins.
`include "nrx_typedef.svh"

module tb;
  import nrx_pkg::*;

`ifdef NRX_MLSE_TB_P8
  localparam nrx_cfg_t CFG = NRX_CFG_LR_P8;
`else
  localparam nrx_cfg_t CFG = NRX_CFG_LR;
`endif

  localparam int unsigned Par = CFG.par;
  localparam int unsigned SubBlock = CFG.sub_block;
  localparam int unsigned Segments = Par / SubBlock;
  localparam int unsigned OutputDelay = 10;  // negedges from driving a word to its decisions
  localparam int unsigned Watchdog = 200000;

  `NRX_TYPEDEF_ALL(CFG)

  typedef enum int {
    MODE_RANDOM,
    MODE_PAM4,
    MODE_GRID,
    MODE_EVENT,
    MODE_SATURATED
  } mode_e;

  typedef struct {
    bit valid;
    int sample[Par];
    int reference[16];
  } word_t;

  logic             clk;
  logic             rst_n;
  nrx_eq_word_t     y_word;
  nrx_level_table_t level_table;
  nrx_mlse_ctrl_t   ctrl;
  nrx_dec_word_t    dec_word;

  nrx_mlse #(
      .CFG       (CFG),
      .y_word_t  (nrx_eq_word_t),
      .dec_word_t(nrx_dec_word_t)
  ) u_dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .y_i    (y_word),
      .table_i(level_table),
      .ctrl_i (ctrl),
      .dec_o  (dec_word)
  );

  // The property of the formal proof, run as concurrent SVA.
  nrx_mlse_viterbi_check #(
      .CFG(CFG)
  ) u_check (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .y_valid_i   (y_word.valid),
      .y_sample_i  (y_word.sample),
      .reference_i (level_table.reference),
      .dec_valid_i (dec_word.valid),
      .dec_symbol_i(dec_word.symbol)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // STIMULUS STATE
  word_t             history            [ $];  // history[c] is the word driven at negedge c
  int                reset_cycle        [ $];  // negedges with reset asserted
  word_t             pending            [ $];
  nrx_mlse_reference reference_model;
  int                level              [ 4];
  int                target;
  int                table_now          [16];
  int                last_symbol;
  int                cycle;
  int                errors;
  int                checked_words;
  int                checked_slots;
  int                flagged_slots;
  int                zero_margin_slots;
  int                small_margin_slots;
  int                max_best;
  int                threshold_changes;

  function automatic int clamp(int value, int low, int high);
    return (value < low) ? low : (value > high) ? high : value;
  endfunction

  // Level table formulas of the architecture notes (section Datapath arithmetic)
  function automatic void build_table(int new_level[4], int new_target);
    level  = new_level;
    target = new_target;
    for (int i = 0; i < 4; i++) begin
      int scaled = (target * level[i] + 64) >>> 7;
      for (int j = 0; j < 4; j++) table_now[i*4+j] = level[j] + scaled;
    end
  endfunction

  function automatic int noiseless(int previous, int current);
    return table_now[previous*4+current];
  endfunction

  function automatic word_t new_word();
    word_t word;
    word.valid = 1'b1;
    word.reference = table_now;
    return word;
  endfunction

  // WORD GENERATORS
  function automatic void push_random();
    word_t word;
    if ($urandom_range(3) == 0) begin
      for (int n = 0; n < 16; n++) table_now[n] = $urandom_range(1023) - 512;
    end
    word = new_word();
    word.valid = ($urandom_range(9) != 0);
    for (int k = 0; k < Par; k++) word.sample[k] = $urandom_range(255) - 128;
    pending.push_back(word);
  endfunction

  function automatic void push_pam4(int noise);
    word_t word;
    if ($urandom_range(7) == 0) begin
      // a covers -2 to 255/128
      int choices[10] = '{-256, -64, 0, 32, 64, 96, 127, 160, 192, 255};
      build_table('{-96, -32, 32, 96}, choices[$urandom_range(9)]);
    end
    word = new_word();
    for (int k = 0; k < Par; k++) begin
      int symbol = $urandom_range(3);
      word.sample[k] =
          clamp(noiseless(last_symbol, symbol) + $urandom_range(2 * noise) - noise, -128, 127);
      last_symbol = symbol;
    end
    pending.push_back(word);
  endfunction

  // Samples on a grid of 16 with references on the same grid give equal
  // path metrics on many windows.
  function automatic void push_grid();
    word_t word;
    build_table('{-96, -32, 32, 96}, 64);
    word = new_word();
    for (int k = 0; k < Par; k++) word.sample[k] = 16 * ($urandom_range(15) - 8);
    pending.push_back(word);
  endfunction

  // Two words carrying one two-slot error event whose samples lie midway
  // between the two symbol paths, so both cost the same; a near tie moves
  // one sample by one LSB.
  function automatic void push_event(int near);
    int symbol_a[2*Par];
    int symbol_b[2*Par];
    int starts[6] = '{SubBlock - 2, SubBlock - 1, Par - 2, Par - 1, Par + SubBlock - 1, 0};
    int start;
    int previous_a;
    int previous_b;
    word_t word[2];
    build_table('{-96, -32, 32, 96}, 64);
    start = ($urandom_range(6) == 6) ? $urandom_range(2 * Par - 3) : starts[$urandom_range(5)];
    if (start < 0) start = 0;
    for (int k = 0; k < 2 * Par; k++) begin
      symbol_a[k] = $urandom_range(3);
      symbol_b[k] = symbol_a[k];
    end
    for (int k = start; k < start + 2; k++) begin
      symbol_b[k] = (symbol_a[k] + 1 + $urandom_range(2)) % 4;
    end
    previous_a = last_symbol;
    previous_b = last_symbol;
    for (int w = 0; w < 2; w++) word[w] = new_word();
    for (int k = 0; k < 2 * Par; k++) begin
      int mid = (noiseless(previous_a, symbol_a[k]) + noiseless(previous_b, symbol_b[k])) / 2;
      if (near != 0 && k == start) mid += near;
      word[k/Par].sample[k%Par] = clamp(mid, -128, 127);
      previous_a = symbol_a[k];
      previous_b = symbol_b[k];
    end
    last_symbol = symbol_a[2*Par-1];
    pending.push_back(word[0]);
    pending.push_back(word[1]);
  endfunction

  // Every branch metric saturates at 255, so the window metric is 48 x 255.
  function automatic void push_saturated();
    word_t word;
    build_table('{-128, -128, -128, -128}, 127);
    word = new_word();
    for (int k = 0; k < Par; k++) word.sample[k] = 127;
    pending.push_back(word);
  endfunction

  function automatic void generate_words(mode_e mode);
    case (mode)
      MODE_RANDOM: push_random();
      MODE_PAM4: push_pam4($urandom_range(24));
      MODE_GRID: push_grid();
      MODE_EVENT: push_event($urandom_range(2) - 1);
      default: push_saturated();
    endcase
  endfunction

  // CHECKER
  function automatic void window_metrics(int word_index, int block, output int metric[]);
    metric = new[3 * SubBlock * 16];
    for (int t = 0; t < 3 * SubBlock; t++) begin
      int slot = block * SubBlock - SubBlock + t;
      int source = word_index;
      word_t word;
      if (slot < 0) begin
        source -= 1;
        slot += Par;
      end else if (slot >= Par) begin
        source += 1;
        slot -= Par;
      end
      word = history[source];
      for (int n = 0; n < 16; n++) begin
        int sample = word.valid ? word.sample[slot] : 0;
        int distance = sample - word.reference[n];
        if (distance < 0) distance = -distance;
        metric[t*16+n] = (distance > 255) ? 255 : distance;
      end
    end
  endfunction

  function automatic bit reset_since(int first);
    foreach (reset_cycle[n]) if (reset_cycle[n] >= first) return 1'b1;
    return 1'b0;
  endfunction

  task automatic check_output();
    int index = cycle - OutputDelay;
    if (index < 1) return;
    if (!reset_since(index - 1) && dec_word.valid !== history[index].valid) begin
      $error("word %0d: valid %b, expected %b", index, dec_word.valid, history[index].valid);
      errors++;
    end
    if (dec_word.valid !== 1'b1) return;
    checked_words++;
    for (int b = 0; b < Segments; b++) begin
      int metric  [];
      int decision[];
      int margin  [];
      int best;
      window_metrics(index, b, metric);
      reference_model.decide(metric, decision, best);
      reference_model.margins(metric, decision, best, margin);
      if (best > max_best) max_best = best;
      for (int k = 0; k < SubBlock; k++) begin
        int slot = b * SubBlock + k;
        bit flag = (margin[k] < int'(ctrl.margin));
        checked_slots++;
        if (margin[k] == 0) zero_margin_slots++;
        if (margin[k] > 0 && margin[k] <= 4) small_margin_slots++;
        if (flag) flagged_slots++;
        if (dec_word.symbol[slot] !== 2'(decision[k]) || dec_word.flag[slot] !== flag) begin
          if (errors < 20) begin
            $error("word %0d slot %0d: symbol %0d flag %b, expected %0d flag %b (margin %0d)",
                   index, slot, dec_word.symbol[slot], dec_word.flag[slot], decision[k], flag,
                   margin[k]);
          end
          errors++;
        end
      end
    end
  endtask

  // DRIVER
  task automatic drive(bit in_reset, mode_e mode);
    word_t word;
    check_output();
    if (pending.size() == 0) generate_words(mode);
    word = pending.pop_front();
    if (in_reset) begin
      word.valid = 1'b0;
      reset_cycle.push_back(cycle);
    end
    if ($urandom_range(15) == 0) begin
      int choices[4] = '{0, 1, 8, 1023};
      ctrl.margin =
          NRX_MARGIN_W'(($urandom_range(1) == 0) ? choices[$urandom_range(3)] : $urandom_range(40));
      threshold_changes++;
    end
    rst_n = !in_reset;
    y_word.valid = word.valid;
    for (int k = 0; k < Par; k++) y_word.sample[k] = NRX_Y_W'(word.sample[k]);
    level_table = '0;
    for (int n = 0; n < 16; n++) level_table.reference[n/4][n%4] = NRX_THR_W'(word.reference[n]);
    history.push_back(word);
    @(negedge clk);
    cycle++;
  endtask

  task automatic run_mode(mode_e mode, int words);
    for (int n = 0; n < words; n++) drive(1'b0, mode);
    while (pending.size() != 0) drive(1'b0, mode);
  endtask

  initial begin
    int scale;
    rst_n = 1'b0;
    y_word = '0;
    level_table = '0;
    reference_model = new(SubBlock);
    errors = 0;
    cycle = 0;
    last_symbol = 0;
    ctrl = '0;
    ctrl.margin = 10'd8;
    build_table('{-96, -32, 32, 96}, 0);
    scale = (Par > 32) ? 1 : 8;
    @(negedge clk);
    for (int n = 0; n < 4; n++) drive(1'b1, MODE_RANDOM);
    run_mode(MODE_PAM4, 20 * scale);
    run_mode(MODE_EVENT, 40 * scale);
    run_mode(MODE_GRID, 20 * scale);
    run_mode(MODE_SATURATED, 4 * scale);
    run_mode(MODE_RANDOM, 20 * scale);
    // reset under traffic
    for (int n = 0; n < 3; n++) drive(1'b1, MODE_PAM4);
    run_mode(MODE_PAM4, 10 * scale);
    run_mode(MODE_SATURATED, 3);
    run_mode(MODE_EVENT, 10 * scale);
    for (int n = 0; n < OutputDelay + 2; n++) drive(1'b0, MODE_RANDOM);
    $display("mlse tb: P=%0d S=%0d words %0d slots %0d flagged %0d zero-margin %0d margin 1-4 %0d",
             Par, SubBlock, checked_words, checked_slots, flagged_slots, zero_margin_slots,
             small_margin_slots);
    $display("mlse tb: key-decided ties %0d, largest best metric %0d, threshold changes %0d",
             reference_model.key_ties, max_best, threshold_changes);
    if (checked_words == 0 || reference_model.key_ties == 0 || max_best != 3 * SubBlock * 255) begin
      $error("coverage of the directed cases is missing");
      errors++;
    end
    if (errors != 0) $error("mlse tb: FAILED with %0d errors", errors);
    else $display("mlse tb: PASSED");
    $finish;
  end

  initial begin
    #(2 * Watchdog);
    $error("watchdog: the test did not finish");
    $finish;
  end

endmodule
