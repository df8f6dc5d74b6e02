// APB4 register block of the lane, without wait states.
module nrx_regs
  import nrx_pkg::*;
  import nrx_regs_pkg::*;
#(
    parameter nrx_cfg_t CFG       = NRX_CFG_LR,
    parameter type      apb_req_t = nrx_apb_req_t,
    parameter type      apb_rsp_t = nrx_apb_rsp_t
) (
    input  logic             clk_i,
    // The reset assertions read rst_ni between edges, which is not a synchronous use
    // verilator lint_off SYNCASYNCNET
    input  logic             rst_ni,           // synchronized port reset
    // verilator lint_on SYNCASYNCNET
    input  logic             dp_rst_ni,        // datapath reset as the datapath sees it
    input  apb_req_t         apb_req_i,
    output apb_rsp_t         apb_rsp_o,
    output logic             dp_reset_o,
    output logic             irq_o,
    output nrx_adcif_ctrl_t  adcif_ctrl_o,
    input  nrx_adcif_stat_t  adcif_stat_i,
    output nrx_agc_ctrl_t    agc_ctrl_o,
    input  nrx_agc_stat_t    agc_stat_i,
    output nrx_ffe_ctrl_t    ffe_ctrl_o,
    input  nrx_ffe_stat_t    ffe_stat_i,
    input  logic             ffe_owned_i,
    output nrx_adapt_ctrl_t  adapt_ctrl_o,
    input  nrx_adapt_stat_t  adapt_stat_i,
    output nrx_levels_ctrl_t levels_ctrl_o,
    input  nrx_levels_stat_t levels_stat_i,
    input  logic             levels_owned_i,
    input  logic             target_owned_i,
    input  nrx_level_table_t table_i,
    output nrx_dfe_ctrl_t    dfe_ctrl_o,
    output nrx_mlse_ctrl_t   mlse_ctrl_o,
    output nrx_cdr_ctrl_t    cdr_ctrl_o,
    input  nrx_cdr_ctrl_t    cdr_effective_i,  // control the clock recovery uses
    input  nrx_cdr_stat_t    cdr_stat_i,
    output nrx_demap_ctrl_t  demap_ctrl_o,
    output nrx_mon_ctrl_t    mon_ctrl_o,
    output nrx_mon_access_t  mon_access_o,
    input  nrx_mon_stat_t    mon_stat_i,
    output nrx_seq_ctrl_t    seq_ctrl_o,
    input  nrx_seq_cmd_t     seq_cmd_i,
    input  nrx_seq_stat_t    seq_stat_i,
    input  nrx_event_t       event_i
);

  localparam int unsigned DataW = NRX_APB_DATA_W;
  localparam int unsigned StrbW = NRX_APB_DATA_W / 8;

  // APB PHASES
  logic                         ready_q;
  nrx_reg_decode_t              decode_q;
  nrx_reg_decode_t              setup_decode;
  logic                         setup;
  logic                         access;
  logic                         write_en;
  logic                         read_en;
  logic                         error;
  logic                         owned_hit;
  logic            [ DataW-1:0] read_value;
  logic            [ DataW-1:0] lane_mask;
  logic            [ DataW-1:0] write_value;
  logic            [ DataW-1:0] pulse;
  logic            [ StrbW-1:0] strobe;
  nrx_reg_e                     kind;
  logic            [IndexW-1:0] index;
  logic                         offset_running;
  logic                         gain_running;

  assign setup        = apb_req_i.psel && (!apb_req_i.penable || !ready_q);
  assign access       = apb_req_i.psel && apb_req_i.penable && ready_q;
  assign setup_decode = decode(CFG, apb_req_i.paddr);
  assign kind         = decode_q.kind;
  assign index        = decode_q.index;
  assign strobe       = apb_req_i.pstrb;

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
        decode_q <= setup_decode;
      end
    end
  end

  // ERRORS
  // The sequencer decides the sub-ADC freezes in use
  assign offset_running = !seq_cmd_i.adc_freeze[NRX_ADC_OFFSET] && dp_rst_ni;
  assign gain_running   = !seq_cmd_i.adc_freeze[NRX_ADC_GAIN] && dp_rst_ni;

  always_comb begin
    owned_hit = 1'b0;
    case (kind)
      RegAdcCorr: owned_hit = (offset_running && strobe[0]) || (gain_running && |strobe[3:2]);
      RegFfeShadow: owned_hit = ffe_owned_i && |strobe[1:0];
      RegLevel: owned_hit = levels_owned_i && strobe[0];
      RegTarget: owned_hit = target_owned_i && |strobe[1:0];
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
  assign pulse       = apb_req_i.pwdata & lane_mask;

  // RESPONSE
  always_comb begin
    apb_rsp_o         = '0;
    apb_rsp_o.pready  = ready_q;
    apb_rsp_o.pslverr = access && error;
    apb_rsp_o.prdata  = read_en ? read_value : '0;
  end

  // FIELDS
  logic [1:0] hist_level;

  nrx_regs_store #(
      .CFG(CFG)
  ) u_store (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .write_en_i   (write_en),
      .decode_i     (decode_q),
      .strobe_i     (strobe),
      .value_i      (write_value),
      .pulse_i      (pulse),
      .adcif_ctrl_o (adcif_ctrl_o),
      .agc_ctrl_o   (agc_ctrl_o),
      .ffe_ctrl_o   (ffe_ctrl_o),
      .adapt_ctrl_o (adapt_ctrl_o),
      .levels_ctrl_o(levels_ctrl_o),
      .dfe_ctrl_o   (dfe_ctrl_o),
      .mlse_ctrl_o  (mlse_ctrl_o),
      .cdr_ctrl_o   (cdr_ctrl_o),
      .demap_ctrl_o (demap_ctrl_o),
      .mon_ctrl_o   (mon_ctrl_o),
      .hist_level_o (hist_level),
      .seq_ctrl_o   (seq_ctrl_o)
  );

  // READ DATA
  logic               dp_reset_q;
  logic [IrqBits-1:0] irq_status_q;
  logic [IrqBits-1:0] irq_enable_q;

  nrx_regs_read #(
      .CFG(CFG)
  ) u_read (
      .decode_i       (decode_q),
      .dp_reset_i     (dp_reset_q),
      .irq_status_i   (irq_status_q),
      .irq_enable_i   (irq_enable_q),
      .adcif_ctrl_i   (adcif_ctrl_o),
      .adcif_stat_i   (adcif_stat_i),
      .agc_ctrl_i     (agc_ctrl_o),
      .agc_stat_i     (agc_stat_i),
      .ffe_stat_i     (ffe_stat_i),
      .adapt_ctrl_i   (adapt_ctrl_o),
      .adapt_stat_i   (adapt_stat_i),
      .levels_stat_i  (levels_stat_i),
      .table_i        (table_i),
      .dfe_ctrl_i     (dfe_ctrl_o),
      .mlse_ctrl_i    (mlse_ctrl_o),
      .cdr_ctrl_i     (cdr_ctrl_o),
      .cdr_effective_i(cdr_effective_i),
      .cdr_stat_i     (cdr_stat_i),
      .demap_ctrl_i   (demap_ctrl_o),
      .mon_ctrl_i     (mon_ctrl_o),
      .hist_level_i   (hist_level),
      .mon_stat_i     (mon_stat_i),
      .seq_ctrl_i     (seq_ctrl_o),
      .seq_cmd_i      (seq_cmd_i),
      .seq_stat_i     (seq_stat_i),
      .value_o        (read_value)
  );

  // MONITOR ACCESS
  // A bin is read in the setup phase so that the RAM word is there in the
  // access phase. Counters clear and capture on the edge that completes the
  // transfer.
  always_comb begin
    mon_access_o = '0;
    for (int c = 0; c < NRX_MON_COUNTERS; c++) begin
      mon_access_o.read_clear[c] = read_en && kind == RegCount && index == IndexW'(c);
    end
    mon_access_o.capture   = write_en && kind == RegSnapshot && pulse[0];
    mon_access_o.clear     = write_en && kind == RegSnapshot && pulse[1];
    mon_access_o.hist_read = setup && !apb_req_i.pwrite && setup_decode.kind == RegHistBin;
    mon_access_o.hist_addr = {hist_level, setup_decode.index[$clog2(HistBinsPerLevel)-1:0]};
  end

  // LANE CONTROL AND INTERRUPTS
  // Level sources set their bit on a rise. Sources behind the datapath reset
  // are gated by it, so that entering the reset sets nothing.
  logic [IrqBits-1:0] irq_set;
  logic [IrqBits-1:0] irq_clear;
  logic               prbs_locked_q;
  logic               snr_done_q;
  logic               signal_q;

  always_comb begin
    irq_set                  = '0;
    irq_set[IrqClip]         = event_i.clip != '0;
    irq_set[IrqSwap]         = event_i.swap;
    irq_set[IrqWrap]         = event_i.wrap;
    irq_set[IrqSlip]         = event_i.slip;
    irq_set[IrqSaturated]    = mon_stat_i.saturate_event;
    irq_set[IrqSeqFail]      = dp_rst_ni && seq_stat_i.fail_event;
    irq_set[IrqSeqData]      = dp_rst_ni && seq_stat_i.data_event;
    irq_set[IrqRelock]       = dp_rst_ni && seq_stat_i.relock;
    irq_set[IrqPrbsLost]     = dp_rst_ni && mon_stat_i.prbs_lost;
    irq_set[IrqPrbsLock]     = dp_rst_ni && mon_stat_i.prbs_locked && !prbs_locked_q;
    irq_set[IrqSnrDone]      = dp_rst_ni && mon_stat_i.snr_done && !snr_done_q;
    irq_set[IrqSignalDetect] = dp_rst_ni && agc_stat_i.signal_detect && !signal_q;
    irq_set[IrqSignalLost]   = dp_rst_ni && !agc_stat_i.signal_detect && signal_q;
  end

  assign irq_clear = (write_en && kind == RegIrqStatus) ? pulse[IrqBits-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dp_reset_q    <= 1'b0;
      irq_status_q  <= '0;
      irq_enable_q  <= '0;
      prbs_locked_q <= 1'b0;
      snr_done_q    <= 1'b0;
      signal_q      <= 1'b0;
    end else begin
      if (write_en && kind == RegLaneCtrl) dp_reset_q <= write_value[0];
      if (write_en && kind == RegIrqEnable) irq_enable_q <= write_value[IrqBits-1:0];
      irq_status_q  <= (irq_status_q & ~irq_clear) | irq_set;
      prbs_locked_q <= mon_stat_i.prbs_locked;
      snr_done_q    <= mon_stat_i.snr_done;
      signal_q      <= agc_stat_i.signal_detect;
    end
  end

  assign dp_reset_o = dp_reset_q;
  assign irq_o      = |(irq_status_q & irq_enable_q);

  // Protection is ignored, and the flag count reaches the monitor alone
  logic unused_inputs;

  assign unused_inputs = ^{apb_req_i.pprot, event_i.flag};

  // ASSERTIONS
`ifndef SYNTHESIS
  a_access_after_setup :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      apb_req_i.psel && apb_req_i.penable
  ) |-> $past(
      apb_req_i.psel && !apb_req_i.penable
  ))
  else $error("nrx_regs: PENABLE without a setup cycle");

  a_stable_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apb_req_i.psel && apb_req_i.penable && $past(
      apb_req_i.psel && apb_req_i.penable && !apb_rsp_o.pready
  ) |-> $stable(
      {apb_req_i.paddr, apb_req_i.pwrite, apb_req_i.pwdata}
  ))
  else $error("nrx_regs: request changed while the access waited");

  a_pslverr_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      apb_rsp_o.pslverr |-> apb_req_i.psel && apb_req_i.penable && apb_rsp_o.pready)
  else $error("nrx_regs: PSLVERR outside a completing access");

  a_prdata_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(apb_req_i.psel && apb_req_i.penable && !apb_req_i.pwrite) |-> apb_rsp_o.prdata == '0)
  else $error("nrx_regs: PRDATA outside a read access");

  a_hist_read_in_setup :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mon_access_o.hist_read |->
      apb_req_i.psel && !apb_req_i.pwrite && (!apb_req_i.penable || !apb_rsp_o.pready))
  else $error("nrx_regs: histogram read outside a setup phase");

  a_read_clear_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(mon_access_o.read_clear))
  else $error("nrx_regs: more than one counter cleared by one read");

  // Checked between edges on sampled values, so that a reset falling on the
  // falling edge itself is checked at the next one, after the flops cleared
  a_ready_low_in_reset :
  assert property (@(negedge clk_i) !rst_ni |-> !apb_rsp_o.pready)
  else $error("nrx_regs: PREADY high during reset");
`endif

endmodule
