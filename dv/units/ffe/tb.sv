// FFE unit testbench at P=128 (both builds) and P=8.
module tb;

  import nrx_pkg::*;

  localparam int unsigned WatchdogCycles = 20000;

  logic clk = 1'b0;
  logic done_lr;
  logic done_ll;
  logic done_p8;
  int   errors_lr;
  int   errors_ll;
  int   errors_p8;

  always #1 clk = !clk;

  tb_ffe_env #(
      .CFG  (NRX_CFG_LR),
      .Words(1200)
  ) u_lr (
      .clk_i   (clk),
      .done_o  (done_lr),
      .errors_o(errors_lr)
  );

  tb_ffe_env #(
      .CFG  (NRX_CFG_LL),
      .Words(1200)
  ) u_ll (
      .clk_i   (clk),
      .done_o  (done_ll),
      .errors_o(errors_ll)
  );

  tb_ffe_env #(
      .CFG  (NRX_CFG_LR_P8),
      .Words(8000)
  ) u_p8 (
      .clk_i   (clk),
      .done_o  (done_p8),
      .errors_o(errors_p8)
  );

  initial begin
    int cycles;
    cycles = 0;
    while (!(done_lr === 1'b1 && done_ll === 1'b1 && done_p8 === 1'b1)) begin
      @(posedge clk);
      cycles++;
      if (cycles > WatchdogCycles) begin
        $error("tb: watchdog after %0d cycles", cycles);
        $finish;
      end
    end
    if (errors_lr + errors_ll + errors_p8 != 0) begin
      $error("tb: FAILED with %0d errors", errors_lr + errors_ll + errors_p8);
    end else begin
      $display("tb: PASSED");
    end
    $finish;
  end

endmodule
