// Simulation checker: the look-ahead DFE output against a serial DFE.
module nrx_dfe_la_serial_chk #(
    parameter int unsigned PAR = 8
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     y_valid_i,
    input logic [PAR-1:0][7:0]      y_i,
    input logic [    3:0][2:0][9:0] spec_threshold_i,
    input logic [    9:0]           margin_i,
    input logic                     dec_valid_i,
    input logic [PAR-1:0][1:0]      dec_symbol_i,
    input logic [PAR-1:0]           dec_flag_i
);

  // REFERENCE PIPELINE
  logic [PAR-1:0][7:0]      y_q;
  logic [    3:0][2:0][9:0] threshold_q;
  logic [    9:0]           margin_q;
  logic                     valid_q;
  logic                     out_valid_q;
  logic [    1:0]           seed_q;
  logic [PAR-1:0][1:0]      symbol;
  logic [PAR-1:0]           flag;
  logic [PAR-1:0][1:0]      symbol_q;
  logic [PAR-1:0]           flag_q;

  always_ff @(posedge clk_i) begin
    y_q         <= y_i;
    threshold_q <= spec_threshold_i;
    margin_q    <= margin_i;
    symbol_q    <= symbol;
    flag_q      <= flag;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q     <= 1'b0;
      out_valid_q <= 1'b0;
      seed_q      <= '0;
    end else begin
      valid_q     <= y_valid_i;
      out_valid_q <= valid_q;
      if (valid_q) begin
        seed_q <= symbol[PAR-1];
      end
    end
  end

  nrx_dfe_serial_ref #(
      .PAR(PAR)
  ) u_ref (
      .seed_i          (seed_q),
      .y_i             (y_q),
      .spec_threshold_i(threshold_q),
      .margin_i        (margin_q),
      .symbol_o        (symbol),
      .flag_o          (flag)
  );

  // EQUALITY
  assert property (@(posedge clk_i) disable iff (!rst_ni) dec_valid_i == out_valid_q)
  else $error("nrx_dfe_la_serial_chk: valid differs from the serial DFE");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_q |-> (dec_symbol_i == symbol_q) && (dec_flag_i == flag_q))
  else $error("nrx_dfe_la_serial_chk: decisions or flags differ from the serial DFE");

endmodule
