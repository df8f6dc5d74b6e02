// Proof harness: the lane with free ADC words, bus requests and resets against the latency check.
`include "nrx_typedef.svh"

module nrx_latency_fv
  import nrx_pkg::*;
#(
    parameter nrx_cfg_t CFG = NRX_CFG_LL_P4
) (
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic                                      adc_valid_i,
    input logic         [CFG.par-1:0][NRX_ADC_W-1:0] adc_data_i,
    input nrx_apb_req_t                              apb_req_i
);

  // DESIGN
  // Every input is free at every edge, the port reset included, and the
  // datapath reset follows from the bus like in the product.
  logic         [  NRX_CODE_W-1:0]                 interp_code;
  logic         [   NRX_VGA_W-1:0]                 vga_code;
  logic         [  NRX_CTLE_W-1:0]                 ctle_code;
  logic         [CFG.sub_adcs-1:0][NRX_SKEW_W-1:0] skew_code;
  logic                                            pcs_valid;
  logic         [   2*CFG.par-1:0]                 pcs_data;
  logic         [     CFG.par-1:0]                 pcs_flag;
  logic                                            pcs_slip;
  logic                                            pcs_slip_repeat;
  nrx_apb_rsp_t                                    apb_rsp;
  logic                                            irq;

  nrx_top #(
      .CFG(CFG)
  ) u_top (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .adc_valid_i      (adc_valid_i),
      .adc_data_i       (adc_data_i),
      .interp_code_o    (interp_code),
      .vga_code_o       (vga_code),
      .ctle_code_o      (ctle_code),
      .skew_code_o      (skew_code),
      .pcs_valid_o      (pcs_valid),
      .pcs_data_o       (pcs_data),
      .pcs_flag_o       (pcs_flag),
      .pcs_slip_o       (pcs_slip),
      .pcs_slip_repeat_o(pcs_slip_repeat),
      .apb_req_i        (apb_req_i),
      .apb_rsp_o        (apb_rsp),
      .irq_o            (irq)
  );

  // CHECK
  nrx_latency_check #(
      .CFG(CFG)
  ) u_check (
      .clk_i      (clk_i),
      .rst_ni     (u_top.rst_sync_n),
      .dp_rst_ni  (u_top.dp_rst_n),
      .adc_valid_i(adc_valid_i),
      .data_mode_i(u_top.demap_ctrl.data_mode),
      .pcs_valid_i(pcs_valid)
  );

endmodule
