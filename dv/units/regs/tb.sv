// Unit testbench of the register block against a reference built from the register map.
`timescale 1ns / 1ps

module tb;
  import nrx_pkg::*;
  import nrx_preset_pkg::*;
  import nrx_regs_tb_pkg::*;

`ifdef NRX_REGS_TB_LL
  localparam nrx_cfg_t CFG = NRX_CFG_LL;
`else
  localparam nrx_cfg_t CFG = NRX_CFG_LR;
`endif
  localparam int unsigned Counters = NRX_MON_COUNTERS;
  localparam int unsigned IrqBits = 13;
  localparam int unsigned RandomTransfers = 5000;
  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned ReadyEdges = 3;  // rst_ni release to PREADY, in edges

  // CLOCK AND RESETS
  logic clk = 1'b0;
  logic rst_n;
  logic rst_sync_n;
  logic dp_rst_n;
  logic dp_reset;

  always #1.2045 clk = !clk;

  nrx_rst_sync u_rst_sync (
      .clk_i (clk),
      .rst_ni(rst_n),
      .rst_no(rst_sync_n)
  );

  // Same datapath reset register as the top level
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) dp_rst_n <= 1'b0;
    else dp_rst_n <= !dp_reset;
  end

  // DESIGN
  nrx_apb_req_t     req;
  nrx_apb_rsp_t     rsp;
  logic             irq;
  nrx_adcif_ctrl_t  adcif_ctrl;
  nrx_adcif_stat_t  adcif_stat;
  nrx_agc_ctrl_t    agc_ctrl;
  nrx_agc_stat_t    agc_stat;
  nrx_ffe_ctrl_t    ffe_ctrl;
  nrx_ffe_stat_t    ffe_stat;
  logic             ffe_owned;
  nrx_adapt_ctrl_t  adapt_ctrl;
  nrx_adapt_stat_t  adapt_stat;
  nrx_levels_ctrl_t levels_ctrl;
  nrx_levels_stat_t levels_stat;
  logic             levels_owned;
  logic             target_owned;
  nrx_level_table_t level_table;
  nrx_dfe_ctrl_t    dfe_ctrl;
  nrx_mlse_ctrl_t   mlse_ctrl;
  nrx_cdr_ctrl_t    cdr_ctrl;
  nrx_cdr_ctrl_t    cdr_effective;
  nrx_cdr_stat_t    cdr_stat;
  nrx_demap_ctrl_t  demap_ctrl;
  nrx_mon_ctrl_t    mon_ctrl;
  nrx_mon_access_t  mon_access;
  nrx_mon_stat_t    mon_stat;
  nrx_seq_ctrl_t    seq_ctrl;
  nrx_seq_cmd_t     seq_cmd;
  nrx_seq_cmd_t     seq_cmd_in;
  nrx_seq_stat_t    seq_stat;
  nrx_event_t       events;

  // The sub-ADC freezes come back as a disabled sequencer passes them on
  always_comb begin
    seq_cmd_in = seq_cmd;
    seq_cmd_in.adc_freeze[NRX_ADC_OFFSET] = adcif_ctrl.offset_freeze;
    seq_cmd_in.adc_freeze[NRX_ADC_GAIN] = adcif_ctrl.gain_freeze;
    seq_cmd_in.adc_freeze[NRX_ADC_SKEW] = adcif_ctrl.skew_freeze;
  end

  nrx_regs #(
      .CFG      (CFG),
      .apb_req_t(nrx_apb_req_t),
      .apb_rsp_t(nrx_apb_rsp_t)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_sync_n),
      .dp_rst_ni      (dp_rst_n),
      .apb_req_i      (req),
      .apb_rsp_o      (rsp),
      .dp_reset_o     (dp_reset),
      .irq_o          (irq),
      .adcif_ctrl_o   (adcif_ctrl),
      .adcif_stat_i   (adcif_stat),
      .agc_ctrl_o     (agc_ctrl),
      .agc_stat_i     (agc_stat),
      .ffe_ctrl_o     (ffe_ctrl),
      .ffe_stat_i     (ffe_stat),
      .ffe_owned_i    (ffe_owned),
      .adapt_ctrl_o   (adapt_ctrl),
      .adapt_stat_i   (adapt_stat),
      .levels_ctrl_o  (levels_ctrl),
      .levels_stat_i  (levels_stat),
      .levels_owned_i (levels_owned),
      .target_owned_i (target_owned),
      .table_i        (level_table),
      .dfe_ctrl_o     (dfe_ctrl),
      .mlse_ctrl_o    (mlse_ctrl),
      .cdr_ctrl_o     (cdr_ctrl),
      .cdr_effective_i(cdr_effective),
      .cdr_stat_i     (cdr_stat),
      .demap_ctrl_o   (demap_ctrl),
      .mon_ctrl_o     (mon_ctrl),
      .mon_access_o   (mon_access),
      .mon_stat_i     (mon_stat),
      .seq_ctrl_o     (seq_ctrl),
      .seq_cmd_i      (seq_cmd_in),
      .seq_stat_i     (seq_stat),
      .event_i        (events)
  );

  // UNIT MODELS
  // Behaviour of the units behind the strobes and access signals, as their
  // notes describe it.
  logic        [NRX_MAX_TAPS-1:0][NRX_COEF_W-1:0] model_shadow;
  logic        [NRX_MAX_TAPS-1:0][NRX_COEF_W-1:0] model_active;
  logic signed [  NRX_LEVELS-1:0][ NRX_LVL_W-1:0] model_level;
  logic signed [     NRX_A_W-1:0]                 model_target;
  logic [NRX_MAX_SUB_ADCS-1:0][NRX_OFF_W-1:0] model_offset;
  logic [NRX_MAX_SUB_ADCS-1:0][NRX_GAIN_W-1:0] model_gain;
  logic [NRX_MAX_SUB_ADCS-1:0][NRX_SKEW_W-1:0] drive_skew;
  logic [Counters-1:0][31:0] model_count;
  logic [Counters-1:0][31:0] model_snap;
  logic [Counters-1:0][7:0] increment;
  logic [NRX_HIST_W-1:0] model_bin[NRX_HIST_BINS];
  logic [NRX_HIST_W-1:0] model_hist_data;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    logic [NRX_MAX_TAPS-1:0][NRX_COEF_W-1:0] shadow_next;
    if (!rst_sync_n) begin
      model_shadow <= '0;
      model_active <= '0;
      for (int t = 0; t < CFG.taps; t++) begin
        model_shadow[t] <= nrx_preset_tap(CFG, 0, t);
        model_active[t] <= nrx_preset_tap(CFG, 0, t);
      end
      model_level <= {8'sd36, 8'sd12, -8'sd12, -8'sd36};
      model_target <= nrx_preset_target(CFG, 0);
      for (int j = 0; j < NRX_MAX_SUB_ADCS; j++) begin
        model_offset[j] <= '0;
        model_gain[j]   <= NRX_GAIN_W'(512);
      end
      model_count <= '0;
      model_snap  <= '0;
    end else begin
      shadow_next = model_shadow;
      if (ffe_ctrl.bank.write) shadow_next[ffe_ctrl.bank.tap] = ffe_ctrl.bank.value;
      model_shadow <= shadow_next;
      if (ffe_ctrl.bank.swap) model_active <= shadow_next;
      for (int m = 0; m < NRX_LEVELS; m++) begin
        if (levels_ctrl.level_write[m]) model_level[m] <= levels_ctrl.level_value[m];
      end
      if (levels_ctrl.target_write) model_target <= levels_ctrl.target_value;
      for (int j = 0; j < NRX_MAX_SUB_ADCS; j++) begin
        if (adcif_ctrl.offset_write[j]) model_offset[j] <= adcif_ctrl.offset[j];
        if (adcif_ctrl.gain_write[j]) model_gain[j] <= adcif_ctrl.gain[j];
      end
      // Monitor counters, as the monitor note gives them
      for (int c = 0; c < Counters; c++) begin
        logic [32:0] sum;
        sum = 33'(model_count[c]) + 33'(increment[c]);
        if (mon_access.clear || mon_access.read_clear[c]) model_count[c] <= 32'(increment[c]);
        else model_count[c] <= sum[32] ? 32'hFFFF_FFFF : sum[31:0];
        if (mon_access.capture) model_snap[c] <= model_count[c];
      end
    end
  end

  // Histogram RAM: a read registers its bin, the data is defined only after it
  always_ff @(posedge clk) begin
    if (mon_access.hist_read) model_hist_data <= model_bin[mon_access.hist_addr];
    else model_hist_data <= 'x;
  end

  // Level table of nrx_levels, from its note
  function automatic nrx_level_table_t table_of(logic [NRX_LEVELS-1:0][7:0] level,
                                                logic [NRX_A_W-1:0] target);
    nrx_level_table_t result = '0;
    logic signed [9:0] scaled[NRX_LEVELS];
    logic signed [9:0] threshold[NRX_LEVELS-1];
    for (int h = 0; h < NRX_LEVELS; h++) begin
      logic signed [31:0] product;
      product   = int'(signed'(target)) * int'(signed'(level[h])) + 64;
      scaled[h] = 10'(product >>> 7);
    end
    for (int m = 0; m < NRX_LEVELS - 1; m++) begin
      threshold[m] = 10'((int'(signed'(level[m])) + int'(signed'(level[m+1]))) >>> 1);
    end
    for (int h = 0; h < NRX_LEVELS; h++) begin
      for (int m = 0; m < NRX_LEVELS - 1; m++) begin
        result.spec_threshold[h][m] = threshold[m] + scaled[h];
      end
      for (int j = 0; j < NRX_LEVELS; j++) begin
        result.reference[h][j] = 10'(signed'(level[j])) + scaled[h];
      end
    end
    return result;
  endfunction

  always_comb begin
    ffe_stat           = '0;
    ffe_stat.shadow    = model_shadow;
    ffe_stat.active    = model_active;
    levels_stat        = '0;
    levels_stat.level  = model_level;
    levels_stat.target = model_target;
    for (int m = 0; m < NRX_LEVELS - 1; m++) begin
      levels_stat.threshold[m] = NRX_LVL_W'((10'(signed'(model_level[m])) +
                                             10'(signed'(model_level[m+1]))) >>> 1);
    end
    level_table       = table_of(model_level, model_target);
    adcif_stat        = '0;
    adcif_stat.offset = model_offset;
    adcif_stat.gain   = model_gain;
    adcif_stat.skew   = drive_skew;
  end

  nrx_mon_stat_t drive_mon;

  always_comb begin
    mon_stat           = drive_mon;
    mon_stat.count     = model_count;
    mon_stat.snap      = model_snap;
    mon_stat.hist_data = model_hist_data;
  end

  // REFERENCE
  nrx_reg_entry_t        map                   [           $];
  int                    entry_at              [int];
  int                    entry_of              [string];
  string                 base_of               [           $];
  int                    index_of              [           $];
  int                    counter_of            [           $];
  logic           [31:0] ref_value             [           $];

  logic           [31:0] ref_count             [    Counters];
  logic           [31:0] ref_snap              [    Counters];
  logic           [IrqBits-1:0] ref_irq_status;
  logic                  ref_dp_n;
  logic           [31:0] ref_active            [NRX_MAX_TAPS];
  int                    edges_since_release;
  bit                    prev_locked;
  bit                    prev_done;
  bit                    prev_signal;

  // Strobes the block must show in the cycle after an accepted write
  logic                  exp_bank_write;
  logic           [ 4:0] exp_bank_tap;
  logic           [ 9:0] exp_bank_value;
  logic                  exp_bank_swap;
  logic           [ 3:0] exp_level_write;
  logic           [ 7:0] exp_level_value;
  logic                  exp_target_write;
  logic           [ 8:0] exp_target_value;
  logic           [31:0] exp_offset_write;
  logic           [ 7:0] exp_offset_value;
  logic           [31:0] exp_gain_write;
  logic           [ 9:0] exp_gain_value;
  logic                  exp_freq_write;
  logic           [23:0] exp_freq_value;
  logic                  exp_hist_clear;
  logic                  exp_snr_start;
  logic                  exp_restart;

  int                    transfers_checked = 0;
  int                    errors_expected = 0;
  int                    strobes_checked = 0;
  int                    counter_clears = 0;
  int                    bin_reads = 0;
  int                    irq_sets = 0;
  int                    mismatches = 0;
  logic           [31:0] done_rdata;
  bit                    done_err;
  int                    done_edges;
  event                  transfer_done;

  function automatic string base_name(string name);
    for (int i = 0; i < name.len(); i++) begin
      if (name[i] == "[") return name.substr(0, i - 1);
    end
    return name;
  endfunction

  function automatic int index_in(string name);
    int value = 0;
    bit inside_brackets = 0;
    for (int i = 0; i < name.len(); i++) begin
      if (name[i] == "]") inside_brackets = 0;
      if (inside_brackets) value = value * 10 + (name[i] - "0");
      if (name[i] == "[") inside_brackets = 1;
    end
    return value;
  endfunction

  // Counter of a register name, in the order of nrx_count_e, or -1
  function automatic int counter_index(string base);
    string names[Counters] = '{
        "mon.BIT_ERR",
        "mon.SYM_ERR",
        "mon.WORD_ERR",
        "lane.SLIP",
        "lane.FLAG",
        "lane.CLIP",
        "lane.SWAP",
        "lane.WRAP",
        "mon.EYE"
    };
    for (int c = 0; c < Counters; c++) begin
      if (base == {names[c], "_COUNT"} || base == {names[c], "_SNAP"}) return c;
    end
    return -1;
  endfunction

  function automatic void classify();
    foreach (map[e]) begin
      string base = base_name(map[e].name);
      base_of.push_back(base);
      index_of.push_back(index_in(map[e].name));
      counter_of.push_back(counter_index(base));
      entry_of[map[e].name] = e;
      if (map[e].mapped) entry_at[int'(map[e].addr)] = e;
    end
  endfunction

  function automatic logic [31:0] stored(string name);
    return ref_value[entry_of[name]];
  endfunction

  function automatic void reset_reference();
    foreach (map[e]) ref_value[e] = map[e].reset & map[e].mask;
    for (int c = 0; c < Counters; c++) begin
      ref_count[c] = '0;
      ref_snap[c]  = '0;
    end
    ref_irq_status = '0;
    for (int t = 0; t < NRX_MAX_TAPS; t++) begin
      ref_active[t] = (t < int'(CFG.taps)) ? 32'(nrx_preset_tap(CFG, 0, t)) : 32'd0;
    end
    {prev_locked, prev_done, prev_signal} = '0;
  endfunction

  // Read value of a register that reflects unit state, from the register map
  // text of its fields
  function automatic logic [31:0] expected_read(int e);
    logic [31:0] value = '0;
    string base = base_of[e];
    int index = index_of[e];
    if (counter_of[e] >= 0) begin
      value = base.substr(base.len() - 4, base.len() - 1) == "SNAP" ?
          ref_snap[counter_of[e]] : ref_count[counter_of[e]];
    end else if (base == "lane.IRQ_STATUS") begin
      value = 32'(ref_irq_status);
    end else if (map[e].access == NRX_ACC_W1P) begin
      value = '0;
    end else if (map[e].access == NRX_ACC_RW) begin
      value = ref_value[e];
    end else begin
      case (base)
        "adc_if.SKEW": begin
          for (int k = 0; k < 4; k++) begin
            if (4 * index + k < int'(CFG.sub_adcs)) value[8*k+:6] = drive_skew[4*index+k];
          end
        end
        "agc.CODES": value = {20'd0, agc_stat.ctle_code, 2'd0, agc_stat.vga_code};
        "agc.STATUS": begin
          value = {agc_stat.clips, 13'd0, agc_stat.clip_hold, agc_stat.settled,
                   agc_stat.signal_detect};
        end
        "agc.AMPLITUDE": value = 32'(agc_stat.amplitude);
        "ffe.ACTIVE": value = ref_active[index];
        "adapt.STATUS": value = (32'(adapt_stat.settled) << 8) | 32'(adapt_stat.running);
        "adapt.TAP": value = 32'(adapt_stat.tap[index]);
        "adapt.LEVEL": value = 32'(adapt_stat.level[index]);
        "adapt.TARGET": value = 32'(adapt_stat.target);
        "levels.THRESHOLD": begin
          logic signed [9:0] sum;
          sum = 10'(signed'(stored($sformatf("levels.LEVEL[%0d]", index))[7:0])) +
              10'(signed'(stored($sformatf("levels.LEVEL[%0d]", index + 1))[7:0]));
          value[7:0] = 8'(sum >>> 1);
        end
        "levels.SPEC_THRESHOLD", "levels.REFERENCE": begin
          logic [NRX_LEVELS-1:0][7:0] level;
          nrx_level_table_t reference;
          for (int m = 0; m < NRX_LEVELS; m++) begin
            level[m] = stored($sformatf("levels.LEVEL[%0d]", m))[7:0];
          end
          reference = table_of(level, stored("levels.TARGET")[8:0]);
          if (base == "levels.SPEC_THRESHOLD") begin
            value = 32'(reference.spec_threshold[index/3][index%3]);
          end else begin
            value = 32'(reference.reference[index/4][index%4]);
          end
        end
        "cdr.STATUS": begin
          value[5:0] = cdr_stat.code;
          value[8]   = cdr_stat.low_density;
          value[9]   = cdr_stat.search_locked;
          value[10]  = cdr_stat.phase_locked;
          value[23:16] = cdr_stat.word_failures;
        end
        "cdr.SEARCH_BEST": value[23:0] = cdr_stat.search_best;
        "cdr.PHASE": value[23:0] = cdr_stat.phase;
        "cdr.FREQ": value[23:0] = cdr_stat.freq;
        "cdr.EFFECTIVE": begin
          value = {cdr_effective.lock_limit, cdr_effective.lock_error, 1'b0, cdr_effective.trust,
                   cdr_effective.sweep, cdr_effective.search, cdr_effective.integral_en,
                   cdr_effective.fast, cdr_effective.freeze, cdr_effective.manual};
        end
        "cdr.EFFECTIVE_TRIM": value[3:0] = cdr_effective.gain_trim;
        "mon.STATUS": begin
          value = {27'd0, drive_mon.snr_done, drive_mon.snr_running, drive_mon.hist_busy,
                   drive_mon.prbs_building, drive_mon.prbs_locked};
        end
        "mon.SATURATED": value = 32'(drive_mon.saturated);
        "mon.SIGNAL_LO": value = drive_mon.signal_power[31:0];
        "mon.SIGNAL_HI": value = 32'(drive_mon.signal_power[47:32]);
        "mon.ERROR_LO": value = drive_mon.error_power[31:0];
        "mon.ERROR_HI": value = 32'(drive_mon.error_power[47:32]);
        "seq.STATUS": begin
          value[3:0]   = seq_stat.state;
          value[4]     = seq_stat.failed;
          value[9:8]   = seq_stat.fail_cause;
          value[15:12] = seq_stat.fail_state;
          value[16]    = seq_cmd.data_mode;
          value[17]    = seq_cmd.agc_run;
          value[18]    = seq_cmd.update_hold;
          value[20+:NRX_GROUPS] = seq_cmd.adapt_freeze;
          value[26:24] = seq_cmd_in.adc_freeze;
          value[29:28] = seq_stat.preset;
        end
        "seq.STEP_TIMER": value = 32'(seq_stat.step_timer);
        "seq.ACQ_TIMER": value = seq_stat.acq_timer;
        "hist.BIN": value = 32'(model_bin[64*stored("mon.HIST_WINDOW")[1:0]+index]);
        default: value = map[e].reset;
      endcase
    end
    return value & map[e].mask;
  endfunction

  function automatic bit group_running(nrx_owner_e owner);
    logic [31:0] adc_ctrl = stored("adc_if.CTRL");
    case (owner)
      OWNER_OFFSET: return !adc_ctrl[0] && ref_dp_n;
      OWNER_GAIN: return !adc_ctrl[1] && ref_dp_n;
      OWNER_FFE: return ffe_owned;
      OWNER_LEVELS: return levels_owned;
      OWNER_TARGET: return target_owned;
      default: return 1'b0;
    endcase
  endfunction

  task automatic fail(string what);
    mismatches++;
    $error("tb: %s", what);
  endtask

  // Control fields driven to the units against the stored register values
  task automatic check_fields();
    logic [31:0] agc = stored("agc.CTRL");
    logic [31:0] gain = stored("agc.GAIN");
    logic [31:0] detect = stored("agc.DETECT");
    logic [31:0] times = stored("agc.TIME");
    logic [31:0] table_value = stored("agc.CTLE_TABLE");
    logic [31:0] adc = stored("adc_if.CTRL");
    logic [31:0] adapt = stored("adapt.CTRL");
    logic [31:0] start = stored("adapt.START");
    logic [31:0] cdr = stored("cdr.CTRL");
    logic [31:0] density = stored("cdr.DENSITY");
    logic [31:0] search = stored("cdr.SEARCH");
    logic [31:0] mon = stored("mon.CTRL");
    logic [31:0] lock = stored("mon.PRBS_LOCK");
    if (dp_reset !== stored("lane.CTRL")[0]) fail("dp_reset_o differs from lane.CTRL");
    if ({adcif_ctrl.offset_freeze, adcif_ctrl.gain_freeze, adcif_ctrl.skew_freeze} !==
        {adc[0], adc[1], adc[2]} || adcif_ctrl.offset_step !== adc[11:8] ||
        adcif_ctrl.gain_step !== adc[15:12] || adcif_ctrl.skew_step !== adc[19:16]) begin
      fail("adc_if control differs from adc_if.CTRL");
    end
    if ({agc_ctrl.enable, agc_ctrl.vga_manual, agc_ctrl.ctle_manual} !== {agc[0], agc[1], agc[2]} ||
        agc_ctrl.vga_code !== agc[13:8] || agc_ctrl.ctle_code !== agc[19:16] ||
        agc_ctrl.window !== agc[27:24] || agc_ctrl.target !== gain[7:0] ||
        agc_ctrl.clip_limit !== gain[15:8] || agc_ctrl.detect_level !== detect[7:0] ||
        agc_ctrl.loss_level !== detect[15:8] || agc_ctrl.detect_time !== times[15:0] ||
        agc_ctrl.loss_time !== times[31:16] || agc_ctrl.ctle_table !== table_value) begin
      fail("gain loop control differs from the agc registers");
    end
    if (adapt_ctrl.freeze !== adapt[3:0] ||
        adapt_ctrl.step !== {adapt[23:20], adapt[19:16], adapt[15:12], adapt[11:8]} ||
        adapt_ctrl.target_min !== stored("adapt.TARGET_LIMITS")[8:0] ||
        adapt_ctrl.target_max !== stored("adapt.TARGET_LIMITS")[24:16] ||
        adapt_ctrl.settle_window !== adapt[27:24] || adapt_ctrl.settle_limit !== adapt[31:28] ||
        adapt_ctrl.bank_interval !== stored("adapt.INTERVAL")[15:0] ||
        adapt_ctrl.blind !== start[0] || adapt_ctrl.gear_step !== start[7:4] ||
        adapt_ctrl.gear_length !== start[11:8] || adapt_ctrl.data_step !== start[15:12] || adapt_ctrl.settle_count !== start[19:16] ||
        adapt_ctrl.settle_errors !== start[23:20]) begin
      fail("adaptation control differs from the adapt registers");
    end
    if (cdr_ctrl.manual !== cdr[0] || cdr_ctrl.freeze !== cdr[1] || cdr_ctrl.fast !== cdr[2] ||
        cdr_ctrl.integral_en !== cdr[3] || cdr_ctrl.search !== cdr[4] ||
        cdr_ctrl.manual_code !== cdr[13:8] ||
        {cdr_ctrl.ki_slow, cdr_ctrl.kp_slow, cdr_ctrl.ki_fast, cdr_ctrl.kp_fast} !== cdr[31:16] ||
        cdr_ctrl.density_floor !== density[7:0] || cdr_ctrl.lock_error !== density[15:8] ||
        cdr_ctrl.gain_trim !== density[19:16] || cdr_ctrl.lead_fast !== density[21:20] ||
        cdr_ctrl.lead_slow !== density[23:22] ||
        cdr_ctrl.search_step !== search[15:0] || cdr_ctrl.search_dwell !== search[31:16] ||
        cdr_ctrl.lock_limit !== stored("cdr.LOCK")[15:0] ||
        cdr_ctrl.phase_window !== stored("cdr.PHASE_LOCK")[3:0] ||
        cdr_ctrl.phase_threshold !== stored("cdr.PHASE_LOCK")[31:16]) begin
      fail("clock recovery control differs from the cdr registers");
    end
    if ({demap_ctrl.data_mode, demap_ctrl.precode_en} !== stored("demap.CTRL")[1:0] ||
        dfe_ctrl.margin !== stored("dfe.MARGIN")[9:0] ||
        (CFG.build == NRX_BUILD_LR && mlse_ctrl.margin !== stored("mlse.MARGIN")[9:0])) begin
      fail("demap or margin control differs from its register");
    end
    if (mon_ctrl.prbs_enable !== mon[0] || mon_ctrl.prbs_invert !== mon[1] ||
        mon_ctrl.hist_enable !== mon[2] || mon_ctrl.hist_slot !== mon[14:8] ||
        mon_ctrl.snr_window !== mon[20:16] || mon_ctrl.eye_offset !== mon[31:24] ||
        mon_ctrl.prbs_poly !== stored("mon.PRBS_POLY")[30:0] ||
        mon_ctrl.lock_words !== lock[7:0] || mon_ctrl.unlock_errors !== lock[15:8]) begin
      fail("monitor control differs from the mon registers");
    end
    if (seq_ctrl.enable !== stored("seq.CTRL")[0] ||
        seq_ctrl.adapt_manual !== stored("seq.CTRL")[1] ||
        seq_ctrl.adc_manual !== stored("seq.CTRL")[3] ||
        seq_ctrl.preset_force !== stored("seq.CTRL")[4] ||
        seq_ctrl.preset !== stored("seq.CTRL")[9:8] ||
        seq_ctrl.acq_limit !== stored("seq.ACQ_LIMIT")) begin
      fail("sequencer control differs from the seq registers");
    end
    for (int i = 0; i < NRX_SEQ_STEPS; i++) begin
      if (seq_ctrl.timeout[i] !== stored($sformatf("seq.TIMEOUT[%0d]", i))[15:0]) begin
        fail($sformatf("seq timeout %0d differs from its register", i));
      end
    end
    if (irq !== |(ref_irq_status & stored("lane.IRQ_ENABLE")[IrqBits-1:0])) begin
      fail("irq_o differs from status and enable");
    end
  endtask

  task automatic check_strobes();
    if (ffe_ctrl.bank.write !== exp_bank_write || ffe_ctrl.bank.swap !== exp_bank_swap ||
        levels_ctrl.level_write !== exp_level_write ||
        levels_ctrl.target_write !== exp_target_write ||
        adcif_ctrl.offset_write !== exp_offset_write ||
        adcif_ctrl.gain_write !== exp_gain_write || cdr_ctrl.freq_write !== exp_freq_write ||
        mon_ctrl.hist_clear !== exp_hist_clear || mon_ctrl.snr_start !== exp_snr_start ||
        seq_ctrl.restart !== exp_restart) begin
      fail("strobes differ from the accepted writes of the previous edge");
    end
    if (exp_bank_write && (ffe_ctrl.bank.tap !== exp_bank_tap ||
                           ffe_ctrl.bank.value !== exp_bank_value)) begin
      fail("tap write carries the wrong tap or value");
    end
    if (|exp_level_write && levels_ctrl.level_value !== {NRX_LEVELS{exp_level_value}}) begin
      fail("level write carries the wrong value");
    end
    if (exp_target_write && levels_ctrl.target_value !== exp_target_value) begin
      fail("target write carries the wrong value");
    end
    for (int j = 0; j < NRX_MAX_SUB_ADCS; j++) begin
      if (exp_offset_write[j] && adcif_ctrl.offset[j] !== exp_offset_value) begin
        fail("offset write carries the wrong value");
      end
      if (exp_gain_write[j] && adcif_ctrl.gain[j] !== exp_gain_value) begin
        fail("gain write carries the wrong value");
      end
    end
    if (exp_freq_write && cdr_ctrl.freq_value !== exp_freq_value) begin
      fail("frequency load carries the wrong value");
    end
    strobes_checked += int'(exp_bank_write) + int'(exp_bank_swap) + $countones(
        exp_level_write
    ) + int'(exp_target_write) + $countones(
        exp_offset_write
    ) + $countones(
        exp_gain_write
    ) + int'(exp_freq_write) + int'(exp_hist_clear) + int'(exp_snr_start) + int'(exp_restart);
  endtask

  function automatic void clear_expected_strobes();
    {exp_bank_write, exp_bank_swap, exp_level_write, exp_target_write} = '0;
    {exp_offset_write, exp_gain_write, exp_freq_write} = '0;
    {exp_hist_clear, exp_snr_start, exp_restart} = '0;
  endfunction

  // MONITOR
  // Every completed transfer is checked here against the reference, which is
  // then brought to the state after the edge.
  always @(posedge clk) begin
    logic [Counters-1:0] count_clear;
    logic [IrqBits-1:0] irq_clear;
    logic [IrqBits-1:0] irq_set;
    bit capture;
    bit bin_setup;

    // PREADY against the edges since rst_ni rose
    if (rsp.pready !== (edges_since_release >= ReadyEdges)) begin
      fail($sformatf("PREADY %b with %0d edges since release", rsp.pready, edges_since_release));
    end

    // A bin read takes the RAM port in the setup phase of a read of a bin only
    bin_setup = req.psel && !req.pwrite && (!req.penable || !rsp.pready) &&
        entry_at.exists(int'(req.paddr)) && base_of[entry_at[int'(req.paddr)]] == "hist.BIN";
    if (mon_access.hist_read !== bin_setup) begin
      fail($sformatf("hist_read %b in a cycle with a bin setup %b", mon_access.hist_read, bin_setup));
    end
    // The window register clears at once when the port reset falls, before the
    // reference follows at this edge
    if (bin_setup && mon_access.hist_addr !==
        8'(64 * (rst_sync_n ? stored("mon.HIST_WINDOW")[1:0] : 2'd0) +
           index_of[entry_at[int'(req.paddr)]])) begin
      fail($sformatf("hist_addr %0d for 0x%03h", mon_access.hist_addr, req.paddr));
    end

    if (!rst_sync_n) begin
      reset_reference();
      ref_dp_n = 1'b0;
      clear_expected_strobes();
    end else begin
      check_strobes();
      clear_expected_strobes();
      check_fields();

      // The completed transfer, if any
      capture     = 1'b0;
      count_clear = '0;
      irq_clear   = '0;
      if (req.psel && req.penable && rsp.pready) begin
        automatic int e = -1;
        bit err;
        automatic logic [31:0] lanes = req.pwrite ? lane_mask(req.pstrb) : '0;
        automatic logic [31:0] expected_data = '0;
        if (entry_at.exists(int'(req.paddr))) e = entry_at[int'(req.paddr)];
        err = (e < 0);
        if (e >= 0) begin
          if (req.pwrite && map[e].access inside {NRX_ACC_RO, NRX_ACC_RC}) err = 1'b1;
          if (map[e].dp && !ref_dp_n) err = 1'b1;
          if (req.pwrite) begin
            for (int o = 0; o < 5; o++) begin
              if (group_running(nrx_owner_e'(o)) && |(map[e].owned[o] & lanes)) err = 1'b1;
            end
          end
          if (!req.pwrite && !err) expected_data = expected_read(e);
        end
        if (rsp.pslverr !== err) begin
          fail($sformatf(
               "%s 0x%03h: PSLVERR %b, expected %b",
               req.pwrite ? "write" : "read",
               req.paddr,
               rsp.pslverr,
               err
               ));
        end
        if (rsp.prdata !== expected_data) begin
          fail($sformatf(
               "read 0x%03h (%s): 0x%08h, expected 0x%08h",
               req.paddr,
               (e >= 0) ? map[e].name : "unmapped",
               rsp.prdata,
               expected_data
               ));
        end
        transfers_checked++;
        errors_expected += int'(err);
        done_rdata = rsp.prdata;
        done_err   = rsp.pslverr;
        done_edges = edges_since_release;

        // Reference after the edge
        if (!err && !req.pwrite && map[e].access == NRX_ACC_RC) begin
          count_clear[counter_of[e]] = 1'b1;
        end
        if (!err && !req.pwrite && base_of[e] == "hist.BIN") bin_reads++;
        if (!err && req.pwrite) begin
          automatic string base = base_of[e];
          automatic int index = index_of[e];
          automatic
          logic [31:0]
          merged = ((req.pwdata & lanes) | (ref_value[e] & ~lanes)) & map[e].mask;
          automatic logic [31:0] pulses = req.pwdata & lanes & map[e].mask;
          if (map[e].access == NRX_ACC_RW) ref_value[e] = merged;
          if (base == "lane.IRQ_STATUS") irq_clear = pulses[IrqBits-1:0];
          if (base == "lane.SNAPSHOT") begin
            capture = pulses[0];
            if (pulses[1]) count_clear = '1;
          end
          if (base == "ffe.SWAP" && pulses[0]) begin
            exp_bank_swap = 1'b1;
            for (int t = 0; t < int'(CFG.taps); t++) begin
              ref_active[t] = stored($sformatf("ffe.SHADOW[%0d]", t));
            end
          end
          if (base == "ffe.SHADOW" && |lanes[15:0]) begin
            exp_bank_write = 1'b1;
            exp_bank_tap   = 5'(index);
            exp_bank_value = merged[9:0];
          end
          if (base == "levels.LEVEL" && lanes[0]) begin
            exp_level_write[index] = 1'b1;
            exp_level_value        = merged[7:0];
          end
          if (base == "levels.TARGET" && |lanes[15:0]) begin
            exp_target_write = 1'b1;
            exp_target_value = merged[8:0];
          end
          if (base == "adc_if.CORR") begin
            if (lanes[0]) begin
              exp_offset_write[index] = 1'b1;
              exp_offset_value        = merged[7:0];
            end
            if (|lanes[31:16]) begin
              exp_gain_write[index] = 1'b1;
              exp_gain_value        = merged[25:16];
            end
          end
          if (base == "cdr.FREQ_LOAD" && |lanes[23:0]) begin
            exp_freq_write = 1'b1;
            exp_freq_value = merged[23:0];
          end
          if (base == "mon.CMD") begin
            exp_hist_clear = pulses[0];
            exp_snr_start  = pulses[1];
          end
          if (base == "seq.RESTART") exp_restart = pulses[0];
        end
        ->transfer_done;
      end

      // Counters and interrupts
      irq_set = '0;
      irq_set[0] = events.clip != 0;
      irq_set[1] = events.swap;
      irq_set[2] = events.wrap;
      irq_set[3] = events.slip;
      irq_set[4] = drive_mon.saturate_event;
      irq_set[5] = ref_dp_n && seq_stat.fail_event;
      irq_set[6] = ref_dp_n && seq_stat.data_event;
      irq_set[7] = ref_dp_n && seq_stat.relock;
      irq_set[8] = ref_dp_n && drive_mon.prbs_lost;
      irq_set[9] = ref_dp_n && drive_mon.prbs_locked && !prev_locked;
      irq_set[10] = ref_dp_n && drive_mon.snr_done && !prev_done;
      irq_set[11] = ref_dp_n && agc_stat.signal_detect && !prev_signal;
      irq_set[12] = ref_dp_n && !agc_stat.signal_detect && prev_signal;
      prev_locked = drive_mon.prbs_locked;
      prev_done = drive_mon.snr_done;
      prev_signal = agc_stat.signal_detect;
      irq_sets += $countones(irq_set[IrqBits-1:5]);
      for (int c = 0; c < Counters; c++) begin
        logic [32:0] sum;
        if (capture) ref_snap[c] = ref_count[c];
        sum = 33'(count_clear[c] ? 32'd0 : ref_count[c]) + 33'(increment[c]);
        if (sum[32]) sum = 33'(32'hFFFF_FFFF);
        ref_count[c] = sum[31:0];
        counter_clears += int'(count_clear[c]);
      end
      ref_irq_status = (ref_irq_status & ~irq_clear) | irq_set;
      ref_dp_n = !stored("lane.CTRL")[0];
    end

    if (!rst_n) edges_since_release = 0;
    else if (edges_since_release < 1000) edges_since_release++;
  end

  always @(negedge rst_n) edges_since_release = 0;

  // DRIVERS
  bit events_on = 0;
  bit owners_random = 0;
  bit status_random = 0;

  always @(negedge clk) begin
    if (events_on) begin
      events.clip <= ($urandom_range(3) == 0) ? 8'($urandom_range(128)) : 8'd0;
      events.swap <= ($urandom_range(7) == 0);
      events.wrap <= ($urandom_range(7) == 0);
      events.slip <= ($urandom_range(7) == 0);
      events.flag <= ($urandom_range(1) == 0) ? 8'($urandom_range(128)) : 8'd0;
      for (int c = 0; c < Counters; c++) begin
        increment[c] <= ($urandom_range(2) == 0) ? 8'($urandom()) : 8'd0;
      end
    end else begin
      events    <= '0;
      increment <= '0;
    end
    if (owners_random && $urandom_range(40) == 0) begin
      ffe_owned    <= 1'($urandom());
      levels_owned <= 1'($urandom());
      target_owned <= 1'($urandom());
    end
    if (status_random) begin
      drive_mon.saturate_event <= ($urandom_range(15) == 0);
      drive_mon.prbs_lost      <= ($urandom_range(15) == 0);
      seq_stat.fail_event      <= ($urandom_range(15) == 0);
      seq_stat.relock          <= ($urandom_range(15) == 0);
      seq_stat.data_event      <= ($urandom_range(15) == 0);
    end
    if (status_random && $urandom_range(20) == 0) begin
      for (int j = 0; j < NRX_MAX_SUB_ADCS; j++) begin
        drive_skew[j] <= (j < int'(CFG.sub_adcs)) ? NRX_SKEW_W'($urandom()) : '0;
      end
      cdr_stat.code          <= NRX_CODE_W'($urandom());
      cdr_stat.phase         <= NRX_CDR_REG_W'($urandom());
      cdr_stat.freq          <= NRX_CDR_REG_W'($urandom());
      cdr_stat.low_density   <= 1'($urandom());
      cdr_stat.search_locked <= 1'($urandom());
      cdr_stat.search_best   <= 24'($urandom());
      cdr_stat.phase_locked  <= 1'($urandom());
      cdr_stat.word_failures <= 8'($urandom());
      cdr_effective          <= $bits(nrx_cdr_ctrl_t)'({$urandom(), $urandom(), $urandom(), $urandom(),
                                                       $urandom()});
      agc_stat               <= $bits(nrx_agc_stat_t)'({$urandom(), $urandom()});
      adapt_stat             <= $bits(nrx_adapt_stat_t)'({$urandom(), $urandom(), $urandom(),
                                                         $urandom(), $urandom(), $urandom(),
                                                         $urandom(), $urandom(), $urandom()});
      seq_cmd                <= $bits(nrx_seq_cmd_t)'($urandom());
      seq_stat.state         <= nrx_seq_state_e'($urandom_range(8));
      seq_stat.preset        <= NRX_PRESET_W'($urandom());
      seq_stat.step_timer    <= 16'($urandom());
      seq_stat.acq_timer     <= $urandom();
      seq_stat.fail_state    <= nrx_seq_state_e'($urandom_range(8));
      seq_stat.fail_cause    <= nrx_seq_fail_e'($urandom_range(2));
      seq_stat.failed        <= 1'($urandom());
      drive_mon.saturated    <= Counters'($urandom());
      drive_mon.prbs_locked  <= 1'($urandom());
      drive_mon.prbs_building <= 1'($urandom());
      drive_mon.hist_busy    <= 1'($urandom());
      drive_mon.snr_running  <= 1'($urandom());
      drive_mon.snr_done     <= 1'($urandom());
      drive_mon.signal_power <= {$urandom(), $urandom()};
      drive_mon.error_power  <= {$urandom(), $urandom()};
    end
  end

  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    @(negedge clk);
    req.psel    = 1'b1;
    req.penable = 1'b0;
    req.pwrite  = write;
    req.paddr   = addr;
    req.pwdata  = write ? data : 32'($urandom());
    req.pstrb   = write ? strb : 4'b0000;
    req.pprot   = 3'($urandom());
    @(negedge clk);
    req.penable = 1'b1;
    @(transfer_done);
    rdata = done_rdata;
    err   = done_err;
    req.psel    <= 1'b0;
    req.penable <= 1'b0;
  endtask

  task automatic write_reg(string name, logic [31:0] data, logic [3:0] strb, bit expect_err);
    logic [31:0] rdata;
    bit          err;
    int          e = find(name);
    apb(1'b1, map[e].addr, data, strb, rdata, err);
    if (err !== expect_err)
      fail($sformatf("write %s: PSLVERR %b, expected %b", name, err, expect_err));
  endtask

  task automatic read_reg(string name, output logic [31:0] rdata, input bit expect_err);
    bit err;
    int e = find(name);
    apb(1'b0, map[e].addr, '0, '0, rdata, err);
    if (err !== expect_err)
      fail($sformatf("read %s: PSLVERR %b, expected %b", name, err, expect_err));
  endtask

  function automatic int find(string name);
    if (entry_of.exists(name)) return entry_of[name];
    $fatal(1, "tb: no register %s in the map", name);
    return -1;
  endfunction

  function automatic logic [3:0] random_strobe();
    return ($urandom_range(3) == 0) ? 4'($urandom()) : 4'b1111;
  endfunction

  // Random transfers over the whole space, mostly to mapped registers
  task automatic random_traffic(int transfers);
    logic [31:0] rdata;
    bit          err;
    for (int n = 0; n < transfers; n++) begin
      logic [11:0] addr;
      int          choice = $urandom_range(99);
      int          e = $urandom_range(map.size() - 1);
      bit          write = $urandom_range(1);
      logic [31:0] data = $urandom();
      addr = map[e].addr;
      if (choice < 5) addr = 12'($urandom());
      if (choice >= 5 && choice < 8) addr = map[e].addr | 12'($urandom_range(1, 3));
      // Keep the datapath reset and the loop freezes mostly in their quiet state
      if (map[e].name == "lane.CTRL" && $urandom_range(3) != 0) data[0] = 1'b0;
      if (map[e].name == "adc_if.CTRL" && $urandom_range(1) != 0) data[1:0] = 2'b11;
      apb(write, addr, data, random_strobe(), rdata, err);
    end
  endtask

  // Every mapped register against its reset value, where the reset value is
  // not live unit state
  task automatic check_resets(string skip);
    logic [31:0] rdata;
    bit          err;
    foreach (map[e]) begin
      if (!map[e].mapped || map[e].name == skip) continue;
      apb(1'b0, map[e].addr, '0, '0, rdata, err);
      if (!err && map[e].access inside {NRX_ACC_RW, NRX_ACC_W1P} &&
          rdata !== (map[e].reset & map[e].mask)) begin
        fail($sformatf("%s reads 0x%08h after reset, map 0x%08h", map[e].name, rdata,
                       map[e].reset));
      end
    end
  endtask

  // TEST SEQUENCE
  initial begin
    logic      [31:0] rdata;
    bit               err;
    static int        watchdog = 0;

    req          = '0;
    events       = '0;
    increment    = '0;
    ffe_owned    = 1'b0;
    levels_owned = 1'b0;
    target_owned = 1'b0;
    drive_skew   = '0;
    cdr_stat     = '0;
    cdr_effective = '0;
    agc_stat     = '0;
    adapt_stat   = '0;
    seq_cmd      = '0;
    seq_stat     = '0;
    drive_mon    = '0;
    for (int b = 0; b < NRX_HIST_BINS; b++) model_bin[b] = NRX_HIST_W'($urandom());
    rst_n = 1'b0;
    nrx_regs_map_build(CFG, map);
    classify();
    reset_reference();
    ref_dp_n = 1'b0;

    fork
      begin
        forever begin
          @(posedge clk);
          watchdog++;
          if (watchdog > WatchdogCycles) $fatal(1, "tb: watchdog after %0d cycles", watchdog);
        end
      end
    join_none

    // Access started in reset, completing at the first edge PREADY allows
    repeat (4) @(negedge clk);
    fork
      apb(1'b0, map[find("lane.ID")].addr, '0, '0, rdata, err);
      begin
        repeat (2) @(negedge clk);
        #0.2 rst_n = 1'b1;
      end
    join
    if (done_edges != ReadyEdges)
      fail($sformatf("first access completed %0d edges after release", done_edges));
    if (err || rdata !== map[find("lane.ID")].reset) fail("first access after reset");

    // Reset values of every register
    check_resets("");

    // Write and read back every writable register
    events_on = 1;
    status_random = 1;
    foreach (map[e]) begin
      if (!map[e].mapped || map[e].access != NRX_ACC_RW) continue;
      if (map[e].name inside {"lane.CTRL", "adc_if.CTRL"}) continue;
      apb(1'b1, map[e].addr, $urandom(), 4'b1111, rdata, err);
      apb(1'b0, map[e].addr, '0, '0, rdata, err);
      if (err || rdata !== ref_value[e]) fail($sformatf("read-back of %s", map[e].name));
    end

    // Every unmapped word and writes to every read-only register
    for (int addr = 0; addr < 4096; addr += 4) begin
      if (entry_at.exists(addr)) continue;
      apb(1'b0, 12'(addr), '0, '0, rdata, err);
      if (!err) fail($sformatf("read of unmapped 0x%03h accepted", addr));
      apb(1'b1, 12'(addr), $urandom(), 4'b1111, rdata, err);
      if (!err) fail($sformatf("write to unmapped 0x%03h accepted", addr));
    end
    foreach (map[e]) begin
      if (!map[e].mapped || !(map[e].access inside {NRX_ACC_RO, NRX_ACC_RC})) continue;
      apb(1'b1, map[e].addr, $urandom(), 4'b1111, rdata, err);
      if (!err) fail($sformatf("write to read-only %s accepted", map[e].name));
    end

    // Values owned by a running group
    ffe_owned = 1'b1;
    write_reg("ffe.SHADOW[0]", 32'h155, 4'b0001, 1'b1);
    write_reg("ffe.SHADOW[0]", 32'h155, 4'b1100, 1'b0);
    ffe_owned = 1'b0;
    write_reg("ffe.SHADOW[0]", 32'h155, 4'b0001, 1'b0);
    levels_owned = 1'b1;
    write_reg("levels.LEVEL[2]", 32'h33, 4'b1111, 1'b1);
    write_reg("levels.TARGET", 32'h40, 4'b1111, 1'b0);
    levels_owned = 1'b0;
    target_owned = 1'b1;
    write_reg("levels.TARGET", 32'h140, 4'b0010, 1'b1);
    write_reg("levels.TARGET", 32'h40, 4'b0001, 1'b1);
    write_reg("levels.TARGET", 32'h40, 4'b1100, 1'b0);
    target_owned = 1'b0;
    write_reg("levels.TARGET", 32'h1C0, 4'b0011, 1'b0);
    write_reg("adc_if.CTRL", 32'h0000_0A06, 4'b1111, 1'b0);  // offset loop runs
    write_reg("adc_if.CORR[1]", 32'h0123_0045, 4'b0001, 1'b1);
    write_reg("adc_if.CORR[1]", 32'h0123_0045, 4'b1100, 1'b0);
    write_reg("adc_if.CORR[1]", 32'h0123_0045, 4'b0000, 1'b0);
    write_reg("adc_if.CTRL", 32'h0000_0A07, 4'b1111, 1'b0);
    write_reg("adc_if.CORR[1]", 32'h0123_0045, 4'b0001, 1'b0);

    // Datapath reset, with an access on the first cycle after its release
    write_reg("lane.CTRL", 32'h1, 4'b1111, 1'b0);
    foreach (map[e]) begin
      if (map[e].mapped) apb(1'b0, map[e].addr, '0, '0, rdata, err);
    end
    for (int n = 0; n < 300; n++) begin
      read_reg("lane.IRQ_STATUS", rdata, 1'b0);
      write_reg("lane.IRQ_STATUS", 32'h1FFF, 4'b0011, 1'b0);
    end
    read_reg("cdr.FREQ_LOAD", rdata, 1'b1);
    write_reg("cdr.FREQ_LOAD", 32'h12_3456, 4'b1111, 1'b1);
    read_reg("seq.STATUS", rdata, 1'b1);
    write_reg("seq.RESTART", 32'h1, 4'b1111, 1'b1);
    read_reg("agc.AMPLITUDE", rdata, 1'b1);
    read_reg("cdr.FREQ", rdata, 1'b0);
    read_reg("hist.BIN[5]", rdata, 1'b0);
    write_reg("mon.CMD", 32'h3, 4'b1111, 1'b0);
    write_reg("adc_if.CTRL", 32'h0000_0A00, 4'b1111, 1'b0);
    write_reg("adc_if.CORR[2]", 32'h0155_0011, 4'b1111, 1'b0);  // loops do not run in reset
    write_reg("lane.CTRL", 32'h0, 4'b1111, 1'b0);
    read_reg("seq.ACQ_TIMER", rdata, 1'b0);
    write_reg("seq.RESTART", 32'h1, 4'b1111, 1'b0);
    write_reg("cdr.FREQ_LOAD", 32'h12_3456, 4'b1111, 1'b0);
    write_reg("adc_if.CORR[2]", 32'h0155_0011, 4'b1111, 1'b1);
    write_reg("adc_if.CTRL", 32'h0000_0A07, 4'b1111, 1'b0);

    // Read-to-clear and snapshots racing increments on every edge
    for (int n = 0; n < 45; n++) begin
      automatic string names[9] = '{
          "mon.BIT_ERR_COUNT",
          "mon.SYM_ERR_COUNT",
          "mon.WORD_ERR_COUNT",
          "lane.SLIP_COUNT",
          "lane.FLAG_COUNT",
          "lane.CLIP_COUNT",
          "lane.SWAP_COUNT",
          "lane.WRAP_COUNT",
          "mon.EYE_COUNT"
      };
      read_reg(names[n%9], rdata, 1'b0);
    end
    write_reg("lane.SNAPSHOT", 32'h1, 4'b1111, 1'b0);
    read_reg("lane.CLIP_SNAP", rdata, 1'b0);
    read_reg("mon.EYE_SNAP", rdata, 1'b0);
    write_reg("lane.SNAPSHOT", 32'h3, 4'b1111, 1'b0);
    read_reg("lane.SLIP_SNAP", rdata, 1'b0);
    read_reg("lane.SLIP_COUNT", rdata, 1'b0);
    write_reg("lane.SNAPSHOT", 32'h2, 4'b1110, 1'b0);
    write_reg("lane.IRQ_ENABLE", 32'h1FFF, 4'b1111, 1'b0);
    for (int n = 0; n < 20; n++) write_reg("lane.IRQ_STATUS", 32'h1FFF, 4'b0011, 1'b0);

    // Every bin of every level, back to back
    for (int level = 0; level < NRX_LEVELS; level++) begin
      write_reg("mon.HIST_WINDOW", 32'(level), 4'b0001, 1'b0);
      for (int b = 0; b < NRX_HIST_BINS / NRX_LEVELS; b++) begin
        read_reg($sformatf("hist.BIN[%0d]", b), rdata, 1'b0);
      end
    end

    // Random traffic with owners changing
    owners_random = 1;
    random_traffic(RandomTransfers);

    // Port reset in the middle of traffic, then the reset values again
    fork
      random_traffic(200);
      begin
        repeat (150) @(posedge clk);
        #0.3 rst_n = 1'b0;
        repeat (5) @(negedge clk);
        #0.2 rst_n = 1'b1;
      end
    join

    // Port reset falling exactly on a falling clock edge, in the middle of traffic
    fork
      random_traffic(200);
      begin
        repeat (120) @(posedge clk);
        @(negedge clk);
        rst_n = 1'b0;
        repeat (4) @(negedge clk);
        #0.2 rst_n = 1'b1;
      end
    join
    owners_random = 0;
    events_on = 0;
    status_random = 0;
    ffe_owned = 1'b0;
    levels_owned = 1'b0;
    target_owned = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    fork
      apb(1'b1, map[find("lane.IRQ_ENABLE")].addr, 32'h15, 4'b1111, rdata, err);
      begin
        @(negedge clk);
        #0.2 rst_n = 1'b1;
      end
    join
    if (err || done_edges != ReadyEdges) fail("write on the first cycle after reset");
    check_resets("lane.IRQ_ENABLE");

    // A bin read waiting for PREADY after the reset
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    fork
      apb(1'b0, map[find("hist.BIN[9]")].addr, '0, '0, rdata, err);
      begin
        @(negedge clk);
        #0.2 rst_n = 1'b1;
      end
    join
    if (err || done_edges != ReadyEdges || rdata !== 32'(model_bin[9])) begin
      fail("bin read on the first cycle after reset");
    end

    repeat (4) @(posedge clk);
    $display(
        "tb: %0d transfers checked, %0d with PSLVERR, %0d strobes, %0d counter clears, %0d bin reads, %0d interrupt sets, %0d mismatches",
        transfers_checked, errors_expected, strobes_checked, counter_clears, bin_reads, irq_sets,
        mismatches);
    if (transfers_checked < 5000 || errors_expected < 1000 || strobes_checked < 200 ||
        counter_clears < 45 || bin_reads < 256 || irq_sets < 100) begin
      $error("tb: too few checks for the test to mean anything");
    end
    if (mismatches != 0) $error("tb: %0d mismatches", mismatches);
    $finish;
  end

endmodule
