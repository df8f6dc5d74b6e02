// Tap sum of one FFE output slot, split over the product and output edges.
module nrx_ffe_slot
  import nrx_pkg::*;
#(
    parameter nrx_cfg_t CFG = NRX_CFG_LR
) (
    input  logic                                clk_i,
    input  logic [CFG.taps-1:0][   NRX_X_W-1:0] window_i,  // window_i[j] is x(k - post + j)
    input  logic [CFG.taps-1:0][NRX_COEF_W-1:0] coef_i,
    output logic [ NRX_Y_W-1:0]                 y_o
);

  localparam int unsigned Taps = CFG.taps;
  localparam int unsigned ProductW = NRX_X_W + NRX_COEF_W;

  // Groups of three taps give the three pre-cursor taps of both builds a group
  // of their own, so the look-ahead samples, which arrive late from the input
  // register, feed a tree of three products only.
  localparam int unsigned GroupTaps = 3;
  localparam int unsigned Groups = (Taps + GroupTaps - 1) / GroupTaps;
  localparam int unsigned GroupW = ProductW + $clog2(GroupTaps);
  localparam int unsigned SumW = ProductW + $clog2(Taps) + 1;
  localparam int unsigned RoundW = SumW - NRX_COEF_FRAC;
  localparam int signed YMax = 2 ** (NRX_Y_W - 1) - 1;
  localparam int signed YMin = -(2 ** (NRX_Y_W - 1));
  localparam logic signed [SumW-1:0] Half = SumW'(1) <<< (NRX_COEF_FRAC - 1);
  localparam logic signed [SumW-1:0] SumBound = SumW'(Taps) <<< (ProductW - 2);

  // PRODUCTS AND GROUP SUMS (EDGE 4)
  logic signed [Groups-1:0][GroupW-1:0] group_d;
  logic signed [Groups-1:0][GroupW-1:0] group_q;

  always_comb begin
    for (int g = 0; g < Groups; g++) begin
      logic signed [GroupW-1:0] acc;
      acc = '0;
      for (int j = 0; j < GroupTaps; j++) begin
        int tap;
        tap = g * GroupTaps + j;
        if (tap < Taps) begin
          logic signed [ProductW-1:0] product;
          // tap t reads x(k + pre - t), which is window_i[taps - 1 - t]
          product = $signed(coef_i[tap]) * $signed(window_i[Taps-1-tap]);
          acc = acc + GroupW'(product);
        end
      end
      group_d[g] = acc;
    end
  end

  always_ff @(posedge clk_i) begin
    group_q <= group_d;
  end

  // SUM, ROUNDING AND SATURATION (EDGE 5)
  logic signed [   SumW-1:0] sum;
  logic signed [ RoundW-1:0] rounded;
  logic        [NRX_Y_W-1:0] y_d;
  logic        [NRX_Y_W-1:0] y_q;

  // The rounding half goes in last, in the order of the direct convolution,
  // because the no-mix proof stays within its time bound only in that order.
  always_comb begin
    sum = '0;
    for (int g = 0; g < Groups; g++) begin
      sum = sum + SumW'($signed(group_q[g]));
    end
    sum = sum + Half;
    rounded = RoundW'(sum >>> NRX_COEF_FRAC);
    if (rounded > RoundW'(YMax)) begin
      y_d = NRX_Y_W'(YMax);
    end else if (rounded < RoundW'(YMin)) begin
      y_d = NRX_Y_W'(YMin);
    end else begin
      y_d = NRX_Y_W'(rounded);
    end
  end

  always_ff @(posedge clk_i) begin
    y_q <= y_d;
  end

  assign y_o = y_q;

  // RANGE FLAG
  // The parent asserts on it, because only the parent knows when the group
  // sums hold a valid word.
`ifndef SYNTHESIS
  logic sum_in_range;

  assign sum_in_range = (sum - Half <= SumBound) && (sum - Half >= -SumBound);
`endif

endmodule
