// Drives one FFE configuration with random traffic and bank requests, and checks every word.
`include "nrx_typedef.svh"

module tb_ffe_env
  import nrx_pkg::*;
  import nrx_preset_pkg::*;
#(
    parameter nrx_cfg_t    CFG   = NRX_CFG_LR,
    parameter int unsigned Words = 1000
) (
    input  logic clk_i,
    output logic done_o,
    output int   errors_o
);

  `NRX_TYPEDEF_ALL(CFG)

  localparam int Par = CFG.par;
  localparam int Taps = CFG.taps;
  localparam int Pre = CFG.pre_taps;
  localparam int SatStart = Words / 3;
  localparam int SatLength = 80;
  localparam int DpResetAt = Words / 2;
  localparam int PortResetAt = (3 * Words) / 4;

  typedef logic [Par-1:0][NRX_X_W-1:0] word_t;
  typedef logic [Par-1:0][NRX_Y_W-1:0] out_t;
  typedef logic [Taps-1:0][NRX_COEF_W-1:0] bank_t;

  // DUT
  logic             rst_n;
  logic             dp_rst_n;
  nrx_sample_word_t x_word;
  nrx_eq_word_t     y_word;
  nrx_bank_req_t    bank_apb;
  nrx_bank_req_t    bank_adapt;
  logic             adapt_owns;
  nrx_preset_cmd_t  preset;
  nrx_ffe_stat_t    stat;

  nrx_ffe #(
      .CFG     (CFG),
      .x_word_t(nrx_sample_word_t),
      .y_word_t(nrx_eq_word_t)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .dp_rst_ni   (dp_rst_n),
      .x_i         (x_word),
      .y_o         (y_word),
      .bank_apb_i  (bank_apb),
      .bank_adapt_i(bank_adapt),
      .adapt_owns_i(adapt_owns),
      .preset_i    (preset),
      .stat_o      (stat)
  );

  nrx_ffe_no_mix_check #(
      .CFG(CFG)
  ) u_no_mix (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .dp_rst_ni   (dp_rst_n),
      .x_valid_i   (x_word.valid),
      .x_sample_i  (x_word.sample),
      .bank_apb_i  (bank_apb),
      .bank_adapt_i(bank_adapt),
      .adapt_owns_i(adapt_owns),
      .preset_i    (preset),
      .y_valid_i   (y_word.valid),
      .y_sample_i  (y_word.sample),
      .stat_i      (stat)
  );

  // REFERENCE
  // Direct convolution over the slot stream, one bank per word.
  function automatic int floor_div256(int value);
    if (value >= 0) begin
      return value / 256;
    end
    return -((-value + 255) / 256);
  endfunction

  function automatic int sample_at(word_t prev, bit prev_valid, word_t cur, word_t next,
                                   bit next_valid, int index);
    if (index < 0) begin
      return prev_valid ? int'($signed(prev[Par+index])) : 0;
    end
    if (index >= Par) begin
      return next_valid ? int'($signed(next[index-Par])) : 0;
    end
    return int'($signed(cur[index]));
  endfunction

  function automatic out_t equalize(word_t prev, bit prev_valid, word_t cur, word_t next,
                                    bit next_valid, bank_t bank);
    out_t result;
    for (int k = 0; k < Par; k++) begin
      int acc;
      int value;
      acc = 0;
      for (int t = 0; t < Taps; t++) begin
        acc += int'($signed(bank[t])) *
            sample_at(prev, prev_valid, cur, next, next_valid, k + Pre - t);
      end
      value = floor_div256(acc + 128);
      if (value > 127) value = 127;
      if (value < -128) value = -128;
      result[k] = NRX_Y_W'(value);
    end
    return result;
  endfunction

  bank_t reset_bank;
  bank_t shadow_m;
  bank_t active_m;
  bit    swapped_m;

  // Words by age: 0 is the word driven this cycle.
  word_t word_m                                                [3];
  bit    word_valid_m                                          [3];
  bank_t word_bank_m                                           [3];

  // Expected words, checked three cycles after they were driven
  int    due_q                                                 [$];
  bit    exp_valid_q                                           [$];
  out_t  exp_y_q                                               [$];

  // COVERAGE COUNTS
  int    words_checked;
  int    swaps_in_traffic;
  int    same_edge_swaps;
  int    apb_refused;
  int    apb_taken_on_rise;
  int    adapt_refused_on_rise;
  bit    owned_before_m;  // ownership before the previous edge
  int    adapt_gain_taps;  // adaptation writes of the main cursor or the first pre-cursor
  int    adapt_unowned_refused;
  int    saturated_high;
  int    saturated_low;
  int    words_near_swap;
  int    preset_loads[NRX_PRESETS];
  int    preset_over_requests;  // a load on the edge of a write or a swap
  int    last_swap_cycle;

  int    cycle;
  int    errors;

  // STIMULUS HELPERS
  function automatic logic [NRX_X_W-1:0] random_sample(bit corner);
    if (corner) begin
      case ($urandom_range(
          4
      ))
        0: return 8'h80;
        1: return 8'h7f;
        2: return 8'h81;
        3: return 8'h7e;
        default: return 8'h00;
      endcase
    end
    return NRX_X_W'($urandom);
  endfunction

  function automatic logic [NRX_COEF_W-1:0] random_coef(bit corner);
    if (corner) begin
      case ($urandom_range(
          3
      ))
        0: return 10'h200;
        1: return 10'h1ff;
        2: return 10'h100;
        default: return 10'h300;
      endcase
    end
    // mostly small taps, so that most outputs are not saturated
    if ($urandom_range(15) == 0) begin
      return NRX_COEF_W'($urandom);
    end
    return NRX_COEF_W'($signed(6'($urandom)));
  endfunction

  // MODEL STEP
  // Applies the requests driven now to the model banks, as the edge will.
  task automatic model_edge(bit port_reset);
    bit swap;
    if (port_reset) begin
      shadow_m = reset_bank;
      active_m = reset_bank;
      swapped_m = 1'b0;
      owned_before_m = 1'b0;
      return;
    end
    // APB writes go by the ownership one edge old, adaptation writes need both.
    if (bank_apb.write && !owned_before_m && int'(bank_apb.tap) < Taps) begin
      shadow_m[bank_apb.tap] = bank_apb.value;
      if (adapt_owns) apb_taken_on_rise++;
    end
    if (bank_apb.write && owned_before_m) apb_refused++;
    if (bank_adapt.write && adapt_owns && owned_before_m && int'(bank_adapt.tap) < Taps) begin
      if (int'(bank_adapt.tap) == Pre || int'(bank_adapt.tap) == Pre - 1) begin
        adapt_gain_taps++;
      end
      shadow_m[bank_adapt.tap] = bank_adapt.value;
    end
    if (bank_adapt.write && !adapt_owns) adapt_unowned_refused++;
    if (bank_adapt.write && adapt_owns && !owned_before_m) adapt_refused_on_rise++;
    owned_before_m = adapt_owns;
    swap = bank_apb.swap || bank_adapt.swap;
    if (bank_apb.swap && bank_adapt.swap) same_edge_swaps++;
    if (swap) begin
      active_m = shadow_m;
      last_swap_cycle = cycle + 1;
      if (x_word.valid) swaps_in_traffic++;
    end
    swapped_m = swap;
    // A preset load sets both banks over the writes and the swap of its edge.
    if (preset.load) begin
      for (int t = 0; t < Taps; t++) begin
        shadow_m[t] = (t == Pre) ? preset.main : nrx_preset_tap(CFG, int'(preset.index), t);
      end
      active_m = shadow_m;
      swapped_m = 1'b1;
      preset_loads[preset.index]++;
      if (swap || bank_apb.write || bank_adapt.write) preset_over_requests++;
    end
  endtask

  task automatic fail(string what);
    errors++;
    $error("tb_ffe_env P=%0d taps=%0d cycle %0d: %s", Par, Taps, cycle, what);
  endtask

  // MAIN LOOP
  initial begin
    bit in_sat;
    bit dp_reset_now;
    bit port_reset_now;

    for (int t = 0; t < Taps; t++) begin
      reset_bank[t] = nrx_preset_tap(CFG, 0, t);
    end
    done_o = 1'b0;
    errors = 0;
    cycle = 0;
    last_swap_cycle = -100;
    rst_n = 1'b0;
    dp_rst_n = 1'b0;
    x_word = '0;
    bank_apb = '0;
    bank_adapt = '0;
    adapt_owns = 1'b0;
    preset = '0;
    for (int a = 0; a < 3; a++) begin
      word_m[a] = '0;
      word_valid_m[a] = 1'b0;
    end
    model_edge(1'b1);

    while (cycle < Words + 10) begin
      @(negedge clk_i);
      cycle++;

      // CHECK THE STATE AFTER THE LAST EDGE
      for (int t = 0; t < NRX_MAX_TAPS; t++) begin
        logic [NRX_COEF_W-1:0] want_shadow;
        logic [NRX_COEF_W-1:0] want_active;
        want_shadow = (t < Taps) ? shadow_m[t] : '0;
        want_active = (t < Taps) ? active_m[t] : '0;
        if (stat.shadow[t] !== want_shadow) fail($sformatf("shadow tap %0d", t));
        if (stat.active[t] !== want_active) fail($sformatf("active tap %0d", t));
      end
      if (stat.swapped !== swapped_m) fail("swapped strobe");

      if (due_q.size() > 0 && due_q[0] == cycle) begin
        bit   want_valid;
        out_t want_y;
        void'(due_q.pop_front());
        want_valid = exp_valid_q.pop_front();
        want_y = exp_y_q.pop_front();
        if (y_word.valid !== want_valid) fail("output valid");
        if (want_valid) begin
          words_checked++;
          if (cycle - 2 - last_swap_cycle <= 2 && cycle - 2 - last_swap_cycle >= -2) begin
            words_near_swap++;
          end
          for (int k = 0; k < Par; k++) begin
            if (y_word.sample[k] !== want_y[k]) begin
              fail($sformatf(
                   "slot %0d is %0d, expected %0d", k, $signed(y_word.sample[k]), $signed(want_y[k])
                   ));
            end
            if (want_y[k] == 8'h7f) saturated_high++;
            if (want_y[k] == 8'h80) saturated_low++;
          end
        end
      end else if (y_word.valid !== 1'b0) begin
        fail("output valid with no word due");
      end

      // DRIVE THE NEXT EDGE
      in_sat = (cycle >= SatStart) && (cycle < SatStart + SatLength);
      dp_reset_now = (cycle >= DpResetAt) && (cycle < DpResetAt + 4);
      port_reset_now = (cycle < 3) || ((cycle >= PortResetAt) && (cycle < PortResetAt + 3));

      rst_n = !port_reset_now;
      dp_rst_n = !(port_reset_now || dp_reset_now);

      x_word.valid = ($urandom_range(9) != 0);
      for (int k = 0; k < Par; k++) begin
        x_word.sample[k] = random_sample(in_sat);
      end

      if ($urandom_range(49) == 0) adapt_owns = !adapt_owns;
      bank_apb = '0;
      bank_adapt = '0;
      bank_apb.write = ($urandom_range(2) == 0);
      bank_apb.tap = 5'($urandom_range(Taps + 2));
      bank_apb.value = random_coef(in_sat);
      bank_adapt.write = ($urandom_range(2) == 0);
      bank_adapt.tap = 5'($urandom_range(Taps + 2));
      bank_adapt.value = random_coef(in_sat);
      case ($urandom_range(
          19
      ))
        0: bank_apb.swap = 1'b1;
        1: bank_adapt.swap = 1'b1;
        2: begin
          bank_apb.swap   = 1'b1;
          bank_adapt.swap = 1'b1;
        end
        default: ;
      endcase

      preset.load  = ($urandom_range(29) == 0);
      preset.index = NRX_PRESET_W'($urandom_range(NRX_PRESETS - 1));
      preset.main  = nrx_coef_t'($urandom);

      model_edge(port_reset_now);

      // WORD BOOKKEEPING
      // A reset drops the words in flight, and a word driven during one is lost.
      if (!dp_rst_n) begin
        due_q.delete();
        exp_valid_q.delete();
        exp_y_q.delete();
        word_valid_m[1] = 1'b0;
        word_valid_m[2] = 1'b0;
      end
      word_m[2] = word_m[1];
      word_valid_m[2] = word_valid_m[1];
      word_bank_m[2] = word_bank_m[1];
      word_m[1] = word_m[0];
      word_valid_m[1] = word_valid_m[0];
      word_bank_m[1] = word_bank_m[0];
      word_m[0] = x_word.sample;
      word_valid_m[0] = x_word.valid && dp_rst_n;
      word_bank_m[0] = active_m;

      if (cycle > 1) begin
        due_q.push_back(cycle + 2);
        exp_valid_q.push_back(word_valid_m[1]);
        exp_y_q.push_back(
            equalize(
            word_m[2], word_valid_m[2], word_m[1], word_m[0], word_valid_m[0], word_bank_m[1]));
      end
    end

    // COVERAGE
    if (words_checked < Words / 2) fail($sformatf("only %0d words checked", words_checked));
    if (swaps_in_traffic == 0) fail("no swap under traffic");
    if (same_edge_swaps == 0) fail("no same-edge swap");
    if (apb_refused == 0) fail("no APB write while owned");
    if (adapt_gain_taps == 0) fail("no adaptation write of the main cursor or the first pre-cursor");
    if (adapt_unowned_refused == 0) fail("no adaptation write while not owned");
    if (apb_taken_on_rise == 0) fail("no APB write taken on the edge ownership rose");
    if (adapt_refused_on_rise == 0) fail("no adaptation write refused on the edge ownership rose");
    if (saturated_high == 0 || saturated_low == 0) fail("saturation not reached");
    if (words_near_swap == 0) fail("no word next to a swap");
    for (int p = 0; p < NRX_PRESETS; p++) begin
      if (preset_loads[p] == 0) fail($sformatf("preset %0d never loaded", p));
    end
    if (preset_over_requests == 0) fail("no preset load on the edge of a write or a swap");
    $display(
        "tb_ffe_env P=%0d taps=%0d: %0d words, %0d swaps in traffic, %0d same-edge, %0d near a swap, %0d APB refused, %0d gain-tap writes, %0d unowned refused, sat %0d/%0d, preset loads %p (%0d over a request), %0d errors",
        Par, Taps, words_checked, swaps_in_traffic, same_edge_swaps, words_near_swap, apb_refused,
        adapt_gain_taps, adapt_unowned_refused, saturated_high, saturated_low, preset_loads,
        preset_over_requests, errors);
    errors_o = errors;
    done_o   = 1'b1;
  end

endmodule
