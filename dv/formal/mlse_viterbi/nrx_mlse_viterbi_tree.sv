// Tree form of one MLSE sub-block window, written as the RTL computes it, for the decision proof.
module nrx_mlse_viterbi_tree #(
    parameter int unsigned SubBlock = 2,
    parameter int unsigned BranchW  = 8,
    parameter int unsigned WindowW  = 14  // the RTL's window metric width
) (
    input logic [3*SubBlock-1:0][3:0][3:0][BranchW-1:0] metric_i,  // [slot][previous][current]
    output logic [3:0][$clog2(((1 << BranchW) - 1) * SubBlock + 1)-1:0] alpha_o,
    output logic [3:0][$clog2(((1 << BranchW) - 1) * SubBlock + 1)-1:0] beta_o,
    output logic [3:0][3:0][$clog2(((1 << BranchW) - 1) * SubBlock + 1)-1:0] root_o,
    output logic [SubBlock-2:0][3:0][3:0][1:0] arg_o,  // node of own slots u to v at u+(v-u)/2-1
    output logic [3:0][3:0][$clog2(((1 << BranchW) - 1) * SubBlock + 1)-1:0] warm_root_o,
    output logic [3:0][3:0][$clog2(((1 << BranchW) - 1) * SubBlock + 1)-1:0] trace_root_o,
    output logic [SubBlock-2:0][3:0][3:0][1:0] warm_arg_o,  // nodes of the warm-up
    output logic [SubBlock-2:0][3:0][3:0][1:0] trace_arg_o,  // and of the traceback, as arg_o
    // node_o[s][l][n] spans slots n*2^l to (n+1)*2^l-1 of segment s
    output logic [2:0][$clog2(SubBlock):0][SubBlock-1:0][3:0][3:0][$clog2(((1 << BranchW) - 1) * SubBlock + 1)-1:0] node_o,
    output logic [15:0][WindowW-1:0] pair_o,
    output logic [3:0] pair_index_o,
    output logic [WindowW-1:0] best_o,
    output logic [SubBlock-1:0][1:0] symbol_o
);

  localparam int unsigned Depth = $clog2(SubBlock);
  localparam int unsigned MetricW = $clog2(((1 << BranchW) - 1) * SubBlock + 1);
  localparam int unsigned SumW = MetricW + 1;

  typedef logic [3:0][3:0][MetricW-1:0] matrix_t;
  typedef logic [3:0][3:0][1:0] arg_t;
  typedef logic [WindowW-1:0] window_t;

  typedef struct packed {
    logic [SumW-1:0] value;
    logic [1:0]      arg;
  } pick_t;

  typedef struct packed {
    matrix_t matrix;
    arg_t    arg;
  } product_t;

  // MIN-PLUS PRODUCT
  function automatic pick_t pick(pick_t first, pick_t second);
    return (second.value < first.value) ? second : first;
  endfunction

  function automatic product_t min_plus(matrix_t left, matrix_t right);
    product_t result;
    pick_t    candidate[4];
    pick_t    best;
    for (int i = 0; i < 4; i++) begin
      for (int j = 0; j < 4; j++) begin
        for (int m = 0; m < 4; m++) begin
          candidate[m].value = SumW'(left[i][m]) + SumW'(right[m][j]);
          candidate[m].arg   = 2'(m);
        end
        best                = pick(pick(candidate[0], candidate[1]), pick(candidate[2], candidate[3]));
        result.matrix[i][j] = best.value[MetricW-1:0];
        result.arg[i][j]    = best.arg;
      end
    end
    return result;
  endfunction

  function automatic logic [MetricW-1:0] min2(logic [MetricW-1:0] first, logic [MetricW-1:0] second);
    return (second < first) ? second : first;
  endfunction

  // SEGMENT TREES
  // g_level[l].node[s][n] spans slots n*2^l to (n+1)*2^l-1 of segment s.
  // Every level is a signal of its own, so that a proof can cut it loose.
  for (genvar l = 0; l <= Depth; l++) begin : g_level
    matrix_t [2:0][SubBlock-1:0] node;
    arg_t    [2:0][SubBlock-1:0] node_arg;

    if (l == 0) begin : g_leaf
      always_comb begin
        for (int s = 0; s < 3; s++) begin
          for (int n = 0; n < SubBlock; n++) begin
            for (int i = 0; i < 4; i++) begin
              for (int j = 0; j < 4; j++) begin
                node[s][n][i][j] = MetricW'(metric_i[s*SubBlock+n][i][j]);
              end
            end
          end
        end
        node_arg = '0;
      end
    end else begin : g_product
      always_comb begin
        product_t product;
        node     = '0;
        node_arg = '0;
        for (int s = 0; s < 3; s++) begin
          for (int n = 0; n < (SubBlock >> l); n++) begin
            product        = min_plus(g_level[l-1].node[s][2*n], g_level[l-1].node[s][2*n+1]);
            node[s][n]     = product.matrix;
            node_arg[s][n] = product.arg;
          end
        end
      end

      for (genvar n = 0; n < (SubBlock >> l); n++) begin : g_arg
        assign arg_o[n*(1<<l)+(1<<(l-1))-1]       = node_arg[1][n];
        assign warm_arg_o[n*(1<<l)+(1<<(l-1))-1]  = node_arg[0][n];
        assign trace_arg_o[n*(1<<l)+(1<<(l-1))-1] = node_arg[2][n];
      end
    end

    for (genvar s = 0; s < 3; s++) begin : g_segment
      assign node_o[s][l] = node[s];
    end
  end

  assign root_o       = g_level[Depth].node[1][0];
  assign warm_root_o  = g_level[Depth].node[0][0];
  assign trace_root_o = g_level[Depth].node[2][0];

  // BOUNDARY VECTORS AND COMBINE
  always_comb begin
    for (int s = 0; s < 4; s++) begin
      alpha_o[s] = min2(min2(warm_root_o[0][s], warm_root_o[1][s]),
                        min2(warm_root_o[2][s], warm_root_o[3][s]));
      beta_o[s] = min2(min2(trace_root_o[s][0], trace_root_o[s][1]),
                       min2(trace_root_o[s][2], trace_root_o[s][3]));
    end
    for (int p = 0; p < 4; p++) begin
      for (int q = 0; q < 4; q++) begin
        pair_o[p*4+q] = window_t'(alpha_o[p]) + window_t'(root_o[p][q]) + window_t'(beta_o[q]);
      end
    end
  end

  // BEST PAIR
  always_comb begin
    logic [15:0] win;
    win          = '0;
    pair_index_o = '0;
    best_o       = '0;
    for (int i = 0; i < 16; i++) begin
      win[i] = 1'b1;
      for (int j = 0; j < 16; j++) begin
        if (j < i) begin
          win[i] &= (pair_o[i] < pair_o[j]);
        end else if (j > i) begin
          win[i] &= !(pair_o[j] < pair_o[i]);
        end
      end
    end
    for (int i = 0; i < 16; i++) begin
      if (win[i]) begin
        best_o       |= pair_o[i];
        pair_index_o |= 4'(i);
      end
    end
  end

  // TREE DESCENT
  always_comb begin
    logic [SubBlock:0][1:0] state;
    int unsigned span;
    int unsigned middle;
    state           = '0;
    state[0]        = pair_index_o[3:2];
    state[SubBlock] = pair_index_o[1:0];
    for (int l = Depth; l >= 1; l--) begin
      span = 1 << l;
      for (int base = 0; base < SubBlock; base++) begin
        if (base % span == 0) begin
          middle        = base + span / 2;
          state[middle] = arg_o[middle-1][state[base]][state[base+span]];
        end
      end
    end
    for (int k = 0; k < SubBlock; k++) begin
      symbol_o[k] = state[k+1];
    end
  end

endmodule
