// Testbench tops, one for each shipped and proof configuration.
`timescale 1ps / 1ps

module tb_lr;
  nrx_tb #(
      .CFG (nrx_pkg::NRX_CFG_LR),
      .NAME("NRX_CFG_LR")
  ) u_tb ();
endmodule

module tb_ll;
  nrx_tb #(
      .CFG (nrx_pkg::NRX_CFG_LL),
      .NAME("NRX_CFG_LL")
  ) u_tb ();
endmodule

module tb_lr_p8;
  nrx_tb #(
      .CFG (nrx_pkg::NRX_CFG_LR_P8),
      .NAME("NRX_CFG_LR_P8")
  ) u_tb ();
endmodule

module tb_ll_p8;
  nrx_tb #(
      .CFG (nrx_pkg::NRX_CFG_LL_P8),
      .NAME("NRX_CFG_LL_P8")
  ) u_tb ();
endmodule

module tb_ll_p4;
  nrx_tb #(
      .CFG (nrx_pkg::NRX_CFG_LL_P4),
      .NAME("NRX_CFG_LL_P4")
  ) u_tb ();
endmodule
