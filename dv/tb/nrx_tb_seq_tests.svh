// Sequencer and gain-loop tests at the top level, and the direct word source, included in nrx_tb.

// DIRECT WORD SOURCE
// A PAM4 stream from a PRBS of programmable polynomial (the recurrence of the
// monitor note, first bit of a pair the first Gray bit), shaped by 1+aD with the
// lane's own rounding, with optional noise and single symbol errors. It drives
// direct_word at each rising edge, so the word made at edge e is registered at e+1.
localparam int SRC_OFF = 0;
localparam int SRC_PRBS = 1;
localparam int SRC_SILENT = 2;
localparam int SRC_LEVEL = 3;

int          src_mode = SRC_OFF;
logic [30:0] src_state = 31'h2BCD_1234;
logic [30:0] src_poly = 31'h4800_0000;
int          src_amp = 32;  // levels are src_amp times -3, -1, 1 and 3
int          src_target = 0;  // A of the 1+aD shaping, a = A/128
int          src_noise = 0;  // uniform noise of +-src_noise LSB on every sample
int          src_level = 2;  // level index of SRC_LEVEL
int          src_prev = 0;  // level index of the symbol before
int          src_flip_slot = -1;  // slot of the next word whose symbol is moved
int          src_flip_xor = 1;  // 1 moves the symbol by one Gray bit, 2 by both
longint      src_words = 0;  // words made since the last mode change
longint      src_first_edge = -1;  // edge that registers the first word of the mode
longint      src_clipped = 0;  // clipped samples made
longint      src_noise_power = 0;  // sum of the squared noise of the valid words made
nrx_draw     src_draw = new(11);

function automatic int src_bit();
  bit b = ^(src_state & src_poly);
  src_state = {src_state[29:0], b};
  return int'(b);
endfunction

function automatic int src_shift(int level);
  int value = src_amp * (2 * level - 3);
  return (src_target * value + 64) >>> 7;
endfunction

// The mode changes between edges, so the first word of the new mode is made at
// the next rising edge and registered one edge later. A source that starts
// from adc_mode 0 sends one more word of the old direct_word first.
task automatic src_start(int mode);
  if (adc_mode != 1) begin
    @(posedge clk);
    adc_mode = 1;
  end
  @(negedge clk);
  src_mode = mode;
  src_words = 0;
  src_first_edge = edge_count + 1;
endtask

always @(posedge clk) begin
  if (src_mode != SRC_OFF) begin
    for (int m = 0; m < P; m++) begin
      int level;
      int value;
      int noise;
      int first_bit;
      int second_bit;
      if (src_mode == SRC_PRBS) begin
        first_bit = src_bit();
        second_bit = src_bit();
        level = first_bit ? (second_bit ? 2 : 3) : (second_bit ? 1 : 0);
        if (m == src_flip_slot) level = level ^ src_flip_xor;
      end else begin
        level = src_level;
      end
      noise = src_noise > 0 ? int'(src_draw.next() % (2 * src_noise + 1)) - src_noise : 0;
      value = (src_mode == SRC_SILENT) ? noise : src_amp * (2 * level - 3) + src_shift(src_prev) + noise;
      if (src_mode != SRC_SILENT) src_prev = level;
      if (value >= 127) value = 127;
      if (value <= -128) value = -128;
      if (value == 127 || value == -128) src_clipped++;
      src_noise_power += longint'(noise * noise);
      direct_word[m] <= 8'(value);
    end
    src_flip_slot = -1;
    src_words++;
  end
end

// HELPERS
task automatic wait_words(longint count);
  repeat (count) @(posedge clk);
endtask

// Words in manual data mode after a test that ends in failure, so that the
// trace check has PCS words to compare
task automatic manual_data_tail();
  reg_write("seq.CTRL", 32'h0);
  reg_write("demap.CTRL", 32'h2);
  src_start(SRC_PRBS);
  wait_words(3 * N + 20);
  src_mode = SRC_OFF;
  adc_mode = 0;
endtask

function automatic logic [31:0] reg_addr(string name);
  int index = find_reg(regs, name);
  if (index < 0) $fatal(1, "no register %s in the map", name);
  return regs[index].addr;
endfunction

// A write that must succeed; returns its completing edge W
task automatic timed_write(string name, logic [31:0] value, output longint done_edge);
  logic [31:0] unused;
  bit          err;
  apb_transfer(1'b1, reg_addr(name)[11:0], value, 4'hF, unused, err, done_edge);
  if (err) fail($sformatf("write %s = %h ended with PSLVERR", name, value));
endtask

task automatic expect_reg(string name, logic [31:0] mask, logic [31:0] want, string what);
  logic [31:0] value;
  reg_read(name, value);
  if ((value & mask) !== (want & mask)) begin
    fail($sformatf("%s: %s reads %h, expected %h under mask %h", what, name, value, want, mask));
  end
endtask

// State polling. Each change of the state read is logged with its edge when
// seq_log is set, and seq_first_seen and seq_last_seen keep the first and last
// edge at which each state was read.
bit     seq_log = 1'b0;
int     seq_prev_state = -1;
longint seq_first_seen[10] = '{default: -1};
longint seq_last_seen[10] = '{default: -1};
logic [31:0] seq_freq_at_phase = '0;  // cdr.FREQ read on the last entry into PHASE
int     seq_gain_end_code = -1;  // VGA code at the first read of a state after AGC

task automatic seq_seen_clear();
  seq_prev_state = -1;
  seq_gain_end_code = -1;
  for (int s = 0; s < 10; s++) begin
    seq_first_seen[s] = -1;
    seq_last_seen[s]  = -1;
  end
endtask

// Polls seq.STATUS.STATE until it reads state; returns the completing edge of
// that read, or -1 after max_words words
task automatic wait_state(int state, longint max_words, output longint seen_edge);
  logic [31:0] value;
  bit          err;
  longint      done;
  longint      stop = edge_count + max_words;
  bit          entered;
  seen_edge = -1;
  while (edge_count < stop) begin
    apb_transfer(1'b0, reg_addr("seq.STATUS")[11:0], 32'h0, 4'h0, value, err, done);
    if (!err && value[3:0] <= NRX_SEQ_FAIL) begin
      entered = int'(value[3:0]) != seq_prev_state;
      seq_prev_state = int'(value[3:0]);
      if (seq_log && entered) $display("edge %0d: seq.STATUS.STATE reads %0d", done, value[3:0]);
      if (seq_log && entered && value[3:0] == NRX_SEQ_PHASE) reg_read("cdr.FREQ", seq_freq_at_phase);
      if (seq_gain_end_code < 0 && value[3:0] > NRX_SEQ_AGC && value[3:0] < NRX_SEQ_FAIL)
        seq_gain_end_code = int'(vga_code);
      if (seq_first_seen[value[3:0]] < 0) seq_first_seen[value[3:0]] = done;
      seq_last_seen[value[3:0]] = done;
    end
    if (!err && int'(value[3:0]) == state) begin
      seen_edge = done;
      return;
    end
  end
endtask

// Sets every software freeze bit, so that the sequencer's adaptation step
// ends at once, as for a lane whose taps software programs
task automatic freeze_by_software();
  logic [31:0] value;
  reg_read("adapt.CTRL", value);
  value[NRX_GROUPS-1:0] = '1;
  reg_write("adapt.CTRL", value);
endtask

// Register set-up of the sequencer tests: a short signal detect, a gain loop
// that settles on the first window, a short search dwell, phase-lock windows
// of 16 words, every adaptation group frozen by software and data mode from
// the sequencer. A phase_threshold of 0 never locks, which keeps the lane in
// acquisition until the PHASE timeout.
task automatic seq_setup(int acq_limit, int phase_timeout, int phase_threshold = 1024);
  bit err;
  // The source is the flat line that preset 0 is built for. Shaped with
  // a = -4/128, its words land exactly on preset 0's references (main cursor
  // 96, target -5/128) after the FFE's rounding, so the detector sees no error
  // and the phase lock of the first window ends PHASE.
  src_target = -4;
  // a density floor of 2, since a word of P = 8 has at most 8 transitions
  apb_write(reg_addr("cdr.DENSITY")[11:0], 32'h2, err, 4'h1);
  if (err) fail("cdr.DENSITY write ended with PSLVERR");
  reg_write("agc.CTRL", 32'h0400_0001);  // loop on, window 16 words
  reg_write("agc.TIME", 32'h0800_0032);  // detect time 50, loss time 2048
  reg_write("cdr.SEARCH", 32'h0020_68DB);  // dwell of 32 words
  reg_write("cdr.LOCK", 32'd8);
  reg_write("cdr.PHASE_LOCK", {16'(phase_threshold), 16'd4});
  // DETECT has no step timeout, so only the acquisition limit fails a silent lane
  for (int i = 0; i < NRX_SEQ_STEPS; i++) begin
    reg_write($sformatf("seq.TIMEOUT[%0d]", i), i == 0 ? 0 : i == 4 ? phase_timeout : 1000);
  end
  reg_write("seq.ACQ_LIMIT", acq_limit);
  reg_write("lane.IRQ_ENABLE", 32'h1FFF);
  freeze_by_software();
endtask

// SOFTWARE TAPS OVER THE PRESET STEP
// The preset step loads both banks, the grid levels and the target, so a test
// that programs its own taps, levels and target keeps them before the enable
// and writes them again once the lane is in FREQ, where every group is still
// frozen.
int software_tap[NRX_MAX_TAPS];
int software_level[NRX_LEVELS];
int software_target;

task automatic software_taps_keep();
  for (int unsigned t = 0; t < CFG.taps; t++) begin
    read_signed($sformatf("ffe.ACTIVE[%0d]", t), 10, software_tap[t]);
  end
  for (int m = 0; m < NRX_LEVELS; m++) begin
    read_signed($sformatf("levels.LEVEL[%0d]", m), 8, software_level[m]);
  end
  read_signed("levels.TARGET", 9, software_target);
endtask

task automatic software_taps_restore(longint max_words);
  longint seen;
  wait_state(NRX_SEQ_FREQ, max_words, seen);
  if (seen < 0) return;
  for (int unsigned t = 0; t < CFG.taps; t++) begin
    reg_write($sformatf("ffe.SHADOW[%0d]", t), 32'(software_tap[t]) & 32'h3FF);
  end
  reg_write("ffe.SWAP", 32'h1);
  for (int m = 0; m < NRX_LEVELS; m++) begin
    reg_write($sformatf("levels.LEVEL[%0d]", m), 32'(software_level[m]) & 32'hFF);
  end
  reg_write("levels.TARGET", 32'(software_target) & 32'h1FF);
  $display("edge %0d: software taps, levels and target written again after the preset step",
           edge_count);
endtask

task automatic clear_irq();
  reg_write("lane.IRQ_STATUS", 32'h1FFF);
endtask

// STARTUP
// Clean PAM4 words at the reset levels; the sequencer is enabled last and must
// reach data mode with no further write.
task automatic test_seq_startup(longint seed);
  longint      enable_edge;
  longint      data_edge;
  longint      phase_first;
  longint      phase_last;
  longint      done;
  logic [31:0] value;
  bit          err;
  int          after_phase;
  int          window = 16;  // 2^cdr.PHASE_LOCK.WINDOW of seq_setup
  src_state = 31'(seed * 7919 + 1);
  port_reset(4);
  src_start(SRC_PRBS);
  seq_setup(20000, 64);
  clear_irq();
  timed_write("seq.CTRL", 32'h1, enable_edge);
  // Every group is frozen by software, so FFE, LEVELS and TARGET last one edge
  // each: the first read of DATA comes at most 6 edges after the last of PHASE.
  phase_first = -1;
  phase_last = -1;
  after_phase = -1;
  data_edge = -1;
  while (data_edge < 0 && edge_count < enable_edge + 4000) begin
    apb_transfer(1'b0, reg_addr("seq.STATUS")[11:0], 32'h0, 4'h0, value, err, done);
    if (value[3:0] == NRX_SEQ_PHASE) begin
      if (phase_first < 0) phase_first = done;
      phase_last = done;
    end else if (phase_last >= 0 && after_phase < 0) begin
      after_phase = int'(value[3:0]);
    end
    if (value[3:0] == NRX_SEQ_DATA) data_edge = done;
  end
  if (data_edge < 0) begin
    fail("the sequencer did not reach data mode within 4,000 words");
    return;
  end
  if (phase_last < 0 || data_edge - phase_last > 6) begin
    fail($sformatf("PHASE last read at %0d and DATA first at %0d: a frozen step did not end at once",
                   phase_last, data_edge));
  end
  // PHASE ends on the phase lock of the first window: the window starts on the
  // edge after the one that enters PHASE, the lock registers at its last edge
  // and the sequencer leaves one edge later, so PHASE lasts W + 1 edges, which
  // reads every second edge see as W - 2 to W + 1 edges apart.
  $display("PHASE read from edge %0d to %0d, then state %0d; data mode read at edge %0d, %0d edges after the enable",
           phase_first, phase_last, after_phase, data_edge, data_edge - enable_edge);
  if (after_phase != int'(NRX_SEQ_ADAPT) && after_phase != int'(NRX_SEQ_DATA)) begin
    fail($sformatf("PHASE was followed by state %0d, not by the adaptation steps", after_phase));
  end
  if (phase_last - phase_first > window + 1 || phase_last - phase_first < window - 2) begin
    fail($sformatf("PHASE read for %0d edges, the lock of the first %0d-word window ends it after %0d",
                   phase_last - phase_first, window, window + 1));
  end
  expect_reg("cdr.STATUS", 32'h0000_0400, 32'h0000_0400, "phase lock in data mode");
  expect_reg("lane.IRQ_STATUS", 32'h0000_0860, 32'h0000_0840, "start-up");
  // data mode: clock recovery integral only, groups running, lock error of the reset levels
  expect_reg("cdr.EFFECTIVE", 32'h0000_001F, 32'h0000_0008, "data mode");
  expect_reg("seq.STATUS", 32'h00F3_0010, 32'h0003_0000, "data mode");
  wait_words(2 * N);
  if (pcs_valid !== 1'b1) fail("PCS valid is low in data mode");
  src_mode = SRC_OFF;
  adc_mode = 0;
  wait_words(N + 4);
  check_marker_latency(seed);
endtask

// PHASE TIMEOUT AND RETRY
// The phase lock cannot pass with a threshold of 0, so every PHASE visit ends
// at its timeout and returns to FREQ, with no failure and the acquisition
// timer still counting. After two visits the threshold returns to its reset
// value, and the next visit locks and the lane reaches data mode.
task automatic test_seq_phase_retry(longint seed);
  longint      enable_edge;
  longint      data_edge;
  longint      done;
  longint      entered;
  longint      visits[$];
  logic [31:0] value;
  logic [31:0] timer_before;
  logic [31:0] timer_after;
  bit          err;
  int          state;
  int          previous;
  int          timeout = 40;
  src_state = 31'(seed * 7919 + 1);
  port_reset(4);
  src_start(SRC_PRBS);
  seq_setup(20000, timeout, 0);
  clear_irq();
  timed_write("seq.CTRL", 32'h1, enable_edge);
  previous = -1;
  entered = -1;
  data_edge = -1;
  while (data_edge < 0 && edge_count < enable_edge + 6000) begin
    apb_transfer(1'b0, reg_addr("seq.STATUS")[11:0], 32'h0, 4'h0, value, err, done);
    state = int'(value[3:0]);
    if (value[4]) fail($sformatf("the lane failed in state %0d", value[15:12]));
    if (state == int'(NRX_SEQ_PHASE) && previous != int'(NRX_SEQ_PHASE)) entered = done;
    if (previous == int'(NRX_SEQ_PHASE) && state != int'(NRX_SEQ_PHASE)) begin
      $display("PHASE read from edge %0d, left for state %0d read at edge %0d", entered, state, done);
      if (visits.size() < 2 && state != int'(NRX_SEQ_FREQ)) fail($sformatf("PHASE without a lock left for state %0d", state));
      if (visits.size() == 2 && state < int'(NRX_SEQ_ADAPT)) fail($sformatf("PHASE with the lock left for state %0d", state));
      visits.push_back(done - entered);
      if (visits.size() == 2) begin
        reg_read("seq.ACQ_TIMER", timer_before);
        reg_write("cdr.PHASE_LOCK", 32'h0400_0004);
        reg_read("seq.ACQ_TIMER", timer_after);
        if (timer_after <= timer_before) fail("the acquisition timer stopped after a PHASE timeout");
      end
    end
    if (state == int'(NRX_SEQ_DATA)) data_edge = done;
    previous = state;
  end
  if (data_edge < 0 || visits.size() < 3) begin
    fail($sformatf("no data mode after %0d PHASE visits", visits.size()));
    return;
  end
  // a visit entered at E leaves at E + timeout + 1, which reads two edges
  // apart see as timeout to timeout + 3 edges
  for (int i = 0; i < 2; i++) begin
    if (visits[i] < timeout || visits[i] > timeout + 3) begin
      fail($sformatf("PHASE visit %0d lasted %0d edges in the reads, timeout %0d", i, visits[i], timeout));
    end
  end
  expect_reg("lane.IRQ_STATUS", 32'h0000_0020, 32'h0000_0000, "PHASE retries");
  expect_reg("seq.STATUS", 32'h0000_0310, 32'h0000_0000, "PHASE retries");
  wait_words(2 * N);
  src_mode = SRC_OFF;
  adc_mode = 0;
  wait_words(N + 4);
  check_marker_latency(seed);
endtask

// LATE TRANSMITTER
// Silence from the start: the acquisition limit fails the lane in DETECT. The
// transmitter then starts, signal detect rises, and the lane leaves failure and
// reaches data mode without a reset.
task automatic test_seq_late_transmitter(longint seed);
  longint enable_edge;
  longint fail_edge;
  longint data_edge;
  int     limit = 1500;
  port_reset(4);
  src_noise = 2;
  src_start(SRC_SILENT);
  seq_setup(limit, 64);
  clear_irq();
  timed_write("seq.CTRL", 32'h1, enable_edge);
  wait_state(NRX_SEQ_FAIL, limit + 200, fail_edge);
  if (fail_edge < 0) begin
    fail("the lane did not fail at the acquisition limit");
    return;
  end
  // entered at enable_edge + 1 + limit + 1 at the latest
  if (fail_edge > enable_edge + limit + 2 + 2) fail($sformatf("failure read at %0d, too late", fail_edge));
  expect_reg("seq.STATUS", 32'h0000_F31F, 32'h0000_1218, "late transmitter failure");
  // the timer counts the edge that enters FAIL and then holds
  expect_reg("seq.ACQ_TIMER", 32'hFFFF_FFFF, limit + 1, "late transmitter failure");
  expect_reg("lane.IRQ_STATUS", 32'h0000_00E0, 32'h0000_0020, "late transmitter failure");
  if (irq !== 1'b1) fail("irq_o is low after the failure");
  wait_words(300);
  expect_reg("seq.STATUS", 32'h0000_000F, 32'h0000_0008, "failure held");
  src_noise = 0;
  src_start(SRC_PRBS);
  wait_state(NRX_SEQ_DATA, 3000, data_edge);
  if (data_edge < 0) fail("the lane did not reach data mode after the transmitter started");
  expect_reg("seq.ACQ_TIMER", 32'hFFFF_FFFF, 0, "data mode after the late start");
  expect_reg("lane.IRQ_STATUS", 32'h0000_0840, 32'h0000_0840, "data mode after the late start");
endtask

// INTERMITTENT SIGNAL
// The signal drops for longer than the loss time before each acquisition ends
// (the phase never locks), so loss of signal relocks the lane again and again;
// the acquisition timer runs on and the limit fails the lane in PHASE. A burst
// lasts 1,000 words because the lane reaches PHASE about 740 words after the
// signal starts, and a silence in FREQ would end on that step's timeout of
// 1,000 words before the loss time of 2,048 words.
task automatic test_seq_intermittent(longint seed);
  longint enable_edge;
  longint fail_edge;
  int     limit = 9000;
  port_reset(4);
  src_start(SRC_PRBS);
  seq_setup(limit, 60000, 0);
  clear_irq();
  timed_write("seq.CTRL", 32'h1, enable_edge);
  fail_edge = -1;
  for (int round = 0; round < 6 && fail_edge < 0; round++) begin
    src_start(SRC_PRBS);
    wait_words(1000);
    src_start(SRC_SILENT);
    wait_words(2200);
    wait_state(NRX_SEQ_FAIL, 1, fail_edge);
  end
  if (fail_edge < 0) wait_state(NRX_SEQ_FAIL, 2000, fail_edge);
  if (fail_edge < 0) begin
    fail("the intermittent signal kept the lane out of failure");
    return;
  end
  expect_reg("seq.STATUS", 32'h0000_F31F, 32'h0000_5218, "intermittent signal");
  expect_reg("lane.IRQ_STATUS", 32'h0000_00A0, 32'h0000_00A0, "intermittent signal");
  manual_data_tail();
endtask

// EXPIRY ON THE EDGE OF LOSS OF SIGNAL
// Loss of signal is registered at edge 10 of the 2,049th silent word and seen
// by the sequencer one edge later; the acquisition limit is chosen so that the
// timer expires on that same edge. The failure wins and no relock is flagged.
task automatic test_seq_expiry_at_loss(longint seed);
  longint enable_edge;
  longint silent_edge;
  longint loss_edge;
  longint fail_edge;
  longint limit;
  port_reset(4);
  src_start(SRC_PRBS);
  seq_setup(100000, 60000, 0);
  clear_irq();
  timed_write("seq.CTRL", 32'h1, enable_edge);
  // the phase never locks, so the lane stays in PHASE with no timeout of its own
  wait_state(NRX_SEQ_PHASE, 2000, fail_edge);
  if (fail_edge < 0) begin
    fail("the lane did not reach PHASE");
    return;
  end
  wait_words(20);
  src_start(SRC_SILENT);
  silent_edge = src_first_edge;
  loss_edge = silent_edge + 2048 + 10;
  // acquisition entered at enable_edge + 1, expiry at entry + limit + 1
  limit = loss_edge - (enable_edge + 1) - 1;
  reg_write("seq.ACQ_LIMIT", 32'(limit));
  wait_state(NRX_SEQ_FAIL, 2400, fail_edge);
  if (fail_edge < 0) begin
    fail("the lane did not fail");
    return;
  end
  expect_reg("seq.STATUS", 32'h0000_F31F, 32'h0000_5218, "expiry at loss of signal");
  expect_reg("lane.IRQ_STATUS", 32'h0000_00A0, 32'h0000_0020, "expiry at loss of signal");
  manual_data_tail();
endtask

// BANK SWAP AND RELOCK ON ONE WORD
// In data mode the signal stops; an APB swap is timed to act on the edge at
// which loss of signal relocks the lane. Both take effect, and after the lane
// is back in data mode the marker latency is still N.
task automatic test_seq_swap_at_relock(longint seed);
  longint      enable_edge;
  longint      data_edge;
  longint      relock_edge;
  longint      swap_edge;
  logic [31:0] swaps_before;
  logic [31:0] swaps_after;
  port_reset(4);
  src_start(SRC_PRBS);
  seq_setup(100000, 64);
  clear_irq();
  timed_write("seq.CTRL", 32'h1, enable_edge);
  wait_state(NRX_SEQ_DATA, 4000, data_edge);
  if (data_edge < 0) begin
    fail("no data mode before the relock");
    return;
  end
  reg_read("lane.SWAP_COUNT", swaps_before);
  $display("%0d swaps before the relock, from the preset loads of the start-up", swaps_before);
  reg_write($sformatf("ffe.SHADOW[%0d]", CFG.pre_taps + 1), 32'h3F0);  // -16 on the first post tap
  src_start(SRC_SILENT);
  relock_edge = src_first_edge + 2048 + 10;
  // the swap strobe registered after W acts at W+1
  wait_edge(relock_edge - 3);
  timed_write("ffe.SWAP", 32'h1, swap_edge);
  if (swap_edge + 1 != relock_edge) begin
    fail($sformatf("swap at %0d missed the relock edge %0d", swap_edge + 1, relock_edge));
  end
  wait_words(4);
  expect_reg("seq.STATUS", 32'h0000_000F, 32'h0000_0001, "relock");
  expect_reg("lane.IRQ_STATUS", 32'h0000_0080, 32'h0000_0080, "relock");
  // The count is read to clear, so the read before the relock leaves it at 0
  // and the swap at the relock is the only one since.
  reg_read("lane.SWAP_COUNT", swaps_after);
  if (swaps_after != 1) fail($sformatf("swap count %0d after the relock, expected 1", swaps_after));
  expect_reg($sformatf("ffe.ACTIVE[%0d]", CFG.pre_taps + 1), 32'h3FF, 32'h3F0, "swap at relock");
  // back to the identity bank, and data mode again
  reg_write($sformatf("ffe.SHADOW[%0d]", CFG.pre_taps + 1), 32'h0);
  reg_write("ffe.SWAP", 32'h1);
  src_start(SRC_PRBS);
  wait_state(NRX_SEQ_DATA, 4000, data_edge);
  if (data_edge < 0) begin
    fail("no data mode after the relock");
    return;
  end
  src_mode = SRC_OFF;
  adc_mode = 0;
  wait_words(N + 4);
  check_marker_latency(seed);
endtask

// ONE LEVEL IN DATA MODE
// 2,000 words of one level after data mode: the low-density hold keeps the
// gain loop and the sub-ADC loops still, signal detect stays up and the lane
// stays in data mode.
task automatic test_seq_one_level(longint seed);
  longint      enable_edge;
  longint      data_edge;
  logic [31:0] corr_before[$];
  logic [31:0] value;
  logic [5:0]  vga_before;
  logic [3:0]  ctle_before;
  int          level = int'(limit("one_level", 2.0));
  port_reset(4);
  src_start(SRC_PRBS);
  reg_write("adc_if.CTRL", 32'h000A_AA04);  // offset and gain loops running
  seq_setup(100000, 64);
  clear_irq();
  timed_write("seq.CTRL", 32'h1, enable_edge);
  wait_state(NRX_SEQ_DATA, 4000, data_edge);
  if (data_edge < 0) begin
    fail("no data mode before the run of one level");
    return;
  end
  wait_words(200);
  clear_irq();
  src_level = level;
  src_start(SRC_LEVEL);
  wait_words(12);
  for (int j = 0; j < S; j++) begin
    reg_read($sformatf("adc_if.CORR[%0d]", j), value);
    corr_before.push_back(value);
  end
  vga_before = vga_code;
  ctle_before = ctle_code;
  repeat (2000 - 12 - 2 * S) begin
    @(posedge clk);
    if (vga_code !== vga_before || ctle_code !== ctle_before) begin
      fail($sformatf("front-end codes moved during the run of one level at edge %0d", edge_count));
      break;
    end
  end
  for (int j = 0; j < S; j++) begin
    reg_read($sformatf("adc_if.CORR[%0d]", j), value);
    if (value !== corr_before[j]) fail($sformatf("CORR[%0d] moved from %h to %h", j, corr_before[j], value));
  end
  expect_reg("seq.STATUS", 32'h0000_000F, 32'h0000_0007, "after the run of one level");
  expect_reg("lane.IRQ_STATUS", 32'h0000_1080, 32'h0000_0000, "after the run of one level");
  src_mode = SRC_OFF;
  adc_mode = 0;
endtask

// GAIN OVERSHOOT
// With the front-end model: a manual VGA code far too high clips the ADC in
// data mode; when the loop takes the code over it steps it down until the
// clipped samples of a window are within the limit, without a relock.
task automatic test_seq_agc_overshoot(longint seed);
  string       path;
  longint      enable_edge;
  longint      data_edge;
  logic [31:0] value;
  if (!$value$plusargs("wave=%s", path)) $fatal(1, "no +wave=FILE");
  wave = new(path, counts_per_lsb);
  port_reset(4);
  if ($value$plusargs("setup=%s", path)) run_setup_file(path);
  seq_setup(100000, 64);
  reg_write("agc.GAIN", 32'h0000_0440);  // target 64, clip limit 4 a window
  clear_irq();
  @(negedge clk);
  next_stream_word = 0;
  adc_mode = 2;
  software_taps_keep();
  timed_write("seq.CTRL", 32'h1, enable_edge);
  software_taps_restore(6000);
  wait_state(NRX_SEQ_DATA, 6000, data_edge);
  if (data_edge < 0) begin
    fail("no data mode before the overshoot");
    return;
  end
  clear_irq();
  reg_write("agc.CTRL", 32'h0400_3F03);  // manual code 63
  wait_words(100);
  reg_read("agc.STATUS", value);
  if (value[31:16] <= 4) fail($sformatf("code 63 clips only %0d samples a window", value[31:16]));
  reg_write("agc.CTRL", 32'h0400_3F01);  // the loop takes over from 63
  wait_words(2500);
  reg_read("agc.STATUS", value);
  if (value[31:16] > 4) fail($sformatf("still %0d clipped samples a window", value[31:16]));
  if (vga_code >= 6'd63) fail("the loop did not step the code down");
  expect_reg("seq.STATUS", 32'h0000_000F, 32'h0000_0007, "after the overshoot");
  expect_reg("lane.IRQ_STATUS", 32'h0000_1080, 32'h0000_0000, "after the overshoot");
  adc_mode = 0;
endtask

// GAIN LOOP IN DATA MODE
// With the front-end model and the gain loop running: in data mode the ADC
// gain drops by 3 dB, which takes the amplitude out of the target band
// without clipping, and the VGA code must not move. Then a burst of clipping
// (ADC gain x 4) must step the code down and never up. The line is 3 dB below
// that of the set-up throughout, so that the loop settles about 12 codes above
// the bottom of the VGA range and has room to step down. Before that, a sub-ADC
// write is refused while the sequencer runs the offset loop and accepted once
// seq.CTRL.ADC_MANUAL hands the loops back to adc_if.CTRL, whose reset
// freezes hold them.
task automatic test_seq_agc_data_mode(longint seed);
  string       path;
  longint      enable_edge;
  longint      data_edge;
  logic [31:0] value;
  logic [31:0] amplitude;
  bit          err;
  int          moves;
  int          ups;
  int          downs;
  logic [ 5:0] last;
  real         line_gain = 0.708;
  if (!$value$plusargs("wave=%s", path)) $fatal(1, "no +wave=FILE");
  wave = new(path, counts_per_lsb);
  port_reset(4);
  if ($value$plusargs("setup=%s", path)) run_setup_file(path);
  seq_setup(100000, 64);
  reg_write("agc.GAIN", 32'h0000_0440);  // target 64, clip limit 4 a window
  clear_irq();
  @(negedge clk);
  next_stream_word = 0;
  for (int s = 0; s < S; s++) adc_gain[s] = line_gain;
  adc_mode = 2;
  software_taps_keep();
  timed_write("seq.CTRL", 32'h1, enable_edge);
  software_taps_restore(6000);
  wait_state(NRX_SEQ_DATA, 6000, data_edge);
  if (data_edge < 0) begin
    fail("no data mode before the amplitude change");
    return;
  end
  // every sub-ADC loop running
  expect_reg("seq.STATUS", 32'h0700_0000, 32'h0000_0000, "sub-ADC loops in data mode");
  reg_read("adc_if.CORR[0]", value);
  apb_write(reg_addr("adc_if.CORR[0]")[11:0], value, err);
  if (!err) fail("a sub-ADC write was accepted while the sequencer runs the sub-ADC loops");
  reg_write("seq.CTRL", 32'h9);
  expect_reg("seq.STATUS", 32'h0700_000F, 32'h0700_0007, "adc_manual in data mode");
  apb_write(reg_addr("adc_if.CORR[0]")[11:0], value, err);
  if (err) fail("a sub-ADC write was refused with the loops handed back to adc_if.CTRL");
  reg_write("seq.CTRL", 32'h1);
  wait_words(200);

  // 3 dB weaker, no clipping: 30 windows of 16 words
  for (int s = 0; s < S; s++) adc_gain[s] = 0.708 * line_gain;
  moves = 0;
  last = vga_code;
  repeat (480) begin
    @(posedge clk);
    if (vga_code !== last) moves++;
    last = vga_code;
  end
  reg_read("agc.STATUS", value);
  reg_read("agc.AMPLITUDE", amplitude);
  $display("3 dB weaker in data mode: VGA code %0d, %0d moves, amplitude %0.2f, %0d clipped samples a window",
           vga_code, moves, real'(amplitude[15:0]) / 256.0, value[31:16]);
  if (moves != 0) fail($sformatf("the VGA code moved %0d times without clipping in data mode", moves));
  if (real'(amplitude[15:0]) / 256.0 > 62.0) begin
    fail("the weaker line left the amplitude within the target band, so the case tests nothing");
  end

  // clipping burst: 10 windows
  for (int s = 0; s < S; s++) adc_gain[s] = 4.0 * line_gain;
  ups = 0;
  downs = 0;
  last = vga_code;
  repeat (160) begin
    @(posedge clk);
    if (vga_code > last) ups++;
    if (vga_code < last) downs++;
    last = vga_code;
  end
  $display("clipping burst in data mode: VGA code %0d, %0d steps down, %0d up", vga_code, downs, ups);
  if (downs == 0) fail("the clipping burst did not step the VGA code down");
  if (ups != 0) fail("the VGA code stepped up in data mode");
  for (int s = 0; s < S; s++) adc_gain[s] = line_gain;
  wait_words(64);
  expect_reg("seq.STATUS", 32'h0000_000F, 32'h0000_0007, "after the clipping burst");
  adc_mode = 0;
endtask

// UNATTENDED ACQUISITION
// The line model of the clock-recovery tests (waveform, ppm offset) with the
// designed taps and levels of the set-up file; the code is first moved to a
// start phase of +start_phase/16 UI from the eye centre, then the sequencer is
// enabled and must reach data mode within the acquisition limit, with no
// further write. The clock recovery has acquired when PHASE ends, which must
// come within lock_budget words of the enable. Returns the edge of the enable
// and of the first read of DATA, or -1.
task automatic seq_acquire_start(output longint enable_edge, output longint data_edge);
  longint      budget;
  longint      acq_limit;
  longint      acquired;
  logic [31:0] value;
  real         target;
  real         offset;
  int          delta;
  int          phase16 = 0;
  cdr_start(longint'(limit("cycle_budget", 60000.0)));
  budget = longint'(limit("lock_budget", 20000.0));
  acq_limit = longint'(limit("acq_limit", 20000.0));
  void'($value$plusargs("start_phase=%d", phase16));
  target = real'(phase16) / 16.0;
  offset = cdr_offset_now();
  delta  = int'($floor((target - offset) * 64.0 + 0.5));
  if (delta > 31) delta -= 64;
  if (delta < -32) delta += 64;
  reg_write("cdr.CTRL", cdr_ctrl(1'b1, 1'b1, 1'b0, 1'b0, 6'(int'(interp_code) + delta)));
  repeat (2 * D + 24) @(posedge clk);
  // detect at a mean of 8 LSB and loss below 4, unless the case gives the levels
  value = '0;
  value[7:0] = 8'(int'(limit("detect_level", 8.0)));
  value[15:8] = 8'(int'(limit("loss_level", 4.0)));
  reg_write("agc.DETECT", value);
  reg_write("agc.TIME", 32'h0800_0040);
  // signal detect and the search wait as long as the acquisition limit allows;
  // the other steps keep their reset timeouts
  reg_write("seq.TIMEOUT[0]", 32'h0);
  reg_write("seq.TIMEOUT[3]", 32'h0);
  reg_write("seq.ACQ_LIMIT", 32'(acq_limit));
  reg_write("lane.IRQ_ENABLE", 32'h1FFF);
  freeze_by_software();
  clear_irq();
  seq_seen_clear();
  seq_log = 1'b1;
  software_taps_keep();
  timed_write("seq.CTRL", 32'h1, enable_edge);
  software_taps_restore(acq_limit);
  wait_state(NRX_SEQ_DATA, acq_limit + 200, data_edge);
  seq_log = 1'b0;
  // the first read of a state after PHASE (a step of one edge can fall
  // between two reads)
  acquired = -1;
  for (int state = NRX_SEQ_DATA; state >= NRX_SEQ_ADAPT; state--) begin
    if (seq_first_seen[state] >= 0) acquired = seq_first_seen[state] - enable_edge;
  end
  if (acquired < 0) begin
    reg_read("seq.STATUS", value);
    fail($sformatf("the clock recovery did not acquire (PHASE never ended, seq.STATUS %h)", value));
  end else begin
    $display("start phase %0d/16 UI, %0.0f ppm: clock recovery acquired (PHASE ended) after %0d words",
             phase16, cdr_ppm, acquired);
    if (acquired > budget) begin
      fail($sformatf("clock recovery acquired after %0d words, above %0d", acquired, budget));
    end
  end
  $display("PHASE read from edge %0d to %0d (%0d words), ADAPT first read at edge %0d",
           seq_first_seen[NRX_SEQ_PHASE], seq_last_seen[NRX_SEQ_PHASE],
           seq_last_seen[NRX_SEQ_PHASE] - seq_first_seen[NRX_SEQ_PHASE],
           seq_first_seen[NRX_SEQ_ADAPT]);
  seq_check_grid_point();
  if (data_edge < 0) begin
    reg_read("seq.STATUS", value);
    fail($sformatf("no data mode within the acquisition limit of %0d words (seq.STATUS %h)",
                   acq_limit, value));
    return;
  end
  $display("start phase %0d/16 UI, %0.0f ppm: data mode after %0d words", phase16, cdr_ppm,
           data_edge - enable_edge);
  expect_reg("cdr.EFFECTIVE", 32'h0000_001F, 32'h0000_0008, "data mode");
endtask

// The grid point that FREQ last handed to PHASE, from cdr.FREQ read on
// entering PHASE, against the grid point nearest the line's offset. The integral path
// has moved the frequency by a few LSB at most by then, far below a grid step.
task automatic seq_check_grid_point();
  logic [31:0] value;
  int          step;
  real         line;
  int          nearest;
  int          chosen;
  reg_read("cdr.SEARCH", value);
  step = int'(value[15:0]);
  if (seq_first_seen[NRX_SEQ_PHASE] < 0 || step == 0) return;
  line = real'($signed(cdr_freq_value(cdr_ppm)[23:0]));
  nearest = int'($floor(line / real'(step) + 0.5));
  chosen = int'($floor(real'($signed(seq_freq_at_phase[23:0])) / real'(step) + 0.5));
  $display("search handed PHASE grid point %0d (%0.1f ppm), nearest to the line %0d (%0.1f ppm)",
           chosen, cdr_freq_ppm(seq_freq_at_phase), nearest, cdr_ppm);
  if (limit("grid_check", 0.0) != 0.0 && chosen != nearest) begin
    fail($sformatf("the search chose grid point %0d, the line's offset is nearest to %0d", chosen,
                   nearest));
  end
endtask

// Symbol errors of the PCS words against the line over the given words, and
// the latency from the first 64 PCS words. Fails above the case's lock_ser,
// which with slips_apart applies to the errors more than cdr_window slots from
// the slip of a code wrap only. The equalizer and the decision path take the
// repeated or missing symbol of a slip as an ordinary neighbour, so errors
// next to a slip are expected (architecture notes, clock recovery and slips).
task automatic seq_line_check(longint words, string what, bit slips_apart = 1'b0);
  logic [31:0] value;
  int          lag;
  real         share;
  longint      counted;
  cdr_clear_counts();
  cdr_lag_clear();
  cdr_lag_on = 1'b1;
  wait_words(words);
  reg_read("cdr.FREQ", value);
  $display("%s: %0d symbol errors (%0d within %0d slots of a slip) in %0d symbols, SER %0.2e, %0d slips, frequency %0.1f ppm",
           what, cdr_symbol_errors, cdr_window_errors, cdr_window, cdr_symbols,
           real'(cdr_symbol_errors) / real'(cdr_symbols > 0 ? cdr_symbols : 1), cdr_slips_seen,
           cdr_freq_ppm(value));
  cdr_lag_best(lag, share);
  $display("%s: latency from the line %0d edges (N = %0d), %0.4f of the slots of %0d PCS words match at it",
           what, lag, N, share, cdr_lag_words);
  if (lag != N) fail($sformatf("%s: latency %0d edges from the line, expected N = %0d", what, lag, N));
  counted = slips_apart ? cdr_symbol_errors - cdr_window_errors : cdr_symbol_errors;
  if (cdr_symbols == 0) fail($sformatf("%s: no PCS symbol in data mode", what));
  else if (real'(counted) > limit("lock_ser", 1.0e-3) * real'(cdr_symbols)) begin
    fail($sformatf("%s: symbol error rate %e%s", what, real'(counted) / real'(cdr_symbols),
                   slips_apart ? " away from slips" : ""));
  end
endtask

task automatic test_seq_acquire(longint seed);
  longint enable_edge;
  longint data_edge;
  seq_acquire_start(enable_edge, data_edge);
  if (data_edge < 0) return;
  seq_line_check(longint'(limit("hold_words", 1000.0)), "after data mode");
  expect_reg("seq.STATUS", 32'h0000_000F, 32'h0000_0007, "held data mode");
  expect_reg("lane.IRQ_STATUS", 32'h0000_10A0, 32'h0, "held data mode");
  cdr_monitor_on = 1'b0;
  adc_mode = 0;
endtask

// GAIN LOOP ON A LOSSY CHANNEL
// The unattended start-up with the gain loop running at its reset target, clip
// limit and window from code 0. The line amplitude is set by the code at which
// a window would clip a given number of samples, and the case's taps are
// designed at the code where the model's gain loop settles on its target. The
// case loads them with the levels at the design spacing, because the gain group
// keeps the outer span it is released with and the loop gains and the failure
// bound are set for that spacing. The gain step must end within one code of
// that settled code, since a window's mean can clear the lower band edge one
// code early or late. The software freezes of the acquisition are released in
// data mode, so every group then runs as the sequencer runs it there, and the
// checks start settle_words later, once the groups have moved from the designed
// taps to the chosen preset's phase tie.
//
// In data mode the VGA steps only down, on the clip alarm or on a window above
// the amplitude band. Over vga_windows windows the code must never step up,
// and must not move while the ADC words of the watch and of the window before
// it hold no more clipped samples than one alarm and a mean magnitude within
// the target. Then a manual code overshoot_codes above it clips the ADC and the
// loop takes over from there. The loop needs two windows a code, so after
// recover_words the clipped samples must average within the limit over 8
// windows, the code must be within the band's two codes above the settled
// code and not below it by more than one, and the lane must still be in data
// mode with no relock and decide its symbols within lock_ser.
task automatic test_seq_agc_settle(longint seed);
  longint      enable_edge;
  longint      data_edge;
  logic [31:0] value;
  logic [31:0] ctrl;
  int          window;
  int          windows;
  int          expected_code;
  int          settled_code;
  int          low_code;
  int          high_code;
  int          steps;
  int          overshoot;
  int          target;
  int          clip_limit;
  int          clips;
  int          watch_clips;
  longint      watch_magnitude;
  longint      watch_samples;
  real         watch_mean;
  int          sample;
  longint      lead;
  logic [ 5:0] last;
  seq_acquire_start(enable_edge, data_edge);
  if (data_edge < 0) return;
  reg_read("adapt.CTRL", value);
  value[NRX_GROUPS-1:0] = '0;
  reg_write("adapt.CTRL", value);
  wait_words(longint'(limit("settle_words", 6000.0)));
  reg_read("agc.CTRL", ctrl);
  window = int'(ctrl[27:24]);
  reg_read("agc.GAIN", value);
  target = int'(value[7:0]);
  clip_limit = int'(value[15:8]);
  windows = int'(limit("vga_windows", 16.0));

  // gain step against the model
  expected_code = int'(limit("agc_settled_code", -1.0));
  $display("gain step ended at VGA code %0d, the model's gain loop settles at code %0d",
           seq_gain_end_code, expected_code);
  if (expected_code < 0) begin
    fail("the case gives no settled code of the model's gain loop");
  end else if (seq_gain_end_code < 0) begin
    fail("no state after the gain step was read");
  end else if (seq_gain_end_code < expected_code - 1 || seq_gain_end_code > expected_code + 1) begin
    fail($sformatf("gain step ended at code %0d, model settles at %0d", seq_gain_end_code,
                   expected_code));
  end

  // Clipped samples and magnitudes on the ADC port from a window and the
  // pipeline before the watch on, and the VGA code over the watch, edge by edge
  watch_clips = 0;
  watch_magnitude = 0;
  watch_samples = 0;
  lead = (1 << window) + 16;
  clear_irq();
  for (longint e = 0; e < lead + (longint'(windows) << window); e++) begin
    @(posedge clk);
    if (adc_valid) begin
      for (int k = 0; k < P; k++) begin
        if (adc_data[k] == 8'h80 || adc_data[k] == 8'h7f) watch_clips++;
        sample = int'($signed(adc_data[k]));
        watch_magnitude += longint'(sample < 0 ? -sample : sample);
        watch_samples++;
      end
    end
    if (e < lead) continue;
    if (e == lead) begin
      settled_code = int'(vga_code);
      low_code = settled_code;
      high_code = settled_code;
      steps = 0;
      last = vga_code;
      continue;
    end
    if (vga_code !== last) steps++;
    last = vga_code;
    if (int'(vga_code) < low_code) low_code = int'(vga_code);
    if (int'(vga_code) > high_code) high_code = int'(vga_code);
  end
  watch_mean = real'(watch_magnitude) / real'(watch_samples > 0 ? watch_samples : 1);
  reg_read("agc.STATUS", value);
  $display("VGA code %0d at the start of the watch, %0d to %0d over %0d windows, %0d steps, %0d clipped samples and a mean magnitude of %0.2f on the ADC port, last window %0d clipped samples, clip hold %0d",
           settled_code, low_code, high_code, windows, steps, watch_clips, watch_mean,
           value[31:16], value[2]);
  // A code settled from below sits under the target, so a mean above it means
  // the line changed and the watch cannot tell a band step from a wrong move.
  if (watch_mean > real'(target)) begin
    fail($sformatf("mean magnitude %0.2f over the watch is above the target of %0d", watch_mean,
                   target));
  end else if (watch_clips <= 4 * clip_limit && steps != 0) begin
    fail($sformatf("VGA code moved %0d times in data mode (%0d to %0d from %0d) with %0d clipped samples, no more than the clip alarm's %0d, and a mean magnitude within the target",
                   steps, low_code, high_code, settled_code, watch_clips, 4 * clip_limit));
  end
  if (high_code > settled_code) begin
    fail($sformatf("VGA code stepped up from %0d to %0d in data mode", settled_code, high_code));
  end
  seq_line_check(1000, "gain loop settled");

  // overshoot, then the loop takes the code over
  overshoot = settled_code + int'(limit("overshoot_codes", 8.0));
  if (overshoot > 63) overshoot = 63;
  ctrl[1] = 1'b1;
  ctrl[13:8] = 6'(overshoot);
  reg_write("agc.CTRL", ctrl);
  wait_words(4 << window);
  reg_read("agc.STATUS", value);
  $display("manual code %0d: %0d clipped samples in a window", overshoot, value[31:16]);
  if (int'(value[31:16]) <= clip_limit) begin
    fail($sformatf("code %0d clips only %0d samples a window", overshoot, value[31:16]));
  end
  ctrl[1] = 1'b0;
  reg_write("agc.CTRL", ctrl);
  wait_words(longint'(limit("recover_words", 3000.0)));

  // The band is 1/16 of the target wide, a little over two VGA steps, so from
  // above the loop stops up to two codes higher than it settles from below.
  low_code = int'(vga_code);
  high_code = int'(vga_code);
  clips = 0;
  for (int w = 0; w < 8; w++) begin
    repeat ((1 << window) - 2) begin
      @(posedge clk);
      if (int'(vga_code) < low_code) low_code = int'(vga_code);
      if (int'(vga_code) > high_code) high_code = int'(vga_code);
    end
    reg_read("agc.STATUS", value);
    clips += int'(value[31:16]);
  end
  $display("after the overshoot: VGA code %0d to %0d over 8 windows, %0.1f clipped samples a window on average, clip hold %0d",
           low_code, high_code, real'(clips) / 8.0, value[2]);
  if (clips > 8 * clip_limit) begin
    fail($sformatf("%0.1f clipped samples a window after the overshoot", real'(clips) / 8.0));
  end
  if (low_code < settled_code - 1 || high_code > settled_code + 2) begin
    fail($sformatf("VGA code %0d to %0d after the overshoot from %0d, settled code %0d", low_code,
                   high_code, overshoot, settled_code));
  end
  expect_reg("seq.STATUS", 32'h0000_000F, 32'h0000_0007, "after the overshoot");
  expect_reg("lane.IRQ_STATUS", 32'h0000_10A0, 32'h0, "after the overshoot");
  seq_line_check(1000, "after the overshoot");
  cdr_monitor_on = 1'b0;
  adc_mode = 0;
endtask

// ENABLE ONLY
// A cold, unattended start-up: from reset the only write is seq.CTRL = 1.
// Every other field, the banks, the levels and the target keep their reset
// values, and the test only reads. On a line (+wave) the port reset is
// released when slot 0 of the word on the ADC port sits start_phase/16 UI
// from its eye centre at the reset code, and the enable follows at once. The
// ppm offset moves the line by a few hundredths of a UI a word, so no
// register write is needed to place the phase. In data mode the PCS words are
// checked against the line for their latency and symbol errors. On the direct
// word source the marker latency is checked after data mode instead.

// Taps, levels, target and status at the end of a start-up
task automatic seq_report_lane(string what);
  logic [31:0] value;
  string       text;
  int          field;
  text = "";
  for (int unsigned t = 0; t < CFG.taps; t++) begin
    read_signed($sformatf("ffe.ACTIVE[%0d]", t), 10, field);
    text = {text, $sformatf(" %0d", field)};
  end
  $display("%s: taps%s", what, text);
  text = "";
  for (int m = 0; m < 4; m++) begin
    read_signed($sformatf("levels.LEVEL[%0d]", m), 8, field);
    text = {text, $sformatf(" %0d", field)};
  end
  read_signed("levels.TARGET", 9, field);
  $display("%s: levels%s, target %0d", what, text, field);
  reg_read("seq.STATUS", value);
  $display("%s: seq.STATUS %h (state %0d, fail state %0d, fail cause %0d)", what, value,
           value[3:0], value[15:12], value[9:8]);
  reg_read("seq.ACQ_TIMER", value);
  $display("%s: seq.ACQ_TIMER %0d", what, value);
  reg_read("adapt.STATUS", value);
  $display("%s: adapt.STATUS %h", what, value);
  reg_read("cdr.STATUS", value);
  $display("%s: cdr.STATUS %h", what, value);
  reg_read("cdr.EFFECTIVE", value);
  $display("%s: cdr.EFFECTIVE %h", what, value);
  reg_read("cdr.EFFECTIVE_TRIM", value);
  $display("%s: cdr.EFFECTIVE_TRIM %0d", what, value[3:0]);
  reg_read("cdr.FREQ", value);
  $display("%s: cdr.FREQ %0.1f ppm", what, cdr_freq_ppm(value));
  reg_read("agc.STATUS", value);
  $display("%s: agc.STATUS %h, VGA code %0d, CTLE code %0d", what, value, vga_code, ctle_code);
endtask

// Polls seq.STATUS until data mode or failure, or until the edge stop;
// returns the edge of the first read of the final state, or -1
task automatic seq_wait_outcome(longint stop, output longint data_edge, output longint fail_edge);
  logic [31:0] value;
  bit          err;
  longint      done;
  data_edge = -1;
  fail_edge = -1;
  while (edge_count < stop) begin
    apb_transfer(1'b0, reg_addr("seq.STATUS")[11:0], 32'h0, 4'h0, value, err, done);
    if (err) continue;
    if (int'(value[3:0]) != seq_prev_state) begin
      $display("edge %0d: seq.STATUS.STATE reads %0d", done, value[3:0]);
      if (value[3:0] == NRX_SEQ_PHASE) begin
        reg_read("cdr.FREQ", seq_freq_at_phase);
        $display("edge %0d: PHASE entered at %0.1f ppm (line %0.1f ppm)", edge_count,
                 cdr_freq_ppm(seq_freq_at_phase), cdr_ppm);
      end
    end
    seq_prev_state = int'(value[3:0]);
    if (value[3:0] <= NRX_SEQ_FAIL) begin
      if (seq_first_seen[value[3:0]] < 0) seq_first_seen[value[3:0]] = done;
      seq_last_seen[value[3:0]] = done;
    end
    if (value[3:0] == NRX_SEQ_DATA) begin
      data_edge = done;
      return;
    end
    if (value[3:0] == NRX_SEQ_FAIL) begin
      fail_edge = done;
      return;
    end
  end
endtask

// Returns at the edge before the one whose word has slot 0 nearest
// start_phase/16 UI from its eye centre at the code in use
task automatic seq_wait_start_phase(int phase16);
  real    target = real'(phase16) / 16.0;
  real    drift = cdr_ppm * 1.0e-6 * real'(P);  // UI a word
  real    half = 0.5 * (drift < 0.0 ? -drift : drift);
  real    error;
  longint stop = edge_count + 400;
  // a line without drift is moved to the start phase instead
  if (drift == 0.0) begin
    @(negedge clk);
    #1;
    error = cdr_line(cdr_instant(next_stream_word, 0, code_history[0])) - target;
    error = error - $floor(error + 0.5);
    line_step(next_stream_word, line_step_at(next_stream_word) - error);
    @(posedge clk);
    return;
  end
  // a slow drift (small P) needs up to one UI of it, and a second one covers a
  // miss at the edges of the window
  if (2.0 * half * 400.0 < 1.0) stop = edge_count + longint'(1.0 / half) + 2;
  forever begin
    @(posedge clk);
    error = cdr_offset_now() + drift - target;
    error = error - $floor(error + 0.5);
    if (error <= half && error > -half) return;
    if (edge_count >= stop) begin
      fail($sformatf("the line never came within half a word's drift of %0d/16 UI", phase16));
      return;
    end
  end
endtask

// Sub-ADC offset, gain and skew of the front end, drawn within the case's
// spans, and the front end's response to the skew codes
task automatic adc_mismatch_draw(longint seed);
  nrx_draw draw = new(seed * 104729 + 17);
  for (int s = 0; s < S; s++) begin
    adc_offset_lsb[s] = draw.uniform(limit("adc_offset_lsb", 0.0));
    adc_gain[s] = 1.0 + draw.uniform(limit("adc_gain_span", 0.0));
    adc_skew_ui[s] = draw.uniform(limit("adc_skew_ui", 0.0));
  end
  skew_code_ui = limit("skew_code_ui", 0.0);
endtask

// The corrections against the drawn mismatch. The offset of sub-ADC j must be
// 4 x its offset in quarter LSB and its gain times the front-end gain within
// adc_gain_tol of the mean over the sub-ADCs. The spread of the sampling
// instants after the skew codes must be below the drawn spread, and within
// adc_skew_tol of sub-ADC 0's if the case gives it.
task automatic adc_mismatch_check(string what);
  logic [31:0] value;
  int          offset;
  int          code;
  real         product[S];
  real         instant[S];
  real         mean;
  real         worst_offset;
  real         worst_gain;
  real         worst_skew;
  real         drawn_skew;
  real         error;
  logic [ 9:0] gain;
  drawn_skew = 0.0;
  worst_offset = 0.0;
  worst_gain = 0.0;
  worst_skew = 0.0;
  mean = 0.0;
  for (int j = 0; j < S; j++) begin
    reg_read($sformatf("adc_if.CORR[%0d]", j), value);
    offset = sext(value[7:0], 8);
    gain = value[25:16];
    product[j] = real'(gain) / 512.0 * adc_gain[j];
    mean += product[j] / real'(S);
    error = real'(offset) - 4.0 * adc_offset_lsb[j];
    if (error < 0.0) error = -error;
    if (error > worst_offset) worst_offset = error;
    reg_read($sformatf("adc_if.SKEW[%0d]", j / 4), value);
    code = sext(32'(value[8*(j%4)+:6]), 6);
    instant[j] = adc_skew_ui[j] - real'(code) * skew_code_ui;
    $display("%s: sub-ADC %0d offset %0d (front end %0.2f LSB), gain %0d (front end %0.4f), skew code %0d (front end %0.4f UI)",
             what, j, offset, adc_offset_lsb[j], gain, adc_gain[j], code, adc_skew_ui[j]);
  end
  for (int j = 0; j < S; j++) begin
    error = product[j] / mean - 1.0;
    if (error < 0.0) error = -error;
    if (error > worst_gain) worst_gain = error;
    error = instant[j] - instant[0];
    if (error < 0.0) error = -error;
    if (error > worst_skew) worst_skew = error;
    error = adc_skew_ui[j] - adc_skew_ui[0];
    if (error < 0.0) error = -error;
    if (error > drawn_skew) drawn_skew = error;
  end
  $display("%s: worst offset error %0.2f quarter LSB, gain error %0.4f, skew error %0.4f UI (drawn %0.4f UI)",
           what, worst_offset, worst_gain, worst_skew, drawn_skew);
  if (worst_offset > limit("adc_offset_tol", 4.0)) begin
    fail($sformatf("%s: sub-ADC offset %0.2f quarter LSB from the front end's", what, worst_offset));
  end
  if (worst_gain > limit("adc_gain_tol", 0.01)) begin
    fail($sformatf("%s: sub-ADC gain %0.4f from the mean", what, worst_gain));
  end
  if (skew_code_ui > 0.0 && worst_skew >= drawn_skew) begin
    fail($sformatf("%s: the skew codes left a spread of %0.4f UI, drawn %0.4f UI", what, worst_skew,
                   drawn_skew));
  end
  if (skew_code_ui > 0.0 && worst_skew > limit("adc_skew_tol", 1.0)) begin
    fail($sformatf("%s: sub-ADC sampling instant %0.4f UI from sub-ADC 0's", what, worst_skew));
  end
endtask

// Loads the line with the front end's mismatch and releases the port reset
// with slot 0 start_phase/16 UI from its eye centre at the reset code
task automatic seq_release_on_line(longint seed, longint extra_cycles);
  longint reset_edge;
  real    offset;
  int     phase16 = 0;
  cdr_load(extra_cycles);
  adc_mismatch_draw(seed);
  void'($value$plusargs("start_phase=%d", phase16));
  port_reset_assert();
  repeat (4) @(posedge clk);
  cdr_rewind();
  repeat (HISTORY + 2) @(posedge clk);
  // A line without drift keeps the phase it was written with, so there is
  // no start phase to wait for.
  if (cdr_ppm != 0.0) seq_wait_start_phase(phase16);
  port_reset_release(reset_edge);
  offset = cdr_offset_now();
  $display("port reset released at edge %0d on stream word %0d: slot 0 %0.4f UI from its eye centre (start phase %0d/16 UI, %0.0f ppm)",
           port_release_edge, current_word, offset, phase16, cdr_ppm);
  offset = offset - real'(phase16) / 16.0;
  offset = offset - $floor(offset + 0.5);
  if (cdr_ppm != 0.0 && (offset > 1.0 / 32.0 || offset < -1.0 / 32.0)) begin
    fail($sformatf("start phase %0.4f UI away from %0d/16 UI", offset, phase16));
  end
endtask

task automatic test_seq_enable_only(longint seed);
  longint enable_edge;
  longint data_edge;
  longint fail_edge;
  longint stop;
  int     phase16 = 0;
  bit     line = $test$plusargs("wave=");

  void'($value$plusargs("start_phase=%d", phase16));
  if (line) begin
    seq_release_on_line(seed, 4000);
  end else begin
    src_state = 31'(seed * 7919 + 1);
    port_reset(4);
    src_start(SRC_PRBS);
    max_cycles = longint'(limit("cycle_budget", 210000.0));
  end
  seq_seen_clear();
  timed_write("seq.CTRL", 32'h1, enable_edge);
  if (line) begin
    $display("enable at edge %0d, stream word %0d", enable_edge, current_word);
    // stop where the line still has the words of the data-mode check
    stop = cdr_words - longint'(limit("hold_words", 2000.0)) - 64;
  end else begin
    stop = max_cycles - 200;
  end
  seq_wait_outcome(stop, data_edge, fail_edge);

  if (data_edge < 0) begin
    seq_report_lane("no data mode");
    if (fail_edge >= 0) begin
      fail($sformatf("the lane failed, read at edge %0d, %0d words after the enable", fail_edge,
                     fail_edge - enable_edge));
    end else begin
      fail($sformatf("no data mode and no failure within %0d words of the enable", stop - enable_edge));
    end
    if (!line) manual_data_tail();
    cdr_monitor_on = 1'b0;
    adc_mode = 0;
    return;
  end
  $display("data mode after %0d words (start phase %0d/16 UI)", data_edge - enable_edge, phase16);
  for (int s = 1; s < 9; s++) begin
    $display("state %0d read from edge %0d to %0d", s, seq_first_seen[s], seq_last_seen[s]);
  end
  if (line) begin
    seq_check_grid_point();
    seq_line_check(longint'(limit("hold_words", 2000.0)), "after data mode", 1'b1);
    expect_reg("seq.STATUS", 32'h0000_000F, 32'h0000_0007, "held data mode");
    seq_report_lane("data mode");
    if (limit_value.exists("adc_offset_lsb")) adc_mismatch_check("data mode");
    cdr_monitor_on = 1'b0;
    adc_mode = 0;
  end else begin
    wait_words(2 * N);
    if (pcs_valid !== 1'b1) fail("PCS valid is low in data mode");
    expect_reg("seq.STATUS", 32'h0000_000F, 32'h0000_0007, "held data mode");
    seq_report_lane("data mode");
    src_mode = SRC_OFF;
    adc_mode = 0;
    wait_words(N + 4);
    check_marker_latency(seed);
  end
endtask

// FORCED PRESET
// With PRESET_FORCE set the preset step loads the chosen preset at the edge
// into FREQ and scans nothing. Each preset in turn: both banks must then hold
// its taps and the target its value, from the preset package, and the status
// must show it. The main cursor is the preset's scale over twice the mean
// magnitude in half LSB. The gain loop's amplitude, read after the load, moves
// by up to a tenth between windows of the direct word source at P = 8, so
// the main cursor is checked here to be the table's or within 12% of the
// scaled value, and exactly by the trace.
// Every group is frozen by software, so nothing moves the taps after the
// load, and a restart starts the next preset.
task automatic test_seq_preset_force(longint seed);
  longint      enable_edge;
  longint      freq_edge;
  logic [31:0] value;
  int          field;
  int          expected;
  int          main_field;
  real         main;
  src_state = 31'(seed * 7919 + 1);
  port_reset(4);
  src_start(SRC_PRBS);
  seq_setup(100000, 64);
  for (int p = NRX_PRESETS - 1; p >= 0; p--) begin
    if (p == NRX_PRESETS - 1) begin
      timed_write("seq.CTRL", 32'h11 | 32'(p) << 8, enable_edge);
    end else begin
      reg_write("seq.CTRL", 32'h11 | 32'(p) << 8);
      reg_write("seq.RESTART", 32'h1);
    end
    wait_state(NRX_SEQ_FREQ, 2000, freq_edge);
    if (freq_edge < 0) begin
      fail($sformatf("preset %0d: FREQ never reached", p));
      return;
    end
    reg_read("agc.AMPLITUDE", value);
    main = (value[15:0] < 16'd2048) ? 0.0 :
        real'(nrx_preset_pkg::nrx_preset_scale(CFG, p)) * 128.0 / real'(value[15:0]);
    if (main > 511.0) main = 511.0;
    for (int unsigned t = 0; t < CFG.taps; t++) begin
      expected = int'(nrx_preset_pkg::nrx_preset_tap(CFG, p, t));
      read_signed($sformatf("ffe.ACTIVE[%0d]", t), 10, field);
      if (t == CFG.pre_taps) begin
        // the table's within the band, else the scaled value
        if (field != expected && (real'(field) < main * 0.88 - 1.0 || real'(field) > main * 1.12 + 1.0))
        begin
          fail($sformatf("preset %0d: main cursor %0d, neither the table's %0d nor near %0.1f at %0.2f LSB",
                         p, field, expected, main, real'(value[15:0]) / 256.0));
        end
        expected   = field;
        main_field = field;
      end else if (field != expected) begin
        fail($sformatf("preset %0d: active tap %0d is %0d, the preset's %0d", p, t, field,
                       expected));
      end
      read_signed($sformatf("ffe.SHADOW[%0d]", t), 10, field);
      if (field != expected) begin
        fail($sformatf("preset %0d: shadow tap %0d is %0d", p, t, field));
      end
    end
    read_signed("levels.TARGET", 9, field);
    if (field != int'(nrx_preset_pkg::nrx_preset_target(CFG, p))) begin
      fail($sformatf("preset %0d: target %0d, the preset's %0d", p, field,
                     nrx_preset_pkg::nrx_preset_target(CFG, p)));
    end
    expect_reg("seq.STATUS", 32'h3000_0000, 32'(p) << 28, $sformatf("preset %0d forced", p));
    $display("preset %0d loaded with main cursor %0d at amplitude %0.2f, FREQ read at edge %0d", p,
             main_field, real'(value[15:0]) / 256.0, freq_edge);
  end
  manual_data_tail();
endtask

task automatic run_seq_test(string test, longint seed);
  case (test)
    "seq_startup": test_seq_startup(seed);
    "seq_phase_retry": test_seq_phase_retry(seed);
    "seq_late_transmitter": test_seq_late_transmitter(seed);
    "seq_intermittent": test_seq_intermittent(seed);
    "seq_expiry_at_loss": test_seq_expiry_at_loss(seed);
    "seq_swap_at_relock": test_seq_swap_at_relock(seed);
    "seq_one_level": test_seq_one_level(seed);
    "seq_agc_overshoot": test_seq_agc_overshoot(seed);
    "seq_agc_data_mode": test_seq_agc_data_mode(seed);
    "seq_acquire": test_seq_acquire(seed);
    "seq_agc_settle": test_seq_agc_settle(seed);
    "seq_enable_only": test_seq_enable_only(seed);
    "seq_preset_force": test_seq_preset_force(seed);
    default: run_mon_test(test, seed);
  endcase
endtask
