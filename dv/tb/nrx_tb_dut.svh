// DESIGN
logic         [NRX_CODE_W-1:0]                 interp_code;
logic         [ NRX_VGA_W-1:0]                 vga_code;
logic         [NRX_CTLE_W-1:0]                 ctle_code;
logic         [         S-1:0][NRX_SKEW_W-1:0] skew_code;
logic                                          pcs_valid;
logic         [       2*P-1:0]                 pcs_data;
logic         [         P-1:0]                 pcs_flag;
logic                                          pcs_slip;
logic                                          pcs_slip_repeat;
nrx_apb_req_t                                  apb_req = '0;
nrx_apb_rsp_t                                  apb_rsp;
logic                                          irq;

nrx_top #(
    .CFG      (CFG),
    .apb_req_t(nrx_apb_req_t),
    .apb_rsp_t(nrx_apb_rsp_t)
) u_dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .adc_valid_i      (adc_valid),
    .adc_data_i       (adc_data),
    .interp_code_o    (interp_code),
    .vga_code_o       (vga_code),
    .ctle_code_o      (ctle_code),
    .skew_code_o      (skew_code),
    .pcs_valid_o      (pcs_valid),
    .pcs_data_o       (pcs_data),
    .pcs_flag_o       (pcs_flag),
    .pcs_slip_o       (pcs_slip),
    .pcs_slip_repeat_o(pcs_slip_repeat),
    .apb_req_i        (apb_req),
    .apb_rsp_o        (apb_rsp),
    .irq_o            (irq)
);
