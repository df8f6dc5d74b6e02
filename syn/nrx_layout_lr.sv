// Long-reach lane at NRX_CFG_LR_P8, the reduced size taken to layout.
module nrx_layout_lr
  import nrx_pkg::*;
#(
    localparam nrx_cfg_t CFG = NRX_CFG_LR_P8
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic                                            adc_valid_i,
    input  logic         [     CFG.par-1:0][ NRX_ADC_W-1:0] adc_data_i,
    output logic         [  NRX_CODE_W-1:0]                 interp_code_o,
    output logic         [   NRX_VGA_W-1:0]                 vga_code_o,
    output logic         [  NRX_CTLE_W-1:0]                 ctle_code_o,
    output logic         [CFG.sub_adcs-1:0][NRX_SKEW_W-1:0] skew_code_o,
    output logic                                            pcs_valid_o,
    output logic         [   2*CFG.par-1:0]                 pcs_data_o,
    output logic         [     CFG.par-1:0]                 pcs_flag_o,
    output logic                                            pcs_slip_o,
    output logic                                            pcs_slip_repeat_o,
    input  nrx_apb_req_t                                    apb_req_i,
    output nrx_apb_rsp_t                                    apb_rsp_o,
    output logic                                            irq_o
);

  nrx_top #(
      .CFG      (CFG),
      .apb_req_t(nrx_apb_req_t),
      .apb_rsp_t(nrx_apb_rsp_t)
  ) u_top (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .adc_valid_i      (adc_valid_i),
      .adc_data_i       (adc_data_i),
      .interp_code_o    (interp_code_o),
      .vga_code_o       (vga_code_o),
      .ctle_code_o      (ctle_code_o),
      .skew_code_o      (skew_code_o),
      .pcs_valid_o      (pcs_valid_o),
      .pcs_data_o       (pcs_data_o),
      .pcs_flag_o       (pcs_flag_o),
      .pcs_slip_o       (pcs_slip_o),
      .pcs_slip_repeat_o(pcs_slip_repeat_o),
      .apb_req_i        (apb_req_i),
      .apb_rsp_o        (apb_rsp_o),
      .irq_o            (irq_o)
  );

endmodule
