// Reset synchronizer: asserts asynchronously, releases two edges after rst_ni.
module nrx_rst_sync (
    input  logic clk_i,
    // The reset assertion reads rst_ni between edges, which is not a synchronous use
    // verilator lint_off SYNCASYNCNET
    input  logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    output logic rst_no
);

  localparam int unsigned Stages = 2;

  logic [Stages-1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[Stages-2:0], 1'b1};
    end
  end

  assign rst_no = sync_q[Stages-1];

  // ASSERTIONS
`ifndef SYNTHESIS
  // Checked between edges on sampled values. An immediate check at the
  // falling edge races the flops when rst_ni falls on that edge, so such a
  // fall is checked at the next falling edge instead.
  a_async_assert :
  assert property (@(negedge clk_i) !rst_ni |-> !rst_no)
  else $error("nrx_rst_sync: output high while rst_ni is low");

  a_release_in_order :
  assert property (@(posedge clk_i) $rose(rst_no) |-> $past(sync_q[0]) && $past(!rst_no))
  else $error("nrx_rst_sync: release skipped the first stage");
`endif

endmodule
