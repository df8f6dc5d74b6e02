// Address decode of the register block, shared by its decode, storage and read parts.
package nrx_regs_pkg;

  import nrx_pkg::*;

  // BLOCKS
  localparam logic [3:0] BlockLane = 4'h0;
  localparam logic [3:0] BlockAdcIf = 4'h1;
  localparam logic [3:0] BlockAgc = 4'h2;
  localparam logic [3:0] BlockFfe = 4'h3;
  localparam logic [3:0] BlockAdapt = 4'h4;
  localparam logic [3:0] BlockLevels = 4'h5;
  localparam logic [3:0] BlockMlse = 4'h6;
  localparam logic [3:0] BlockDfe = 4'h7;
  localparam logic [3:0] BlockCdr = 4'h8;
  localparam logic [3:0] BlockDemap = 4'h9;
  localparam logic [3:0] BlockMon = 4'hA;
  localparam logic [3:0] BlockSeq = 4'hB;
  localparam logic [3:0] BlockHist = 4'hC;

  localparam logic [15:0] IdMagic = 16'h4E52;
  localparam logic [15:0] IdVersion = 16'h0003;

  localparam int unsigned IndexW = 6;
  localparam int unsigned IrqBits = 13;
  localparam int unsigned HistBinsPerLevel = NRX_HIST_BINS / NRX_LEVELS;
  localparam int unsigned SpecThresholds = NRX_LEVELS * (NRX_LEVELS - 1);
  localparam int unsigned References = NRX_LEVELS * NRX_LEVELS;

  typedef enum logic [6:0] {
    RegNone,
    // lane
    RegId,
    RegConfig0,
    RegConfig1,
    RegLaneCtrl,
    RegIrqStatus,
    RegIrqEnable,
    RegSnapshot,
    RegCount,
    RegSnap,
    // adc_if
    RegAdcCtrl,
    RegAdcSkew,
    RegAdcCorr,
    // agc
    RegAgcCtrl,
    RegAgcGain,
    RegAgcDetect,
    RegAgcTime,
    RegAgcTable,
    RegAgcCodes,
    RegAgcStatus,
    RegAgcAmplitude,
    // ffe
    RegFfeSwap,
    RegFfeShadow,
    RegFfeActive,
    // adapt
    RegAdaptCtrl,
    RegAdaptInterval,
    RegAdaptStatus,
    RegAdaptStart,
    RegAdaptLimits,
    RegAdaptTap,
    RegAdaptLevel,
    RegAdaptTarget,
    // levels
    RegLevel,
    RegTarget,
    RegThreshold,
    RegSpecThreshold,
    RegReference,
    // mlse and dfe
    RegMlseMargin,
    RegDfeMargin,
    // cdr
    RegCdrCtrl,
    RegCdrDensity,
    RegCdrSearch,
    RegCdrLock,
    RegCdrFreqLoad,
    RegCdrStatus,
    RegCdrPhase,
    RegCdrFreq,
    RegCdrEffective,
    RegCdrPhaseLock,
    RegCdrSearchBest,
    RegCdrEffectiveTrim,
    // demap
    RegDemapCtrl,
    // mon
    RegMonCtrl,
    RegMonPoly,
    RegMonLock,
    RegMonCmd,
    RegMonStatus,
    RegMonSaturated,
    RegMonWindow,
    RegMonPower,
    // seq
    RegSeqCtrl,
    RegSeqRestart,
    RegSeqTimeout,
    RegSeqAcqLimit,
    RegSeqStatus,
    RegSeqStepTimer,
    RegSeqAcqTimer,
    // hist
    RegHistBin
  } nrx_reg_e;

  typedef struct packed {
    nrx_reg_e          kind;
    logic [IndexW-1:0] index;
  } nrx_reg_decode_t;

  typedef enum int unsigned {
    IrqClip         = 0,
    IrqSwap         = 1,
    IrqWrap         = 2,
    IrqSlip         = 3,
    IrqSaturated    = 4,
    IrqSeqFail      = 5,
    IrqSeqData      = 6,
    IrqRelock       = 7,
    IrqPrbsLost     = 8,
    IrqPrbsLock     = 9,
    IrqSnrDone      = 10,
    IrqSignalDetect = 11,
    IrqSignalLost   = 12
  } nrx_irq_e;

  // Monitor counters in the order of their lane and mon addresses
  function automatic logic [IndexW-1:0] lane_counter(logic [7:0] word);
    case (word)
      8'd0: return IndexW'(NRX_COUNT_CLIP);
      8'd1: return IndexW'(NRX_COUNT_SWAP);
      8'd2: return IndexW'(NRX_COUNT_WRAP);
      8'd3: return IndexW'(NRX_COUNT_SLIP);
      default: return IndexW'(NRX_COUNT_FLAG);
    endcase
  endfunction

  function automatic logic [IndexW-1:0] mon_counter(logic [7:0] word);
    case (word)
      8'd0: return IndexW'(NRX_COUNT_BIT_ERR);
      8'd1: return IndexW'(NRX_COUNT_SYM_ERR);
      8'd2: return IndexW'(NRX_COUNT_WORD_ERR);
      default: return IndexW'(NRX_COUNT_EYE);
    endcase
  endfunction

  // Word index inside a block, with its array bounds checked against the build
  function automatic nrx_reg_decode_t array_entry(nrx_reg_e entry_kind, logic [7:0] offset,
                                                  logic [7:0] base, int unsigned count);
    nrx_reg_decode_t       result;
    logic            [7:0] word;
    word = (offset - base) >> 2;
    result.kind = (32'(word) < count) ? entry_kind : RegNone;
    result.index = word[IndexW-1:0];
    return result;
  endfunction

  // DECODE
  function automatic nrx_reg_decode_t lane_decode(logic [7:0] offset);
    nrx_reg_decode_t result;
    result = '{kind: RegNone, index: '0};
    if (offset == 8'h00) result.kind = RegId;
    else if (offset == 8'h04) result.kind = RegConfig0;
    else if (offset == 8'h08) result.kind = RegConfig1;
    else if (offset == 8'h10) result.kind = RegLaneCtrl;
    else if (offset == 8'h14) result.kind = RegIrqStatus;
    else if (offset == 8'h18) result.kind = RegIrqEnable;
    else if (offset == 8'h1C) result.kind = RegSnapshot;
    else if (offset >= 8'h20 && offset < 8'h34) begin
      result.kind  = RegCount;
      result.index = lane_counter((offset - 8'h20) >> 2);
    end else if (offset >= 8'h40 && offset < 8'h54) begin
      result.kind  = RegSnap;
      result.index = lane_counter((offset - 8'h40) >> 2);
    end
    return result;
  endfunction

  function automatic nrx_reg_decode_t agc_decode(logic [7:0] offset);
    nrx_reg_decode_t result;
    result = '{kind: RegNone, index: '0};
    if (offset == 8'h00) result.kind = RegAgcCtrl;
    else if (offset == 8'h04) result.kind = RegAgcGain;
    else if (offset == 8'h08) result.kind = RegAgcDetect;
    else if (offset == 8'h0C) result.kind = RegAgcTime;
    else if (offset == 8'h10) result.kind = RegAgcTable;
    else if (offset == 8'h20) result.kind = RegAgcCodes;
    else if (offset == 8'h24) result.kind = RegAgcStatus;
    else if (offset == 8'h28) result.kind = RegAgcAmplitude;
    return result;
  endfunction

  function automatic nrx_reg_decode_t adapt_decode(logic [7:0] offset, int unsigned taps);
    nrx_reg_decode_t result;
    result = '{kind: RegNone, index: '0};
    if (offset == 8'h00) result.kind = RegAdaptCtrl;
    else if (offset == 8'h04) result.kind = RegAdaptInterval;
    else if (offset == 8'h08) result.kind = RegAdaptStatus;
    else if (offset == 8'h0C) result.kind = RegAdaptStart;
    else if (offset == 8'h10) result.kind = RegAdaptLimits;
    else if (offset >= 8'h40 && offset < 8'hA0)
      result = array_entry(RegAdaptTap, offset, 8'h40, taps);
    else if (offset >= 8'hC0 && offset < 8'hD0) begin
      result = array_entry(RegAdaptLevel, offset, 8'hC0, NRX_LEVELS);
    end else if (offset == 8'hD0) result.kind = RegAdaptTarget;
    return result;
  endfunction

  function automatic nrx_reg_decode_t levels_decode(logic [7:0] offset);
    nrx_reg_decode_t result;
    result = '{kind: RegNone, index: '0};
    if (offset < 8'h10) result = array_entry(RegLevel, offset, 8'h00, NRX_LEVELS);
    else if (offset == 8'h10) result.kind = RegTarget;
    else if (offset >= 8'h20 && offset < 8'h30) begin
      result = array_entry(RegThreshold, offset, 8'h20, NRX_LEVELS - 1);
    end else if (offset >= 8'h40 && offset < 8'h80) begin
      result = array_entry(RegSpecThreshold, offset, 8'h40, SpecThresholds);
    end else if (offset >= 8'h80 && offset < 8'hC0) begin
      result = array_entry(RegReference, offset, 8'h80, References);
    end
    return result;
  endfunction

  function automatic nrx_reg_decode_t cdr_decode(logic [7:0] offset);
    nrx_reg_decode_t result;
    result = '{kind: RegNone, index: '0};
    if (offset == 8'h00) result.kind = RegCdrCtrl;
    else if (offset == 8'h04) result.kind = RegCdrDensity;
    else if (offset == 8'h08) result.kind = RegCdrSearch;
    else if (offset == 8'h0C) result.kind = RegCdrLock;
    else if (offset == 8'h10) result.kind = RegCdrFreqLoad;
    else if (offset == 8'h14) result.kind = RegCdrStatus;
    else if (offset == 8'h18) result.kind = RegCdrPhase;
    else if (offset == 8'h1C) result.kind = RegCdrFreq;
    else if (offset == 8'h20) result.kind = RegCdrEffective;
    else if (offset == 8'h24) result.kind = RegCdrPhaseLock;
    else if (offset == 8'h28) result.kind = RegCdrSearchBest;
    else if (offset == 8'h2C) result.kind = RegCdrEffectiveTrim;
    return result;
  endfunction

  // The four power words share one kind, index 0 to 3 for SIGNAL_LO to ERROR_HI
  function automatic nrx_reg_decode_t mon_decode(logic [7:0] offset);
    nrx_reg_decode_t result;
    result = '{kind: RegNone, index: '0};
    if (offset == 8'h00) result.kind = RegMonCtrl;
    else if (offset == 8'h04) result.kind = RegMonPoly;
    else if (offset == 8'h08) result.kind = RegMonLock;
    else if (offset == 8'h0C) result.kind = RegMonCmd;
    else if (offset == 8'h10) result.kind = RegMonStatus;
    else if (offset == 8'h14) result.kind = RegMonSaturated;
    else if (offset == 8'h18) result.kind = RegMonWindow;
    else if (offset >= 8'h20 && offset < 8'h30) result = array_entry(RegMonPower, offset, 8'h20, 4);
    else if (offset >= 8'h40 && offset < 8'h50) begin
      result.kind  = RegCount;
      result.index = mon_counter((offset - 8'h40) >> 2);
    end else if (offset >= 8'h60 && offset < 8'h70) begin
      result.kind  = RegSnap;
      result.index = mon_counter((offset - 8'h60) >> 2);
    end
    return result;
  endfunction

  function automatic nrx_reg_decode_t seq_decode(logic [7:0] offset);
    nrx_reg_decode_t result;
    result = '{kind: RegNone, index: '0};
    if (offset == 8'h00) result.kind = RegSeqCtrl;
    else if (offset == 8'h04) result.kind = RegSeqRestart;
    else if (offset >= 8'h10 && offset < 8'h30) begin
      result = array_entry(RegSeqTimeout, offset, 8'h10, NRX_SEQ_STEPS);
    end else if (offset == 8'h30) result.kind = RegSeqAcqLimit;
    else if (offset == 8'h40) result.kind = RegSeqStatus;
    else if (offset == 8'h44) result.kind = RegSeqStepTimer;
    else if (offset == 8'h48) result.kind = RegSeqAcqTimer;
    return result;
  endfunction

  function automatic nrx_reg_decode_t decode(nrx_cfg_t cfg, logic [NRX_APB_ADDR_W-1:0] addr);
    nrx_reg_decode_t       result;
    logic            [3:0] block;
    logic            [7:0] offset;
    block  = addr[11:8];
    offset = addr[7:0];
    result = '{kind: RegNone, index: '0};
    if (addr[1:0] == 2'b00) begin
      case (block)
        BlockLane: result = lane_decode(offset);
        BlockAdcIf: begin
          if (offset == 8'h00) result.kind = RegAdcCtrl;
          else if (offset >= 8'h40 && offset < 8'h60) begin
            result = array_entry(RegAdcSkew, offset, 8'h40, (cfg.sub_adcs + 3) / 4);
          end else if (offset >= 8'h80) begin
            result = array_entry(RegAdcCorr, offset, 8'h80, cfg.sub_adcs);
          end
        end
        BlockAgc: result = agc_decode(offset);
        BlockFfe: begin
          if (offset == 8'h00) result.kind = RegFfeSwap;
          else if (offset >= 8'h20 && offset < 8'h80) begin
            result = array_entry(RegFfeShadow, offset, 8'h20, cfg.taps);
          end else if (offset >= 8'h80 && offset < 8'hE0) begin
            result = array_entry(RegFfeActive, offset, 8'h80, cfg.taps);
          end
        end
        BlockAdapt: result = adapt_decode(offset, cfg.taps);
        BlockLevels: result = levels_decode(offset);
        BlockMlse: begin
          if (cfg.build == NRX_BUILD_LR && offset == 8'h00) result.kind = RegMlseMargin;
        end
        BlockDfe: begin
          if (offset == 8'h00) result.kind = RegDfeMargin;
        end
        BlockCdr: result = cdr_decode(offset);
        BlockDemap: begin
          if (offset == 8'h00) result.kind = RegDemapCtrl;
        end
        BlockMon: result = mon_decode(offset);
        BlockSeq: result = seq_decode(offset);
        BlockHist: result = array_entry(RegHistBin, offset, 8'h00, HistBinsPerLevel);
        default: result.kind = RegNone;
      endcase
    end
    return result;
  endfunction

  // ACCESS RULES
  function automatic logic read_only(nrx_reg_e kind);
    return kind inside {RegId, RegConfig0, RegConfig1, RegCount, RegSnap, RegAdcSkew,
                        RegAgcCodes, RegAgcStatus, RegAgcAmplitude, RegFfeActive,
                        RegAdaptStatus, RegAdaptTap, RegAdaptLevel, RegAdaptTarget,
                        RegThreshold, RegSpecThreshold, RegReference, RegCdrStatus,
                        RegCdrPhase, RegCdrFreq, RegCdrEffective, RegCdrSearchBest,
                        RegCdrEffectiveTrim, RegMonStatus,
                        RegMonSaturated, RegMonPower, RegSeqStatus, RegSeqStepTimer,
                        RegSeqAcqTimer, RegHistBin};
  endfunction

  // State behind these registers is held in the datapath reset
  function automatic logic datapath_held(nrx_reg_e kind);
    return kind inside {RegCdrFreqLoad, RegAgcStatus, RegAgcAmplitude, RegSeqRestart,
                        RegSeqStatus, RegSeqStepTimer, RegSeqAcqTimer};
  endfunction

endpackage
