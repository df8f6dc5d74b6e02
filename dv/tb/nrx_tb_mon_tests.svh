// Monitor tests at the top level on the direct word source, included in nrx_tb.

// Manual data mode, reset levels and target, the identity bank and a quiet lane
task automatic mon_setup();
  port_reset(4);
  reg_write("demap.CTRL", 32'h2);
  reg_write("lane.IRQ_ENABLE", 32'h1FFF);
endtask

task automatic mon_stop();
  src_mode = SRC_OFF;
  adc_mode = 0;
  direct_word = '0;
  wait_words(N + 12);
endtask

task automatic read_counter(string name, output logic [31:0] value);
  reg_read(name, value);
endtask

// PRBS LOCK
// Every pattern of the monitor note locks on clean words and counts nothing.
task automatic test_mon_prbs_lock(longint seed);
  logic [30:0] polys[7] = '{31'h0000_0060, 31'h0000_0110, 31'h0000_0500, 31'h0000_1803,
                            31'h0000_6000, 31'h0042_0000, 31'h4800_0000};
  logic [31:0] value;
  mon_setup();
  reg_write("mon.PRBS_LOCK", 32'h0000_0104);  // lock after 4 clean words, unlock at 1 error
  foreach (polys[i]) begin
    reg_write("mon.CTRL", 32'h0);
    reg_write("mon.PRBS_POLY", 32'(polys[i]));
    src_poly = polys[i];
    src_state = 31'(seed * 104729 + i * 7) | 31'h1;
    src_start(SRC_PRBS);
    reg_write("mon.CTRL", 32'h1);
    clear_irq();
    wait_words(2 * P + N + 30);
    reg_read("mon.STATUS", value);
    if (value[0] !== 1'b1 || value[1] !== 1'b0) fail($sformatf("poly %h: mon.STATUS %h, not locked", polys[i], value));
    read_counter("mon.BIT_ERR_COUNT", value);
    wait_words(40);
    read_counter("mon.BIT_ERR_COUNT", value);
    if (value != 0) fail($sformatf("poly %h: %0d bit errors on clean words", polys[i], value));
    expect_reg("lane.IRQ_STATUS", 32'h0000_0300, 32'h0000_0200, $sformatf("poly %h", polys[i]));
  end
  mon_stop();
endtask

// PRBS ERRORS
// Symbols moved by one Gray bit in five words and by both bits in one word.
// The reference runs free, so the counts are exactly the moved bits.
task automatic test_mon_prbs_errors(longint seed);
  nrx_draw     draw = new(seed);
  logic [31:0] value;
  mon_setup();
  src_state = 31'(seed * 7919 + 3);
  src_start(SRC_PRBS);
  reg_write("mon.CTRL", 32'h1);
  wait_words(2 * P + N + 40);
  expect_reg("mon.STATUS", 32'h1, 32'h1, "locked before the errors");
  read_counter("mon.BIT_ERR_COUNT", value);
  read_counter("mon.SYM_ERR_COUNT", value);
  read_counter("mon.WORD_ERR_COUNT", value);
  clear_irq();
  for (int e = 0; e < 6; e++) begin
    @(negedge clk);
    src_flip_slot = int'(draw.next() % P);
    src_flip_xor = e == 5 ? 2 : 1;
    wait_words(5);
  end
  wait_words(N + 10);
  expect_reg("mon.BIT_ERR_COUNT", 32'hFFFF_FFFF, 7, "injected errors");
  expect_reg("mon.SYM_ERR_COUNT", 32'hFFFF_FFFF, 6, "injected errors");
  expect_reg("mon.WORD_ERR_COUNT", 32'hFFFF_FFFF, 6, "injected errors");
  expect_reg("mon.STATUS", 32'h1, 32'h1, "lock after the errors");
  expect_reg("lane.IRQ_STATUS", 32'h0000_0100, 32'h0, "lock after the errors");
  mon_stop();
endtask

// SLIP
// A manual slew of the interpolator code across 0 flags a slip. The slip word
// unlocks the checker and counts nothing, and the checker locks again after
// lock_words clean words (the direct words do not move, so the stream is intact).
task automatic test_mon_prbs_slip(longint seed);
  logic [31:0] ctrl;
  logic [31:0] value;
  mon_setup();
  src_state = 31'(seed * 7919 + 5);
  src_start(SRC_PRBS);
  reg_write("mon.CTRL", 32'h1);
  reg_read("cdr.CTRL", ctrl);
  reg_write("cdr.CTRL", (ctrl & ~32'h3F1F) | 32'h1 | 32'd2 << 8);  // manual, code 2
  wait_words(2 * P + N + 40);
  expect_reg("mon.STATUS", 32'h1, 32'h1, "locked before the slip");
  read_counter("lane.SLIP_COUNT", value);
  read_counter("mon.BIT_ERR_COUNT", value);
  clear_irq();
  reg_write("cdr.CTRL", (ctrl & ~32'h3F1F) | 32'h1 | 32'd62 << 8);  // code 2 -> 62 through 0
  wait_words(3 * N + 40);
  expect_reg("lane.SLIP_COUNT", 32'hFFFF_FFFF, 1, "one borrow");
  expect_reg("lane.IRQ_STATUS", 32'h0000_0308, 32'h0000_0308, "slip");
  expect_reg("mon.BIT_ERR_COUNT", 32'hFFFF_FFFF, 0, "slip");
  expect_reg("mon.STATUS", 32'h1, 32'h1, "locked again after the slip");
  mon_stop();
endtask

// HISTOGRAMS
// Noisy words fill the histograms of slot 3; every bin of the four levels is
// read while the words go on, so reads skip samples as the note states.
task automatic test_mon_histogram(longint seed);
  logic [31:0] value;
  longint      total = 0;
  longint      sampled;
  mon_setup();
  src_state = 31'(seed * 7919 + 7);
  src_noise = 20;
  wait_words(260);  // the clear started by the port reset
  reg_write("mon.CTRL", 32'h0000_0304);
  reg_write("mon.CMD", 32'h1);
  wait_words(260);
  sampled = edge_count;
  src_start(SRC_PRBS);
  wait_words(600);
  for (int level = 0; level < 4; level++) begin
    reg_write("mon.HIST_WINDOW", level);
    for (int b = 0; b < 64; b++) begin
      reg_read($sformatf("hist.BIN[%0d]", b), value);
      total += value;
    end
  end
  sampled = edge_count - sampled;
  if (total < 300 || total > sampled) fail($sformatf("%0d samples in the bins after %0d words", total, sampled));
  $display("histograms hold %0d samples of %0d words", total, sampled);
  reg_write("mon.CMD", 32'h1);
  wait_words(2);
  expect_reg("hist.BIN[10]", 32'hFF_FFFF, 0, "during the clear");
  mon_stop();
endtask

// EYE MARGIN
// Words of the 1+aD target at a = 0.5 with small noise: at offset 0 the
// reference slicer repeats the DFE slice and never disagrees; larger offsets
// disagree on more slots.
task automatic test_mon_eye(longint seed);
  logic [31:0] value;
  logic [31:0] count[4];
  int          offsets[4] = '{0, 8, 16, 24};
  mon_setup();
  reg_write("levels.TARGET", 32'd64);
  src_target = 64;
  src_noise = 24;
  src_state = 31'(seed * 7919 + 9);
  src_start(SRC_PRBS);
  wait_words(20);
  foreach (offsets[i]) begin
    reg_write("mon.CTRL", 32'(offsets[i]) << 24);
    wait_words(12);
    read_counter("mon.EYE_COUNT", value);
    wait_words(400);
    read_counter("mon.EYE_COUNT", count[i]);
    $display("eye offset %0d: %0d disagreements", offsets[i], count[i]);
  end
  if (count[0] != 0) fail($sformatf("%0d disagreements at offset 0", count[0]));
  if (!(count[1] < count[2] && count[2] < count[3])) fail("the disagreements do not rise with the offset");
  mon_stop();
endtask

// SNR SUMS
// Uniform noise of +-n LSB on clean words at a = 0: the error of a slot is the
// noise itself, so the error power of a window of 2^W words is close to
// 2^W P n(n+1)/3 and the signal power to 2^W P (5120 + n(n+1)/3).
task automatic test_mon_snr(longint seed);
  int          spans[3] = '{4, 8, 16};
  logic [31:0] low;
  logic [31:0] high;
  logic [31:0] status;
  real         signal;
  real         error;
  real         noise;
  real         words;
  int          level[4] = '{-96, -32, 32, 96};
  mon_setup();
  // The sums are worked for unity gain, the levels of the source and a target
  // of 0, which the reset bank, levels and target need not be, so all are
  // written.
  reg_write($sformatf("ffe.SHADOW[%0d]", CFG.pre_taps), 32'd256);
  reg_write("ffe.SWAP", 32'h1);
  foreach (level[m]) reg_write($sformatf("levels.LEVEL[%0d]", m), 32'(level[m]) & 32'hFF);
  reg_write("levels.TARGET", 32'd0);
  src_state = 31'(seed * 7919 + 13);
  src_start(SRC_PRBS);
  foreach (spans[i]) begin
    src_noise = spans[i];
    wait_words(20);
    reg_write("mon.CTRL", 32'h0009_0000);  // window of 512 words
    reg_write("mon.CMD", 32'h2);
    wait_words(512 + 30);
    reg_read("mon.STATUS", status);
    if (status[4] !== 1'b1) fail("the SNR window did not end");
    reg_read("mon.SIGNAL_LO", low);
    reg_read("mon.SIGNAL_HI", high);
    signal = real'({high[15:0], low});
    reg_read("mon.ERROR_LO", low);
    reg_read("mon.ERROR_HI", high);
    error = real'({high[15:0], low});
    words = 512.0 * P;
    noise = real'(spans[i] * (spans[i] + 1)) / 3.0;
    $display("noise +-%0d: signal %0.1f, error %0.2f a slot (expected %0.1f and %0.2f), SNR %0.2f dB",
             spans[i], signal / words, error / words, 5120.0 + noise, noise,
             10.0 * $log10(signal / error - 1.0));
    if (error / words < 0.85 * noise || error / words > 1.15 * noise) fail("error power off the noise power");
    if (signal / words < 0.95 * (5120.0 + noise) || signal / words > 1.05 * (5120.0 + noise)) begin
      fail("signal power off the expected power");
    end
  end
  mon_stop();
endtask

// COUNTERS
// Read-to-clear reads at random edges, also on edges with increments, lose
// nothing: their sum equals the flags that left the PCS port and the clipped
// samples that the source sent.
task automatic test_mon_counters(longint seed);
  nrx_draw     draw = new(seed);
  logic [31:0] value;
  longint      flags_read = 0;
  longint      clips_read = 0;
  longint      flags_seen = 0;
  bit          counting = 0;
  mon_setup();
  reg_write("dfe.MARGIN", 32'd34);
  src_state = 31'(seed * 7919 + 17);
  src_noise = 36;
  read_counter("lane.FLAG_COUNT", value);
  read_counter("lane.CLIP_COUNT", value);
  src_clipped = 0;
  fork
    forever begin
      @(posedge clk);
      if (counting && pcs_valid === 1'b1) flags_seen += $countones(pcs_flag);
    end
  join_none
  counting = 1;
  src_start(SRC_PRBS);
  repeat (60) begin
    wait_words(draw.next() % 20);
    read_counter("lane.FLAG_COUNT", value);
    flags_read += value;
    read_counter("lane.CLIP_COUNT", value);
    clips_read += value;
  end
  mon_stop();
  counting = 0;
  read_counter("lane.FLAG_COUNT", value);
  flags_read += value;
  read_counter("lane.CLIP_COUNT", value);
  clips_read += value;
  $display("flags %0d read, %0d on the port; clips %0d read, %0d sent", flags_read, flags_seen,
           clips_read, src_clipped);
  if (flags_read != flags_seen || flags_seen == 0) fail("flag count reads do not add up to the port");
  if (clips_read != src_clipped || src_clipped == 0) fail("clip count reads do not add up to the source");
endtask

task automatic run_mon_test(string test, longint seed);
  case (test)
    "mon_prbs_lock": test_mon_prbs_lock(seed);
    "mon_prbs_errors": test_mon_prbs_errors(seed);
    "mon_prbs_slip": test_mon_prbs_slip(seed);
    "mon_histogram": test_mon_histogram(seed);
    "mon_eye": test_mon_eye(seed);
    "mon_snr": test_mon_snr(seed);
    "mon_counters": test_mon_counters(seed);
    default: $fatal(1, "unknown test %s", test);
  endcase
endtask
