// Lane testbench: ADC, interpolator and front-end models, APB driver, trace and tests.
`timescale 1ps / 1ps

module nrx_tb #(
    parameter nrx_pkg::nrx_cfg_t CFG  = nrx_pkg::NRX_CFG_LL,
    parameter string             NAME = "NRX_CFG_LL"
);
  import nrx_pkg::*;
  import nrx_tb_pkg::*;

  localparam int unsigned P = CFG.par;
  localparam int unsigned S = CFG.sub_adcs;
  localparam int unsigned D = CFG.afe_delay;
  localparam int unsigned N = nrx_latency(CFG);
  localparam int unsigned PERIOD_PS = 2409;
  localparam int unsigned POINTS_PER_UI = 64;
  localparam int unsigned HISTORY = NRX_MAX_AFE_DELAY + 2;
  localparam int unsigned LOG_DEPTH = 64;

  // CLOCK AND PORTS
  // Both start from their declarations so that a random start of the whole
  // model, as Verilator gives it, makes no edge on them at time 0.
  logic                        clk = 1'b0;
  logic                        rst_n = 1'b1;
  logic                        adc_valid = 1'b0;
  logic [P-1:0][NRX_ADC_W-1:0] adc_data;

  always #(PERIOD_PS / 2) clk = ~clk;

  `include "nrx_tb_dut.svh"

  // EDGE COUNT AND WATCHDOG
  // Edge e is the rising edge at which edge_count reads e before it updates,
  // so every process that wakes on the edge sees the same number.
  longint         edge_count = 0;
  longint         max_cycles = 100000;
  int             errors = 0;
  nrx_reg_entry_t regs                [$];

  always @(posedge clk) begin
    edge_count <= edge_count + 1;
    if (edge_count >= max_cycles) begin
      $fatal(1, "watchdog: cycle budget of %0d edges used up", max_cycles);
    end
  end

  function automatic void fail(string text);
    errors++;
    $error("edge %0d: %s", edge_count, text);
  endfunction

  // TRACE
  int trace_fd = 0;
  bit trace_armed = 1'b0;

  // The trace starts one edge into the first port reset. From a random start
  // the synchronized reset can already be low, so it sees no falling edge and
  // the flops behind it reset only at the first rising edge.
  always @(posedge clk) begin
    if (rst_n === 1'b0) trace_armed <= 1'b1;
    if (trace_fd != 0 && trace_armed) begin
      $fwrite(trace_fd, "%0d %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
              edge_count, rst_n, adc_valid, adc_data, apb_req.psel, apb_req.penable,
              apb_req.pwrite, apb_req.paddr, apb_req.pwdata, apb_req.pstrb, apb_rsp.pready,
              apb_rsp.prdata, apb_rsp.pslverr, interp_code, vga_code, ctle_code, skew_code,
              pcs_valid, pcs_data, pcs_flag, pcs_slip, pcs_slip_repeat, irq);
    end
  end

  // FRONT END, INTERPOLATOR AND ADC
  // adc_mode 0: no word, 1: direct_word, 2: sampled from the waveform
  int adc_mode = 0;
  logic [P-1:0][NRX_ADC_W-1:0] direct_word;
  longint current_word = -1;  // stream index of the word on adc_data
  longint next_stream_word = 0;
  nrx_waveform wave;
  nrx_symbols symbols;
  real counts_per_lsb = 64.0;
  real adc_offset_lsb[S];
  real adc_gain[S];
  real adc_skew_ui[S];
  real skew_code_ui = 0.0;  // sampling instant moved earlier a step of the skew code
  longint phase_now = 0;  // unwrapped code after the last edge
  longint phase_history[HISTORY];
  logic [NRX_CODE_W-1:0] code_history[HISTORY];  // code as the front end applies it
  logic [NRX_CODE_W-1:0] last_code = '0;
  longint clip_count = 0;
  bit adc_silent = 1'b0;  // the line carries no signal
  real adc_compression = 0.0;  // share by which a sample of compression_ref_lsb is compressed
  real adc_compression_ref_lsb = 96.0;
  // Line phase steps: from stream word line_step_word[i] on, the line is
  // sampled line_step_ui[i] UI later, until the next entry. Every step is kept,
  // so a word still in the pipe is judged at the step it was sampled with.
  longint line_step_word[$];
  real line_step_ui[$];
  real burst_sigma_lsb = 0.0;  // Gaussian noise on the words of the burst
  longint burst_first_word = -1;
  longint burst_last_word = -1;
  nrx_draw burst_draw = new(29);

  function automatic real vga_gain(logic [NRX_VGA_W-1:0] code);
    return 10.0 ** (0.25 * real'(code) / 20.0);
  endfunction

  function automatic real ctle_boost(logic [NRX_CTLE_W-1:0] code);
    return real'(code) / 16.0;
  endfunction

  // Odd-order compression v (1 - k (v/V)^2), which takes k of a sample at V and
  // k/9 of one at V/3. It is held flat beyond its peak to stay monotonic.
  function automatic real compress(real value);
    real ratio = value / adc_compression_ref_lsb;
    real peak = 1.0 / $sqrt(3.0 * adc_compression);
    if (ratio > peak) ratio = peak;
    if (ratio < -peak) ratio = -peak;
    return adc_compression_ref_lsb * ratio * (1.0 - adc_compression * ratio * ratio);
  endfunction

  function automatic real line_step_at(longint word);
    for (int i = line_step_word.size() - 1; i >= 0; i--) begin
      if (word >= line_step_word[i]) return line_step_ui[i];
    end
    return 0.0;
  endfunction

  function automatic void line_step(longint word, real ui);
    line_step_word.push_back(word);
    line_step_ui.push_back(ui);
  endfunction

  function automatic real burst_noise(longint word);
    real first;
    real second;
    if (burst_sigma_lsb == 0.0 || word < burst_first_word || word > burst_last_word) return 0.0;
    first  = (real'(burst_draw.next()) + 1.0) / 4294967297.0;
    second = real'(burst_draw.next()) / 4294967296.0;
    return burst_sigma_lsb * $sqrt(-2.0 * $ln(first)) * $cos(6.283185307179586 * second);
  endfunction

  // The interpolator turns only within one UI: slot m is sampled code/64 UI
  // after its nominal instant. A wrap of the code therefore repeats or drops a
  // symbol against the line, as a real phase interpolator does.
  function automatic logic [NRX_ADC_W-1:0] adc_sample(longint slot, int sub_adc,
                                                      logic [NRX_CODE_W-1:0] code);
    real position, value, early;
    int level;
    position = (real'(slot) + line_step_at(slot / P) + real'(code) / POINTS_PER_UI +
                adc_skew_ui[sub_adc] - real'($signed(skew_code[sub_adc])) * skew_code_ui) *
        POINTS_PER_UI;
    value = wave.at(position);
    early = wave.at(position - POINTS_PER_UI);
    value = value + ctle_boost(ctle_code) * (value - early);
    value = value * vga_gain(vga_code);
    if (adc_silent) value = 0.0;
    if (adc_compression != 0.0) value = compress(value);
    value = value * adc_gain[sub_adc] + adc_offset_lsb[sub_adc] + burst_noise(slot / P);
    level = round_half_up(value);
    if (level > 127 || level < -128) clip_count++;
    if (level > 127) level = 127;
    if (level < -128) level = -128;
    return NRX_ADC_W'(level);
  endfunction

  task automatic track_code();
    logic signed [NRX_CODE_W-1:0] delta;
    delta = $signed(interp_code - last_code);
    last_code = interp_code;
    phase_now = phase_now + longint'(delta);
    for (int i = HISTORY - 1; i > 0; i--) begin
      phase_history[i] = phase_history[i-1];
      code_history[i]  = code_history[i-1];
    end
    phase_history[0] = phase_now;
    code_history[0]  = interp_code;
  endtask

  // Inputs change at the falling edge, half a cycle away from the edges that
  // sample them. The code seen now was loaded at the last rising edge.
  always @(negedge clk) begin
    track_code();
    case (adc_mode)
      1: begin
        adc_valid <= 1'b1;
        adc_data <= direct_word;
        current_word <= -2;
      end
      2: begin
        for (int m = 0; m < P; m++) begin
          adc_data[m] <= adc_sample(next_stream_word * P + m, m % S, code_history[D]);
        end
        adc_valid <= 1'b1;
        current_word <= next_stream_word;
        next_stream_word <= next_stream_word + 1;
      end
      default: begin
        adc_valid <= 1'b0;
        current_word <= -1;
      end
    endcase
  end

  // PCS LOG
  // What the ADC registered at each edge, and what left the PCS port, for the
  // latency and symbol checks.
  longint adc_word_at_edge[LOG_DEPTH];  // stream word registered at the edge, -1 for none

  always @(posedge clk) begin
    adc_word_at_edge[edge_count%LOG_DEPTH] <= adc_valid ? current_word : -1;
  end

  // Restart the unwrapped code from the code on the port, taken within half a
  // UI of the symbol centres
  task automatic resync_code();
    last_code = interp_code;
    phase_now = longint'($signed(interp_code));
    for (int i = 0; i < HISTORY; i++) begin
      phase_history[i] = phase_now;
      code_history[i]  = interp_code;
    end
  endtask

  // APB DRIVER
  task automatic apb_idle();
    apb_req.psel <= 1'b0;
    apb_req.penable <= 1'b0;
    apb_req.pwrite <= 1'b0;
    apb_req.paddr <= '0;
    apb_req.pprot <= '0;
    apb_req.pwdata <= '0;
    apb_req.pstrb <= '0;
  endtask

  // One transfer from its setup phase; done_edge is the edge W that completes it.
  task automatic apb_transfer(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                              input logic [3:0] strb, output logic [31:0] rdata, output bit err,
                              output longint done_edge);
    @(negedge clk);
    apb_req.psel <= 1'b1;
    apb_req.penable <= 1'b0;
    apb_req.pwrite <= write;
    apb_req.paddr <= addr;
    apb_req.pwdata <= write ? wdata : 32'h0;
    apb_req.pstrb <= write ? strb : 4'h0;
    @(negedge clk);
    apb_req.penable <= 1'b1;
    forever begin
      @(posedge clk);
      if (apb_rsp.pready === 1'b1) break;
    end
    rdata = apb_rsp.prdata;
    err = apb_rsp.pslverr;
    done_edge = edge_count;
    // Leave the bus idle after W, so that a following call sets up at once
    // and completes at W+2.
    apb_req.psel <= 1'b0;
    apb_req.penable <= 1'b0;
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] wdata, output bit err,
                           input logic [3:0] strb = 4'hF);
    logic   [31:0] unused;
    longint        at;
    apb_transfer(1'b1, addr, wdata, strb, unused, err, at);
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] rdata, output bit err);
    longint at;
    apb_transfer(1'b0, addr, 32'h0, 4'h0, rdata, err, at);
  endtask

  // Checked forms for set-up writes that must succeed
  task automatic reg_write(string name, logic [31:0] value);
    bit err;
    int index = find_reg(regs, name);
    if (index < 0) $fatal(1, "no register %s in the map", name);
    apb_write(regs[index].addr, value, err);
    if (err) fail($sformatf("write %s = %h ended with PSLVERR", name, value));
  endtask

  task automatic reg_read(string name, output logic [31:0] value);
    bit err;
    int index = find_reg(regs, name);
    if (index < 0) $fatal(1, "no register %s in the map", name);
    apb_read(regs[index].addr, value, err);
    if (err) fail($sformatf("read %s ended with PSLVERR", name));
  endtask

  // Writes listed in a file, one "ADDR DATA" pair in hex a line
  task automatic run_setup_file(string path);
    int          fd;
    int          count;
    logic [31:0] addr;
    logic [31:0] data;
    bit          err;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    forever begin
      count = $fscanf(fd, "%h %h\n", addr, data);
      if (count != 2) break;
      apb_write(addr[11:0], data, err);
      if (err) fail($sformatf("set-up write %h = %h ended with PSLVERR", addr, data));
    end
    $fclose(fd);
  endtask

  // RESETS
  longint port_release_edge = -1;  // first rising edge after rst_ni rose

  task automatic port_reset_assert();
    #(PERIOD_PS / 3);
    rst_n = 1'b0;
  endtask

  // Releases rst_ni between edges and returns edge R, the second rising edge after it.
  task automatic port_reset_release(output longint reset_edge);
    @(negedge clk);
    #(PERIOD_PS / 5);
    rst_n = 1'b1;
    @(posedge clk);
    port_release_edge = edge_count;
    reset_edge = edge_count + 1;
    resync_code();
  endtask

  task automatic port_reset(int cycles);
    longint reset_edge;
    port_reset_assert();
    repeat (cycles) @(posedge clk);
    port_reset_release(reset_edge);
    wait_edge(reset_edge + 1);
  endtask

  task automatic wait_edge(longint target);
    while (edge_count < target) @(posedge clk);
  endtask

  task automatic dp_reset(bit value);
    reg_write("lane.CTRL", 32'(value));
  endtask

  // MARKER LATENCY
  // A word of random symbols among zero words enters at a known edge and must
  // leave the PCS exactly N edges later. Needs data mode, reset levels and a
  // target of 0, where the lane slices y = x directly.
  task automatic check_marker_latency(longint seed);
    nrx_draw           draw = new(seed);
    logic    [    1:0] level            [P];
    logic    [2*P-1:0] expected;
    logic    [2*P-1:0] background;
    longint            inject_edge;
    longint            seen_edge;
    bit                ones;
    int                latency;

    ones = 1'b1;
    for (int m = 0; m < P; m++) begin
      level[m] = draw.next() % 4;
      if (m == 0 && level[m] == 2'd1) level[m] = 2'd3;
      direct_word[m] = 8'(32 * (2 * int'(level[m]) - 3));
      expected[2*m+:2] = bits_of_gray(level[m]);
      background[2*m+:2] = bits_of_gray(2'd1);
    end

    // zero samples slice to level 1 (y = 0 is not above threshold 0)
    @(negedge clk);
    adc_mode = 1;
    for (int m = 0; m < P; m++) direct_word[m] = '0;
    repeat (2 * N + 8) @(posedge clk);
    for (int m = 0; m < P; m++) direct_word[m] = 8'(32 * (2 * int'(level[m]) - 3));
    inject_edge = edge_count + 1;
    @(posedge clk);
    for (int m = 0; m < P; m++) direct_word[m] = '0;

    seen_edge = -1;
    while (edge_count <= inject_edge + 3 * N + 4) begin
      @(posedge clk);
      if (pcs_valid === 1'b1 && pcs_data === expected) begin
        seen_edge = edge_count;
        break;
      end
    end
    adc_mode = 0;
    if (seen_edge < 0) begin
      fail($sformatf("marker registered at edge %0d never reached the PCS", inject_edge));
      return;
    end
    latency = int'(seen_edge - 1 - inject_edge);
    if (latency != N) begin
      fail($sformatf("marker latency %0d edges, expected N = %0d", latency, N));
    end else begin
      $display("marker latency %0d edges (N = %0d)", latency, N);
    end
  endtask

  // TEST SELECTION
  `include "nrx_tb_tests.svh"
  `include "nrx_tb_seq_tests.svh"
  `include "nrx_tb_mon_tests.svh"
  `include "nrx_tb_adapt_tests.svh"
  `include "nrx_tb_lane_tests.svh"
  `include "nrx_tb_startup_tests.svh"

  initial begin
    string  test;
    string  path;
    longint seed;

    rst_n = 1'b1;  // port_reset() asserts it before the first edge
    adc_valid = 1'b0;
    adc_data = '0;
    direct_word = '0;
    apb_idle();
    for (int i = 0; i < HISTORY; i++) begin
      phase_history[i] = 0;
      code_history[i]  = '0;
    end
    for (int s = 0; s < S; s++) begin
      adc_offset_lsb[s] = 0.0;
      adc_gain[s] = 1.0;
      adc_skew_ui[s] = 0.0;
    end
    nrx_regs_map_build(CFG, regs);

    if (!$value$plusargs("test=%s", test)) $fatal(1, "no +test=NAME");
    if (!$value$plusargs("stim_seed=%d", seed)) seed = 1;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    if ($value$plusargs("trace=%s", path)) begin
      trace_fd = $fopen(path, "w");
      if (trace_fd == 0) $fatal(1, "cannot open %s", path);
      $fwrite(trace_fd, "# nrx-trace v1 cfg=%s P=%0d\n", NAME, P);
    end
    $display("test %s on %s (P = %0d, N = %0d, D = %0d)", test, NAME, P, N, D);

    if (test.len() > 6 && test.substr(0, 5) == "adapt_") run_adapt_test(test, seed);
    else if (test.len() > 5 && test.substr(0, 4) == "lane_") run_lane_test(test, seed);
    else if (test.len() > 8 && test.substr(0, 7) == "startup_") run_startup_test(test, seed);
    else run_test(test, seed);

    if (trace_fd != 0) $fclose(trace_fd);
    if (errors != 0) $fatal(1, "test %s: %0d errors", test, errors);
    $display("test %s: PASS", test);
    $finish;
  end

endmodule
