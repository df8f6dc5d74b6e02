// Register writes under traffic, included in nrx_tb.

// REGISTERS UNDER TRAFFIC
// A link runs from the waveform while APB changes the FFE banks, the levels and
// the target. The trace check compares every word with the model. Beside it,
// every PCS word is decoded here against the transmitted symbols under the
// symbol map of the setting that the register timing gives for that word, so a
// setting that switches one word early or late fails without the model.
typedef enum int {
  DYN_MAP_NONE   = -1,  // no clean map, the word is not decoded
  DYN_MAP_PLAIN  = 0,   // symbol s decides s
  DYN_MAP_MIRROR = 1,   // negated bank: s decides 3-s
  DYN_MAP_SHIFT  = 2    // levels moved up one place: s decides max(s-1, 0)
} dyn_map_e;

typedef struct {
  longint   first_edge;  // ADC edge of the first word with this map
  dyn_map_e map;
} dyn_change_t;

dyn_change_t dyn_changes[$];
int dyn_bank_ref[NRX_MAX_TAPS];  // active bank after set-up
int dyn_shadow[NRX_MAX_TAPS];
int dyn_active[NRX_MAX_TAPS];
int dyn_level_ref[NRX_LEVELS];
int dyn_level[NRX_LEVELS];
int dyn_target_ref;
int dyn_target;
bit dyn_actions_done;
longint dyn_words_decoded[3];
longint dyn_words_skipped;

function automatic int dyn_sext(logic [31:0] value, int width);
  return int'(value << (32 - width)) >>> (32 - width);
endfunction

function automatic logic [11:0] dyn_addr(string name);
  int index = find_reg(regs, name);
  if (index < 0) $fatal(1, "no register %s in the map", name);
  return regs[index].addr;
endfunction

function automatic logic [11:0] dyn_shadow_addr(int tap);
  return dyn_addr("ffe.SHADOW[0]") + 12'(4 * tap);
endfunction

function automatic logic [1:0] dyn_decide(dyn_map_e map, logic [1:0] sent);
  case (map)
    DYN_MAP_MIRROR: return 2'd3 - sent;
    DYN_MAP_SHIFT: return (sent == 2'd0) ? 2'd0 : sent - 2'd1;
    default: return sent;
  endcase
endfunction

function automatic int dyn_shift_level(int i);
  int top;
  if (i < NRX_LEVELS - 1) return dyn_level_ref[i+1];
  top = 2 * dyn_level_ref[3] - dyn_level_ref[2];
  return top > 127 ? 127 : top;
endfunction

// Map of the current registers. With main_only, taps other than the main
// cursor may hold small values that move no decision.
function automatic dyn_map_e dyn_current_map(bit main_only);
  bit bank_plain = 1'b1;
  bit bank_mirror = 1'b1;
  bit levels_plain = 1'b1;
  bit levels_shift = 1'b1;
  for (int t = 0; t < int'(CFG.taps); t++) begin
    if (main_only && t != int'(CFG.pre_taps)) begin
      if (dyn_active[t] > 2 || dyn_active[t] < -2) return DYN_MAP_NONE;
    end else begin
      if (dyn_active[t] != dyn_bank_ref[t]) bank_plain = 1'b0;
      if (dyn_active[t] != -dyn_bank_ref[t]) bank_mirror = 1'b0;
    end
  end
  for (int i = 0; i < NRX_LEVELS; i++) begin
    if (dyn_level[i] != dyn_level_ref[i]) levels_plain = 1'b0;
    if (dyn_level[i] != dyn_shift_level(i)) levels_shift = 1'b0;
  end
  if (dyn_target != dyn_target_ref) return DYN_MAP_NONE;
  if (bank_plain && levels_plain) return DYN_MAP_PLAIN;
  if (bank_mirror && levels_plain) return DYN_MAP_MIRROR;
  if (bank_plain && levels_shift) return DYN_MAP_SHIFT;
  return DYN_MAP_NONE;
endfunction

// A register write that completes at edge W changes the state behind it at
// W+1, which is edge 3 (FFE) or edge 5 (level tables) of the word registered at
// the ADC at W-1.
function automatic void dyn_note_change(longint done_edge, bit main_only);
  dyn_change_t change;
  change.first_edge = done_edge - 1;
  change.map = dyn_current_map(main_only);
  dyn_changes.push_back(change);
endfunction

function automatic dyn_map_e dyn_map_at(longint adc_edge);
  dyn_map_e map = DYN_MAP_PLAIN;
  foreach (dyn_changes[i]) begin
    if (dyn_changes[i].first_edge <= adc_edge) map = dyn_changes[i].map;
  end
  return map;
endfunction

// APB WITH THE MODEL OF THE TESTBENCH
task automatic dyn_write(logic [11:0] addr, logic [31:0] data, bit expect_error, bit main_only,
                         output longint done_edge);
  logic [31:0] unused;
  bit          err;
  int          tap;
  apb_transfer(1'b1, addr, data, 4'hF, unused, err, done_edge);
  if (err != expect_error) begin
    fail($sformatf(
         "write %h = %h at edge %0d: PSLVERR %0b, expected %0b",
         addr,
         data,
         done_edge,
         err,
         expect_error
         ));
  end
  if (err) return;
  if (addr == dyn_addr("ffe.SWAP") && data[0]) begin
    dyn_active = dyn_shadow;
  end else if (addr >= dyn_shadow_addr(0) && addr < dyn_shadow_addr(int'(CFG.taps))) begin
    tap = int'(addr - dyn_shadow_addr(0)) / 4;
    dyn_shadow[tap] = dyn_sext(data, NRX_COEF_W);
  end else if (addr >= dyn_addr("levels.LEVEL[0]") && addr <= dyn_addr("levels.LEVEL[3]")) begin
    dyn_level[int'(addr-dyn_addr("levels.LEVEL[0]"))/4] = dyn_sext(data, NRX_LVL_W);
  end else if (addr == dyn_addr("levels.TARGET")) begin
    dyn_target = dyn_sext(data, NRX_A_W);
  end
  dyn_note_change(done_edge, main_only);
endtask

task automatic dyn_expect(string name, int expected, int width);
  logic [31:0] value;
  reg_read(name, value);
  if (dyn_sext(value, width) != expected) begin
    fail($sformatf("%s reads %0d, expected %0d", name, dyn_sext(value, width), expected));
  end
endtask

task automatic dyn_check_banks();
  for (int t = 0; t < int'(CFG.taps); t++) begin
    dyn_expect($sformatf("ffe.SHADOW[%0d]", t), dyn_shadow[t], NRX_COEF_W);
    dyn_expect($sformatf("ffe.ACTIVE[%0d]", t), dyn_active[t], NRX_COEF_W);
  end
endtask

task automatic dyn_check_levels();
  for (int i = 0; i < NRX_LEVELS; i++) begin
    dyn_expect($sformatf("levels.LEVEL[%0d]", i), dyn_level[i], NRX_LVL_W);
  end
  dyn_expect("levels.TARGET", dyn_target, NRX_A_W);
  for (int m = 0; m < NRX_LEVELS - 1; m++) begin
    dyn_expect($sformatf("levels.THRESHOLD[%0d]", m), (dyn_level[m] + dyn_level[m+1]) >>> 1,
               NRX_LVL_W);
  end
endtask

task automatic dyn_wait_words(int count);
  repeat (count) @(posedge clk);
endtask

// Writes to every shadow address from tap T up to the first address past the
// array must end with PSLVERR and change nothing.
task automatic dyn_refused_taps(bit main_only);
  longint done_edge;
  for (int t = int'(CFG.taps); t <= NRX_MAX_TAPS; t++) begin
    dyn_write(dyn_shadow_addr(t), 32'h0000_0155, 1'b1, main_only, done_edge);
  end
endtask

// LINK WITH DECODED WORDS
task automatic dyn_link_setup(longint seed, output longint words);
  string path;
  logic [31:0] value;
  if (!$value$plusargs("wave=%s", path)) $fatal(1, "no +wave=FILE");
  wave = new(path, counts_per_lsb);
  if (!$value$plusargs("symbols=%s", path)) $fatal(1, "no +symbols=FILE");
  symbols = new(path);
  if ($value$plusargs("limits=%s", path)) read_limits(path);
  if (limit("precode", 0.0) != 0.0) $fatal(1, "the decoded words assume no precoding");
  words = longint'(limit("words", real'(wave.points / (P * POINTS_PER_UI) - 4)));
  max_cycles = words + 4000;

  port_reset(4);
  if ($value$plusargs("setup=%s", path)) run_setup_file(path);

  // The reference setting is what the set-up left in the lane
  for (int t = 0; t < NRX_MAX_TAPS; t++) begin
    dyn_bank_ref[t] = 0;
    if (t < int'(CFG.taps)) begin
      reg_read($sformatf("ffe.ACTIVE[%0d]", t), value);
      dyn_bank_ref[t] = dyn_sext(value, NRX_COEF_W);
    end
  end
  dyn_active = dyn_bank_ref;
  dyn_shadow = dyn_bank_ref;
  for (int i = 0; i < NRX_LEVELS; i++) begin
    reg_read($sformatf("levels.LEVEL[%0d]", i), value);
    dyn_level_ref[i] = dyn_sext(value, NRX_LVL_W);
  end
  dyn_level = dyn_level_ref;
  reg_read("levels.TARGET", value);
  dyn_target_ref = dyn_sext(value, NRX_A_W);
  dyn_target = dyn_target_ref;
  dyn_check_banks();
  dyn_changes.delete();
  dyn_actions_done = 1'b0;
  repeat (16) @(posedge clk);
  resync_code();
endtask

// Runs the words of the waveform and decodes every PCS word until the actions
// are done and the waveform has ended.
task automatic dyn_link_run(longint words);
  longint         end_edge;
  longint         adc_edge;
  longint         source;
  dyn_map_e       map;
  int             hits     [3];
  logic     [1:0] sent;
  logic     [1:0] got;
  int             best;

  @(negedge clk);
  next_stream_word = 0;
  adc_mode = 2;
  end_edge = -1;
  forever begin
    @(posedge clk);
    if (adc_mode == 2 && next_stream_word >= words) begin
      if (!dyn_actions_done) fail("the waveform ended before the register writes were done");
      adc_mode = 0;
      end_edge = edge_count + N + 4;
    end
    if (end_edge >= 0 && edge_count >= end_edge) break;
    if (pcs_valid !== 1'b1) continue;
    adc_edge = edge_count - 1 - N;
    source   = adc_word_at_edge[adc_edge%LOG_DEPTH];
    if (source < 8) continue;
    map = dyn_map_at(adc_edge);
    if (map == DYN_MAP_NONE) begin
      dyn_words_skipped++;
      continue;
    end
    for (int k = 0; k < 3; k++) hits[k] = 0;
    for (int m = 0; m < P; m++) begin
      sent = symbols.level(source * P + m);
      got  = pcs_data[2*m+:2];
      for (int k = 0; k < 3; k++) begin
        if (got === bits_of_gray(dyn_decide(dyn_map_e'(k), sent))) hits[k]++;
      end
    end
    best = 0;
    for (int k = 1; k < 3; k++) if (hits[k] > hits[best]) best = k;
    if (best != int'(map) || 2 * hits[int'(map)] <= int'(P)) begin
      fail($sformatf(
           "PCS word of ADC word %0d (ADC edge %0d): %0d of %0d slots follow map %s, %0d plain, %0d mirror, %0d shift",
           source,
           adc_edge,
           hits[int'(map)],
           P,
           map.name(),
           hits[0],
           hits[1],
           hits[2]
           ));
    end
    dyn_words_decoded[int'(map)]++;
  end
  $display("decoded words: %0d plain, %0d mirror, %0d shift, %0d not decoded; changes %0d",
           dyn_words_decoded[0], dyn_words_decoded[1], dyn_words_decoded[2], dyn_words_skipped,
           dyn_changes.size());
endtask

// BANK SWAP UNDER TRAFFIC
// The negated bank is written tap by tap and swapped in, then the reference
// comes back the same way. Shadow writes past the tap count are refused.
task automatic dyn_bank_swap_actions(longint seed);
  longint done_edge;
  dyn_wait_words(24);
  for (int t = 0; t < int'(CFG.taps); t++) begin
    dyn_write(dyn_shadow_addr(t), 32'(-dyn_bank_ref[t]), 1'b0, 1'b0, done_edge);
  end
  dyn_check_banks();
  dyn_write(dyn_addr("ffe.SWAP"), 32'h1, 1'b0, 1'b0, done_edge);
  $display("swap to the negated bank completed at edge %0d", done_edge);
  dyn_wait_words(12);
  dyn_check_banks();
  dyn_refused_taps(1'b0);
  dyn_check_banks();
  for (int t = 0; t < int'(CFG.taps); t++) begin
    dyn_write(dyn_shadow_addr(t), 32'(dyn_bank_ref[t]), 1'b0, 1'b0, done_edge);
  end
  dyn_write(dyn_addr("ffe.SWAP"), 32'h1, 1'b0, 1'b0, done_edge);
  $display("swap back completed at edge %0d", done_edge);
  dyn_wait_words(12);
  dyn_check_banks();
  dyn_actions_done = 1'b1;
endtask

task automatic test_bank_swap(longint seed);
  longint words;
  dyn_link_setup(seed, words);
  fork
    dyn_link_run(words);
    dyn_bank_swap_actions(seed);
  join
  if (dyn_words_decoded[DYN_MAP_MIRROR] < 4) fail("too few words decoded with the negated bank");
endtask

// BANK SWAPS IN QUICK SUCCESSION
// On a channel where the main tap alone decides, back-to-back transfers flip the
// main tap, swap, swap again with an unchanged shadow bank and write small
// values to the other taps. Each transfer completes two edges after the one
// before, so a write is in its setup phase on the edge a swap takes effect.
task automatic dyn_bank_burst_actions(longint seed);
  nrx_draw draw = new(seed);
  longint  done_edge;
  int      pre = int'(CFG.pre_taps);
  int      tap;
  int      kind;
  dyn_wait_words(24);
  if (dyn_bank_ref[pre] != 256) $fatal(1, "the burst test needs the main tap alone at 256");
  for (int round = 0; round < 6; round++) begin
    // fixed pattern: write, swap, write, swap, swap
    dyn_write(dyn_shadow_addr(pre), 32'(-dyn_shadow[pre]), 1'b0, 1'b1, done_edge);
    dyn_write(dyn_addr("ffe.SWAP"), 32'h1, 1'b0, 1'b1, done_edge);
    dyn_write(dyn_shadow_addr(pre), 32'(-dyn_shadow[pre]), 1'b0, 1'b1, done_edge);
    dyn_write(dyn_addr("ffe.SWAP"), 32'h1, 1'b0, 1'b1, done_edge);
    dyn_write(dyn_addr("ffe.SWAP"), 32'h1, 1'b0, 1'b1, done_edge);
    // random run of writes, swaps and a refused write
    for (int step = 0; step < 16; step++) begin
      kind = int'(draw.next() % 8);
      if (kind < 3) begin
        dyn_write(dyn_addr("ffe.SWAP"), 32'h1, 1'b0, 1'b1, done_edge);
      end else if (kind < 5) begin
        dyn_write(dyn_shadow_addr(pre), 32'(-dyn_shadow[pre]), 1'b0, 1'b1, done_edge);
      end else if (kind < 7) begin
        tap = int'(draw.next() % (CFG.taps - 1));
        if (tap >= pre) tap++;
        dyn_write(dyn_shadow_addr(tap), 32'(int'(draw.next() % 5) - 2), 1'b0, 1'b1, done_edge);
      end else begin
        tap = int'(CFG.taps) + int'(draw.next() % (NRX_MAX_TAPS + 1 - CFG.taps));
        dyn_write(dyn_shadow_addr(tap), 32'h0000_0100, 1'b1, 1'b1, done_edge);
      end
    end
    dyn_wait_words(int'(draw.next() % 6));
  end
  dyn_wait_words(8);
  dyn_check_banks();
  dyn_actions_done = 1'b1;
endtask

task automatic test_bank_burst(longint seed);
  longint words;
  dyn_link_setup(seed, words);
  fork
    dyn_link_run(words);
    dyn_bank_burst_actions(seed);
  join
  if (dyn_words_decoded[DYN_MAP_MIRROR] < 4) fail("too few words decoded with the negated bank");
endtask

// LEVELS AND TARGET UNDER TRAFFIC
// The levels move up one place and back, one level a transfer, then the target
// changes on back-to-back transfers and returns, and a level and a target write
// follow each other. Words between the first and last write of a group have no
// clean map and are left to the trace check.
task automatic dyn_levels_actions(longint seed);
  nrx_draw draw = new(seed);
  longint  done_edge;
  dyn_wait_words(24);
  for (int i = 0; i < NRX_LEVELS; i++) begin
    dyn_write(dyn_addr($sformatf("levels.LEVEL[%0d]", i)), 32'(dyn_shift_level(i)), 1'b0, 1'b0,
              done_edge);
  end
  $display("levels shifted at edge %0d", done_edge);
  dyn_wait_words(10);
  dyn_check_levels();
  for (int i = NRX_LEVELS - 1; i >= 0; i--) begin
    dyn_write(dyn_addr($sformatf("levels.LEVEL[%0d]", i)), 32'(dyn_level_ref[i]), 1'b0, 1'b0,
              done_edge);
  end
  dyn_wait_words(10);
  dyn_check_levels();

  // target steps on back-to-back transfers
  for (int step = 0; step < 6; step++) begin
    dyn_write(dyn_addr("levels.TARGET"), 32'(int'(draw.next() % 128) - 32), 1'b0, 1'b0, done_edge);
  end
  dyn_write(dyn_addr("levels.TARGET"), 32'(dyn_target_ref), 1'b0, 1'b0, done_edge);
  dyn_wait_words(10);
  dyn_check_levels();

  // level and target interleaved, then the shifted set with the target
  // written last
  for (int round = 0; round < 3; round++) begin
    dyn_write(dyn_addr("levels.LEVEL[1]"), 32'(dyn_level_ref[1] + int'(draw.next() % 9) - 4), 1'b0,
              1'b0, done_edge);
    dyn_write(dyn_addr("levels.TARGET"), 32'(int'(draw.next() % 96) - 16), 1'b0, 1'b0, done_edge);
    dyn_write(dyn_addr("levels.LEVEL[2]"), 32'(dyn_level_ref[2] + int'(draw.next() % 9) - 4), 1'b0,
              1'b0, done_edge);
    dyn_wait_words(int'(draw.next() % 4));
  end
  for (int i = 0; i < NRX_LEVELS; i++) begin
    dyn_write(dyn_addr($sformatf("levels.LEVEL[%0d]", i)), 32'(dyn_shift_level(i)), 1'b0, 1'b0,
              done_edge);
  end
  dyn_write(dyn_addr("levels.TARGET"), 32'(dyn_target_ref), 1'b0, 1'b0, done_edge);
  dyn_wait_words(10);
  dyn_check_levels();
  for (int i = 0; i < NRX_LEVELS; i++) begin
    dyn_write(dyn_addr($sformatf("levels.LEVEL[%0d]", i)), 32'(dyn_level_ref[i]), 1'b0, 1'b0,
              done_edge);
  end
  dyn_wait_words(10);
  dyn_check_levels();
  dyn_actions_done = 1'b1;
endtask

task automatic test_levels_traffic(longint seed);
  longint words;
  dyn_link_setup(seed, words);
  fork
    dyn_link_run(words);
    dyn_levels_actions(seed);
  join
  if (dyn_words_decoded[DYN_MAP_SHIFT] < 4) fail("too few words decoded with the shifted levels");
endtask
