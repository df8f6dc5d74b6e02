// Unit testbench of the monitor against a cycle model written from the unit note.
`timescale 1ns / 1ps
`include "nrx_typedef.svh"

module tb;
  import nrx_pkg::*;

`ifdef MON_TB_P128
  localparam nrx_cfg_t Cfg = NRX_CFG_LR;
`elsif MON_TB_P4
  localparam nrx_cfg_t Cfg = NRX_CFG_LL_P4;
`else
  localparam nrx_cfg_t Cfg = NRX_CFG_LL_P8;
`endif

  localparam int P = Cfg.par;
  localparam int Bits = 2 * P;
  localparam int Hist = 32;  // depth of the input and pipeline histories, in edges
  localparam int Bins = NRX_HIST_BINS;
  localparam longint CountMax = 64'hFFFF_FFFF;
  localparam longint BinMax = 64'hFF_FFFF;
  localparam longint SumMax = (64'd1 << NRX_SNR_W) - 1;
  localparam int WatchdogCycles = 400000;

  `NRX_TYPEDEF_ALL(Cfg)

  typedef int signed table_st_t[NRX_LEVELS][NRX_LEVELS-1];
  typedef int signed table_ref_t[NRX_LEVELS][NRX_LEVELS];

  // DESIGN
  logic             clk;
  logic             rst_n;
  logic             dp_rst_n;
  nrx_eq_word_t     y;
  nrx_dec_word_t    dec;
  nrx_level_table_t level_table;
  nrx_pcs_word_t    pcs;
  nrx_event_t       events;
  nrx_mon_ctrl_t    ctrl;
  nrx_mon_access_t  access;
  nrx_mon_stat_t    stat;

  nrx_mon #(
      .CFG       (Cfg),
      .y_word_t  (nrx_eq_word_t),
      .dec_word_t(nrx_dec_word_t),
      .pcs_word_t(nrx_pcs_word_t)
  ) u_dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .dp_rst_ni(dp_rst_n),
      .y_i      (y),
      .dec_i    (dec),
      .table_i  (level_table),
      .pcs_i    (pcs),
      .event_i  (events),
      .ctrl_i   (ctrl),
      .access_i (access),
      .stat_o   (stat)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // LEVEL TABLE, FROM THE ARCHITECTURE FORMULAS
  function automatic nrx_level_table_t build_table(int l0, int l1, int l2, int l3, int a);
    nrx_level_table_t result;
    int               lv     [  NRX_LEVELS];
    int               al     [  NRX_LEVELS];
    int               thr    [NRX_LEVELS-1];
    lv = '{l0, l1, l2, l3};
    result = '0;
    for (int h = 0; h < NRX_LEVELS; h++) begin
      al[h] = (a * lv[h] + 64) >>> 7;
      result.level[h] = NRX_LVL_W'(lv[h]);
    end
    result.target = nrx_target_t'(a);
    for (int m = 0; m < NRX_LEVELS - 1; m++) begin
      thr[m] = (lv[m] + lv[m+1]) >>> 1;
      result.threshold[m] = NRX_LVL_W'(thr[m]);
    end
    for (int h = 0; h < NRX_LEVELS; h++) begin
      for (int m = 0; m < NRX_LEVELS - 1; m++) begin
        result.spec_threshold[h][m] = NRX_THR_W'(thr[m] + al[h]);
      end
      for (int j = 0; j < NRX_LEVELS; j++) begin
        result.reference[h][j] = NRX_THR_W'(lv[j] + al[h]);
      end
    end
    return result;
  endfunction

  function automatic int signed st_of(nrx_level_table_t t, int h, int m);
    return int'($signed(t.spec_threshold[h][m]));
  endfunction

  function automatic int signed ref_of(nrx_level_table_t t, int i, int j);
    return int'($signed(t.reference[i][j]));
  endfunction

  // INPUT HISTORY
  // Every input as it stood before edge t is kept at index t mod Hist.
  longint                            edge_count;
  nrx_eq_word_t                      y_hist           [            Hist];
  nrx_level_table_t                  table_hist       [            Hist];
  nrx_mon_ctrl_t                     ctrl_hist        [            Hist];

  // MODEL STATE
  longint                            m_count          [NRX_MON_COUNTERS];
  longint                            m_snap           [NRX_MON_COUNTERS];
  bit                                m_saturate_event;

  bit               [NRX_PRBS_W-1:0] m_poly;
  int                                m_build_left;
  bit               [NRX_PRBS_W-1:0] m_state;
  bit                                m_locked;
  int                                m_run;
  bit                                m_lost;
  int                                m_prbs_bits      [            Hist];
  int                                m_prbs_symbols   [            Hist];
  int                                m_prbs_words     [            Hist];
  bit                                m_loss_counted   [            Hist];
  int                                m_loss_bits      [            Hist];

  int                                m_last_symbol;
  int                                m_eye_at         [            Hist];
  bit                                m_sample_valid   [            Hist];
  int                                m_sample_addr    [            Hist];
  bit                                m_update_valid   [            Hist];
  int                                m_update_addr    [            Hist];
  bit                                m_snr_valid      [            Hist];
  longint                            m_snr_signal     [            Hist];
  longint                            m_snr_error      [            Hist];

  longint                            m_bins           [            Bins];  // -1 while unknown
  bit                                m_clearing;
  int                                m_clear_addr;
  bit                                m_read_pending;
  longint                            m_read_value;

  longint                            m_signal;
  longint                            m_error;
  longint                            m_words;
  int                                m_window;
  bit                                m_running;
  bit                                m_done;

  // Statistics for the test reports
  int                                stat_checks;
  int                                stat_skipped;
  int                                stat_samples;
  int                                stat_bin_reads;
  int                                stat_losses;
  int                                stat_locks;

  function automatic void clear_pipelines();
    for (int i = 0; i < Hist; i++) begin
      m_prbs_bits[i]    = 0;
      m_prbs_symbols[i] = 0;
      m_prbs_words[i]   = 0;
      m_loss_counted[i] = 0;
      m_loss_bits[i]    = 0;
      m_eye_at[i]       = 0;
      m_sample_valid[i] = 0;
      m_update_valid[i] = 0;
      m_snr_valid[i]    = 0;
    end
  endfunction

  function automatic void reset_datapath();
    clear_pipelines();
    m_state       = '0;
    m_locked      = 0;
    m_run         = 0;
    m_lost        = 0;
    m_last_symbol = 0;
  endfunction

  function automatic void reset_port();
    reset_datapath();
    for (int c = 0; c < NRX_MON_COUNTERS; c++) begin
      m_count[c] = 0;
      m_snap[c]  = 0;
    end
    m_saturate_event = 0;
    m_poly           = '0;
    m_build_left     = Bits;
    m_clearing       = 1;
    m_clear_addr     = 0;
    m_read_pending   = 0;
    m_signal         = 0;
    m_error          = 0;
    m_words          = 0;
    m_window         = 0;
    m_running        = 0;
    m_done           = 0;
  endfunction

  // Serial PRBS: the next Bits expected bits after state s, with s[i] = b(t-1-i)
  function automatic void prbs_expect(bit [NRX_PRBS_W-1:0] poly, bit [NRX_PRBS_W-1:0] s,
                                      output bit expected[Bits]);
    for (int j = 0; j < Bits; j++) begin
      bit value;
      value = 0;
      for (int e = 1; e <= NRX_PRBS_W; e++) begin
        if (poly[e-1]) begin
          value ^= (j - e >= 0) ? expected[j-e] : s[e-j-1];
        end
      end
      expected[j] = value;
    end
  endfunction

  function automatic bit [NRX_PRBS_W-1:0] prbs_shift(bit [NRX_PRBS_W-1:0] s, bit stream[Bits]);
    bit [NRX_PRBS_W-1:0] result;
    for (int i = 0; i < NRX_PRBS_W; i++) begin
      result[i] = (i < Bits) ? stream[Bits-1-i] : s[i-Bits];
    end
    return result;
  endfunction

  // MODEL STEP AT EVERY RISING EDGE
  always @(posedge clk) begin
    int t;
    int increment         [NRX_MON_COUNTERS];
    bit locked_before;
    bit restart;
    bit held;
    bit clearing_before;
    int clear_addr_before;

    t             = int'(edge_count % Hist);
    y_hist[t]     = y;
    table_hist[t] = level_table;
    ctrl_hist[t]  = ctrl;

    if (!rst_n) begin
      reset_port();
    end else begin
      // The datapath reset clears its registers as soon as it asserts
      if (!dp_rst_n) reset_datapath();

      // Counter increments of this edge
      for (int c = 0; c < NRX_MON_COUNTERS; c++) increment[c] = 0;
      increment[NRX_COUNT_BIT_ERR]  = m_prbs_bits[t];
      increment[NRX_COUNT_SYM_ERR]  = m_prbs_symbols[t];
      increment[NRX_COUNT_WORD_ERR] = m_prbs_words[t];
      increment[NRX_COUNT_SLIP]     = events.slip;
      increment[NRX_COUNT_FLAG]     = events.flag;
      increment[NRX_COUNT_CLIP]     = events.clip;
      increment[NRX_COUNT_SWAP]     = events.swap;
      increment[NRX_COUNT_WRAP]     = events.wrap;
      increment[NRX_COUNT_EYE]      = m_eye_at[t];

      // PRBS check
      locked_before                 = m_locked;
      restart                       = (ctrl.prbs_poly != m_poly);
      held                          = !ctrl.prbs_enable || (m_build_left > 0) || restart;
      if (dp_rst_n) begin
        bit received[Bits];
        bit expected[Bits];
        int bit_errors;
        int symbol_errors;
        int lock_target;
        int unlock_target;

        if (held) begin
          m_locked = 0;
          m_run    = 0;
        end
        if (pcs.valid) begin
          for (int j = 0; j < Bits; j++) received[j] = pcs.data[j^1] ^ ctrl.prbs_invert;
          if (held || pcs.slip) begin
            m_locked = 0;
            m_run    = 0;
            m_state  = prbs_shift(m_state, received);
          end else begin
            prbs_expect(m_poly, m_state, expected);
            bit_errors    = 0;
            symbol_errors = 0;
            for (int j = 0; j < Bits; j++) bit_errors += (received[j] != expected[j]);
            for (int m = 0; m < P; m++) begin
              symbol_errors += (received[2*m] != expected[2*m]) ||
                  (received[2*m+1] != expected[2*m+1]);
            end
            if (!m_locked) begin
              lock_target = (ctrl.lock_words == 0) ? 1 : int'(ctrl.lock_words);
              m_state     = prbs_shift(m_state, received);
              if (bit_errors != 0) begin
                m_run = 0;
              end else if (m_run + 1 >= lock_target) begin
                m_run    = 0;
                m_locked = 1;
                stat_locks++;
              end else begin
                m_run++;
              end
            end else begin
              m_state = prbs_shift(m_state, expected);
              m_prbs_bits[(t+3)%Hist]    = bit_errors;
              m_prbs_symbols[(t+3)%Hist] = symbol_errors;
              m_prbs_words[(t+3)%Hist]   = (bit_errors != 0);
              m_loss_counted[(t+2)%Hist] = 1;
              m_loss_bits[(t+2)%Hist]    = bit_errors;
            end
          end
        end
        unlock_target = (ctrl.unlock_errors == 0) ? 1 : int'(ctrl.unlock_errors);
        if (m_loss_counted[t] && m_loss_bits[t] >= unlock_target) begin
          m_locked = 0;
          m_run    = 0;
          stat_losses++;
        end
        m_lost = locked_before && !m_locked;
      end

      // Mask build, on the port reset
      if (restart) begin
        m_poly       = ctrl.prbs_poly;
        m_build_left = Bits;
      end else if (m_build_left > 0) begin
        m_build_left--;
      end

      // Word whose decisions are present now: y and table of two edges ago
      clearing_before   = m_clearing;
      clear_addr_before = m_clear_addr;
      if (dp_rst_n) begin
        int ty;
        int to;
        int signed yk;
        int previous;
        int disagree;
        longint signal_sum;
        longint error_sum;

        ty = (t + Hist - 2) % Hist;
        to = (t + Hist - 1) % Hist;
        if (dec.valid) begin
          if (!y_hist[ty].valid) $error("testbench: decisions without their y");
          disagree   = 0;
          signal_sum = 0;
          error_sum  = 0;
          previous   = m_last_symbol;
          for (int k = 0; k < P; k++) begin
            int reference;
            int signed error;
            yk        = int'($signed(y_hist[ty].sample[k]));
            reference = 0;
            for (int m = 0; m < NRX_LEVELS - 1; m++) begin
              if (yk > st_of(table_hist[ty], previous, m) + int'(ctrl_hist[to].eye_offset)) begin
                reference++;
              end
            end
            disagree += (reference != int'(dec.symbol[k]));
            error = yk - ref_of(table_hist[ty], previous, int'(dec.symbol[k]));
            if (error > 127) error = 127;
            if (error < -128) error = -128;
            signal_sum += yk * yk;
            error_sum += error * error;
            previous = int'(dec.symbol[k]);
          end
          m_last_symbol = previous;
          m_eye_at[(t+2)%Hist] = disagree;
          m_snr_valid[(t+3)%Hist] = 1;
          m_snr_signal[(t+3)%Hist] = signal_sum;
          m_snr_error[(t+3)%Hist] = error_sum;
          if (ctrl.hist_enable) begin
            int slot;
            slot = int'(ctrl.hist_slot) % P;
            yk = int'($signed(y_hist[ty].sample[slot]));
            m_sample_valid[t] = 1;
            m_sample_addr[t] = 64 * int'(dec.symbol[slot]) + ((yk + 128) >> 2);
          end
        end

        // Histogram read of the sample registered at the last edge
        if (m_sample_valid[(t+Hist-1)%Hist]) begin
          if (access.hist_read) begin
            stat_skipped++;
          end else begin
            m_update_valid[(t+1)%Hist] = 1;
            m_update_addr[(t+1)%Hist]  = m_sample_addr[(t+Hist-1)%Hist];
          end
        end
      end

      // Histogram write, then the APB read of the same edge
      if (clearing_before) begin
        m_bins[clear_addr_before] = 0;
      end else if (m_update_valid[t]) begin
        int a;
        a = m_update_addr[t];
        if (m_bins[a] >= 0) m_bins[a] = (m_bins[a] == BinMax) ? BinMax : m_bins[a] + 1;
        stat_samples++;
      end
      m_read_pending = access.hist_read;
      if (access.hist_read) begin
        m_read_value = clearing_before ? 0 : m_bins[access.hist_addr];
        stat_bin_reads++;
      end
      if (ctrl.hist_clear) begin
        m_clearing   = 1;
        m_clear_addr = 0;
      end else if (m_clearing) begin
        if (m_clear_addr == Bins - 1) m_clearing = 0;
        m_clear_addr = (m_clear_addr + 1) % Bins;
      end

      // SNR window
      if (ctrl.snr_start) begin
        m_signal  = 0;
        m_error   = 0;
        m_words   = 0;
        m_window  = int'(ctrl.snr_window);
        m_running = 1;
        m_done    = 0;
      end else if (m_running && m_snr_valid[t]) begin
        m_signal = (m_signal + m_snr_signal[t] > SumMax) ? SumMax : m_signal + m_snr_signal[t];
        m_error  = (m_error + m_snr_error[t] > SumMax) ? SumMax : m_error + m_snr_error[t];
        m_words++;
        if (m_words == (64'd1 << m_window)) begin
          m_running = 0;
          m_done    = 1;
        end
      end

      // Counters
      m_saturate_event = 0;
      for (int c = 0; c < NRX_MON_COUNTERS; c++) begin
        longint count_before;
        count_before = m_count[c];
        if (access.capture) m_snap[c] = count_before;
        if (access.clear || access.read_clear[c]) begin
          m_count[c] = increment[c];
        end else begin
          m_count[c] = (count_before + increment[c] > CountMax) ? CountMax : count_before + increment[c];
        end
        if (m_count[c] == CountMax && count_before != CountMax) m_saturate_event = 1;
      end

      // Entries of this edge are used up
      m_prbs_bits[t]                  = 0;
      m_prbs_symbols[t]               = 0;
      m_prbs_words[t]                 = 0;
      m_loss_counted[t]               = 0;
      m_eye_at[t]                     = 0;
      m_update_valid[t]               = 0;
      m_snr_valid[t]                  = 0;
      m_sample_valid[(t+Hist-1)%Hist] = 0;
    end
    edge_count++;
  end

  // CHECKS AFTER EVERY EDGE
  int errors;

  task automatic check_outputs();
    for (int c = 0; c < NRX_MON_COUNTERS; c++) begin
      if (longint'(stat.count[c]) != m_count[c] || longint'(stat.snap[c]) != m_snap[c] ||
          stat.saturated[c] != (m_count[c] == CountMax)) begin
        errors++;
        if (errors < 20) begin
          $error("edge %0d: counter %0d is %0d (snap %0d), expected %0d (snap %0d)", edge_count, c,
                 stat.count[c], stat.snap[c], m_count[c], m_snap[c]);
        end
      end
    end
    if (stat.saturate_event !== m_saturate_event || stat.prbs_locked !== m_locked ||
        stat.prbs_lost !== m_lost || stat.prbs_building !== (m_build_left > 0) ||
        stat.hist_busy !== m_clearing) begin
      errors++;
      if (errors < 20) begin
        $error(
            "edge %0d: flags sat %b locked %b lost %b building %b busy %b, expected %b %b %b %b %b",
            edge_count, stat.saturate_event, stat.prbs_locked, stat.prbs_lost, stat.prbs_building,
            stat.hist_busy, m_saturate_event, m_locked, m_lost, m_build_left > 0, m_clearing);
      end
    end
    if (m_read_pending && (m_read_value < 0 || longint'(stat.hist_data) != m_read_value)) begin
      errors++;
      if (errors < 20) begin
        $error("edge %0d: bin read %0d, expected %0d", edge_count, stat.hist_data, m_read_value);
      end
    end
    if (longint'(stat.signal_power) != m_signal || longint'(stat.error_power) != m_error ||
        stat.snr_running !== m_running || stat.snr_done !== m_done) begin
      errors++;
      if (errors < 20) begin
        $error("edge %0d: SNR sums %0d %0d run %b done %b, expected %0d %0d %b %b", edge_count,
               stat.signal_power, stat.error_power, stat.snr_running, stat.snr_done, m_signal,
               m_error, m_running, m_done);
      end
    end
    stat_checks++;
  endtask

  // STIMULUS STATE
  // y words enter with their decisions two edges later, as the DFE gives them.
  typedef enum int {
    TrafficRandom,
    TrafficChannel
  } traffic_e;

  traffic_e traffic;
  real noise_sigma;
  int word_valid_percent;
  nrx_dec_word_t dec_line[2];
  int tx_last;
  int dfe_last;

  bit [NRX_PRBS_W-1:0] source_poly;
  bit source_invert;
  bit [NRX_PRBS_W-1:0] source_state;
  int pcs_valid_percent;
  int random_errors_per_mille;

  int flip_bits[$];  // stream bits of the next PCS word to invert
  int access_percent;
  logic [NRX_MON_COUNTERS-1:0][NRX_CNT_W-1:0] near;  // counts loaded by the saturation test
  longint near_sum;  // sums loaded by the saturation test
  longint near_error;
  int hist_read_percent;
  bit random_events;

  function automatic real gaussian();
    real sum;
    sum = 0.0;
    for (int i = 0; i < 12; i++) sum += real'($urandom_range(0, 65535)) / 65536.0;
    return sum - 6.0;
  endfunction

  function automatic int clamp8(int value);
    return (value > 127) ? 127 : ((value < -128) ? -128 : value);
  endfunction

  // New y word and its decisions
  task automatic next_word();
    nrx_eq_word_t  word;
    nrx_dec_word_t decided;
    bit            valid;

    valid = ($urandom_range(0, 99) < word_valid_percent) && dp_rst_n;
    word = '0;
    decided = '0;
    word.valid = valid;
    decided.valid = valid;
    for (int k = 0; k < P; k++) begin
      if (traffic == TrafficRandom) begin
        word.sample[k] = NRX_Y_W'($urandom);
        decided.symbol[k] = NRX_SYM_W'($urandom);
      end else begin
        int symbol;
        int value;
        int d;
        symbol = $urandom_range(0, 3);
        value = ref_of(level_table, tx_last, symbol) + $rtoi(noise_sigma * gaussian());
        word.sample[k] = NRX_Y_W'(clamp8(value));
        d = 0;
        for (int m = 0; m < NRX_LEVELS - 1; m++) begin
          if (clamp8(value) > st_of(level_table, dfe_last, m)) d++;
        end
        decided.symbol[k] = NRX_SYM_W'(d);
        if (valid) begin
          tx_last  = symbol;
          dfe_last = d;
        end
      end
      decided.flag[k] = 1'($urandom);
    end
    y           = word;
    dec         = dec_line[1];
    dec_line[1] = dec_line[0];
    dec_line[0] = decided;
  endtask

  function automatic bit source_bit();
    bit value;
    value = 0;
    for (int e = 1; e <= NRX_PRBS_W; e++) begin
      if (source_poly[e-1]) value ^= source_state[e-1];
    end
    source_state = {source_state[NRX_PRBS_W-2:0], value};
    return value;
  endfunction

  // New PCS word: flip_bits lists the stream bits to invert, slip drops one symbol first
  task automatic next_pcs(bit valid, bit slip);
    bit stream[Bits];
    pcs = '0;
    if (!valid) begin
      pcs.data = {Bits{1'b1}};
    end else begin
      if (slip) begin
        void'(source_bit());
        void'(source_bit());
      end
      for (int j = 0; j < Bits; j++) stream[j] = source_bit() ^ source_invert;
      foreach (flip_bits[i]) stream[flip_bits[i]] = !stream[flip_bits[i]];
      for (int j = 0; j < Bits; j++) begin
        if (random_errors_per_mille > 0 && $urandom_range(0, 999) < random_errors_per_mille) begin
          stream[j] = !stream[j];
        end
        pcs.data[j^1] = stream[j];
      end
      pcs.valid = 1'b1;
      pcs.slip  = slip;
    end
  endtask

  task automatic drive_events();
    events = '0;
    if (random_events) begin
      events.clip = 8'($urandom_range(0, 3) == 0 ? $urandom : 0);
      events.swap = ($urandom_range(0, 7) == 0);
      events.wrap = ($urandom_range(0, 7) == 0);
      events.flag = 8'($urandom_range(0, P));
    end
    events.slip = pcs.valid && pcs.slip;
  endtask

  task automatic drive_access();
    access = '0;
    if ($urandom_range(0, 99) < access_percent) begin
      for (int c = 0; c < NRX_MON_COUNTERS; c++) access.read_clear[c] = ($urandom_range(0, 3) == 0);
      access.capture = ($urandom_range(0, 3) == 0);
      access.clear   = ($urandom_range(0, 7) == 0);
    end
    if ($urandom_range(0, 99) < hist_read_percent) begin
      access.hist_read = 1'b1;
      access.hist_addr = 8'($urandom);
    end
  endtask

  // DRIVER
  // One process checks what each edge left and drives the next inputs at the
  // falling edge, so the tests only post requests and wait for it.
  event driven;
  bit   request_pcs_valid;
  bit   request_slip;
  bit   driver_hold;  // words kept as the reset tasks set them, accesses go on
  bit   checking;  // from the end of the first port reset

  always @(negedge clk) begin
    if (checking) check_outputs();
    ctrl.hist_clear = 1'b0;
    ctrl.snr_start  = 1'b0;
    if (!driver_hold) begin
      next_word();
      next_pcs(request_pcs_valid, request_slip);
      flip_bits = {};
    end
    drive_events();
    drive_access();
    ->driven;
  end

  // One cycle: the next edge samples what the driver sets now
  task automatic cycle(bit pcs_valid = 0, bit slip = 0);
    request_pcs_valid = pcs_valid;
    request_slip      = slip;
    @(driven);
  endtask

  task automatic run(int cycles);
    repeat (cycles) cycle($urandom_range(0, 99) < pcs_valid_percent);
  endtask

  task automatic port_reset();
    driver_hold = 1'b1;
    @(driven);
    rst_n    = 1'b0;
    dp_rst_n = 1'b0;
    dec_line = '{default: '0};
    tx_last  = 0;
    dfe_last = 0;
    y        = '0;
    dec      = '0;
    pcs      = '0;
    access   = '0;
    events   = '0;
    repeat (3) @(driven);
    rst_n       = 1'b1;
    dp_rst_n    = 1'b1;
    driver_hold = 1'b0;
    checking    = 1'b1;
  endtask

  task automatic datapath_reset(int cycles);
    driver_hold = 1'b1;
    @(driven);
    dp_rst_n  = 1'b0;
    dec_line  = '{default: '0};
    dfe_last  = 0;
    y.valid   = 1'b0;
    dec.valid = 1'b0;
    pcs.valid = 1'b0;
    repeat (cycles) @(driven);
    dp_rst_n    = 1'b1;
    driver_hold = 1'b0;
  endtask

  // Counts read straight from the design, for checks by construction
  function automatic longint counter(nrx_count_e c);
    return longint'(stat.count[c]);
  endfunction

  task automatic expect_true(bit condition, string what);
    if (!condition) begin
      errors++;
      $error("check failed: %s", what);
    end
  endtask

  // TESTS
  typedef struct {
    string               name;
    bit [NRX_PRBS_W-1:0] poly;
    bit                  invert;
  } pattern_t;

  pattern_t patterns[] = '{
      '{"PRBS7", 31'h0000_0060, 1'b0},
      '{"PRBS9", 31'h0000_0110, 1'b0},
      '{"PRBS11", 31'h0000_0500, 1'b0},
      '{"PRBS13", 31'h0000_1803, 1'b0},
      '{"PRBS15", 31'h0000_6000, 1'b0},
      '{"PRBS23", 31'h0042_0000, 1'b1},
      '{"PRBS31", 31'h4800_0000, 1'b1},
      '{"x^20+x^3+1", 31'h0008_0004, 1'b0},
      '{"x^5+x^3+1", 31'h0000_0014, 1'b0}
  };

  task automatic use_pattern(pattern_t pattern);
    ctrl.prbs_poly   = pattern.poly;
    ctrl.prbs_invert = pattern.invert;
    source_poly      = pattern.poly;
    source_invert    = pattern.invert;
    source_state     = NRX_PRBS_W'($urandom) | 31'd1;
  endtask

  task automatic wait_lock(int limit, string what);
    int waited;
    waited = 0;
    while (!stat.prbs_locked && waited < limit) begin
      cycle(1);
      waited++;
    end
    expect_true(stat.prbs_locked, $sformatf("%s locks within %0d words", what, limit));
  endtask

  task automatic test_prbs();
    int flips[$];
    longint bits_before;
    longint symbols_before;
    longint words_before;
    longint slips_before;

    random_events      = 0;
    pcs_valid_percent  = 100;
    ctrl.prbs_enable   = 1'b1;
    ctrl.lock_words    = 8'd4;
    ctrl.unlock_errors = 8'd8;

    // Every pattern locks on clean data and stays locked without errors
    foreach (patterns[i]) begin
      use_pattern(patterns[i]);
      run(Bits + 2);
      wait_lock(64, patterns[i].name);
      bits_before = counter(NRX_COUNT_BIT_ERR);
      repeat (200) cycle($urandom_range(0, 3) != 0);
      expect_true(stat.prbs_locked && counter(NRX_COUNT_BIT_ERR) == bits_before, $sformatf(
                  "%s stays locked with no error", patterns[i].name));
      $display("%s locked, no error in 200 cycles", patterns[i].name);
    end

    // Errors at known bits
    use_pattern(patterns[6]);
    run(Bits + 2);
    wait_lock(64, "PRBS31 again");
    for (int trial = 0; trial < 40; trial++) begin
      int slot;
      int expected_bits;
      int expected_symbols;
      flips = {};
      slot  = $urandom_range(0, P - 1);
      case (trial % 4)
        0: flips = {2 * slot + $urandom_range(0, 1)};
        1: flips = {2 * slot, 2 * slot + 1};
        2: flips = {2 * slot, 2 * ((slot + 1) % P) + 1, 2 * ((slot + 2) % P)};
        default: flips = {0, Bits - 1};
      endcase
      expected_bits = flips.size();
      expected_symbols = (trial % 4 == 1) ? 1 : flips.size();
      if (trial % 4 == 3 && P == 1) expected_symbols = 1;
      bits_before    = counter(NRX_COUNT_BIT_ERR);
      symbols_before = counter(NRX_COUNT_SYM_ERR);
      words_before   = counter(NRX_COUNT_WORD_ERR);
      flip_bits = flips;
      cycle(1);
      repeat (5) cycle(1);
      expect_true(
          counter(NRX_COUNT_BIT_ERR) - bits_before == expected_bits && counter(NRX_COUNT_SYM_ERR
          ) - symbols_before == expected_symbols && counter(NRX_COUNT_WORD_ERR
          ) - words_before == 1 && stat.prbs_locked, $sformatf(
          "trial %0d: %0d bits in %0d symbols counted", trial, expected_bits, expected_symbols));
    end

    // A threshold above the errors of a word keeps lock, whatever P
    ctrl.unlock_errors = 8'd200;
    flips = {};
    for (int j = 0; j < Bits; j += 2) flips.push_back(j);
    flip_bits = flips;
    cycle(1);
    repeat (4) cycle(1);
    expect_true(stat.prbs_locked, "half the bits of a word in error stay below a threshold of 200");
    ctrl.unlock_errors = 8'd8;

    // A word of many errors drops lock, and lock returns
    flips = {};
    for (int j = 0; j < Bits; j++) flips.push_back(j);
    flip_bits = flips;
    cycle(1);
    repeat (4) cycle(1);
    expect_true(!stat.prbs_locked, "a word of errors drops lock");
    wait_lock(16, "relock after errors");

    // A slip is counted, unlocks the checker, and lock returns after lock_words words
    slips_before = counter(NRX_COUNT_SLIP);
    bits_before  = counter(NRX_COUNT_BIT_ERR);
    cycle(1, 1);
    cycle(1);
    expect_true(!stat.prbs_locked && counter(NRX_COUNT_SLIP) == slips_before + 1,
                "the slip word unlocks and is counted");
    repeat ((NRX_PRBS_W + Bits - 1) / Bits - 1 + int'(ctrl.lock_words) - 1) begin
      cycle(1);
      expect_true(!stat.prbs_locked, "no lock before lock_words clean words");
    end
    cycle(1);
    expect_true(stat.prbs_locked, "lock after lock_words clean words");
    repeat (5) cycle(1);
    expect_true(counter(NRX_COUNT_BIT_ERR) == bits_before, "no error counted for a slip");

    // A new polynomial rebuilds the masks, then the checker locks on the new pattern
    use_pattern(patterns[$urandom_range(0, patterns.size()-1)]);
    run(Bits + 4);
    wait_lock(64, "lock after a polynomial change");

    // Random errors, slips and gaps under the model
    random_errors_per_mille = 2;
    repeat (1500) cycle($urandom_range(0, 4) != 0, $urandom_range(0, 99) == 0);
    random_errors_per_mille = 0;
    $display("PRBS: %0d locks, %0d losses of lock in the model", stat_locks, stat_losses);
  endtask

  task automatic test_hist();
    traffic           = TrafficChannel;
    noise_sigma       = 12.0;
    ctrl.hist_enable  = 1'b1;
    hist_read_percent = 25;
    for (int phase = 0; phase < 6; phase++) begin
      ctrl.hist_slot = 7'($urandom);
      run(400);
      if (phase == 3) begin
        ctrl.hist_clear = 1'b1;
        run(100);
      end
    end
    // Every bin read in turn with traffic running
    hist_read_percent = 0;
    for (int b = 0; b < Bins; b++) begin
      cycle(0);
      access.hist_read = 1'b1;
      access.hist_addr = 8'(b);
    end
    cycle(0);

    // Saturation of a bin. With a = 0 and no noise every sample of level 2
    // lands in bin 166 (y = 24), which shares macro row 83 with bin 167.
    ctrl.hist_enable = 1'b0;
    run(6);
    level_table    = build_table(-72, -24, 24, 72, 0);
    noise_sigma    = 0.0;
    ctrl.hist_slot = 7'd3;
    force u_dut.u_hist.u_ram.g_macro.u_macro.memory_q[83] = {
      16'h0, NRX_HIST_W'(m_bins[167]), NRX_HIST_W'(BinMax - 3)
    };
    @(posedge clk);
    #0.1;
    release u_dut.u_hist.u_ram.g_macro.u_macro.memory_q[83];
    m_bins[166] = BinMax - 3;
    cycle(0);
    ctrl.hist_enable = 1'b1;
    run(200);
    cycle(0);
    access.hist_read = 1'b1;
    access.hist_addr = 8'd166;
    cycle(0);
    expect_true(longint'(stat.hist_data) == BinMax, "bin 166 saturates");
    $display("histogram: %0d samples counted, %0d skipped, %0d bin reads", stat_samples,
             stat_skipped, stat_bin_reads);
    expect_true(stat_skipped > 20 && stat_samples > 1000, "histogram traffic and skips seen");
  endtask

  task automatic test_eye();
    int counts[$];
    int offsets[] = '{0, 2, 4, 8, 16, 24, 31, 32, 40};
    traffic     = TrafficChannel;
    noise_sigma = 6.0;
    for (int i = 0; i < offsets.size(); i++) begin
      longint count_before;
      ctrl.eye_offset = 8'(offsets[i]);
      run(8);
      count_before = counter(NRX_COUNT_EYE);
      run(300);
      counts.push_back(int'(counter(NRX_COUNT_EYE) - count_before));
      $display("eye offset %0d: %0d disagreements in 300 words", offsets[i], counts[i]);
    end
    expect_true(counts[0] == 0, "no disagreement at offset 0");
    for (int i = 1; i < counts.size(); i++) begin
      expect_true(counts[i] >= counts[i-1] || counts[i] + 30 >= counts[i-1],
                  "disagreements grow with the offset");
    end
    expect_true(counts[counts.size()-1] > counts[1], "disagreements rise with the offset");
    ctrl.eye_offset = -8'sd16;
    run(300);
  endtask

  task automatic test_snr();
    real sigmas[] = '{2.0, 5.0, 10.0};
    traffic = TrafficChannel;
    foreach (sigmas[i]) begin
      real snr_db;
      noise_sigma = sigmas[i];
      run(10);
      ctrl.snr_start  = 1'b1;
      ctrl.snr_window = (P < 128) ? 5'd10 : 5'd7;
      cycle(0);
      while (!(stat.snr_done && !stat.snr_running)) cycle(0);
      snr_db = 10.0 * $log10(real'(stat.signal_power) / real'(stat.error_power) - 1.0);
      $display("SNR window at sigma %0.1f: signal %0d, error %0d, %0.1f dB", sigmas[i],
               stat.signal_power, stat.error_power, snr_db);
      expect_true(
          real'(stat.error_power) / (real'(1 << ctrl.snr_window) * P) >
                  0.5 * sigmas[i] * sigmas[i] &&
                  real'(stat.error_power) / (real'(1 << ctrl.snr_window) * P) <
                  2.0 * sigmas[i] * sigmas[i] + 1.0,
          "error power near the noise variance");
      run(20);
    end
    // Saturation of both sums: they are loaded near 2^48 inside a window
    ctrl.snr_start  = 1'b1;
    ctrl.snr_window = 5'd6;
    run(8);
    near_sum   = (64'd1 << NRX_SNR_W) - 1 - 64'($urandom_range(0, 1 << 20));
    near_error = (64'd1 << NRX_SNR_W) - 1 - 64'($urandom_range(0, 100));
    force u_dut.u_snr.signal_q = NRX_SNR_W'(near_sum);
    force u_dut.u_snr.error_sum_q = NRX_SNR_W'(near_error);
    @(posedge clk);
    #0.1;
    release u_dut.u_snr.signal_q;
    release u_dut.u_snr.error_sum_q;
    m_signal = near_sum;
    m_error  = near_error;
    while (!stat.snr_done) cycle(0);
    expect_true(longint'(stat.signal_power) == SumMax && longint'(stat.error_power) == SumMax,
                "both sums saturate at 2^48 - 1");
    run(10);

    // A start during a window begins a new one
    ctrl.snr_start  = 1'b1;
    ctrl.snr_window = 5'd6;
    run(30);
    ctrl.snr_start  = 1'b1;
    ctrl.snr_window = 5'd0;
    run(10);
  endtask

  task automatic test_count();
    random_events     = 1;
    access_percent    = 30;
    pcs_valid_percent = 50;
    run(2000);
    // Read-to-clear on the edge of an increment, by construction
    random_events  = 0;
    access_percent = 0;
    for (int trial = 0; trial < 20; trial++) begin
      longint seen;
      int     first;
      int     second;
      first  = $urandom_range(1, 200);
      second = $urandom_range(1, 200);
      cycle(0);
      events.clip = 8'(first);
      seen = counter(NRX_COUNT_CLIP);
      cycle(0);
      expect_true(counter(NRX_COUNT_CLIP) == seen + first, "increment counted");
      seen = counter(NRX_COUNT_CLIP);  // what a read in this access cycle returns
      events.clip = 8'(second);
      access.read_clear[NRX_COUNT_CLIP] = 1'b1;
      if (trial % 2 == 1) access.capture = 1'b1;
      cycle(0);
      expect_true(counter(NRX_COUNT_CLIP) == second,
                  "read-to-clear keeps the increment of its edge");
      expect_true(trial % 2 == 0 || longint'(stat.snap[NRX_COUNT_CLIP]) == seen,
                  "capture on the same edge takes the count before it");
    end
    random_events  = 1;
    access_percent = 30;

    // Saturation: every counter is loaded near its maximum, out of reach of
    // one increment, so the load edge itself saturates nothing.
    for (int round = 0; round < 3; round++) begin
      access_percent = 0;
      random_events  = 0;
      cycle(0);
      access.clear = 1'b1;
      repeat (2) cycle(0);
      for (int c = 0; c < NRX_MON_COUNTERS; c++) begin
        near[c] = NRX_CNT_W'(CountMax - longint'($urandom_range(520, 600)));
      end
      force u_dut.u_count.count_q = near;
      @(posedge clk);
      #0.1;
      release u_dut.u_count.count_q;
      for (int c = 0; c < NRX_MON_COUNTERS; c++) m_count[c] = longint'(near[c]);
      m_saturate_event = 0;
      random_events    = 1;
      access_percent   = (round == 2) ? 10 : 0;
      run(400);
      if (round < 2) begin
        expect_true(stat.saturated[NRX_COUNT_FLAG] && stat.saturated[NRX_COUNT_CLIP],
                    "flag and clip counters saturated");
      end
    end
    access_percent = 0;
  endtask

  task automatic test_resets();
    random_events     = 1;
    access_percent    = 20;
    hist_read_percent = 20;
    pcs_valid_percent = 80;
    ctrl.hist_enable  = 1'b1;
    for (int round = 0; round < 6; round++) begin
      ctrl.snr_start  = 1'b1;
      ctrl.snr_window = 5'd5;
      run($urandom_range(20, 300));
      datapath_reset($urandom_range(1, 5));
      // Access in the first cycle after the release
      access               = '0;
      access.hist_read     = 1'b1;
      access.hist_addr     = 8'($urandom);
      access.read_clear[0] = 1'b1;
      run($urandom_range(20, 300));
      if (round % 2 == 1) begin
        port_reset();
        access           = '0;
        access.hist_read = 1'b1;
        access.capture   = 1'b1;
        run(Bits + 300);
      end
    end
  endtask

  task automatic test_random();
    random_events           = 1;
    access_percent          = 15;
    hist_read_percent       = 20;
    pcs_valid_percent       = 85;
    random_errors_per_mille = 1;
    ctrl.hist_enable        = 1'b1;
    for (int round = 0; round < 10; round++) begin
      traffic = ($urandom_range(0, 1) == 0) ? TrafficRandom : TrafficChannel;
      noise_sigma = real'($urandom_range(0, 16));
      ctrl.hist_slot = 7'($urandom);
      ctrl.eye_offset = 8'($urandom_range(0, 80)) - 8'd40;
      ctrl.lock_words = 8'($urandom_range(0, 6));
      ctrl.unlock_errors = ($urandom_range(0, 3) == 0) ? 8'($urandom) : 8'($urandom_range(0, 6));
      level_table = build_table(-96 + $urandom_range(0, 20), -32, 32 + $urandom_range(0, 10), 96,
                                $urandom_range(0, 100));
      if ($urandom_range(0, 2) == 0) use_pattern(patterns[$urandom_range(0, patterns.size()-1)]);
      if ($urandom_range(0, 3) == 0) ctrl.hist_clear = 1'b1;
      if ($urandom_range(0, 1) == 0) begin
        ctrl.snr_start  = 1'b1;
        ctrl.snr_window = 5'($urandom_range(0, 8));
      end
      ctrl.prbs_enable = ($urandom_range(0, 5) != 0);
      repeat ($urandom_range(
          100, 500
      )) begin
        cycle($urandom_range(0, 99) < pcs_valid_percent, $urandom_range(0, 199) == 0);
        if ($urandom_range(0, 300) == 0) level_table = build_table(-72, -24, 24, 72, 64);
      end
      if ($urandom_range(0, 4) == 0) datapath_reset($urandom_range(1, 4));
    end
  endtask

  // WATCHDOG
  int cycles;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WatchdogCycles) $fatal(1, "watchdog: %0d cycles", cycles);
  end

  // MAIN
  initial begin
    string test;

    cycles                  = 0;
    errors                  = 0;
    edge_count              = 0;
    traffic                 = TrafficRandom;
    noise_sigma             = 4.0;
    word_valid_percent      = 90;
    pcs_valid_percent       = 0;
    random_errors_per_mille = 0;
    access_percent          = 0;
    hist_read_percent       = 0;
    random_events           = 0;
    for (int b = 0; b < Bins; b++) m_bins[b] = -1;
    level_table        = build_table(-72, -24, 24, 72, 64);
    ctrl               = '0;
    ctrl.prbs_poly     = 31'h4800_0000;
    ctrl.lock_words    = 8'd4;
    ctrl.unlock_errors = 8'd32;
    ctrl.snr_window    = 5'd4;
    source_poly        = 31'h4800_0000;
    source_state       = 31'h1234_5678;
    rst_n              = 1'b0;
    dp_rst_n           = 1'b0;
    y                  = '0;
    dec                = '0;
    pcs                = '0;
    events             = '0;
    access             = '0;
    reset_port();

    if (!$value$plusargs("test=%s", test)) test = "random";
    port_reset();
    run(Bins + Bits + 10);

    case (test)
      "prbs":   test_prbs();
      "hist":   test_hist();
      "eye":    test_eye();
      "snr":    test_snr();
      "count":  test_count();
      "resets": test_resets();
      "random": test_random();
      default:  $fatal(1, "unknown test %s", test);
    endcase
    run(20);

    $display("%0d edges checked against the model, %0d samples, %0d skipped, %0d bin reads",
             stat_checks, stat_samples, stat_skipped, stat_bin_reads);
    if (stat_checks < 1000) begin
      errors++;
      $error("too few checked edges");
    end
    if (errors != 0) begin
      $error("FAIL: %0d errors", errors);
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
