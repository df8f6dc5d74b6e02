// APB4 register block of the lane, without wait states.
module nrx_regs
  import nrx_pkg::*;
#(
    parameter nrx_cfg_t CFG       = NRX_CFG_LR,
    parameter type      apb_req_t = nrx_apb_req_t,
    parameter type      apb_rsp_t = nrx_apb_rsp_t
) (
    input  logic             clk_i,
    // The reset assertions read rst_ni between edges, which is not a synchronous use
    // verilator lint_off SYNCASYNCNET
    input  logic             rst_ni,          // synchronized port reset
    // verilator lint_on SYNCASYNCNET
    input  logic             dp_rst_ni,       // datapath reset as the datapath sees it
    input  apb_req_t         apb_req_i,
    output apb_rsp_t         apb_rsp_o,
    output logic             dp_reset_o,
    output logic             irq_o,
    output nrx_adcif_ctrl_t  adcif_ctrl_o,
    input  nrx_adcif_stat_t  adcif_stat_i,
    output nrx_agc_ctrl_t    agc_ctrl_o,
    output nrx_ffe_ctrl_t    ffe_ctrl_o,
    input  nrx_ffe_stat_t    ffe_stat_i,
    input  logic             ffe_owned_i,
    output nrx_levels_ctrl_t levels_ctrl_o,
    input  nrx_levels_stat_t levels_stat_i,
    input  logic             levels_owned_i,
    input  logic             target_owned_i,
    output nrx_dfe_ctrl_t    dfe_ctrl_o,
    output nrx_mlse_ctrl_t   mlse_ctrl_o,
    output nrx_cdr_ctrl_t    cdr_ctrl_o,
    input  nrx_cdr_stat_t    cdr_stat_i,
    output nrx_demap_ctrl_t  demap_ctrl_o,
    input  nrx_event_t       event_i
);

  // ADDRESS MAP
  localparam int unsigned DataW = NRX_APB_DATA_W;
  localparam int unsigned StrbW = NRX_APB_DATA_W / 8;
  localparam int unsigned IndexW = 5;
  localparam int unsigned Counters = 5;
  localparam int unsigned IrqBits = 5;
  localparam int unsigned IncW = 8;  // counter increment a word
  localparam bit HasMlse = (CFG.build == NRX_BUILD_LR);
  localparam int unsigned SkewRegs = (CFG.sub_adcs + 3) / 4;

  localparam logic [3:0] BlockLane = 4'h0;
  localparam logic [3:0] BlockAdcIf = 4'h1;
  localparam logic [3:0] BlockAgc = 4'h2;
  localparam logic [3:0] BlockFfe = 4'h3;
  localparam logic [3:0] BlockLevels = 4'h5;
  localparam logic [3:0] BlockMlse = 4'h6;
  localparam logic [3:0] BlockDfe = 4'h7;
  localparam logic [3:0] BlockCdr = 4'h8;
  localparam logic [3:0] BlockDemap = 4'h9;

  localparam logic [15:0] IdMagic = 16'h4E52;
  localparam logic [15:0] IdVersion = 16'h0001;

  typedef enum logic [4:0] {
    RegNone,
    RegId,
    RegConfig0,
    RegConfig1,
    RegLaneCtrl,
    RegIrqStatus,
    RegIrqEnable,
    RegSnapshot,
    RegCount,
    RegSnap,
    RegAdcCtrl,
    RegAdcSkew,
    RegAdcCorr,
    RegAgcCtrl,
    RegFfeSwap,
    RegFfeShadow,
    RegFfeActive,
    RegLevel,
    RegTarget,
    RegThreshold,
    RegMlseMargin,
    RegDfeMargin,
    RegCdrCtrl,
    RegCdrDensity,
    RegCdrSearch,
    RegCdrLock,
    RegCdrFreqLoad,
    RegCdrStatus,
    RegCdrPhase,
    RegCdrFreq,
    RegDemapCtrl
  } reg_e;

  typedef struct packed {
    reg_e              kind;
    logic [IndexW-1:0] index;
  } decode_t;

  typedef enum logic [2:0] {
    CountClip,
    CountSwap,
    CountWrap,
    CountSlip,
    CountFlag
  } count_e;

  typedef enum logic [2:0] {
    IrqClip,
    IrqSwap,
    IrqWrap,
    IrqSlip,
    IrqSaturated
  } irq_e;

  // Word index inside a block, with its array bounds checked against the build
  function automatic decode_t array_entry(reg_e entry_kind, logic [7:0] offset, logic [7:0] base,
                                          int unsigned count);
    decode_t    result;
    logic [7:0] word;
    word = (offset - base) >> 2;
    result.kind = (32'(word) < count) ? entry_kind : RegNone;
    result.index = word[IndexW-1:0];
    return result;
  endfunction

  function automatic decode_t decode(logic [NRX_APB_ADDR_W-1:0] addr);
    decode_t    result;
    logic [3:0] block;
    logic [7:0] offset;
    block  = addr[11:8];
    offset = addr[7:0];
    result = '{kind: RegNone, index: '0};
    if (addr[1:0] == 2'b00) begin
      case (block)
        BlockLane: begin
          if (offset == 8'h00) result.kind = RegId;
          else if (offset == 8'h04) result.kind = RegConfig0;
          else if (offset == 8'h08) result.kind = RegConfig1;
          else if (offset == 8'h10) result.kind = RegLaneCtrl;
          else if (offset == 8'h14) result.kind = RegIrqStatus;
          else if (offset == 8'h18) result.kind = RegIrqEnable;
          else if (offset == 8'h1C) result.kind = RegSnapshot;
          else if (offset >= 8'h20 && offset < 8'h40) begin
            result = array_entry(RegCount, offset, 8'h20, Counters);
          end else if (offset >= 8'h40 && offset < 8'h60) begin
            result = array_entry(RegSnap, offset, 8'h40, Counters);
          end
        end
        BlockAdcIf: begin
          if (offset == 8'h00) result.kind = RegAdcCtrl;
          else if (offset >= 8'h40 && offset < 8'h60) begin
            result = array_entry(RegAdcSkew, offset, 8'h40, SkewRegs);
          end else if (offset >= 8'h80) begin
            result = array_entry(RegAdcCorr, offset, 8'h80, CFG.sub_adcs);
          end
        end
        BlockAgc: begin
          if (offset == 8'h00) result.kind = RegAgcCtrl;
        end
        BlockFfe: begin
          if (offset == 8'h00) result.kind = RegFfeSwap;
          else if (offset >= 8'h20 && offset < 8'h80) begin
            result = array_entry(RegFfeShadow, offset, 8'h20, CFG.taps);
          end else if (offset >= 8'h80 && offset < 8'hE0) begin
            result = array_entry(RegFfeActive, offset, 8'h80, CFG.taps);
          end
        end
        BlockLevels: begin
          if (offset < 8'h10) result = array_entry(RegLevel, offset, 8'h00, NRX_LEVELS);
          else if (offset == 8'h10) result.kind = RegTarget;
          else if (offset >= 8'h20 && offset < 8'h30) begin
            result = array_entry(RegThreshold, offset, 8'h20, NRX_LEVELS - 1);
          end
        end
        BlockMlse: begin
          if (HasMlse && offset == 8'h00) result.kind = RegMlseMargin;
        end
        BlockDfe: begin
          if (offset == 8'h00) result.kind = RegDfeMargin;
        end
        BlockCdr: begin
          if (offset == 8'h00) result.kind = RegCdrCtrl;
          else if (offset == 8'h04) result.kind = RegCdrDensity;
          else if (offset == 8'h08) result.kind = RegCdrSearch;
          else if (offset == 8'h0C) result.kind = RegCdrLock;
          else if (offset == 8'h10) result.kind = RegCdrFreqLoad;
          else if (offset == 8'h14) result.kind = RegCdrStatus;
          else if (offset == 8'h18) result.kind = RegCdrPhase;
          else if (offset == 8'h1C) result.kind = RegCdrFreq;
        end
        BlockDemap: begin
          if (offset == 8'h00) result.kind = RegDemapCtrl;
        end
        default: result.kind = RegNone;
      endcase
    end
    return result;
  endfunction

  function automatic logic read_only(reg_e reg_kind);
    return reg_kind inside {RegId, RegConfig0, RegConfig1, RegCount, RegSnap, RegAdcSkew,
                        RegFfeActive, RegThreshold, RegCdrStatus, RegCdrPhase, RegCdrFreq};
  endfunction

  function automatic logic datapath_held(reg_e reg_kind);
    return reg_kind inside {RegCdrFreqLoad};
  endfunction

  // The increment reaches the upper bits only as the carry of the low byte.
  // Their all-ones prefix is taken from the register alone, so the carry
  // passes a single gate on its way to each bit.
  function automatic logic [DataW-1:0] saturating_add(logic [DataW-1:0] count,
                                                      logic [IncW-1:0] inc);
    logic [   IncW:0] low_sum;
    logic [DataW-1:0] sum;
    logic             ones;
    low_sum = {1'b0, count[IncW-1:0]} + {1'b0, inc};
    sum[IncW-1:0] = low_sum[IncW-1:0];
    ones = 1'b1;
    for (int b = IncW; b < DataW; b++) begin
      sum[b] = count[b] ^ (low_sum[IncW] && ones);
      ones   = ones && count[b];
    end
    return (low_sum[IncW] && ones) ? '1 : sum;
  endfunction

  // STATE
  logic                                               ready_q;
  decode_t                                            decode_q;
  logic                                               dp_reset_q;
  logic             [         IrqBits-1:0]            irq_status_q;
  logic             [         IrqBits-1:0]            irq_enable_q;
  logic             [        Counters-1:0][DataW-1:0] count_q;
  logic             [        Counters-1:0][DataW-1:0] snap_q;
  logic             [        Counters-1:0][ IncW-1:0] count_inc;

  logic                                               offset_freeze_q;
  logic                                               gain_freeze_q;
  logic                                               skew_freeze_q;
  logic             [                 3:0]            offset_step_q;
  logic             [                 3:0]            gain_step_q;
  logic             [                 3:0]            skew_step_q;
  logic             [NRX_MAX_SUB_ADCS-1:0]            offset_write_q;
  logic             [NRX_MAX_SUB_ADCS-1:0]            gain_write_q;
  logic             [       NRX_OFF_W-1:0]            offset_value_q;
  logic             [      NRX_GAIN_W-1:0]            gain_value_q;

  nrx_agc_ctrl_t                                      agc_ctrl_q;
  nrx_bank_req_t                                      bank_q;
  nrx_levels_ctrl_t                                   levels_ctrl_q;
  nrx_dfe_ctrl_t                                      dfe_ctrl_q;
  nrx_mlse_ctrl_t                                     mlse_ctrl_q;
  nrx_cdr_ctrl_t                                      cdr_ctrl_q;
  nrx_demap_ctrl_t                                    demap_ctrl_q;
  nrx_adcif_ctrl_t                                    adcif_ctrl;

  // APB PHASES
  logic                                               setup;
  logic                                               access;
  logic                                               write_en;
  logic                                               read_en;
  logic                                               error;
  logic                                               owned_hit;
  logic             [           DataW-1:0]            read_value;
  logic             [           DataW-1:0]            lane_mask;
  logic             [           DataW-1:0]            write_value;
  logic             [           StrbW-1:0]            strobe;
  reg_e                                               kind;
  logic             [          IndexW-1:0]            index;
  logic                                               offset_running;
  logic                                               gain_running;

  assign setup  = apb_req_i.psel && (!apb_req_i.penable || !ready_q);
  assign access = apb_req_i.psel && apb_req_i.penable && ready_q;
  assign kind   = decode_q.kind;
  assign index  = decode_q.index;
  assign strobe = apb_req_i.pstrb;

  // PREADY rises one edge after the synchronized release, and a transfer
  // waiting for it is decoded again at every edge, so a setup phase that fell
  // in reset is still decoded.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q  <= 1'b0;
      decode_q <= '{kind: RegNone, index: '0};
    end else begin
      ready_q <= 1'b1;
      if (setup) begin
        decode_q <= decode(apb_req_i.paddr);
      end
    end
  end

  // READ MUX
  always_comb begin
    read_value = '0;
    case (kind)
      RegId:          read_value = {IdMagic, IdVersion};
      RegConfig0: begin
        read_value[0]     = CFG.build;
        read_value[5:4]   = 2'(CFG.afe_delay);
        read_value[15:8]  = 8'(CFG.par);
        read_value[20:16] = 5'(CFG.taps);
        read_value[23:21] = 3'(CFG.pre_taps);
        read_value[29:24] = 6'(CFG.sub_adcs);
      end
      RegConfig1: begin
        read_value[7:0]  = 8'(CFG.sub_block);
        read_value[15:8] = 8'(nrx_latency(CFG));
      end
      RegLaneCtrl:    read_value[0] = dp_reset_q;
      RegIrqStatus:   read_value[IrqBits-1:0] = irq_status_q;
      RegIrqEnable:   read_value[IrqBits-1:0] = irq_enable_q;
      RegCount:       read_value = count_q[index];
      RegSnap:        read_value = snap_q[index];
      RegAdcCtrl: begin
        read_value[0]     = offset_freeze_q;
        read_value[1]     = gain_freeze_q;
        read_value[2]     = skew_freeze_q;
        read_value[11:8]  = offset_step_q;
        read_value[15:12] = gain_step_q;
        read_value[19:16] = skew_step_q;
      end
      RegAdcSkew: begin
        for (int k = 0; k < 4; k++) begin
          if (4 * int'(index) + k < CFG.sub_adcs) begin
            read_value[8*k+:NRX_SKEW_W] = adcif_stat_i.skew[4*index+k];
          end
        end
      end
      RegAdcCorr: begin
        read_value[NRX_OFF_W-1:0]  = adcif_stat_i.offset[index];
        read_value[16+:NRX_GAIN_W] = adcif_stat_i.gain[index];
      end
      RegAgcCtrl: begin
        read_value[8+:NRX_VGA_W]   = agc_ctrl_q.vga_code;
        read_value[16+:NRX_CTLE_W] = agc_ctrl_q.ctle_code;
      end
      RegFfeShadow:   read_value[NRX_COEF_W-1:0] = ffe_stat_i.shadow[index];
      RegFfeActive:   read_value[NRX_COEF_W-1:0] = ffe_stat_i.active[index];
      RegLevel:       read_value[NRX_LVL_W-1:0] = levels_stat_i.level[index[1:0]];
      RegTarget:      read_value[NRX_A_W-1:0] = levels_stat_i.target;
      RegThreshold:   read_value[NRX_LVL_W-1:0] = levels_stat_i.threshold[index[1:0]];
      RegMlseMargin:  read_value[NRX_MARGIN_W-1:0] = mlse_ctrl_q.margin;
      RegDfeMargin:   read_value[NRX_MARGIN_W-1:0] = dfe_ctrl_q.margin;
      RegCdrCtrl: begin
        read_value[0]             = cdr_ctrl_q.manual;
        read_value[1]             = cdr_ctrl_q.freeze;
        read_value[2]             = cdr_ctrl_q.fast;
        read_value[3]             = cdr_ctrl_q.integral_en;
        read_value[4]             = cdr_ctrl_q.search;
        read_value[8+:NRX_CODE_W] = cdr_ctrl_q.manual_code;
        read_value[19:16]         = cdr_ctrl_q.kp_fast;
        read_value[23:20]         = cdr_ctrl_q.ki_fast;
        read_value[27:24]         = cdr_ctrl_q.kp_slow;
        read_value[31:28]         = cdr_ctrl_q.ki_slow;
      end
      RegCdrDensity: begin
        read_value[7:0]  = cdr_ctrl_q.density_floor;
        read_value[15:8] = cdr_ctrl_q.lock_error;
      end
      RegCdrSearch: begin
        read_value[15:0]  = cdr_ctrl_q.search_step;
        read_value[31:16] = cdr_ctrl_q.search_dwell;
      end
      RegCdrLock:     read_value[15:0] = cdr_ctrl_q.lock_limit;
      RegCdrFreqLoad: read_value[NRX_CDR_REG_W-1:0] = cdr_ctrl_q.freq_value;
      RegCdrStatus: begin
        read_value[NRX_CODE_W-1:0] = cdr_stat_i.code;
        read_value[8]              = cdr_stat_i.low_density;
        read_value[9]              = cdr_stat_i.search_locked;
      end
      RegCdrPhase:    read_value[NRX_CDR_REG_W-1:0] = cdr_stat_i.phase;
      RegCdrFreq:     read_value[NRX_CDR_REG_W-1:0] = cdr_stat_i.freq;
      RegDemapCtrl: begin
        read_value[0] = demap_ctrl_q.precode_en;
        read_value[1] = demap_ctrl_q.data_mode;
      end
      default:        read_value = '0;
    endcase
  end

  // ERRORS
  assign offset_running = !offset_freeze_q && dp_rst_ni;
  assign gain_running   = !gain_freeze_q && dp_rst_ni;

  always_comb begin
    owned_hit = 1'b0;
    case (kind)
      RegAdcCorr: owned_hit = (offset_running && strobe[0]) || (gain_running && |strobe[3:2]);
      RegFfeShadow: owned_hit = ffe_owned_i && |strobe[1:0];
      RegLevel: owned_hit = levels_owned_i && strobe[0];
      RegTarget: owned_hit = target_owned_i && strobe[0];
      default: owned_hit = 1'b0;
    endcase
  end

  always_comb begin
    error = 1'b0;
    if (kind == RegNone) error = 1'b1;
    if (apb_req_i.pwrite && read_only(kind)) error = 1'b1;
    if (apb_req_i.pwrite && owned_hit) error = 1'b1;
    if (datapath_held(kind) && !dp_rst_ni) error = 1'b1;
  end

  assign write_en = access && apb_req_i.pwrite && !error;
  assign read_en  = access && !apb_req_i.pwrite && !error;

  // Unstrobed byte lanes keep the value a read would return
  always_comb begin
    for (int b = 0; b < StrbW; b++) begin
      lane_mask[8*b+:8] = {8{strobe[b]}};
    end
  end

  assign write_value = (apb_req_i.pwdata & lane_mask) | (read_value & ~lane_mask);

  // RESPONSE
  always_comb begin
    apb_rsp_o         = '0;
    apb_rsp_o.pready  = ready_q;
    apb_rsp_o.pslverr = access && error;
    apb_rsp_o.prdata  = read_en ? read_value : '0;
  end

  // LANE CONTROL AND INTERRUPTS
  logic [IrqBits-1:0] irq_set;
  logic [IrqBits-1:0] irq_clear;
  logic [Counters-1:0] count_clear;
  logic [Counters-1:0] count_reached_max;
  logic [Counters-1:0][DataW-1:0] count_next;
  logic snapshot_capture;
  logic snapshot_clear;

  assign snapshot_capture = write_en && kind == RegSnapshot && strobe[0] && apb_req_i.pwdata[0];
  assign snapshot_clear = write_en && kind == RegSnapshot && strobe[0] && apb_req_i.pwdata[1];

  assign count_inc[CountClip] = event_i.clip;
  assign count_inc[CountSwap] = 8'(event_i.swap);
  assign count_inc[CountWrap] = 8'(event_i.wrap);
  assign count_inc[CountSlip] = 8'(event_i.slip);
  assign count_inc[CountFlag] = event_i.flag;

  // A cleared counter restarts from the increment of the same edge. The clear
  // comes late from the bus, so it only selects at the end: an increment alone
  // never saturates, and a counter reaches its maximum only from its top 256
  // values.
  always_comb begin
    for (int c = 0; c < Counters; c++) begin
      logic [IncW:0] low_sum;
      logic          reaches_max;

      count_clear[c] = snapshot_clear || (read_en && kind == RegCount && index == IndexW'(c));
      count_next[c] = count_clear[c] ? DataW'(count_inc[c]) :
          saturating_add(count_q[c], count_inc[c]);

      low_sum = {1'b0, count_q[c][IncW-1:0]} + {1'b0, count_inc[c]};
      reaches_max = (&count_q[c][DataW-1:IncW]) && (count_q[c][IncW-1:0] != '1) &&
          (low_sum >= (IncW + 1)'({IncW{1'b1}}));
      count_reached_max[c] = !count_clear[c] && reaches_max;
    end
  end

  assign irq_set[IrqClip] = event_i.clip != '0;
  assign irq_set[IrqSwap] = event_i.swap;
  assign irq_set[IrqWrap] = event_i.wrap;
  assign irq_set[IrqSlip] = event_i.slip;
  assign irq_set[IrqSaturated] = |count_reached_max;
  assign irq_clear = (write_en && kind == RegIrqStatus && strobe[0]) ?
      apb_req_i.pwdata[IrqBits-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dp_reset_q   <= 1'b0;
      irq_status_q <= '0;
      irq_enable_q <= '0;
      count_q      <= '0;
      snap_q       <= '0;
    end else begin
      if (write_en && kind == RegLaneCtrl) dp_reset_q <= write_value[0];
      if (write_en && kind == RegIrqEnable) irq_enable_q <= write_value[IrqBits-1:0];
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      count_q      <= count_next;
      if (snapshot_capture) snap_q <= count_q;
    end
  end

  // Protection, the swap pulse and the wrap reach the counters through event_i
  logic unused_inputs;

  assign unused_inputs = ^{apb_req_i.pprot, ffe_stat_i.swapped, cdr_stat_i.wrap};

  assign dp_reset_o    = dp_reset_q;
  assign irq_o         = |(irq_status_q & irq_enable_q);

  // ADC INTERFACE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offset_freeze_q <= 1'b1;
      gain_freeze_q   <= 1'b1;
      skew_freeze_q   <= 1'b1;
      offset_step_q   <= 4'd10;
      gain_step_q     <= 4'd10;
      skew_step_q     <= 4'd10;
      offset_write_q  <= '0;
      gain_write_q    <= '0;
      offset_value_q  <= '0;
      gain_value_q    <= NRX_GAIN_W'(512);
    end else begin
      offset_write_q <= '0;
      gain_write_q   <= '0;
      if (write_en && kind == RegAdcCtrl) begin
        offset_freeze_q <= write_value[0];
        gain_freeze_q   <= write_value[1];
        skew_freeze_q   <= write_value[2];
        offset_step_q   <= write_value[11:8];
        gain_step_q     <= write_value[15:12];
        skew_step_q     <= write_value[19:16];
      end
      if (write_en && kind == RegAdcCorr) begin
        if (strobe[0]) begin
          offset_write_q[index] <= 1'b1;
          offset_value_q        <= write_value[NRX_OFF_W-1:0];
        end
        if (|strobe[3:2]) begin
          gain_write_q[index] <= 1'b1;
          gain_value_q        <= write_value[16+:NRX_GAIN_W];
        end
      end
    end
  end

  // One value register serves every sub-ADC, because only the strobed one loads it
  always_comb begin
    adcif_ctrl = '0;
    for (int j = 0; j < NRX_MAX_SUB_ADCS; j++) begin
      adcif_ctrl.offset[j] = offset_value_q;
      adcif_ctrl.gain[j]   = gain_value_q;
    end
    adcif_ctrl.offset_write  = offset_write_q;
    adcif_ctrl.gain_write    = gain_write_q;
    adcif_ctrl.offset_freeze = offset_freeze_q;
    adcif_ctrl.gain_freeze   = gain_freeze_q;
    adcif_ctrl.skew_freeze   = skew_freeze_q;
    adcif_ctrl.offset_step   = offset_step_q;
    adcif_ctrl.gain_step     = gain_step_q;
    adcif_ctrl.skew_step     = skew_step_q;
  end

  assign adcif_ctrl_o = adcif_ctrl;

  // FRONT-END CODES
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      agc_ctrl_q <= '0;
    end else if (write_en && kind == RegAgcCtrl) begin
      agc_ctrl_q.vga_code  <= write_value[8+:NRX_VGA_W];
      agc_ctrl_q.ctle_code <= write_value[16+:NRX_CTLE_W];
    end
  end

  assign agc_ctrl_o = agc_ctrl_q;

  // FFE BANK
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_q <= '0;
    end else begin
      bank_q.write <= 1'b0;
      bank_q.swap  <= 1'b0;
      if (write_en && kind == RegFfeShadow && |strobe[1:0]) begin
        bank_q.write <= 1'b1;
        bank_q.tap   <= index;
        bank_q.value <= write_value[NRX_COEF_W-1:0];
      end
      if (write_en && kind == RegFfeSwap && strobe[0] && apb_req_i.pwdata[0]) begin
        bank_q.swap <= 1'b1;
      end
    end
  end

  assign ffe_ctrl_o.bank = bank_q;

  // LEVELS AND TARGET
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      levels_ctrl_q <= '0;
    end else begin
      levels_ctrl_q.level_write  <= '0;
      levels_ctrl_q.target_write <= 1'b0;
      if (write_en && kind == RegLevel && strobe[0]) begin
        levels_ctrl_q.level_write[index[1:0]] <= 1'b1;
        levels_ctrl_q.level_value             <= write_value[NRX_LVL_W-1:0];
      end
      if (write_en && kind == RegTarget && strobe[0]) begin
        levels_ctrl_q.target_write <= 1'b1;
        levels_ctrl_q.target_value <= write_value[NRX_A_W-1:0];
      end
    end
  end

  assign levels_ctrl_o = levels_ctrl_q;

  // RELIABILITY MARGINS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dfe_ctrl_q  <= '{margin: NRX_MARGIN_W'(0)};
      mlse_ctrl_q <= '{margin: NRX_MARGIN_W'(8)};
    end else begin
      if (write_en && kind == RegDfeMargin) dfe_ctrl_q.margin <= write_value[NRX_MARGIN_W-1:0];
      if (write_en && kind == RegMlseMargin) mlse_ctrl_q.margin <= write_value[NRX_MARGIN_W-1:0];
    end
  end

  assign dfe_ctrl_o  = dfe_ctrl_q;
  assign mlse_ctrl_o = mlse_ctrl_q;

  // CLOCK RECOVERY
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cdr_ctrl_q               <= '0;
      cdr_ctrl_q.fast          <= 1'b1;
      cdr_ctrl_q.kp_fast       <= 4'd2;
      cdr_ctrl_q.ki_fast       <= 4'd9;
      cdr_ctrl_q.kp_slow       <= 4'd2;
      cdr_ctrl_q.ki_slow       <= 4'd11;
      cdr_ctrl_q.density_floor <= 8'd16;
      cdr_ctrl_q.lock_error    <= 8'd24;
      cdr_ctrl_q.search_step   <= 16'd26843;
      cdr_ctrl_q.search_dwell  <= 16'd384;
      cdr_ctrl_q.lock_limit    <= 16'd1536;
    end else begin
      cdr_ctrl_q.freq_write <= 1'b0;
      if (write_en && kind == RegCdrCtrl) begin
        cdr_ctrl_q.manual      <= write_value[0];
        cdr_ctrl_q.freeze      <= write_value[1];
        cdr_ctrl_q.fast        <= write_value[2];
        cdr_ctrl_q.integral_en <= write_value[3];
        cdr_ctrl_q.search      <= write_value[4];
        cdr_ctrl_q.manual_code <= write_value[8+:NRX_CODE_W];
        cdr_ctrl_q.kp_fast     <= write_value[19:16];
        cdr_ctrl_q.ki_fast     <= write_value[23:20];
        cdr_ctrl_q.kp_slow     <= write_value[27:24];
        cdr_ctrl_q.ki_slow     <= write_value[31:28];
      end
      if (write_en && kind == RegCdrDensity) begin
        cdr_ctrl_q.density_floor <= write_value[7:0];
        cdr_ctrl_q.lock_error    <= write_value[15:8];
      end
      if (write_en && kind == RegCdrSearch) begin
        cdr_ctrl_q.search_step  <= write_value[15:0];
        cdr_ctrl_q.search_dwell <= write_value[31:16];
      end
      if (write_en && kind == RegCdrLock) cdr_ctrl_q.lock_limit <= write_value[15:0];
      if (write_en && kind == RegCdrFreqLoad && |strobe[2:0]) begin
        cdr_ctrl_q.freq_write <= 1'b1;
        cdr_ctrl_q.freq_value <= write_value[NRX_CDR_REG_W-1:0];
      end
    end
  end

  assign cdr_ctrl_o = cdr_ctrl_q;

  // DEMAP
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      demap_ctrl_q <= '0;
    end else if (write_en && kind == RegDemapCtrl) begin
      demap_ctrl_q.precode_en <= write_value[0];
      demap_ctrl_q.data_mode  <= write_value[1];
    end
  end

  assign demap_ctrl_o = demap_ctrl_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic any_strobe;

  assign any_strobe = |offset_write_q || |gain_write_q || bank_q.write || bank_q.swap ||
      |levels_ctrl_q.level_write || levels_ctrl_q.target_write || cdr_ctrl_q.freq_write;

  a_access_after_setup :
  assert property (@(posedge clk_i) disable iff (!ready_q) $rose(
      apb_req_i.psel && apb_req_i.penable
  ) |-> $past(
      apb_req_i.psel && !apb_req_i.penable
  ))
  else $error("nrx_regs: PENABLE without a setup cycle");

  a_stable_in_access :
  assert property (@(posedge clk_i) disable iff (!ready_q)
      apb_req_i.psel && apb_req_i.penable && $past(
      apb_req_i.psel && apb_req_i.penable && !apb_rsp_o.pready
  ) |-> $stable(
      {apb_req_i.paddr, apb_req_i.pwrite, apb_req_i.pwdata}
  ))
  else $error("nrx_regs: request changed while the access waited");

  a_pslverr_in_access :
  assert property (@(posedge clk_i) disable iff (!ready_q)
      apb_rsp_o.pslverr |-> apb_req_i.psel && apb_req_i.penable && apb_rsp_o.pready)
  else $error("nrx_regs: PSLVERR outside a completing access");

  a_prdata_quiet :
  assert property (@(posedge clk_i) disable iff (!ready_q)
      !(apb_req_i.psel && apb_req_i.penable && !apb_req_i.pwrite) |-> apb_rsp_o.prdata == '0)
  else $error("nrx_regs: PRDATA outside a read access");

  // Checked between edges because the flops clear a delta after rst_ni falls
  always @(negedge clk_i) begin
    if (!rst_ni) begin
      a_ready_low_in_reset :
      assert (!apb_rsp_o.pready)
      else $error("nrx_regs: PREADY high during reset");
      a_no_strobe_in_reset :
      assert (!any_strobe)
      else $error("nrx_regs: strobe during reset");
    end
  end

  a_strobe_from_write :
  assert property (@(posedge clk_i) disable iff (!ready_q) any_strobe |-> $past(write_en))
  else $error("nrx_regs: strobe without an accepted write");

  a_strobe_one_cycle :
  assert property (@(posedge clk_i) disable iff (!ready_q) any_strobe |=> !any_strobe)
  else $error("nrx_regs: strobe longer than one cycle");

  for (genvar c = 0; c < Counters; c++) begin : g_count_checks
    a_count_saturates :
    assert property (@(posedge clk_i) disable iff (!ready_q)
        count_q[c] == '1 && !count_clear[c] |=> count_q[c] == '1)
    else $error("nrx_regs: counter %0d wrapped", c);

    a_count_keeps_increment :
    assert property (@(posedge clk_i) disable iff (!ready_q)
        count_clear[c] |=> count_q[c] == DataW'($past(
        count_inc[c]
    )))
    else $error("nrx_regs: counter %0d lost the increment of its clearing edge", c);
  end
`endif

endmodule
