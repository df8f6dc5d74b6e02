// One MLSE sub-block window: boundary vectors, combine, margins and tree descent.
module nrx_mlse_window
  import nrx_pkg::*;
#(
    parameter int unsigned SubBlock = 16,
    parameter int unsigned MetricW  = 12
) (
    input logic clk_i,
    input logic rst_ni,
    input logic valid_i,  // word after edge 11 is valid
    input logic [NRX_LEVELS-1:0][NRX_LEVELS-1:0][MetricW-1:0] warm_root_i,
    input logic [SubBlock-1:0][NRX_LEVELS-1:0][NRX_LEVELS-1:0][MetricW-1:0] prefix_i,
    input logic [SubBlock-1:0][NRX_LEVELS-1:0][NRX_LEVELS-1:0][MetricW-1:0] suffix_i,
    input logic [SubBlock-2:0][NRX_LEVELS-1:0][NRX_LEVELS-1:0][NRX_SYM_W-1:0] arg_i,
    input logic [NRX_LEVELS-1:0][NRX_LEVELS-1:0][MetricW-1:0] next_root_i,
    input logic [NRX_MARGIN_W-1:0] threshold_i,  // read at edge 15
    output logic [SubBlock-1:0][NRX_SYM_W-1:0] symbol_o,
    output logic [SubBlock-1:0] flag_o
);

  localparam int unsigned States = NRX_LEVELS;
  localparam int unsigned Depth = $clog2(SubBlock);
  localparam int unsigned Nodes = SubBlock - 1;
  localparam int unsigned Pairs = States * States;
  localparam int unsigned PairW = 2 * NRX_SYM_W;
  localparam int unsigned WindowMax = 3 * ((1 << NRX_BM_W) - 1) * SubBlock;
  localparam int unsigned MarginMax = (1 << NRX_MARGIN_W) - 1;

  typedef logic [MetricW-1:0] metric_t;
  typedef logic [NRX_METRIC_W-1:0] window_t;
  typedef logic [States-1:0][MetricW-1:0] vector_t;
  typedef logic [Nodes-1:0][States-1:0][States-1:0][NRX_SYM_W-1:0] args_t;
  typedef logic [SubBlock-1:0][States-1:0][NRX_METRIC_W-1:0] sums_t;
  typedef logic [SubBlock-1:0][States-1:0][States-1:0][MetricW-1:0] matrices_t;

  typedef struct packed {
    window_t          value;
    logic [PairW-1:0] index;
  } pick_t;

  if (WindowMax >= (1 << NRX_METRIC_W) || (1 << Depth) != SubBlock || States != 4) begin : g_param_check
    $error("nrx_mlse_window: window metrics do not fit the metric width");
  end

  function automatic metric_t min2(metric_t first, metric_t second);
    return (second < first) ? second : first;
  endfunction

  function automatic window_t wmin(window_t first, window_t second);
    return (second < first) ? second : first;
  endfunction

  function automatic logic exactly_one(logic [States-1:0] bits);
    logic seen;
    logic twice;
    seen  = 1'b0;
    twice = 1'b0;
    for (int i = 0; i < States; i++) begin
      twice |= seen & bits[i];
      seen |= bits[i];
    end
    return seen & !twice;
  endfunction

  // VALID PIPELINE
  logic valid_12_q;
  logic valid_13_q;
  logic valid_14_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_12_q <= 1'b0;
      valid_13_q <= 1'b0;
      valid_14_q <= 1'b0;
    end else begin
      valid_12_q <= valid_i;
      valid_13_q <= valid_12_q;
      valid_14_q <= valid_13_q;
    end
  end

  // EDGE 12: BOUNDARY VECTORS
  vector_t   alpha_d;
  vector_t   beta_d;
  vector_t   alpha_q;
  vector_t   beta_q;
  matrices_t prefix_12_q;
  matrices_t suffix_12_q;
  args_t     arg_12_q;

  always_comb begin
    for (int s = 0; s < States; s++) begin
      alpha_d[s] = min2(min2(warm_root_i[0][s], warm_root_i[1][s]),
                        min2(warm_root_i[2][s], warm_root_i[3][s]));
      beta_d[s] = min2(min2(next_root_i[s][0], next_root_i[s][1]),
                       min2(next_root_i[s][2], next_root_i[s][3]));
    end
  end

  always_ff @(posedge clk_i) begin
    alpha_q     <= alpha_d;
    beta_q      <= beta_d;
    prefix_12_q <= prefix_i;
    suffix_12_q <= suffix_i;
    arg_12_q    <= arg_i;
  end

  // EDGE 13: FORWARD AND BACKWARD METRICS
  // The two metrics are registered apart and summed at edge 14. An add after
  // the minima does not fit in edge 13, while at edge 14 its carry chain
  // overlaps the one of the margin differences.
  sums_t               forward_d;
  sums_t               backward_d;
  sums_t               forward_q;
  sums_t               backward_q;
  window_t [Pairs-1:0] pair_d;
  window_t [Pairs-1:0] pair_q;
  args_t               arg_13_q;

  always_comb begin
    window_t [States-1:0] head;
    window_t [States-1:0] tail;
    for (int k = 0; k < SubBlock; k++) begin
      for (int x = 0; x < States; x++) begin
        for (int m = 0; m < States; m++) begin
          head[m] = window_t'(alpha_q[m]) + window_t'(prefix_12_q[k][m][x]);
          tail[m] = (k == SubBlock - 1) ? window_t'(0) :
              window_t'(suffix_12_q[k+1][x][m]) + window_t'(beta_q[m]);
        end
        forward_d[k][x] = wmin(wmin(head[0], head[1]), wmin(head[2], head[3]));
        if (k == SubBlock - 1) begin
          backward_d[k][x] = window_t'(beta_q[x]);
        end else begin
          backward_d[k][x] = wmin(wmin(tail[0], tail[1]), wmin(tail[2], tail[3]));
        end
      end
    end
    for (int p = 0; p < States; p++) begin
      for (int q = 0; q < States; q++) begin
        pair_d[p*States+q] = window_t'(alpha_q[p]) + window_t'(prefix_12_q[SubBlock-1][p][q]) +
            window_t'(beta_q[q]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    forward_q  <= forward_d;
    backward_q <= backward_d;
    pair_q     <= pair_d;
    arg_13_q   <= arg_12_q;
  end

  // EDGE 14: MARGINS AND BEST PAIR
  // The decision lies on a best path, so its margin is the second smallest
  // of the four sums minus the smallest, whichever symbol wins a tie. All
  // differences are formed at once and the ranks only steer the result.
  sums_t                                  sum;
  logic  [SubBlock-1:0][NRX_MARGIN_W-1:0] margin_d;
  logic  [SubBlock-1:0][NRX_MARGIN_W-1:0] margin_q;

  // sum[k][x] is the best window metric with symbol x at own slot k.
  always_comb begin
    for (int k = 0; k < SubBlock; k++) begin
      for (int x = 0; x < States; x++) begin
        sum[k][x] = forward_q[k][x] + backward_q[k][x];
      end
    end
  end

  always_comb begin
    logic [States-1:0][States-1:0][NRX_METRIC_W:0] diff;
    logic [States-1:0][States-1:0] precede;
    logic [States-1:0] first;
    logic [States-1:0] second;
    logic [States-1:0] ahead;
    window_t gap;
    for (int k = 0; k < SubBlock; k++) begin
      diff = '0;
      precede = '0;
      for (int i = 0; i < States; i++) begin
        for (int j = 0; j < States; j++) begin
          if (i != j) begin
            diff[i][j] = {1'b0, sum[k][i]} - {1'b0, sum[k][j]};
          end
        end
      end

      // ranks, the lower symbol first on a tie
      for (int i = 0; i < States; i++) begin
        for (int j = 0; j < States; j++) begin
          if (i < j) begin
            precede[i][j] = !diff[j][i][NRX_METRIC_W];
          end else if (i > j) begin
            precede[i][j] = diff[i][j][NRX_METRIC_W];
          end
        end
      end
      for (int i = 0; i < States; i++) begin
        for (int j = 0; j < States; j++) begin
          ahead[j] = (i != j) && precede[j][i];
        end
        first[i]  = (ahead == '0);
        second[i] = exactly_one(ahead);
      end

      gap = '0;
      for (int i = 0; i < States; i++) begin
        for (int j = 0; j < States; j++) begin
          if (i != j && second[i] && first[j]) begin
            gap |= diff[i][j][NRX_METRIC_W-1:0];
          end
        end
      end
      margin_d[k] = (gap > window_t'(MarginMax)) ? NRX_MARGIN_W'(MarginMax) : gap[NRX_MARGIN_W-1:0];
    end
  end

  // A pair wins when it is below every earlier pair and no later pair is
  // below it, so the earlier index keeps a tie.
  logic    [Pairs-1:0] pair_win;
  pick_t               pair_best;
  logic    [PairW-1:0] pair_index_q;
  window_t             best_q;
  args_t               arg_14_q;

  always_comb begin
    pair_win  = '0;
    pair_best = '0;
    for (int i = 0; i < Pairs; i++) begin
      pair_win[i] = 1'b1;
      for (int j = 0; j < Pairs; j++) begin
        if (j < i) begin
          pair_win[i] &= (pair_q[i] < pair_q[j]);
        end else if (j > i) begin
          pair_win[i] &= !(pair_q[j] < pair_q[i]);
        end
      end
    end
    for (int i = 0; i < Pairs; i++) begin
      if (pair_win[i]) begin
        pair_best.value |= pair_q[i];
        pair_best.index |= PairW'(i);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    margin_q     <= margin_d;
    pair_index_q <= pair_best.index;
    best_q       <= pair_best.value;
    arg_14_q     <= arg_13_q;
  end

  // EDGE 15: TREE DESCENT AND FLAGS
  // state[u+1] is the symbol of own slot u, state[0] the entry state p.
  logic [  SubBlock:0][NRX_SYM_W-1:0] state;
  logic [SubBlock-1:0][NRX_SYM_W-1:0] symbol_d;
  logic [SubBlock-1:0]                flag_d;
  logic [SubBlock-1:0][NRX_SYM_W-1:0] symbol_q;
  logic [SubBlock-1:0]                flag_q;

  always_comb begin
    int unsigned span;
    int unsigned middle;
    span            = 0;
    middle          = 0;
    state           = '0;
    state[0]        = pair_index_q[PairW-1-:NRX_SYM_W];
    state[SubBlock] = pair_index_q[NRX_SYM_W-1:0];
    for (int l = Depth; l >= 1; l--) begin
      span = 1 << l;
      for (int base = 0; base < SubBlock; base++) begin
        if (base % span == 0) begin
          middle        = base + span / 2;
          state[middle] = arg_14_q[middle-1][state[base]][state[base+span]];
        end
      end
    end
    for (int k = 0; k < SubBlock; k++) begin
      symbol_d[k] = state[k+1];
      flag_d[k]   = margin_q[k] < threshold_i;
    end
  end

  always_ff @(posedge clk_i) begin
    symbol_q <= symbol_d;
    flag_q   <= flag_d;
  end

  assign symbol_o = symbol_q;
  assign flag_o   = flag_q;

  // ASSERTIONS
  function automatic logic sums_in_range(sums_t sums);
    logic ok;
    ok = 1'b1;
    for (int k = 0; k < SubBlock; k++) begin
      for (int x = 0; x < States; x++) begin
        ok &= (sums[k][x] <= window_t'(WindowMax));
      end
    end
    return ok;
  endfunction

  function automatic logic pairs_in_range(window_t [Pairs-1:0] pairs);
    logic ok;
    ok = 1'b1;
    for (int n = 0; n < Pairs; n++) begin
      ok &= (pairs[n] <= window_t'(WindowMax));
    end
    return ok;
  endfunction

  function automatic logic single_win(logic [Pairs-1:0] wins);
    return (wins != '0) && ((wins & (wins - 1'b1)) == '0);
  endfunction

  // Every slot sees the same best window metric as the combine.
  function automatic logic best_agrees(window_t [SubBlock-1:0] best, window_t total);
    logic ok;
    ok = 1'b1;
    for (int k = 0; k < SubBlock; k++) begin
      ok &= (best[k] == total);
    end
    return ok;
  endfunction

  window_t [SubBlock-1:0] best_d;
  window_t [SubBlock-1:0] best_14_q;

  always_comb begin
    for (int k = 0; k < SubBlock; k++) begin
      best_d[k] = wmin(wmin(sum[k][0], sum[k][1]), wmin(sum[k][2], sum[k][3]));
    end
  end

  always_ff @(posedge clk_i) begin
    best_14_q <= best_d;
  end

  sum_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !valid_13_q || sums_in_range(sum));

  pair_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !valid_13_q || pairs_in_range(pair_q));

  pair_win_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !valid_13_q || single_win(pair_win));

  best_metric_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !valid_14_q || best_agrees(
      best_14_q, best_q
  ));

endmodule
