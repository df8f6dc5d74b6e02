// Adaptation engine tests at the top level on the waveform source, included in nrx_tb.

localparam int unsigned ADAPT_TAPS = CFG.taps;
localparam int unsigned ADAPT_PRE = CFG.pre_taps;
localparam int unsigned ADAPT_M = CFG.taps - 2;  // adapted taps
localparam int unsigned ADAPT_LOAD_WAIT = 4;  // edges from ownership to the load

localparam int unsigned GROUP_FFE = 0;
localparam int unsigned GROUP_TARGET = 1;
localparam int unsigned GROUP_LEVELS = 2;

// seq.CTRL.ADAPT_MANUAL: with the sequencer disabled, the software freeze bits decide alone
localparam logic [31:0] SEQ_ADAPT_MANUAL = 32'h2;

// Symbol errors of each stream word of the running link
longint adapt_word_errors[];
bit     adapt_word_seen[];
bit     adapt_precode = 1'b0;

// STREAM
// Waveform, symbols and limits of the link test, the set-up file, then the
// words of the waveform from the next edge on
task automatic adapt_stream_start(longint seed, longint extra_cycles, output longint words);
  nrx_draw draw = new(seed);
  string   path;
  if (!$value$plusargs("wave=%s", path)) $fatal(1, "no +wave=FILE");
  wave = new(path, counts_per_lsb);
  if (!$value$plusargs("symbols=%s", path)) $fatal(1, "no +symbols=FILE");
  symbols = new(path);
  if ($value$plusargs("limits=%s", path)) read_limits(path);
  words = longint'(limit("words", real'(wave.points / (P * POINTS_PER_UI) - 4)));
  adapt_precode = limit("precode", 0.0) != 0.0;
  for (int s = 0; s < S; s++) begin
    adc_offset_lsb[s] = draw.uniform(limit("adc_offset_lsb", 0.0));
    adc_gain[s] = 1.0 + draw.uniform(limit("adc_gain_span", 0.0));
    adc_skew_ui[s] = draw.uniform(limit("adc_skew_ui", 0.0));
  end
  max_cycles = words + extra_cycles;

  port_reset(4);
  if ($value$plusargs("setup=%s", path)) run_setup_file(path);
  repeat (16) @(posedge clk);
  resync_code();
  @(negedge clk);
  next_stream_word = 0;
  adc_mode = 2;
  fork
    begin
      while (next_stream_word < words) @(posedge clk);
      adc_mode = 0;
    end
  join_none
endtask

// Counts the symbol errors of every PCS word against the transmitted symbols
task automatic adapt_count_symbols(longint words);
  longint     source;
  logic [1:0] got;
  logic [1:0] want;
  adapt_word_errors = new[words];
  adapt_word_seen = new[words];
  forever begin
    @(posedge clk);
    if (pcs_valid !== 1'b1) continue;
    source = adc_word_at_edge[(edge_count-1-N)%LOG_DEPTH];
    if (source < 0 || source >= words) continue;
    adapt_word_seen[source] = 1'b1;
    for (int m = 0; m < P; m++) begin
      got  = pcs_data[2*m+:2];
      want = bits_of_gray(adapt_precode ? symbols.gray(source * P + m) : symbols.level(source * P + m));
      if (got !== want) adapt_word_errors[source]++;
    end
  end
endtask

// Ends the stream and lets the last words leave the PCS
task automatic adapt_stream_stop(longint words);
  while (adc_mode != 0) @(posedge clk);
  wait_words(N + 6);
endtask

// HELPERS
function automatic int sext(logic [31:0] value, int width);
  return int'(signed'(value << (32 - width))) >>> (32 - width);
endfunction

function automatic int unsigned adapted_tap(int unsigned i);
  return i < ADAPT_PRE - 1 ? i : i + 2;
endfunction

function automatic bit is_held(int unsigned t);
  return t == ADAPT_PRE || t == ADAPT_PRE - 1;
endfunction

// adapt.CTRL with the given freeze bits of the FFE, target and level groups,
// steps and settle fields, and the gain group frozen at its reset step
function automatic logic [31:0] adapt_ctrl(logic [2:0] freeze, int step_ffe, int step_target,
                                           int step_levels, int window, int settle_limit);
  return {4'(settle_limit), 4'(window), 4'(5), 4'(step_levels), 4'(step_target), 4'(step_ffe),
          4'(0), 1'b1, freeze};
endfunction

// A write that must end with PSLVERR
task automatic expect_refused(string name, logic [31:0] value, string what);
  logic [31:0] unused;
  bit          err;
  longint      done;
  apb_transfer(1'b1, reg_addr(name)[11:0], value, 4'hF, unused, err, done);
  if (!err) fail($sformatf("%s: write %s = %h at edge %0d was accepted", what, name, value, done));
endtask

task automatic read_signed(string name, int width, output int value);
  logic [31:0] raw;
  reg_read(name, raw);
  value = sext(raw, width);
endtask

// Polls adapt.STATUS until the bits under mask read want; returns the
// completing edge of that read, or -1 after max_edges
task automatic wait_status(logic [31:0] mask, logic [31:0] want, longint max_edges,
                           output longint seen_edge);
  logic [31:0] value;
  bit          err;
  longint      done;
  longint      stop = edge_count + max_edges;
  seen_edge = -1;
  while (edge_count < stop) begin
    apb_transfer(1'b0, reg_addr("adapt.STATUS")[11:0], 32'h0, 4'h0, value, err, done);
    if (!err && (value & mask) == want) begin
      seen_edge = done;
      return;
    end
  end
endtask

// Reads every value of group g and checks each against software's value
// within tol; with the group running, the engine's status copy is read too
task automatic check_group_values(int unsigned g, int sw[], int tol, bit running, string what);
  int value;
  case (g)
    GROUP_FFE: begin
      for (int unsigned t = 0; t < ADAPT_TAPS; t++) begin
        read_signed($sformatf("ffe.SHADOW[%0d]", t), 10, value);
        if (is_held(t) ? value != sw[t] : (value - sw[t] > tol || sw[t] - value > tol)) begin
          fail($sformatf("%s: ffe.SHADOW[%0d] reads %0d, software wrote %0d", what, t, value, sw[t]));
        end
        if (running) begin
          read_signed($sformatf("adapt.TAP[%0d]", t), 10, value);
          if (is_held(t) ? value != 0 : (value - sw[t] > tol || sw[t] - value > tol)) begin
            fail($sformatf("%s: adapt.TAP[%0d] reads %0d, software wrote %0d", what, t, value,
                           is_held(t) ? 0 : sw[t]));
          end
        end
      end
    end
    GROUP_TARGET: begin
      read_signed("levels.TARGET", 9, value);
      if (value - sw[0] > tol || sw[0] - value > tol) begin
        fail($sformatf("%s: levels.TARGET reads %0d, software wrote %0d", what, value, sw[0]));
      end
      if (running) begin
        read_signed("adapt.TARGET", 9, value);
        if (value - sw[0] > tol || sw[0] - value > tol) begin
          fail($sformatf("%s: adapt.TARGET reads %0d, software wrote %0d", what, value, sw[0]));
        end
      end
    end
    default: begin
      for (int m = 0; m < 4; m++) begin
        read_signed($sformatf("levels.LEVEL[%0d]", m), 8, value);
        if (value - sw[m] > tol || sw[m] - value > tol) begin
          fail($sformatf("%s: levels.LEVEL[%0d] reads %0d, software wrote %0d", what, m, value, sw[m]));
        end
        if (running) begin
          read_signed($sformatf("adapt.LEVEL[%0d]", m), 8, value);
          if (value - sw[m] > tol || sw[m] - value > tol) begin
            fail($sformatf("%s: adapt.LEVEL[%0d] reads %0d, software wrote %0d", what, m, value, sw[m]));
          end
        end
      end
    end
  endcase
endtask

// Far values for the refused writes: a level or target that the engine cannot
// reach in the run, and a tap at the other end of its range
task automatic refuse_group(int unsigned g, int sw[], string what);
  case (g)
    GROUP_FFE: begin
      for (int unsigned t = 0; t < ADAPT_TAPS; t++) begin
        expect_refused($sformatf("ffe.SHADOW[%0d]", t), 32'((sw[t] < 0 ? 300 : -300) & 32'h3FF), what);
      end
    end
    GROUP_TARGET: expect_refused("levels.TARGET", 32'((sw[0] < 0 ? 100 : -100) & 32'h1FF), what);
    default: begin
      for (int m = 0; m < 4; m++) begin
        expect_refused($sformatf("levels.LEVEL[%0d]", m), 32'((sw[m] < 0 ? 60 : -60) & 32'hFF), what);
      end
    end
  endcase
endtask

// Software values of group g, moved from the ones in use while the group is frozen
task automatic move_group(int unsigned g, int delta, inout int sw[]);
  int value;
  case (g)
    GROUP_FFE: begin
      for (int unsigned t = 0; t < ADAPT_TAPS; t++) begin
        read_signed($sformatf("ffe.SHADOW[%0d]", t), 10, value);
        sw[t] = value + (t % 2 == 0 ? delta : -delta);
        reg_write($sformatf("ffe.SHADOW[%0d]", t), 32'(sw[t] & 32'h3FF));
      end
      reg_write("ffe.SWAP", 32'h1);
    end
    GROUP_TARGET: begin
      read_signed("levels.TARGET", 9, value);
      sw[0] = value + delta;
      reg_write("levels.TARGET", 32'(sw[0] & 32'h1FF));
    end
    default: begin
      for (int m = 0; m < 4; m++) begin
        read_signed($sformatf("levels.LEVEL[%0d]", m), 8, value);
        sw[m] = value + (m < 2 ? -delta : delta);
        reg_write($sformatf("levels.LEVEL[%0d]", m), 32'(sw[m] & 32'hFF));
      end
    end
  endcase
endtask

// OWNERSHIP, UNFREEZE AND HELD TAPS
// Each group in turn, at step 8 with the gear off: software moves its values
// while frozen, releases it, and every write to its values in the next transfer (W+2) and
// later ends with PSLVERR and changes nothing. The engine loads the moved
// values, so no value read after the release is more than 1 from software's
// (one downward step from a zero fraction already lowers an integer part by
// one, and the steps of the run add less than one). Freezing the group again
// makes the next transfer accepted. The held taps keep software's values
// exactly through every engine burst and read 0 in adapt.TAP.
task automatic test_adapt_owned(longint seed);
  longint      words;
  longint      done;
  longint      seen;
  logic [31:0] ctrl;
  logic [2:0]  freeze;
  int          sw[3][];
  int          value;
  string       name;
  bit          err;
  logic [31:0] unused;
  logic [31:0] start;

  adapt_stream_start(seed, 20000, words);
  reg_write("seq.CTRL", SEQ_ADAPT_MANUAL);
  sw[GROUP_FFE] = new[ADAPT_TAPS];
  sw[GROUP_TARGET] = new[1];
  sw[GROUP_LEVELS] = new[4];
  reg_write("adapt.INTERVAL", 32'(ADAPT_M + 8));
  reg_read("adapt.START", start);
  start[11:8] = 4'd0;
  reg_write("adapt.START", start);
  wait_words(40);

  for (int unsigned g = 0; g < 3; g++) begin
    name = g == GROUP_FFE ? "FFE" : g == GROUP_TARGET ? "target" : "levels";
    move_group(g, 3, sw[g]);
    wait_words(8);
    check_group_values(g, sw[g], 0, 1'b0, $sformatf("%s frozen after the software move", name));

    // release, then the next transfer at W+2 is refused
    freeze = 3'b111;
    freeze[g] = 1'b0;
    timed_write("adapt.CTRL", adapt_ctrl(freeze, 8, 8, 8, 10, 1), done);
    refuse_group(g, sw[g], $sformatf("%s released at edge %0d", name, done));
    wait_status(32'h7, 32'(1 << g), 200, seen);
    if (seen < 0) fail($sformatf("%s: adapt.STATUS.RUNNING never showed the group alone", name));

    // loaded from software's values, nothing refused has landed
    wait_words(ADAPT_LOAD_WAIT + 3 * P + 3 * ADAPT_M + 30);
    check_group_values(g, sw[g], 1, 1'b1, $sformatf("%s after the release", name));
    refuse_group(g, sw[g], $sformatf("%s running", name));
    wait_words(3 * (ADAPT_M + 8));
    check_group_values(g, sw[g], 1, 1'b1, $sformatf("%s after the refused writes", name));

    // frozen again: the next transfer is accepted
    timed_write("adapt.CTRL", adapt_ctrl(3'b111, 8, 8, 8, 10, 1), done);
    case (g)
      GROUP_FFE: begin
        apb_transfer(1'b1, reg_addr($sformatf("ffe.SHADOW[%0d]", adapted_tap(0)))[11:0],
                     32'(sw[g][adapted_tap(0)] & 32'h3FF), 4'hF, unused, err, seen);
      end
      GROUP_TARGET: begin
        apb_transfer(1'b1, reg_addr("levels.TARGET")[11:0], 32'(sw[g][0] & 32'h1FF), 4'hF, unused,
                     err, seen);
      end
      default: begin
        apb_transfer(1'b1, reg_addr("levels.LEVEL[0]")[11:0], 32'(sw[g][0] & 32'hFF), 4'hF, unused,
                     err, seen);
      end
    endcase
    if (err || seen != done + 2) begin
      fail($sformatf("%s frozen at edge %0d: the write at edge %0d ended with PSLVERR %0b", name, done,
                     seen, err));
    end
    expect_reg("adapt.STATUS", 32'h7, 32'h0, $sformatf("%s frozen again", name));
  end

  // all groups together, many FFE bursts, then the held taps
  timed_write("adapt.CTRL", adapt_ctrl(3'b000, 8, 8, 8, 10, 1), done);
  refuse_group(GROUP_LEVELS, sw[GROUP_LEVELS], "all released");
  refuse_group(GROUP_TARGET, sw[GROUP_TARGET], "all released");
  refuse_group(GROUP_FFE, sw[GROUP_FFE], "all released");
  wait_words(20 * (ADAPT_M + 8));
  expect_reg("adapt.STATUS", 32'h7, 32'h7, "all released");
  for (int unsigned t = 0; t < ADAPT_TAPS; t++) begin
    if (!is_held(t)) continue;
    read_signed($sformatf("ffe.SHADOW[%0d]", t), 10, value);
    if (value != sw[GROUP_FFE][t]) fail($sformatf("held ffe.SHADOW[%0d] reads %0d, software wrote %0d", t, value, sw[GROUP_FFE][t]));
    read_signed($sformatf("ffe.ACTIVE[%0d]", t), 10, value);
    if (value != sw[GROUP_FFE][t]) fail($sformatf("held ffe.ACTIVE[%0d] reads %0d, software wrote %0d", t, value, sw[GROUP_FFE][t]));
    read_signed($sformatf("adapt.TAP[%0d]", t), 10, value);
    if (value != 0) fail($sformatf("adapt.TAP[%0d] of a held tap reads %0d", t, value));
  end
  reg_write("adapt.CTRL", adapt_ctrl(3'b111, 8, 8, 8, 10, 1));
  adapt_stream_stop(words);
endtask

// SWAP ON THE ENGINE'S EDGE
// A release at W loads the FFE group at W+5, so the engine's swaps fall at
// W+5+M+kI (k from 1). An APB swap completing at X reaches the FFE at X+1.
// One run per offset: the APB swap on the second engine swap, one edge early
// and one edge late, and the group frozen again after the third engine swap
// and before the fourth burst. lane.SWAP_COUNT must then read 3 for the same
// edge (one swap) and 4 otherwise.
task automatic test_adapt_swap_same_edge(longint seed);
  localparam int unsigned INTERVAL = ADAPT_M + 24;
  longint      words;
  longint      release_edge;
  longint      aim;
  longint      done;
  logic [31:0] count;
  int          offsets[3] = '{0, -1, 1};

  adapt_stream_start(seed, 20000, words);
  reg_write("seq.CTRL", SEQ_ADAPT_MANUAL);
  reg_write("adapt.INTERVAL", 32'(INTERVAL));
  wait_words(40);

  foreach (offsets[i]) begin
    timed_write("adapt.CTRL", adapt_ctrl(3'b110, 8, 8, 8, 10, 1), release_edge);
    reg_read("lane.SWAP_COUNT", count);

    aim = release_edge + 4 + longint'(ADAPT_M) + 2 * longint'(INTERVAL) + longint'(offsets[i]);
    wait_edge(aim - 2);
    timed_write("ffe.SWAP", 32'h1, done);
    if (done != aim) $fatal(1, "the APB swap completed at edge %0d, not at %0d", done, aim);

    wait_edge(release_edge + 5 + longint'(ADAPT_M) + 3 * longint'(INTERVAL) + 4);
    timed_write("adapt.CTRL", adapt_ctrl(3'b111, 8, 8, 8, 10, 1), done);
    if (done + 1 >= release_edge + 5 + 4 * longint'(INTERVAL)) begin
      $fatal(1, "the freeze came after the fourth burst start");
    end
    wait_words(N + 20);
    reg_read("lane.SWAP_COUNT", count);
    if (count != (offsets[i] == 0 ? 3 : 4)) begin
      fail($sformatf("APB swap at %0d edges from the engine's swap: lane.SWAP_COUNT %0d, expected %0d",
                     offsets[i], count, offsets[i] == 0 ? 3 : 4));
    end else begin
      $display("APB swap at %0d edges from the engine's swap: %0d swaps", offsets[i], count);
    end
  end
  adapt_stream_stop(words);
endtask

// BANK TIMER AFTER A CUT
// With a bank interval of 0 and every group released at W, both tap groups
// load at W+5 and bursts of all T taps start at W+5+jT, each swapping at its
// start plus T. For every k from 1 to T-1 the FFE group is frozen by a write
// completing at B+k-1, which cuts the burst that starts at B at B+k. The
// timer goes on counting from B, so the next burst (all T taps, a cut being
// pending) starts at B+T and swaps at B+2T. A swap at S sets the SWAP status
// at S+1, so the testbench sees the interrupt at S+2. lane.SWAP_COUNT, read
// to clear at B+2T and read again at B+2T+2, must hold that swap alone. The
// cut at B+T meets the start of the next burst and is left out.
task automatic test_adapt_bank_cut(longint seed);
  localparam longint T = longint'(ADAPT_TAPS);
  localparam logic [31:0] IRQ_SWAP = 32'h2;
  longint      words;
  longint      release_edge;
  longint      burst_edge;
  longint      done;
  longint      seen;
  longint      expected;
  longint      before_swap;
  longint      after_swap;
  logic [31:0] frozen;
  logic [31:0] released;
  logic [31:0] value;
  int          wrong;
  bit          err;

  adapt_stream_start(seed, 20000, words);
  reg_write("seq.CTRL", SEQ_ADAPT_MANUAL);
  reg_write("adapt.INTERVAL", 32'h0);
  reg_write("lane.IRQ_ENABLE", IRQ_SWAP);
  frozen = adapt_ctrl(3'b111, 8, 8, 8, 10, 1) | 32'((1 << NRX_GROUPS) - 1);
  released = frozen & ~32'((1 << NRX_GROUPS) - 1);
  wrong = 0;

  for (longint k = 1; k < T; k++) begin
    reg_write("adapt.CTRL", frozen);
    wait_words(2 * T + 8);
    reg_write("lane.IRQ_STATUS", IRQ_SWAP);

    // first swap after the release
    timed_write("adapt.CTRL", released, release_edge);
    expected = release_edge + 5 + 2 * T + 2;
    seen = -1;
    while (edge_count <= expected + T) begin
      @(posedge clk);
      if (irq === 1'b1) begin
        seen = edge_count;
        break;
      end
    end
    if (seen != expected) begin
      fail($sformatf("k = %0d: first swap after the release seen at edge %0d, expected %0d",
                     k, seen, expected));
      wrong++;
      continue;
    end

    // cut the fourth burst at B+k
    burst_edge = release_edge + 5 + 4 * T;
    wait_edge(burst_edge + k - 3);
    timed_write("adapt.CTRL", released | 32'h1, done);
    if (done != burst_edge + k - 1) begin
      $fatal(1, "the freeze completed at edge %0d, not at %0d", done, burst_edge + k - 1);
    end
    reg_write("lane.IRQ_STATUS", IRQ_SWAP);

    // the next swap, on the interrupt and in the counter
    expected = burst_edge + 2 * T + 2;
    fork
      begin
        seen = -1;
        while (edge_count <= expected + T) begin
          @(posedge clk);
          if (irq === 1'b1) begin
            seen = edge_count;
            break;
          end
        end
      end
      begin
        wait_edge(expected - 4);
        apb_transfer(1'b0, reg_addr("lane.SWAP_COUNT")[11:0], 32'h0, 4'h0, value, err, done);
        before_swap = longint'(value);
        if (err) fail("a read of lane.SWAP_COUNT ended with PSLVERR");
        apb_transfer(1'b0, reg_addr("lane.SWAP_COUNT")[11:0], 32'h0, 4'h0, value, err, done);
        after_swap = longint'(value);
        if (err) fail("a read of lane.SWAP_COUNT ended with PSLVERR");
      end
    join
    $display("k = %0d: burst at edge %0d cut at %0d, next swap seen at %0d (expected %0d), lane.SWAP_COUNT %0d then %0d",
             k, burst_edge, burst_edge + k, seen, expected, before_swap, after_swap);
    if (seen != expected || after_swap != 1) begin
      fail($sformatf(
           "k = %0d: the burst cut at B+%0d swapped next at B+%0d, expected B+%0d (lane.SWAP_COUNT %0d from B+%0d to B+%0d)",
           k, k, seen - 2 - burst_edge, 2 * T, after_swap, 2 * T, 2 * T + 2));
      wrong++;
    end
  end
  reg_write("adapt.CTRL", frozen);
  $display("bank timer after a cut: %0d of %0d cut positions off the rule", wrong, T - 1);
  adapt_stream_stop(words);
endtask

// CONVERGENCE FROM THE RESET COEFFICIENTS
// Software does what the sequencer does: the gain loop runs first, then the
// groups are released in the sequencer's order, each once the one before has
// settled (FFE, then levels, then the target), within settle_words each. Then the symbols of the last measure_words words are
// counted against the transmitted ones and must meet max_ser.
task automatic test_adapt_converge(longint seed);
  longint      words;
  longint      seen;
  longint      measure;
  logic [31:0] ctrl;
  logic [31:0] status;
  int          value;
  real         ser;
  longint      errors;
  longint      counted;
  int          order[3] = '{GROUP_FFE, GROUP_LEVELS, GROUP_TARGET};
  logic [2:0]  freeze = 3'b111;
  logic [31:0] ctrl_fields;

  adapt_stream_start(seed, 20000, words);
  fork
    adapt_count_symbols(words);
  join_none
  measure = longint'(limit("measure_words", 2000.0));
  reg_write("seq.CTRL", SEQ_ADAPT_MANUAL);
  reg_read("adapt.CTRL", ctrl_fields);
  ctrl_fields[2:0] = 3'b111;

  // gain loop first, as in the sequencer's AGC step, with the CTLE code kept
  if (limit("agc", 1.0) != 0.0) begin
    reg_write("agc.CTRL", 32'h0400_0005);  // loop on, manual CTLE, window 16 words
    wait_words(64);
    do begin
      wait_words(16);
      reg_read("agc.STATUS", status);
    end while (status[1] !== 1'b1 && next_stream_word < longint'(limit("agc_words", 400.0)));
    reg_read("agc.CODES", ctrl);
    $display("gain loop: agc.STATUS %h, agc.CODES %h at stream word %0d", status, ctrl, next_stream_word);
    // The gain loop can keep stepping on the clip limit of a lossy channel. Its
    // settling is left to the sequencer tests, so it is reported, not failed.
    if (status[1] !== 1'b1) $display("note: the gain loop has not settled, the groups are released anyway");
    // a BER run against the float model needs one gain, so the code is held
    if (limit("agc_hold", 0.0) != 0.0) reg_write("agc.CTRL", 32'h0400_0007 | {18'h0, ctrl[5:0], 8'h0});
  end

  foreach (order[i]) begin
    freeze[order[i]] = 1'b0;
    reg_write("adapt.CTRL", {ctrl_fields[31:3], freeze});
    wait_status(32'(1 << (8 + order[i])), 32'(1 << (8 + order[i])),
                longint'(limit("settle_words", 20000.0)), seen);
    if (seen < 0) begin
      fail($sformatf("group %0d did not settle within %0d words", order[i],
                     longint'(limit("settle_words", 20000.0))));
    end else begin
      $display("group %0d settled at edge %0d (stream word %0d)", order[i], seen, next_stream_word);
    end
  end

  if (next_stream_word + measure > words) begin
    fail($sformatf("the groups settled at stream word %0d, with fewer than %0d words left to measure",
                   next_stream_word, measure));
  end
  adapt_stream_stop(words);

  for (int unsigned t = 0; t < ADAPT_TAPS; t++) begin
    read_signed($sformatf("ffe.ACTIVE[%0d]", t), 10, value);
    $display("tap %0d: %0d", t, value);
  end
  for (int m = 0; m < 4; m++) begin
    read_signed($sformatf("levels.LEVEL[%0d]", m), 8, value);
    $display("level %0d: %0d", m, value);
  end
  read_signed("levels.TARGET", 9, value);
  $display("target: %0d", value);
  reg_read("adapt.STATUS", status);
  $display("adapt.STATUS %h", status);

  // errors by window of 500 words, then the last measure_words words
  for (longint first = 0; first < words; first += 500) begin
    errors = 0;
    for (longint w = first; w < first + 500 && w < words; w++) errors += adapt_word_errors[w];
    $display("stream words %0d to %0d: %0d symbol errors", first, first + 499 < words ? first + 499 : words - 1,
             errors);
  end
  errors = 0;
  counted = 0;
  for (longint w = words - measure; w < words; w++) begin
    if (!adapt_word_seen[w]) continue;
    counted++;
    errors += adapt_word_errors[w];
  end
  ser = real'(errors) / real'(counted * P > 0 ? counted * P : 1);
  $display("last %0d words: measured %0d, symbols %0d, symbol errors %0d, SER %e", measure, counted,
           counted * P, errors, ser);
  if (counted < measure - 2) fail($sformatf("only %0d of %0d words measured", counted, measure));
  if (ser > limit("max_ser", 0.0)) fail($sformatf("SER %e above the limit %e", ser, limit("max_ser", 0.0)));
endtask

// COLD START UNDER THE SEQUENCER
// From the reset coefficients, software does what it must for an unattended
// start-up: the detect levels of the line, any engine fields of the case with
// every freeze cleared after the enable, and the enable. The clock recovery's
// gains and lock error, the sequencer's timeouts and acquisition limit keep
// their reset values, and the sequencer runs the gain loop, the presets, the
// search, the phase step and the groups, the gain group among them.
// In data mode the line is checked as in the start-up tests, and the settled
// flags are judged against the error rate over time by the trace check.
task automatic test_adapt_cold(longint seed);
  longint      budget;
  longint      enable_edge;
  longint      data_edge;
  logic [31:0] value;
  int          tap;

  cdr_start(longint'(limit("cycle_budget", 60000.0)));
  budget = longint'(limit("lock_budget", 20000.0));
  // cdr_start sizes the gains and lock error for the set-up file's levels,
  // which the first preset load replaces, so the start goes back to the reset
  // fields; the code stays held until the enable.
  value = regs[find_reg(regs, "cdr.CTRL")].reset;
  value[0] = 1'b1;
  reg_write("cdr.CTRL", value);
  reg_write("cdr.DENSITY", regs[find_reg(regs, "cdr.DENSITY")].reset);
  $display("clock recovery at its reset gains and lock error (cdr.CTRL %h, cdr.DENSITY %h)",
           value, regs[find_reg(regs, "cdr.DENSITY")].reset);
  value = '0;
  value[7:0] = 8'(int'(limit("detect_level", 8.0)));
  value[15:8] = 8'(int'(limit("loss_level", 4.0)));
  reg_write("agc.DETECT", value);
  reg_write("agc.TIME", 32'h0800_0040);
  reg_write("lane.IRQ_ENABLE", 32'h1FFF);
  clear_irq();
  seq_seen_clear();
  seq_log = 1'b1;
  timed_write("seq.CTRL", 32'h1, enable_edge);
  reg_read("adapt.CTRL", value);
  value[NRX_GROUPS-1:0] = '0;
  reg_write("adapt.CTRL", value);
  wait_state(NRX_SEQ_DATA, budget + 2000, data_edge);
  seq_log = 1'b0;
  if (data_edge < 0) begin
    reg_read("seq.STATUS", value);
    fail($sformatf("no data mode within %0d words (seq.STATUS %h)", budget, value));
  end else begin
    $display("data mode after %0d words", data_edge - enable_edge);
    for (int s = 5; s < 8; s++) begin
      $display("state %0d read from edge %0d to %0d", s, seq_first_seen[s], seq_last_seen[s]);
    end
    seq_line_check(longint'(limit("hold_words", 2000.0)), "after data mode");
  end
  for (int unsigned t = 0; t < ADAPT_TAPS; t++) begin
    read_signed($sformatf("ffe.ACTIVE[%0d]", t), 10, tap);
    $display("tap %0d: %0d", t, tap);
  end
  for (int m = 0; m < 4; m++) begin
    read_signed($sformatf("levels.LEVEL[%0d]", m), 8, tap);
    $display("level %0d: %0d", m, tap);
  end
  read_signed("levels.TARGET", 9, tap);
  $display("target: %0d", tap);
  reg_read("cdr.STATUS", value);
  $display("cdr.STATUS %h", value);
  cdr_monitor_on = 1'b0;
  adc_mode = 0;
endtask

task automatic run_adapt_test(string test, longint seed);
  case (test)
    "adapt_cold": test_adapt_cold(seed);
    "adapt_owned": test_adapt_owned(seed);
    "adapt_swap_same_edge": test_adapt_swap_same_edge(seed);
    "adapt_bank_cut": test_adapt_bank_cut(seed);
    "adapt_converge": test_adapt_converge(seed);
    default: $fatal(1, "unknown test %s", test);
  endcase
endtask
