// Top-level tests, included in nrx_tb.

// APB SMOKE
function automatic bit is_mapped(logic [11:0] addr);
  foreach (regs[i]) begin
    if (regs[i].mapped && regs[i].addr == addr) return 1'b1;
  end
  return 1'b0;
endfunction

// Fields that count events, follow the clock recovery, the gain loop, the
// monitor or the sequencer's timer, once the test has written the loop and FFE
// registers. The gain loop's own VGA code keeps a manual code written before
// the loop took the code back, so agc.CODES is among them.
function automatic bit is_live(string name);
  return name.substr(0, 3) == "cdr." || name == "lane.IRQ_STATUS" ||
      name inside {"agc.STATUS", "agc.AMPLITUDE", "agc.CODES", "seq.STEP_TIMER", "seq.ACQ_TIMER",
                   "mon.STATUS", "mon.SIGNAL_LO", "mon.SIGNAL_HI", "mon.ERROR_LO",
                   "mon.ERROR_HI"} ||
      (name.substr(0, 3) inside {"lane", "mon."} &&
       (name.substr(name.len() - 5, name.len() - 1) == "COUNT" ||
        name.substr(name.len() - 4, name.len() - 1) == "SNAP"));
endfunction

task automatic check_reset_values(bit live_too);
  logic [31:0] value;
  bit          err;
  foreach (regs[i]) begin
    // The monitor's mask build and histogram clear end a fixed number of
    // edges after the reset
    if (!regs[i].mapped || (!live_too && is_live(regs[i].name))) continue;
    if (regs[i].name == "mon.STATUS") continue;
    apb_read(regs[i].addr, value, err);
    if (err) fail($sformatf("read %s ended with PSLVERR", regs[i].name));
    else if (value !== (regs[i].reset & regs[i].mask)) begin
      fail($sformatf(
           "%s reads %h after reset, expected %h", regs[i].name, value, regs[i].reset & regs[i].mask
           ));
    end
  end
endtask

task automatic test_apb_smoke(longint seed);
  nrx_draw        draw = new(seed);
  logic    [31:0] value;
  logic    [31:0] wdata;
  logic    [31:0] expected;
  logic    [31:0] lanes;
  logic    [ 3:0] strb;
  bit             err;
  int             accesses;
  int             index;

  max_cycles = 200000;
  port_reset(4);

  // Reset values
  check_reset_values(1'b1);

  // Read-only and read-to-clear registers refuse writes and keep their value
  foreach (regs[i]) begin
    if (!regs[i].mapped) continue;
    if (regs[i].access != NRX_ACC_RO && regs[i].access != NRX_ACC_RC) continue;
    apb_write(regs[i].addr, ~regs[i].reset, err);
    if (!err) fail($sformatf("write to %s did not end with PSLVERR", regs[i].name));
    apb_read(regs[i].addr, value, err);
    if (!is_live(regs[i].name) && value !== (regs[i].reset & regs[i].mask)) begin
      fail($sformatf("%s reads %h after a refused write", regs[i].name, value));
    end
  end

  // Read-write registers: full and partial strobes, then the reset value back
  foreach (regs[i]) begin
    if (!regs[i].mapped || regs[i].access != NRX_ACC_RW) continue;
    for (int pass = 0; pass < 2; pass++) begin
      apb_read(regs[i].addr, value, err);
      wdata = draw.next();
      strb  = (pass == 0) ? 4'hF : 4'(draw.next());
      // keep the calibration loops frozen so that CORR stays writable, and the
      // gain loop off so that the manual codes reach the ports
      if (regs[i].name == "adc_if.CTRL") wdata[2:0] = 3'b111;
      if (regs[i].name == "agc.CTRL") wdata[0] = 1'b0;
      // ADAPT_MANUAL only with ENABLE, so that the sequencer keeps every group
      // frozen. A released gain group loads the main cursor of the active bank
      // into its accumulator, which keeps it once frozen again.
      if (regs[i].name == "seq.CTRL" && wdata[1]) wdata[0] = 1'b1;
      lanes = strobe_mask(strb);
      expected = ((value & ~lanes) | (wdata & lanes)) & regs[i].mask;
      apb_write(regs[i].addr, wdata, err, strb);
      if (err) fail($sformatf("write %s strobe %h ended with PSLVERR", regs[i].name, strb));
      apb_read(regs[i].addr, value, err);
      if (err) fail($sformatf("read %s ended with PSLVERR", regs[i].name));
      else if (value !== expected) begin
        fail($sformatf(
             "%s reads %h after writing %h with strobe %h, expected %h",
             regs[i].name,
             value,
             wdata,
             strb,
             expected
             ));
      end
      if (regs[i].name == "agc.CTRL") begin
        @(posedge clk);
        if (vga_code !== value[13:8] || ctle_code !== value[19:16]) begin
          fail($sformatf("agc.CTRL %h but vga_code_o %h, ctle_code_o %h", value, vga_code, ctle_code
               ));
        end
      end
    end
    apb_write(regs[i].addr, regs[i].reset, err);
    if (err) fail($sformatf("restoring %s ended with PSLVERR", regs[i].name));
  end

  // A write with no strobe changes nothing
  index = find_reg(regs, "cdr.DENSITY");
  apb_write(regs[index].addr, 32'hFFFF_FFFF, err, 4'h0);
  apb_read(regs[index].addr, value, err);
  if (value !== (regs[index].reset & regs[index].mask))
    fail("write with pstrb 0 changed cdr.DENSITY");

  // W1C and W1P bits read 0 after a write of ones
  foreach (regs[i]) begin
    if (!regs[i].mapped) continue;
    if (regs[i].access != NRX_ACC_W1C && regs[i].access != NRX_ACC_W1P) continue;
    apb_write(regs[i].addr, regs[i].mask, err);
    if (err) fail($sformatf("write to %s ended with PSLVERR", regs[i].name));
    apb_read(regs[i].addr, value, err);
    if (value !== 32'h0) fail($sformatf("%s reads %h after writing ones", regs[i].name, value));
  end

  // An owned offset: the offset loop runs once unfrozen with the datapath live
  index = find_reg(regs, "adc_if.CTRL");
  apb_write(regs[index].addr, regs[index].reset & ~32'h1, err);
  index = find_reg(regs, "adc_if.CORR[0]");
  apb_write(regs[index].addr, 32'h0000_0011, err, 4'h1);
  if (!err) fail("write to adc_if.CORR[0].OFFSET with the offset loop running was accepted");
  apb_write(regs[index].addr, 32'h0200_0000, err, 4'hC);
  if (err) fail("write to adc_if.CORR[0].GAIN with only the offset loop running was refused");
  apb_write(regs[find_reg(regs, "adc_if.CTRL")].addr, regs[find_reg(regs, "adc_if.CTRL")].reset,
            err);
  apb_write(regs[index].addr, regs[index].reset, err);

  // Unmapped and misaligned addresses, read and write
  accesses = 0;
  for (int addr = 0; addr < 4096; addr += 4) begin
    if (is_mapped(12'(addr))) continue;
    apb_read(12'(addr), value, err);
    if (!err || value !== 32'h0) begin
      fail($sformatf("read of unmapped %h: pslverr %b prdata %h", addr, err, value));
    end
    apb_write(12'(addr), draw.next(), err);
    if (!err) fail($sformatf("write to unmapped %h did not end with PSLVERR", addr));
    accesses++;
  end
  foreach (regs[i]) begin
    if (!regs[i].mapped) continue;
    apb_read(regs[i].addr | 12'(1 + draw.next() % 3), value, err);
    if (!err) fail($sformatf("misaligned read near %s did not end with PSLVERR", regs[i].name));
  end
  $display("unmapped addresses probed: %0d", accesses);

  // Everything that the test wrote is back at its reset value
  repeat (4) @(posedge clk);
  check_reset_values(1'b0);

  // The lane still carries words
  reg_write("cdr.CTRL", 32'h1);
  reg_write("demap.CTRL", 32'h2);
  repeat (8) @(posedge clk);
  check_marker_latency(seed);
endtask

// RESETS UNDER TRAFFIC
// A transfer in flight while rst_ni asserts, one started in reset that must
// complete at R+2 and keep its write, and each reset alone with words flowing.
task automatic test_resets(longint seed);
  nrx_draw                  draw = new(seed);
  logic    [          31:0] value;
  logic    [          31:0] written;
  logic    [          31:0] rdata;
  bit                       err;
  longint                   done_edge;
  longint                   reset_edge;
  longint                   write_edge;
  longint                   first_valid;
  logic    [NRX_CODE_W-1:0] held_code;

  max_cycles = 20000;
  port_reset(4);
  reg_write("cdr.CTRL", 32'h1 | (32'(draw.next() % 64) << 8));
  reg_write("demap.CTRL", 32'h2);
  repeat (8) @(posedge clk);
  check_marker_latency(seed);

  // Datapath reset alone, words flowing
  @(negedge clk);
  adc_mode = 1;
  for (int m = 0; m < P; m++) direct_word[m] = 8'(draw.next());
  repeat (3 * N) @(posedge clk);
  held_code = interp_code;
  apb_transfer(1'b1, regs[find_reg(regs, "lane.CTRL")].addr, 32'h1, 4'hF, rdata, err, write_edge);
  if (err) fail("setting DP_RESET ended with PSLVERR");
  apb_transfer(1'b0, regs[find_reg(regs, "cdr.FREQ_LOAD")].addr, 32'h0, 4'h0, rdata, err,
               done_edge);
  if (done_edge != write_edge + 2) fail("back-to-back transfer did not complete at W+2");
  if (!err)
    fail($sformatf(
         "cdr.FREQ_LOAD read at edge %0d, datapath reset from %0d, no PSLVERR",
         done_edge,
         write_edge + 1
         ));
  apb_read(regs[find_reg(regs, "lane.ID")].addr, value, err);
  if (err || value !== regs[find_reg(regs, "lane.ID")].reset) begin
    fail("lane.ID not readable during the datapath reset");
  end
  repeat (2 * N) begin
    @(posedge clk);
    if (pcs_valid !== 1'b0) fail("pcs_valid_o high during the datapath reset");
    if (interp_code !== held_code) fail("interp_code_o moved during the datapath reset");
  end
  apb_transfer(1'b1, regs[find_reg(regs, "lane.CTRL")].addr, 32'h0, 4'hF, rdata, err, write_edge);
  apb_transfer(1'b0, regs[find_reg(regs, "cdr.FREQ_LOAD")].addr, 32'h0, 4'h0, rdata, err,
               done_edge);
  if (err)
    fail($sformatf(
         "cdr.FREQ_LOAD read at edge %0d after the release at %0d ended with PSLVERR",
         done_edge,
         write_edge + 1
         ));
  // The first word accepted after the release is registered at W+2.
  first_valid = -1;
  while (edge_count < write_edge + N + 8) begin
    @(posedge clk);
    if (pcs_valid === 1'b1) begin
      first_valid = edge_count;
      break;
    end
  end
  if (first_valid != write_edge + 2 + N + 1) begin
    fail($sformatf(
         "after the datapath release at W = %0d the first valid PCS word is seen at %0d, expected %0d",
         write_edge,
         first_valid,
         write_edge + N + 3
         ));
  end
  check_marker_latency(seed + 1);

  // Port reset alone, words flowing and a transfer in flight
  @(negedge clk);
  adc_mode = 1;
  for (int m = 0; m < P; m++) direct_word[m] = 8'(draw.next());
  repeat (2 * N) @(posedge clk);
  written = 32'h0000_0000 | (32'(1 + draw.next() % 63) << 8);
  fork
    begin
      @(negedge clk);
      apb_req.psel   <= 1'b1;
      apb_req.pwrite <= 1'b1;
      apb_req.paddr  <= regs[find_reg(regs, "agc.CTRL")].addr;
      apb_req.pwdata <= written;
      apb_req.pstrb  <= 4'hF;
      @(negedge clk);
      apb_req.penable <= 1'b1;
    end
    begin
      @(posedge clk);
      port_reset_assert();
    end
  join
  #1;
  if (apb_rsp.pready !== 1'b0) fail("pready high with rst_ni low");
  if (pcs_valid !== 1'b0 || interp_code !== '0 || vga_code !== '0) begin
    fail("outputs not at reset values while rst_ni is low");
  end
  repeat (5) begin
    @(posedge clk);
    if (apb_rsp.pready !== 1'b0) fail("pready high with rst_ni low");
  end
  port_reset_release(reset_edge);
  done_edge = -1;
  while (edge_count < reset_edge + 6) begin
    @(posedge clk);
    if (apb_req.psel && apb_req.penable && apb_rsp.pready === 1'b1) begin
      done_edge = edge_count;
      err = apb_rsp.pslverr;
      break;
    end
  end
  @(negedge clk);
  apb_idle();
  if (done_edge != reset_edge + 2) begin
    fail($sformatf(
         "transfer waiting in reset completed at edge %0d, expected R+2 = %0d",
         done_edge,
         reset_edge + 2
         ));
  end
  if (err) fail("transfer waiting in reset ended with PSLVERR");
  reg_read("agc.CTRL", value);
  if (value !== (written & regs[find_reg(regs, "agc.CTRL")].mask)) begin
    fail($sformatf("agc.CTRL reads %h, the write in reset release was %h", value, written));
  end
  if (vga_code !== written[13:8]) fail("vga_code_o does not follow the write in reset release");
  reg_write("agc.CTRL", regs[find_reg(regs, "agc.CTRL")].reset);

  // Nothing else survived the port reset
  @(negedge clk);
  adc_mode = 0;
  check_reset_values(1'b0);
  reg_write("cdr.CTRL", 32'h1);
  reg_write("demap.CTRL", 32'h2);
  repeat (8) @(posedge clk);
  check_marker_latency(seed + 2);
endtask

// MARKER LATENCY
task automatic test_latency(longint seed);
  max_cycles = 5000;
  port_reset(4);
  reg_write("cdr.CTRL", 32'h0000_0001);
  reg_write("demap.CTRL", 32'h2);
  repeat (8) @(posedge clk);
  for (int i = 0; i < 4; i++) check_marker_latency(seed + i);
endtask

// LINK FROM THE WAVEFORM
// Words sampled from the channel model's waveform through the front end, the
// interpolator and the ADC, and PCS decisions counted against the transmitted
// symbols. Set-up writes and limits come from files written with the waveform.
real limit_value[string];

task automatic read_limits(string path);
  int    fd;
  string key;
  real   value;
  fd = $fopen(path, "r");
  if (fd == 0) $fatal(1, "cannot open %s", path);
  while ($fscanf(fd, "%s %f\n", key, value) == 2) limit_value[key] = value;
  $fclose(fd);
endtask

function automatic real limit(string key, real default_value);
  return limit_value.exists(key) ? limit_value[key] : default_value;
endfunction

task automatic test_link(longint seed);
  nrx_draw       draw = new(seed);
  string         path;
  longint        words;
  longint        skip_words;
  longint        counted_words = 0;
  longint        symbol_errors = 0;
  longint        source;
  longint        end_edge;
  longint        start_edge;
  real           ser;
  real           theory;
  real           tolerance;
  real           half_width;
  logic    [1:0] got;
  logic    [1:0] want;
  bit            precode;

  if (!$value$plusargs("wave=%s", path)) $fatal(1, "no +wave=FILE");
  wave = new(path, counts_per_lsb);
  if (!$value$plusargs("symbols=%s", path)) $fatal(1, "no +symbols=FILE");
  symbols = new(path);
  if ($value$plusargs("limits=%s", path)) read_limits(path);
  words = longint'(limit("words", real'(wave.points / (P * POINTS_PER_UI) - 4)));
  skip_words = longint'(limit("skip_words", 8.0));
  precode = limit("precode", 0.0) != 0.0;
  for (int s = 0; s < S; s++) begin
    adc_offset_lsb[s] = draw.uniform(limit("adc_offset_lsb", 0.0));
    adc_gain[s] = 1.0 + draw.uniform(limit("adc_gain_span", 0.0));
    adc_skew_ui[s] = draw.uniform(limit("adc_skew_ui", 0.0));
  end
  max_cycles = words + 4000;

  port_reset(4);
  if ($value$plusargs("setup=%s", path)) run_setup_file(path);
  repeat (16) @(posedge clk);
  resync_code();

  start_edge = edge_count;
  @(negedge clk);
  next_stream_word = 0;
  adc_mode = 2;
  end_edge = -1;
  forever begin
    @(posedge clk);
    if (adc_mode == 2 && next_stream_word >= words) begin
      adc_mode = 0;
      end_edge = edge_count + N + 4;
    end
    if (end_edge >= 0 && edge_count >= end_edge) break;
    if (pcs_valid !== 1'b1) continue;
    source = adc_word_at_edge[(edge_count-1-N)%LOG_DEPTH];
    if (source < skip_words) continue;
    if (phase_history[0] > 31 || phase_history[0] < -32) begin
      $fatal(1, "the code moved %0d steps; symbol counting assumes a fixed code", phase_history[0]);
    end
    counted_words++;
    for (int m = 0; m < P; m++) begin
      got  = pcs_data[2*m+:2];
      want = bits_of_gray(precode ? symbols.gray(source * P + m) : symbols.level(source * P + m));
      if (got !== want) symbol_errors++;
    end
  end

  ser = real'(symbol_errors) / real'(counted_words * P);
  $display("words %0d, counted %0d, symbols %0d, symbol errors %0d, SER %e", words, counted_words,
           counted_words * P, symbol_errors, ser);
  $display("edges simulated %0d", edge_count - start_edge);
  if (clip_count != 0) $display("ADC clipped %0d samples", clip_count);
  if (counted_words < words - skip_words - 2) begin
    fail($sformatf("only %0d of %0d words reached the PCS", counted_words, words - skip_words));
  end
  if (limit_value.exists("max_ser") && ser > limit_value["max_ser"]) begin
    fail($sformatf("SER %e above the limit %e", ser, limit_value["max_ser"]));
  end
  if (limit_value.exists("ser_theory")) begin
    theory = limit_value["ser_theory"];
    tolerance = limit("ser_tol", 0.1);
    half_width = 1.96 / $sqrt(real'(symbol_errors > 0 ? symbol_errors : 1));
    $display("SER %e, theory %e, ratio %f, 95%% interval of the count +-%0.1f%%", ser, theory,
             ser / theory, 100.0 * half_width);
    if (real'(symbol_errors) < limit("min_errors", 1000.0)) begin
      fail($sformatf("%0d errors are too few to judge the SER", symbol_errors));
    end
    if (ser > theory * (1.0 + tolerance) || ser < theory * (1.0 - tolerance)) begin
      fail($sformatf("SER %e is not within %0.0f%% of theory %e", ser, 100.0 * tolerance, theory));
    end
  end
endtask

// SUB-ADC GAIN LOOP BESIDE THE VGA LOOP
// The sequencer is off with ADAPT_MANUAL set, so the gain loop runs on
// agc.CTRL, and every adaptation group is frozen. The offset and gain loops
// run from the first word on a line that needs the VGA to climb. The VGA code
// must not move over the last settled_words words before data mode, after
// which the gain loop must read settled, nor over the settled_words words of
// data mode. At the end every sub-ADC's gain times its front-end gain must be
// within adc_gain_tol of sub-ADC 0's, whose gain must still read 512, and its
// offset must cancel the front end's.
task automatic test_adc_gain_equalize(longint seed);
  nrx_draw       draw = new(seed);
  string         path;
  longint        words;
  longint        settled_words;
  logic   [31:0] value;
  logic   [31:0] demap;
  logic   [ 5:0] code_before;
  int            moves;
  int            offset;
  logic   [ 9:0] gain;
  real           product[S];
  real           worst_gain;
  real           worst_offset;
  real           drawn_gain;
  real           error;

  if (!$value$plusargs("wave=%s", path)) $fatal(1, "no +wave=FILE");
  wave = new(path, counts_per_lsb);
  if ($value$plusargs("limits=%s", path)) read_limits(path);
  words = longint'(limit("words", 0.0));
  settled_words = longint'(limit("settled_words", 2048.0));
  if (words <= 3 * settled_words) $fatal(1, "the case gives %0d words, too few", words);
  for (int s = 0; s < S; s++) begin
    adc_offset_lsb[s] = draw.uniform(limit("adc_offset_lsb", 0.0));
    adc_gain[s] = 1.0 + draw.uniform(limit("adc_gain_span", 0.0));
  end
  max_cycles = words + 4000;

  port_reset(4);
  if ($value$plusargs("setup=%s", path)) run_setup_file(path);
  reg_write("seq.CTRL", 32'h2);
  reg_read("adapt.CTRL", value);
  reg_write("adapt.CTRL", value | 32'((1 << NRX_GROUPS) - 1));
  reg_write("agc.CTRL", 32'h0900_0005);  // loop on its own VGA code, window of 512 words
  reg_write("adc_if.CTRL", 32'h000A_AA04);  // offset and gain loops run, skew frozen
  reg_read("demap.CTRL", demap);
  reg_write("demap.CTRL", demap & ~32'h2);
  repeat (16) @(posedge clk);
  resync_code();

  @(negedge clk);
  next_stream_word = 0;
  adc_mode = 2;
  for (int part = 0; part < 2; part++) begin
    longint stop = words - longint'(1 - part) * settled_words;
    wait (next_stream_word >= stop - settled_words);
    @(posedge clk);
    code_before = vga_code;
    moves = 0;
    while (next_stream_word < stop) begin
      @(posedge clk);
      if (vga_code !== code_before) moves++;
      code_before = vga_code;
    end
    if (part == 1) adc_mode = 0;
    reg_read("agc.AMPLITUDE", value);
    $display("%s: VGA code %0d, %0d moves over %0d words, amplitude %0.2f, %0d samples clipped",
             part ? "data mode" : "before data mode", vga_code, moves, settled_words,
             real'(value[15:0]) / 256.0, clip_count);
    if (moves != 0) fail($sformatf("the VGA code moved %0d times", moves));
    if (part == 0) begin
      reg_read("agc.STATUS", value);
      if (!value[1]) fail("the gain loop did not read settled before data mode");
      reg_write("demap.CTRL", demap);
    end
  end

  worst_gain = 0.0;
  worst_offset = 0.0;
  drawn_gain = 0.0;
  for (int j = 0; j < S; j++) begin
    reg_read($sformatf("adc_if.CORR[%0d]", j), value);
    offset = sext(value, 8);
    gain = value[25:16];
    product[j] = real'(gain) / 512.0 * adc_gain[j];
    $display("sub-ADC %0d: offset %0d (front end %0.2f LSB), gain %0d (front end %0.4f)", j, offset,
             adc_offset_lsb[j], gain, adc_gain[j]);
    error = real'(offset) - 4.0 * adc_offset_lsb[j];
    if (error < 0.0) error = -error;
    if (error > worst_offset) worst_offset = error;
    if (j == 0 && gain != 10'd512) fail($sformatf("the gain of sub-ADC 0 moved to %0d", gain));
  end
  for (int j = 1; j < S; j++) begin
    error = product[j] / product[0] - 1.0;
    if (error < 0.0) error = -error;
    if (error > worst_gain) worst_gain = error;
    error = adc_gain[j] / adc_gain[0] - 1.0;
    if (error < 0.0) error = -error;
    if (error > drawn_gain) drawn_gain = error;
  end
  $display("gain against sub-ADC 0: worst %0.4f after the loop, %0.4f drawn; worst offset error %0.2f quarter LSB",
           worst_gain, drawn_gain, worst_offset);
  if (worst_gain > limit("adc_gain_tol", 0.01)) begin
    fail($sformatf("a sub-ADC gain is %0.4f from sub-ADC 0's", worst_gain));
  end
  if (worst_offset > limit("adc_offset_tol", 4.0)) begin
    fail($sformatf("a sub-ADC offset is %0.2f quarter LSB from the front end's", worst_offset));
  end
endtask

`include "nrx_tb_cdr_tests.svh"

task automatic run_cdr_test(string test, longint seed);
  case (test)
    "cdr_acquire": test_cdr_acquire(seed);
    "cdr_search_grid": test_cdr_search_grid(seed);
    "cdr_retry_kick": test_cdr_retry_kick(seed);
    "cdr_false_null_acquire": test_cdr_false_null_acquire(seed);
    "cdr_wrap": test_cdr_wrap(seed);
    "cdr_one_level": test_cdr_one_level(seed);
    "cdr_target": test_cdr_target(seed);
    "cdr_loop_latency": test_cdr_loop_latency(seed);
    "cdr_jitter": test_cdr_jitter(seed);
    "cdr_slew_wraps": test_cdr_slew_wraps(seed);
    "cdr_sweep_trust": test_cdr_sweep_trust(seed);
    default: run_seq_test(test, seed);
  endcase
endtask

`include "nrx_tb_dyn_tests.svh"

task automatic run_test(string test, longint seed);
  case (test)
    "apb_smoke": test_apb_smoke(seed);
    "resets": test_resets(seed);
    "latency": test_latency(seed);
    "link": test_link(seed);
    "adc_gain_equalize": test_adc_gain_equalize(seed);
    "bank_swap": test_bank_swap(seed);
    "bank_burst": test_bank_burst(seed);
    "levels_traffic": test_levels_traffic(seed);
    default: run_cdr_test(test, seed);
  endcase
endtask
