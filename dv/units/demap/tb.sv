// Unit testbench of the demap at every front-end delay in both builds.
`timescale 1ns / 1ps

module tb;
  import nrx_pkg::*;

  localparam int unsigned Benches = 9;
  localparam int unsigned WatchdogCycles = 20000;

  function automatic nrx_cfg_t with_delay(nrx_cfg_t cfg, int unsigned afe_delay);
    nrx_cfg_t result;
    result = cfg;
    result.afe_delay = afe_delay;
    return result;
  endfunction

  logic               clk;
  logic               start;
  logic [Benches-1:0] done;
  int                 errors [Benches];
  int                 checked[Benches];
  int                 slips  [Benches];
  int                 cycles;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // BENCHES
  for (genvar d = 0; d <= NRX_MAX_AFE_DELAY; d++) begin : g_delay
    nrx_demap_bench #(
        .CFG(with_delay(NRX_CFG_LL_P8, d))
    ) u_ll (
        .clk_i    (clk),
        .start_i  (start),
        .done_o   (done[2*d]),
        .errors_o (errors[2*d]),
        .checked_o(checked[2*d]),
        .slips_o  (slips[2*d])
    );

    nrx_demap_bench #(
        .CFG(with_delay(NRX_CFG_LR_P8, d))
    ) u_lr (
        .clk_i    (clk),
        .start_i  (start),
        .done_o   (done[2*d+1]),
        .errors_o (errors[2*d+1]),
        .checked_o(checked[2*d+1]),
        .slips_o  (slips[2*d+1])
    );
  end

  nrx_demap_bench #(
      .CFG  (NRX_CFG_LL),
      .WORDS(1000)
  ) u_product (
      .clk_i    (clk),
      .start_i  (start),
      .done_o   (done[Benches-1]),
      .errors_o (errors[Benches-1]),
      .checked_o(checked[Benches-1]),
      .slips_o  (slips[Benches-1])
  );

  // WATCHDOG
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WatchdogCycles) begin
      $fatal(1, "watchdog: %0d cycles", cycles);
    end
  end

  initial begin
    int   total_errors;
    logic starved;

    cycles = 0;
    start  = 1'b0;
    repeat (2) @(negedge clk);
    start = 1'b1;
    wait (&done);

    total_errors = 0;
    starved = 1'b0;
    for (int b = 0; b < Benches; b++) begin
      total_errors += errors[b];
      $display("bench %0d: %0d words checked, %0d slips seen, %0d errors", b, checked[b], slips[b],
               errors[b]);
      if (checked[b] < 100 || slips[b] < 5) starved = 1'b1;
    end
    if (total_errors != 0 || starved) begin
      $error("FAIL: %0d errors", total_errors);
    end else begin
      $display("PASS");
    end
    $finish;
  end

endmodule
