// Carry-propagate add of a sum and a carry row as a Kogge-Stone prefix tree.
module nrx_prefix_add #(
    parameter int unsigned SumW = 24
) (
    input  logic [SumW-1:0] augend_i,
    input  logic [SumW-1:0] addend_i,
    output logic [SumW-1:0] sum_o
);

  // PREFIX TREE
  // Synthesis builds a plain add of a wide row as a ripple chain of full
  // adders, so the carries are formed in log2(SumW) levels here instead.
  logic [SumW-1:0] propagate;
  logic [SumW-1:0] group_generate;
  logic [SumW-1:0] group_propagate;

  always_comb begin
    propagate = augend_i ^ addend_i;
    group_generate = augend_i & addend_i;
    group_propagate = propagate;
    for (int span = 1; span < SumW; span = 2 * span) begin
      // Bits are taken from the top down, so bit i - span still holds the
      // previous level when bit i reads it.
      for (int i = SumW - 1; i >= span; i--) begin
        group_generate[i]  = group_generate[i] | (group_propagate[i] & group_generate[i-span]);
        group_propagate[i] = group_propagate[i] & group_propagate[i-span];
      end
    end
  end

  if (SumW > 1) begin : g_wide
    assign sum_o = propagate ^ {group_generate[SumW-2:0], 1'b0};
  end else begin : g_bit
    assign sum_o = propagate;
  end

endmodule
