// Histogram unit at the word widths of 8 and 4 slots, side by side.
module nrx_mon_hist_pars
  import nrx_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       dp_rst_ni,
    input  logic [1:0]                 valid_i,
    input  logic [7:0][NRX_Y_W-1:0]    y8_i,
    input  logic [7:0][NRX_SYM_W-1:0]  sym8_i,
    input  logic [3:0][NRX_Y_W-1:0]    y4_i,
    input  logic [3:0][NRX_SYM_W-1:0]  sym4_i,
    input  logic [1:0]                 enable_i,
    input  logic [1:0][6:0]            slot_i,
    input  logic [1:0]                 clear_i,
    input  logic [1:0]                 read_i,
    input  logic [1:0][7:0]            read_addr_i,
    output logic [1:0][NRX_HIST_W-1:0] read_data_o,
    output logic [1:0]                 busy_o
);
  nrx_mon_hist #(.PAR(8)) u_p8 (
      .clk_i, .rst_ni, .dp_rst_ni, .valid_i(valid_i[0]), .y_i(y8_i), .symbol_i(sym8_i),
      .enable_i(enable_i[0]), .slot_i(slot_i[0]), .clear_i(clear_i[0]), .read_i(read_i[0]),
      .read_addr_i(read_addr_i[0]), .read_data_o(read_data_o[0]), .busy_o(busy_o[0]));
  nrx_mon_hist #(.PAR(4)) u_p4 (
      .clk_i, .rst_ni, .dp_rst_ni, .valid_i(valid_i[1]), .y_i(y4_i), .symbol_i(sym4_i),
      .enable_i(enable_i[1]), .slot_i(slot_i[1]), .clear_i(clear_i[1]), .read_i(read_i[1]),
      .read_addr_i(read_addr_i[1]), .read_data_o(read_data_o[1]), .busy_o(busy_o[1]));
endmodule
