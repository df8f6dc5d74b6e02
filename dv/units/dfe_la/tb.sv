// Unit testbench of the look-ahead DFE against a serial DFE at P = 128.
`timescale 1ns / 1ps
`include "nrx_typedef.svh"

module tb;
  import nrx_pkg::*;

  localparam nrx_cfg_t CFG = NRX_CFG_LL;
  localparam int unsigned Par = CFG.par;
  localparam int unsigned Latency = 2;  // edge 5 to edge 7
  localparam int unsigned RandomWords = 3000;
  localparam int unsigned WatchdogCycles = 40000;

  `NRX_TYPEDEF_ALL(CFG)

  typedef logic signed [NRX_LVL_W-1:0] level_t;
  typedef logic [NRX_LEVELS-1:0][NRX_LEVELS-2:0][NRX_THR_W-1:0] spec_t;

  typedef struct {
    logic                          valid;
    logic [Par-1:0][NRX_SYM_W-1:0] symbol;
    logic [Par-1:0]                flag;
  } expected_t;

  // DESIGN
  logic             clk;
  logic             rst_n;
  nrx_eq_word_t     y_word;
  nrx_level_table_t level_table;
  nrx_dfe_ctrl_t    ctrl;
  nrx_dec_word_t    dec;

  nrx_dfe_la #(
      .CFG       (CFG),
      .y_word_t  (nrx_eq_word_t),
      .dec_word_t(nrx_dec_word_t)
  ) u_dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .y_i    (y_word),
      .table_i(level_table),
      .ctrl_i (ctrl),
      .dec_o  (dec)
  );

  nrx_dfe_la_serial_chk #(
      .PAR(Par)
  ) u_serial_chk (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .y_valid_i       (y_word.valid),
      .y_i             (y_word.sample),
      .spec_threshold_i(level_table.spec_threshold),
      .margin_i        (ctrl.margin),
      .dec_valid_i     (dec.valid),
      .dec_symbol_i    (dec.symbol),
      .dec_flag_i      (dec.flag)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // TABLE FROM LEVELS AND TARGET
  level_t levels [NRX_LEVELS];
  int     target;

  function automatic spec_t build_table(int a, int l0, int l1, int l2, int l3);
    int    level[4];
    spec_t table_value;

    level = '{l0, l1, l2, l3};
    for (int h = 0; h < 4; h++) begin
      int shift;
      shift = (a * level[h] + 64) >>> 7;
      for (int m = 0; m < 3; m++) begin
        int threshold;
        threshold = ((level[m] + level[m+1]) >>> 1) + shift;
        table_value[h][m] = NRX_THR_W'(threshold);
      end
    end
    return table_value;
  endfunction

  function automatic int threshold_of(spec_t table_value, int h, int m);
    return int'($signed(table_value[h][m]));
  endfunction

  // SERIAL REFERENCE
  logic [NRX_SYM_W-1:0] ref_seed;
  int                   hyp_hits [       Par] [NRX_LEVELS];
  int                   seed_hits[NRX_LEVELS];

  function automatic expected_t serial_dfe(logic valid, logic [Par-1:0][NRX_Y_W-1:0] y,
                                           spec_t table_value, int margin);
    expected_t result;
    int previous;

    result.valid = valid;
    previous = int'(ref_seed);
    if (valid) begin
      seed_hits[previous]++;
    end
    for (int k = 0; k < Par; k++) begin
      int   count;
      int   sample;
      logic near;

      sample = int'($signed(y[k]));
      count  = 0;
      near   = 1'b0;
      for (int m = 0; m < 3; m++) begin
        int threshold;
        int distance;
        threshold = threshold_of(table_value, previous, m);
        if (sample > threshold) count++;
        distance = (sample > threshold) ? sample - threshold : threshold - sample;
        if (distance < margin) near = 1'b1;
      end
      if (valid) begin
        hyp_hits[k][previous]++;
      end
      result.symbol[k] = NRX_SYM_W'(count);
      result.flag[k] = near;
      previous = count;
    end
    if (valid) begin
      ref_seed = NRX_SYM_W'(previous);
    end
    return result;
  endfunction

  // SCOREBOARD
  expected_t expected_queue[$];
  int        checked_words;
  int        errors;
  int        cycles;

  task automatic check_output();
    expected_t expected;
    if (expected_queue.size() < Latency) return;
    expected = expected_queue.pop_front();
    if (dec.valid !== expected.valid) begin
      errors++;
      $error("word valid %0b, expected %0b", dec.valid, expected.valid);
    end else if (expected.valid) begin
      checked_words++;
      for (int k = 0; k < Par; k++) begin
        if (dec.symbol[k] !== expected.symbol[k] || dec.flag[k] !== expected.flag[k]) begin
          errors++;
          if (errors < 20) begin
            $error("slot %0d: symbol %0d flag %0b, expected %0d %0b", k, dec.symbol[k],
                   dec.flag[k], expected.symbol[k], expected.flag[k]);
          end
        end
      end
    end
  endtask

  // One word a cycle: check the output of two words ago, then drive the next.
  task automatic send(logic valid, logic [Par-1:0][NRX_Y_W-1:0] y, spec_t table_value, int margin);
    @(negedge clk);
    check_output();
    y_word.valid = valid;
    y_word.sample = y;
    level_table.spec_threshold = table_value;
    ctrl.margin = NRX_MARGIN_W'(margin);
    expected_queue.push_back(serial_dfe(valid, y, table_value, margin));
  endtask

  task automatic flush();
    for (int i = 0; i < Latency; i++) begin
      @(negedge clk);
      check_output();
      y_word.valid  = 1'b0;
      y_word.sample = 'x;
      expected_queue.push_back('{valid: 1'b0, symbol: 'x, flag: 'x});
    end
  endtask

  // Datapath reset under traffic: words in flight are dropped, the seed returns to 0.
  task automatic reset_pulse(int cycles_low);
    @(negedge clk);
    rst_n = 1'b0;
    y_word.valid = 1'b0;
    expected_queue.delete();
    ref_seed = '0;
    repeat (cycles_low) @(negedge clk);
    rst_n = 1'b1;
    for (int i = 0; i < Latency; i++) begin
      expected_queue.push_back('{valid: 1'b0, symbol: 'x, flag: 'x});
    end
  endtask

  // STIMULUS HELPERS
  function automatic int random_range(int low, int high);
    return low + int'($urandom_range(0, high - low));
  endfunction

  function automatic spec_t random_table(output int a);
    int l[4];
    for (int i = 0; i < 4; i++) l[i] = random_range(-128, 127);
    // Sorted levels most of the time, unsorted now and then.
    if ($urandom_range(0, 7) != 0) l.sort();
    case ($urandom_range(
        0, 5
    ))
      0: a = random_range(-2, 2);
      1: a = 127;
      2: a = -128;
      default: a = random_range(-128, 127);
    endcase
    return build_table(a, l[0], l[1], l[2], l[3]);
  endfunction

  function automatic logic [NRX_Y_W-1:0] saturate(int value);
    if (value > 127) return 8'sd127;
    if (value < -128) return -8'sd128;
    return NRX_Y_W'(value);
  endfunction

  // y right at, just above or just below a threshold of a random hypothesis
  function automatic logic [Par-1:0][NRX_Y_W-1:0] edge_word(spec_t table_value);
    logic [Par-1:0][NRX_Y_W-1:0] y;
    for (int k = 0; k < Par; k++) begin
      y[k] = saturate(
          threshold_of(
              table_value, $urandom_range(0, 3), $urandom_range(0, 2)
          ) + random_range(
              -1, 1)
      );
    end
    return y;
  endfunction

  function automatic logic [Par-1:0][NRX_Y_W-1:0] random_word();
    logic [Par-1:0][NRX_Y_W-1:0] y;
    for (int k = 0; k < Par; k++) y[k] = NRX_Y_W'($urandom);
    return y;
  endfunction

  function automatic logic [Par-1:0][NRX_Y_W-1:0] constant_word(int value);
    logic [Par-1:0][NRX_Y_W-1:0] y;
    for (int k = 0; k < Par; k++) y[k] = saturate(value);
    return y;
  endfunction

  // TESTS
  task automatic test_ripple();
    spec_t flip_table;
    spec_t hold_table;
    logic [Par-1:0][NRX_Y_W-1:0] y;

    // a = 127/128 on levels -96, -32, 32, 96 with y = 0 maps h to 3 - h, so
    // every slot flips with the seed. a = -1 maps h to h, so every slot holds it.
    flip_table = build_table(127, -96, -32, 32, 96);
    hold_table = build_table(-128, -96, -32, 32, 96);
    for (int seed = 0; seed < 4; seed++) begin
      // Steer the seed: one word whose last slot is decided far from any threshold.
      y = constant_word(0);
      y[Par-1] = saturate(-128 + 85 * seed);
      send(1'b1, y, build_table(0, -96, -32, 32, 96), 0);
      send(1'b1, constant_word(0), flip_table, 1);
      send(1'b1, constant_word(0), flip_table, 40);
      send(1'b1, constant_word(0), hold_table, 33);
      send(1'b0, random_word(), flip_table, 0);
      send(1'b1, constant_word(0), hold_table, 0);
    end

    // One slot at the start of a hold chain steers all later slots, up and down.
    for (int i = 0; i < 16; i++) begin
      y = constant_word(0);
      y[0] = saturate((i % 2 == 0) ? 127 : -128);
      send(1'b1, y, hold_table, 0);
      y = constant_word(0);
      y[$urandom_range(0, Par-1)] = saturate(random_range(-128, 127));
      send(1'b1, y, flip_table, random_range(0, 64));
    end
    flush();
  endtask

  task automatic test_thresholds();
    spec_t table_value;
    int a;
    for (int i = 0; i < 600; i++) begin
      table_value = random_table(a);
      send($urandom_range(0, 9) != 0, edge_word(table_value), table_value, ($urandom_range(0, 3
           ) == 0) ? 0 : random_range(0, 3));
    end
    flush();
  endtask

  task automatic test_target_sweep();
    int targets[] = '{0, 1, -1, 2, 16, 64, 100, 126, 127, -2, -64, -127, -128};
    spec_t table_value;
    foreach (targets[i]) begin
      table_value = build_table(targets[i], -96, -32, 32, 96);
      for (int w = 0; w < 40; w++) begin
        send(1'b1, (w % 2 == 0) ? random_word() : edge_word(table_value), table_value, random_range(
             0, 40));
      end
    end
    flush();
  endtask

  task automatic test_random();
    spec_t table_value;
    int a;
    table_value = random_table(a);
    for (int i = 0; i < RandomWords; i++) begin
      if ($urandom_range(0, 15) == 0) table_value = random_table(a);
      send($urandom_range(0, 7) != 0, ($urandom_range(0, 1) == 0) ? random_word() : edge_word(
           table_value), table_value, ($urandom_range(0, 15) == 0) ? 1023 : random_range(0, 80));
      if (i == RandomWords / 2) begin
        reset_pulse(3);
      end
    end
    flush();
  endtask

  // COVERAGE OF HYPOTHESES AND SEEDS
  task automatic check_coverage();
    int missing;
    missing = 0;
    for (int k = 0; k < Par; k++) begin
      for (int h = 0; h < NRX_LEVELS; h++) begin
        if (hyp_hits[k][h] == 0) missing++;
      end
    end
    if (missing != 0) begin
      errors++;
      $error("%0d slot and hypothesis pairs never resolved", missing);
    end
    for (int h = 0; h < NRX_LEVELS; h++) begin
      if (seed_hits[h] == 0) begin
        errors++;
        $error("seed %0d never used on a valid word", h);
      end
    end
  endtask

  // WATCHDOG
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WatchdogCycles) begin
      $fatal(1, "watchdog: %0d cycles", cycles);
    end
  end

  initial begin
    cycles = 0;
    errors = 0;
    checked_words = 0;
    ref_seed = '0;
    rst_n = 1'b0;
    y_word = '0;
    level_table = '0;
    ctrl = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int i = 0; i < Latency; i++) begin
      expected_queue.push_back('{valid: 1'b0, symbol: 'x, flag: 'x});
    end

    test_ripple();
    test_thresholds();
    test_target_sweep();
    test_random();
    check_coverage();

    if (errors != 0 || checked_words < RandomWords) begin
      $error("FAIL: %0d errors, %0d words checked", errors, checked_words);
    end else begin
      $display("PASS: %0d words checked", checked_words);
    end
    $finish;
  end

endmodule
