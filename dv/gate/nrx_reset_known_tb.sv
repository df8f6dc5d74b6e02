// Lane from an all-unknown start: every control output known once reset ends.
`timescale 1ps / 1ps

module nrx_reset_known_tb #(
    parameter nrx_pkg::nrx_cfg_t CFG = nrx_pkg::NRX_CFG_LL_P8
);
  import nrx_pkg::*;

  localparam int unsigned P = CFG.par;
  localparam int unsigned S = CFG.sub_adcs;
  localparam int unsigned PeriodPs = 2409;
  localparam int unsigned ResetEdges = 16;
  localparam int unsigned RunEdges = 3000;

  // Register addresses of the register map
  localparam logic [NRX_APB_ADDR_W-1:0] AddrId = 12'h000;
  localparam logic [NRX_APB_ADDR_W-1:0] AddrIrqEnable = 12'h018;
  localparam logic [NRX_APB_ADDR_W-1:0] AddrSeqCtrl = 12'hB00;
  localparam logic [NRX_APB_ADDR_W-1:0] AddrSeqStatus = 12'hB40;
  localparam logic [NRX_APB_ADDR_W-1:0] AddrUnmapped = 12'hFFC;

  // CLOCK AND PORTS
  logic                        clk = 1'b0;
  logic                        rst_n = 1'b1;
  logic                        adc_valid = 1'b0;
  logic [P-1:0][NRX_ADC_W-1:0] adc_data = '0;

  always #(PeriodPs / 2) clk = ~clk;

  `include "nrx_tb_dut.svh"

  // CHECK
  // Every control output is sampled at each rising edge from the release of
  // the port reset on. A single unknown or floating bit fails the test.
  typedef struct packed {
    logic                         pcs_valid;
    logic                         pcs_slip;
    logic                         pcs_slip_repeat;
    logic [NRX_CODE_W-1:0]        interp_code;
    logic [NRX_VGA_W-1:0]         vga_code;
    logic [NRX_CTLE_W-1:0]        ctle_code;
    logic [S-1:0][NRX_SKEW_W-1:0] skew_code;
    logic                         pready;
    logic                         pslverr;
    logic                         irq;
  } control_t;

  control_t control;
  bit       checking = 1'b0;
  int       errors = 0;
  longint   checked_edges = 0;

  assign control = '{
          pcs_valid: pcs_valid,
          pcs_slip: pcs_slip,
          pcs_slip_repeat: pcs_slip_repeat,
          interp_code: interp_code,
          vga_code: vga_code,
          ctle_code: ctle_code,
          skew_code: skew_code,
          pready: apb_rsp.pready,
          pslverr: apb_rsp.pslverr,
          irq: irq
      };

  always @(posedge clk) begin
    if (checking) begin
      checked_edges <= checked_edges + 1;
      if ($isunknown(control)) begin
        errors <= errors + 1;
        $error(
            "edge %0d after reset: unknown control output (pcs_valid %b slip %b repeat %b interp %b vga %b ctle %b skew %b pready %b pslverr %b irq %b)",
            checked_edges, pcs_valid, pcs_slip, pcs_slip_repeat, interp_code, vga_code, ctle_code,
            skew_code, apb_rsp.pready, apb_rsp.pslverr, irq);
      end
    end
  end

  // APB
  task automatic apb_transfer(input bit write, input logic [NRX_APB_ADDR_W-1:0] addr,
                              input logic [NRX_APB_DATA_W-1:0] wdata);
    int waited;
    @(negedge clk);
    apb_req.psel <= 1'b1;
    apb_req.penable <= 1'b0;
    apb_req.pwrite <= write;
    apb_req.paddr <= addr;
    apb_req.pwdata <= write ? wdata : '0;
    apb_req.pstrb <= write ? '1 : '0;
    @(negedge clk);
    apb_req.penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > 64) $fatal(1, "APB transfer at %h never completed", addr);
    end while (apb_rsp.pready !== 1'b1);
    @(negedge clk);
    apb_req <= '0;
  endtask

  // ADC WORDS
  // Known words from a 31-bit PRBS, so that only the lane's own state can
  // carry an unknown value.
  logic [30:0] prbs = 31'h1234_5678;

  task automatic next_word();
    for (int k = 0; k < P; k++) begin
      for (int b = 0; b < NRX_ADC_W; b++) begin
        adc_data[k][b] = prbs[30] ^ prbs[27];
        prbs = {prbs[29:0], prbs[30] ^ prbs[27]};
      end
    end
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      adc_valid <= 1'b1;
      next_word();
    end
  end

  // SEQUENCE
  // The port reset falls before the first edge, so that the asynchronous
  // resets see an edge, and every later input change is made between edges.
  initial begin
    #(PeriodPs / 3);
    rst_n = 1'b0;
    repeat (ResetEdges) @(negedge clk);
    rst_n = 1'b1;
    checking = 1'b1;

    // Reads of a mapped and an unmapped register, then the sequencer and
    // every interrupt are enabled so that the control loops start to move.
    apb_transfer(1'b0, AddrId, '0);
    apb_transfer(1'b0, AddrUnmapped, '0);
    apb_transfer(1'b1, AddrIrqEnable, '1);
    apb_transfer(1'b1, AddrSeqCtrl, 32'h1);
    repeat (RunEdges / 2) @(negedge clk);
    apb_transfer(1'b0, AddrSeqStatus, '0);

    // A second port reset in the middle of traffic
    rst_n = 1'b0;
    checking = 1'b0;
    repeat (ResetEdges) @(negedge clk);
    rst_n = 1'b1;
    checking = 1'b1;
    repeat (RunEdges / 2) @(negedge clk);

    if (checked_edges < RunEdges) $fatal(1, "only %0d edges were checked", checked_edges);
    if (errors != 0) $fatal(1, "%0d edges with an unknown control output", errors);
    $display("nrx_reset_known_tb: %0d edges checked, every control output known", checked_edges);
    $finish;
  end

endmodule

// TOPS
module tb_reset_known_ll_p8;
  nrx_reset_known_tb #(.CFG(nrx_pkg::NRX_CFG_LL_P8)) u_tb ();
endmodule

module tb_reset_known_lr_p8;
  nrx_reset_known_tb #(.CFG(nrx_pkg::NRX_CFG_LR_P8)) u_tb ();
endmodule

module tb_reset_known_ll_p4;
  nrx_reset_known_tb #(.CFG(nrx_pkg::NRX_CFG_LL_P4)) u_tb ();
endmodule
