// Testbench tops that differ from a proof configuration only in the front-end delay.
`timescale 1ps / 1ps

package nrx_tb_cdr_cfg_pkg;
  import nrx_pkg::*;

  function automatic nrx_cfg_t with_afe_delay(nrx_cfg_t cfg, int unsigned delay);
    nrx_cfg_t result;
    result = cfg;
    result.afe_delay = delay;
    return result;
  endfunction
endpackage

module tb_ll_p8_d1;
  nrx_tb #(
      .CFG (nrx_tb_cdr_cfg_pkg::with_afe_delay(nrx_pkg::NRX_CFG_LL_P8, 1)),
      .NAME("NRX_CFG_LL_P8_D1")
  ) u_tb ();
endmodule

module tb_ll_p8_d2;
  nrx_tb #(
      .CFG (nrx_tb_cdr_cfg_pkg::with_afe_delay(nrx_pkg::NRX_CFG_LL_P8, 2)),
      .NAME("NRX_CFG_LL_P8_D2")
  ) u_tb ();
endmodule

module tb_ll_p8_d3;
  nrx_tb #(
      .CFG (nrx_tb_cdr_cfg_pkg::with_afe_delay(nrx_pkg::NRX_CFG_LL_P8, 3)),
      .NAME("NRX_CFG_LL_P8_D3")
  ) u_tb ();
endmodule
