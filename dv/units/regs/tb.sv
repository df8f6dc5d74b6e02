// Unit testbench of the register block against a reference built from the register map.
`timescale 1ns / 1ps

module tb;
  import nrx_pkg::*;
  import nrx_regs_tb_pkg::*;

`ifdef NRX_REGS_TB_LL
  localparam nrx_cfg_t CFG = NRX_CFG_LL;
`else
  localparam nrx_cfg_t CFG = NRX_CFG_LR;
`endif
  localparam int unsigned Counters = 5;
  localparam int unsigned RandomTransfers = 4000;
  localparam int unsigned WatchdogCycles = 200000;
  localparam int unsigned ReadyEdges = 3;  // rst_ni release to PREADY, in edges

  typedef enum int {
    KindStored,
    KindConst,
    KindIrqStatus,
    KindZero,
    KindCount,
    KindSnap,
    KindSkew,
    KindActive,
    KindThreshold,
    KindCdrStatus,
    KindCdrPhase,
    KindCdrFreq
  } kind_e;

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
  nrx_ffe_ctrl_t    ffe_ctrl;
  nrx_ffe_stat_t    ffe_stat;
  logic             ffe_owned;
  nrx_levels_ctrl_t levels_ctrl;
  nrx_levels_stat_t levels_stat;
  logic             levels_owned;
  logic             target_owned;
  nrx_dfe_ctrl_t    dfe_ctrl;
  nrx_mlse_ctrl_t   mlse_ctrl;
  nrx_cdr_ctrl_t    cdr_ctrl;
  nrx_cdr_stat_t    cdr_stat;
  nrx_demap_ctrl_t  demap_ctrl;
  nrx_event_t       events;

  nrx_regs #(
      .CFG      (CFG),
      .apb_req_t(nrx_apb_req_t),
      .apb_rsp_t(nrx_apb_rsp_t)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_sync_n),
      .dp_rst_ni     (dp_rst_n),
      .apb_req_i     (req),
      .apb_rsp_o     (rsp),
      .dp_reset_o    (dp_reset),
      .irq_o         (irq),
      .adcif_ctrl_o  (adcif_ctrl),
      .adcif_stat_i  (adcif_stat),
      .agc_ctrl_o    (agc_ctrl),
      .ffe_ctrl_o    (ffe_ctrl),
      .ffe_stat_i    (ffe_stat),
      .ffe_owned_i   (ffe_owned),
      .levels_ctrl_o (levels_ctrl),
      .levels_stat_i (levels_stat),
      .levels_owned_i(levels_owned),
      .target_owned_i(target_owned),
      .dfe_ctrl_o    (dfe_ctrl),
      .mlse_ctrl_o   (mlse_ctrl),
      .cdr_ctrl_o    (cdr_ctrl),
      .cdr_stat_i    (cdr_stat),
      .demap_ctrl_o  (demap_ctrl),
      .event_i       (events)
  );

  // UNIT MODELS
  // Behaviour of the units behind the strobes, as their notes describe it.
  logic [NRX_MAX_TAPS-1:0][NRX_COEF_W-1:0] model_shadow;
  logic [NRX_MAX_TAPS-1:0][NRX_COEF_W-1:0] model_active;
  logic signed [NRX_LEVELS-1:0][NRX_LVL_W-1:0] model_level;
  logic signed [NRX_A_W-1:0] model_target;
  logic [NRX_MAX_SUB_ADCS-1:0][NRX_OFF_W-1:0] model_offset;
  logic [NRX_MAX_SUB_ADCS-1:0][NRX_GAIN_W-1:0] model_gain;
  logic [NRX_MAX_SUB_ADCS-1:0][NRX_SKEW_W-1:0] drive_skew;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    logic [NRX_MAX_TAPS-1:0][NRX_COEF_W-1:0] shadow_next;
    if (!rst_sync_n) begin
      model_shadow <= '0;
      model_active <= '0;
      model_shadow[CFG.pre_taps] <= NRX_COEF_W'(256);
      model_active[CFG.pre_taps] <= NRX_COEF_W'(256);
      model_level <= {8'sd96, 8'sd32, -8'sd32, -8'sd96};
      model_target <= '0;
      for (int j = 0; j < NRX_MAX_SUB_ADCS; j++) begin
        model_offset[j] <= '0;
        model_gain[j]   <= NRX_GAIN_W'(512);
      end
    end else begin
      shadow_next = model_shadow;
      if (ffe_ctrl.bank.write) shadow_next[ffe_ctrl.bank.tap] = ffe_ctrl.bank.value;
      model_shadow <= shadow_next;
      if (ffe_ctrl.bank.swap) model_active <= shadow_next;
      for (int m = 0; m < NRX_LEVELS; m++) begin
        if (levels_ctrl.level_write[m]) model_level[m] <= levels_ctrl.level_value;
      end
      if (levels_ctrl.target_write) model_target <= levels_ctrl.target_value;
      for (int j = 0; j < NRX_MAX_SUB_ADCS; j++) begin
        if (adcif_ctrl.offset_write[j]) model_offset[j] <= adcif_ctrl.offset[j];
        if (adcif_ctrl.gain_write[j]) model_gain[j] <= adcif_ctrl.gain[j];
      end
    end
  end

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
    adcif_stat        = '0;
    adcif_stat.offset = model_offset;
    adcif_stat.gain   = model_gain;
    adcif_stat.skew   = drive_skew;
  end

  // REFERENCE
  nrx_reg_entry_t        map                   [           $];
  int                    entry_at              [int];
  kind_e                 kind_of               [           $];
  int                    index_of              [           $];
  logic           [31:0] ref_value             [           $];
  int                    shadow_entry          [NRX_MAX_TAPS];
  int                    level_entry           [  NRX_LEVELS];
  int                    lane_ctrl_entry;
  int                    adc_ctrl_entry;
  int                    irq_enable_entry;

  logic           [31:0] ref_count             [    Counters];
  logic           [31:0] ref_snap              [    Counters];
  logic           [ 4:0] ref_irq_status;
  logic                  ref_dp_n;
  logic           [31:0] ref_active            [NRX_MAX_TAPS];
  int                    edges_since_release;

  // Strobes the block must show in the cycle after an accepted write
  logic                  exp_bank_write;
  logic           [ 4:0] exp_bank_tap;
  logic           [ 9:0] exp_bank_value;
  logic                  exp_bank_swap;
  logic           [ 3:0] exp_level_write;
  logic           [ 7:0] exp_level_value;
  logic                  exp_target_write;
  logic           [ 7:0] exp_target_value;
  logic           [31:0] exp_offset_write;
  logic           [ 7:0] exp_offset_value;
  logic           [31:0] exp_gain_write;
  logic           [ 9:0] exp_gain_value;
  logic                  exp_freq_write;
  logic           [23:0] exp_freq_value;

  int                    transfers_checked = 0;
  int                    errors_expected = 0;
  int                    strobes_checked = 0;
  int                    counter_clears = 0;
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

  function automatic void classify();
    string counter_names[Counters] = '{"CLIP", "SWAP", "WRAP", "SLIP", "FLAG"};
    foreach (map[e]) begin
      string base = base_name(map[e].name);
      kind_e kind = (map[e].access == NRX_ACC_RW) ? KindStored : KindConst;
      int    index = index_in(map[e].name);
      if (base == "lane.IRQ_STATUS") kind = KindIrqStatus;
      if (map[e].access == NRX_ACC_W1P) kind = KindZero;
      for (int c = 0; c < Counters; c++) begin
        if (base == {"lane.", counter_names[c], "_COUNT"}) begin
          kind  = KindCount;
          index = c;
        end
        if (base == {"lane.", counter_names[c], "_SNAP"}) begin
          kind  = KindSnap;
          index = c;
        end
      end
      if (base == "adc_if.SKEW") kind = KindSkew;
      if (base == "ffe.ACTIVE") kind = KindActive;
      if (base == "levels.THRESHOLD") kind = KindThreshold;
      if (base == "cdr.STATUS") kind = KindCdrStatus;
      if (base == "cdr.PHASE") kind = KindCdrPhase;
      if (base == "cdr.FREQ") kind = KindCdrFreq;
      if (base == "ffe.SHADOW") shadow_entry[index] = e;
      if (base == "levels.LEVEL") level_entry[index] = e;
      if (base == "lane.CTRL") lane_ctrl_entry = e;
      if (base == "adc_if.CTRL") adc_ctrl_entry = e;
      if (base == "lane.IRQ_ENABLE") irq_enable_entry = e;
      kind_of.push_back(kind);
      index_of.push_back(index);
      if (map[e].mapped) entry_at[int'(map[e].addr)] = e;
    end
  endfunction

  function automatic void reset_reference();
    foreach (map[e]) ref_value[e] = map[e].reset & map[e].mask;
    for (int c = 0; c < Counters; c++) begin
      ref_count[c] = '0;
      ref_snap[c]  = '0;
    end
    ref_irq_status = '0;
    for (int t = 0; t < NRX_MAX_TAPS; t++) begin
      ref_active[t] = (t == int'(CFG.pre_taps)) ? 32'd256 : 32'd0;
    end
  endfunction

  function automatic logic [31:0] expected_read(int e);
    logic [31:0] value = '0;
    int          index = index_of[e];
    unique case (kind_of[e])
      KindStored: value = ref_value[e];
      KindConst: value = map[e].reset;
      KindIrqStatus: value = 32'(ref_irq_status);
      KindZero: value = '0;
      KindCount: value = ref_count[index];
      KindSnap: value = ref_snap[index];
      KindSkew: begin
        for (int k = 0; k < 4; k++) begin
          if (4 * index + k < int'(CFG.sub_adcs)) value[8*k+:6] = drive_skew[4*index+k];
        end
      end
      KindActive: value = ref_active[index];
      KindThreshold: begin
        logic signed [9:0] sum;
        sum = 10'(signed'(ref_value[level_entry[index]][7:0])) +
            10'(signed'(ref_value[level_entry[index+1]][7:0]));
        value[7:0] = 8'(sum >>> 1);
      end
      KindCdrStatus: begin
        value[5:0] = cdr_stat.code;
        value[8]   = cdr_stat.low_density;
        value[9]   = cdr_stat.search_locked;
      end
      KindCdrPhase: value[23:0] = cdr_stat.phase;
      KindCdrFreq: value[23:0] = cdr_stat.freq;
      default: value = 'x;
    endcase
    return value & map[e].mask;
  endfunction

  function automatic bit group_running(nrx_owner_e owner);
    logic [31:0] adc_ctrl = ref_value[adc_ctrl_entry];
    unique case (owner)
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

  // MONITOR
  // Every completed transfer is checked here against the reference, which is
  // then brought to the state after the edge.
  always @(posedge clk) begin
    logic [Counters-1:0] count_clear;
    logic [4:0] irq_clear;
    logic [4:0] irq_set;
    logic [7:0] increment[Counters];
    bit capture;

    // PREADY against the edges since rst_ni rose
    if (rsp.pready !== (edges_since_release >= ReadyEdges)) begin
      fail($sformatf("PREADY %b with %0d edges since release", rsp.pready, edges_since_release));
    end

    if (!rst_sync_n) begin
      reset_reference();
      ref_dp_n = 1'b0;
      {exp_bank_write, exp_bank_swap, exp_level_write, exp_target_write} = '0;
      {exp_offset_write, exp_gain_write, exp_freq_write} = '0;
    end else begin
      // Strobes of the previous edge
      if (ffe_ctrl.bank.write !== exp_bank_write || ffe_ctrl.bank.swap !== exp_bank_swap ||
          levels_ctrl.level_write !== exp_level_write ||
          levels_ctrl.target_write !== exp_target_write ||
          adcif_ctrl.offset_write !== exp_offset_write ||
          adcif_ctrl.gain_write !== exp_gain_write || cdr_ctrl.freq_write !== exp_freq_write) begin
        fail("strobes differ from the accepted writes of the previous edge");
      end
      if (exp_bank_write && (ffe_ctrl.bank.tap !== exp_bank_tap ||
                             ffe_ctrl.bank.value !== exp_bank_value)) begin
        fail("tap write carries the wrong tap or value");
      end
      if (|exp_level_write && levels_ctrl.level_value !== exp_level_value) begin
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
      ) + int'(exp_freq_write);
      {exp_bank_write, exp_bank_swap, exp_level_write, exp_target_write} = '0;
      {exp_offset_write, exp_gain_write, exp_freq_write} = '0;

      // Fields that drive the units
      begin
        automatic logic [31:0] lane = ref_value[lane_ctrl_entry];
        automatic logic [31:0] adc = ref_value[adc_ctrl_entry];
        if (dp_reset !== lane[0]) fail("dp_reset_o differs from lane.CTRL");
        if ({adcif_ctrl.offset_freeze, adcif_ctrl.gain_freeze, adcif_ctrl.skew_freeze} !==
            {adc[0], adc[1], adc[2]} || adcif_ctrl.offset_step !== adc[11:8] ||
            adcif_ctrl.gain_step !== adc[15:12] || adcif_ctrl.skew_step !== adc[19:16]) begin
          fail("adc_if control differs from adc_if.CTRL");
        end
        if (irq !== |(ref_irq_status & ref_value[irq_enable_entry][4:0])) begin
          fail("irq_o differs from status and enable");
        end
      end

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
        if (!err && !req.pwrite && kind_of[e] == KindCount) begin
          count_clear[index_of[e]] = 1'b1;
        end
        if (!err && req.pwrite) begin
          automatic string base = base_name(map[e].name);
          automatic int index = index_of[e];
          automatic
          logic [31:0]
          merged = ((req.pwdata & lanes) | (ref_value[e] & ~lanes)) & map[e].mask;
          automatic logic [31:0] pulses = req.pwdata & lanes & map[e].mask;
          if (map[e].access == NRX_ACC_RW) ref_value[e] = merged;
          if (kind_of[e] == KindIrqStatus) irq_clear = pulses[4:0];
          if (base == "lane.SNAPSHOT") begin
            capture = pulses[0];
            if (pulses[1]) count_clear = '1;
          end
          if (base == "ffe.SWAP" && pulses[0]) begin
            exp_bank_swap = 1'b1;
            for (int t = 0; t < int'(CFG.taps); t++) ref_active[t] = ref_value[shadow_entry[t]];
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
          if (base == "levels.TARGET" && lanes[0]) begin
            exp_target_write = 1'b1;
            exp_target_value = merged[7:0];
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
        end
        ->transfer_done;
      end

      // Counters and interrupts
      increment[0] = events.clip;
      increment[1] = 8'(events.swap);
      increment[2] = 8'(events.wrap);
      increment[3] = 8'(events.slip);
      increment[4] = events.flag;
      irq_set = {1'b0, events.slip, events.wrap, events.swap, events.clip != 0};
      for (int c = 0; c < Counters; c++) begin
        logic [32:0] sum;
        if (capture) ref_snap[c] = ref_count[c];
        sum = 33'(count_clear[c] ? 32'd0 : ref_count[c]) + 33'(increment[c]);
        if (sum[32]) sum = 33'(32'hFFFF_FFFF);
        if (sum[31:0] == 32'hFFFF_FFFF && ref_count[c] != 32'hFFFF_FFFF) irq_set[4] = 1'b1;
        ref_count[c] = sum[31:0];
        counter_clears += int'(count_clear[c]);
      end
      ref_irq_status = (ref_irq_status & ~irq_clear) | irq_set;
      ref_dp_n = !ref_value[lane_ctrl_entry][0];
    end

    if (!rst_n) edges_since_release = 0;
    else if (edges_since_release < 1000) edges_since_release++;
  end

  always @(negedge rst_n) edges_since_release = 0;

  // DRIVERS
  bit events_on = 0;
  bit owners_random = 0;

  always @(negedge clk) begin
    if (events_on) begin
      events.clip <= ($urandom_range(3) == 0) ? 8'($urandom_range(128)) : 8'd0;
      events.swap <= ($urandom_range(7) == 0);
      events.wrap <= ($urandom_range(7) == 0);
      events.slip <= ($urandom_range(7) == 0);
      events.flag <= ($urandom_range(1) == 0) ? 8'($urandom_range(128)) : 8'd0;
    end else begin
      events <= '0;
    end
    if (owners_random && $urandom_range(40) == 0) begin
      ffe_owned    <= 1'($urandom());
      levels_owned <= 1'($urandom());
      target_owned <= 1'($urandom());
    end
    if ($urandom_range(20) == 0) begin
      for (int j = 0; j < NRX_MAX_SUB_ADCS; j++) begin
        drive_skew[j] <= (j < int'(CFG.sub_adcs)) ? NRX_SKEW_W'($urandom()) : '0;
      end
      cdr_stat.code          <= NRX_CODE_W'($urandom());
      cdr_stat.phase         <= NRX_CDR_REG_W'($urandom());
      cdr_stat.freq          <= NRX_CDR_REG_W'($urandom());
      cdr_stat.low_density   <= 1'($urandom());
      cdr_stat.search_locked <= 1'($urandom());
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
    foreach (map[e]) if (map[e].name == name) return e;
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

  // TEST SEQUENCE
  initial begin
    logic      [31:0] rdata;
    bit               err;
    static int        watchdog = 0;

    req          = '0;
    events       = '0;
    ffe_owned    = 1'b0;
    levels_owned = 1'b0;
    target_owned = 1'b0;
    drive_skew   = '0;
    cdr_stat     = '0;
    rst_n        = 1'b0;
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
    foreach (map[e]) begin
      if (!map[e].mapped) continue;
      apb(1'b0, map[e].addr, '0, '0, rdata, err);
      if (!err && kind_of[e] inside {KindStored, KindConst} && rdata !== (map[e].reset & map[e].mask)) begin
        fail($sformatf("%s reset 0x%08h, map 0x%08h", map[e].name, rdata, map[e].reset));
      end
    end

    // Write and read back every writable register
    events_on = 1;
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
    ffe_owned = 1'b0;
    write_reg("ffe.SHADOW[0]", 32'h155, 4'b0001, 1'b0);
    levels_owned = 1'b1;
    write_reg("levels.LEVEL[2]", 32'h33, 4'b1111, 1'b1);
    write_reg("levels.TARGET", 32'h40, 4'b1111, 1'b0);
    levels_owned = 1'b0;
    target_owned = 1'b1;
    write_reg("levels.TARGET", 32'h40, 4'b1111, 1'b1);
    target_owned = 1'b0;
    write_reg("adc_if.CTRL", 32'h0000_0A06, 4'b1111, 1'b0);  // offset loop runs
    write_reg("adc_if.CORR[1]", 32'h0123_0045, 4'b0001, 1'b1);
    write_reg("adc_if.CORR[1]", 32'h0123_0045, 4'b1100, 1'b0);
    write_reg("adc_if.CORR[1]", 32'h0123_0045, 4'b0000, 1'b0);
    write_reg("adc_if.CTRL", 32'h0000_0A07, 4'b1111, 1'b0);
    write_reg("adc_if.CORR[1]", 32'h0123_0045, 4'b0001, 1'b0);

    // Datapath reset, with an access on the first cycle after its release
    write_reg("lane.CTRL", 32'h1, 4'b1111, 1'b0);
    read_reg("cdr.FREQ_LOAD", rdata, 1'b1);
    write_reg("cdr.FREQ_LOAD", 32'h12_3456, 4'b1111, 1'b1);
    read_reg("cdr.FREQ", rdata, 1'b0);
    write_reg("adc_if.CTRL", 32'h0000_0A00, 4'b1111, 1'b0);
    write_reg("adc_if.CORR[2]", 32'h0155_0011, 4'b1111, 1'b0);  // loops do not run in reset
    write_reg("lane.CTRL", 32'h0, 4'b1111, 1'b0);
    write_reg("cdr.FREQ_LOAD", 32'h12_3456, 4'b1111, 1'b0);
    write_reg("adc_if.CORR[2]", 32'h0155_0011, 4'b1111, 1'b1);
    write_reg("adc_if.CTRL", 32'h0000_0A07, 4'b1111, 1'b0);

    // Read-to-clear and snapshots racing increments on every edge
    for (int n = 0; n < 40; n++) begin
      read_reg($sformatf("lane.%s_COUNT", (n % 2) ? "CLIP" : "FLAG"), rdata, 1'b0);
    end
    write_reg("lane.SNAPSHOT", 32'h1, 4'b1111, 1'b0);
    read_reg("lane.CLIP_SNAP", rdata, 1'b0);
    write_reg("lane.SNAPSHOT", 32'h3, 4'b1111, 1'b0);
    read_reg("lane.SLIP_SNAP", rdata, 1'b0);
    read_reg("lane.SLIP_COUNT", rdata, 1'b0);
    write_reg("lane.IRQ_ENABLE", 32'h1F, 4'b1111, 1'b0);
    for (int n = 0; n < 20; n++) write_reg("lane.IRQ_STATUS", 32'h1F, 4'b0001, 1'b0);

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
    owners_random = 0;
    events_on = 0;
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
    foreach (map[e]) begin
      if (!map[e].mapped) continue;
      apb(1'b0, map[e].addr, '0, '0, rdata, err);
      if (!err && kind_of[e] inside {KindStored, KindConst} && map[e].name != "lane.IRQ_ENABLE" &&
          rdata !== (map[e].reset & map[e].mask)) begin
        fail($sformatf("%s after reset 0x%08h, map 0x%08h", map[e].name, rdata, map[e].reset));
      end
    end

    repeat (4) @(posedge clk);
    $display(
        "tb: %0d transfers checked, %0d with PSLVERR, %0d strobes, %0d counter clears, %0d mismatches",
        transfers_checked, errors_expected, strobes_checked, counter_clears, mismatches);
    if (transfers_checked < 5000 || errors_expected < 1000 || strobes_checked < 200 ||
        counter_clears < 40) begin
      $error("tb: too few checks for the test to mean anything");
    end
    if (mismatches != 0) $error("tb: %0d mismatches", mismatches);
    $finish;
  end

endmodule
