// One MLSE segment reduced to its min-plus transfer, prefix and suffix matrices.
module nrx_mlse_segment
  import nrx_pkg::*;
#(
    parameter int unsigned SubBlock = 16,
    parameter int unsigned MetricW  = 12
) (
    input logic clk_i,
    input logic rst_ni,
    input logic valid_i,  // word after edge 10 is valid
    input logic [SubBlock-1:0][NRX_LEVELS-1:0][NRX_LEVELS-1:0][NRX_BM_W-1:0] leaf_i,
    output logic [SubBlock-1:0][NRX_LEVELS-1:0][NRX_LEVELS-1:0][MetricW-1:0] prefix_o,
    output logic [SubBlock-1:0][NRX_LEVELS-1:0][NRX_LEVELS-1:0][MetricW-1:0] suffix_o,
    output logic [SubBlock-2:0][NRX_LEVELS-1:0][NRX_LEVELS-1:0][NRX_SYM_W-1:0] arg_o
);

  localparam int unsigned States = NRX_LEVELS;
  localparam int unsigned Depth = $clog2(SubBlock);
  localparam int unsigned Stages = 4;  // tree edges 7 to 10 in every configuration
  localparam int unsigned Nodes = SubBlock - 1;
  localparam int unsigned SumW = MetricW + 1;
  localparam int unsigned MetricMax = ((1 << NRX_BM_W) - 1) * SubBlock;

  typedef logic [States-1:0][States-1:0][MetricW-1:0] matrix_t;
  typedef logic [States-1:0][States-1:0][NRX_SYM_W-1:0] arg_t;
  typedef logic [SubBlock-1:0][States-1:0][States-1:0][MetricW-1:0] matrices_t;
  typedef logic [Nodes-1:0][States-1:0][States-1:0][NRX_SYM_W-1:0] args_t;

  typedef struct packed {
    logic [SumW-1:0]      value;
    logic [NRX_SYM_W-1:0] arg;
  } pick_t;

  typedef struct packed {
    matrix_t matrix;
    arg_t    arg;
  } product_t;

  if (Depth > Stages || (1 << Depth) != SubBlock || States != 4) begin : g_param_check
    $error("nrx_mlse_segment: sub-block must be a power of two of at most 16");
  end

  // MIN-PLUS PRODUCT
  // A later candidate wins only when strictly smaller, so ties keep the lower
  // midpoint state at every compare of the tree.
  function automatic pick_t pick(pick_t first, pick_t second);
    return (second.value < first.value) ? second : first;
  endfunction

  function automatic product_t min_plus(matrix_t left, matrix_t right);
    product_t result;
    pick_t    candidate[States];
    pick_t    low;
    pick_t    high;
    pick_t    best;
    for (int i = 0; i < States; i++) begin
      for (int j = 0; j < States; j++) begin
        for (int m = 0; m < States; m++) begin
          candidate[m].value = SumW'(left[i][m]) + SumW'(right[m][j]);
          candidate[m].arg   = NRX_SYM_W'(m);
        end
        low                 = pick(candidate[0], candidate[1]);
        high                = pick(candidate[2], candidate[3]);
        best                = pick(low, high);
        result.matrix[i][j] = best.value[MetricW-1:0];
        result.arg[i][j]    = best.arg;
      end
    end
    return result;
  endfunction

  // LEAVES
  matrices_t leaf;

  always_comb begin
    for (int k = 0; k < SubBlock; k++) begin
      for (int i = 0; i < States; i++) begin
        for (int j = 0; j < States; j++) begin
          leaf[k][i][j] = MetricW'(leaf_i[k][i][j]);
        end
      end
    end
  end

  // TREE LEVELS
  // Level l works on spans of 2^l slots. The prefix side updates the upper
  // half of every span and the suffix side the lower half; the span product
  // itself is the tree node and is formed once, on the prefix side.
  for (genvar l = 1; l <= Stages; l++) begin : g_level
    matrices_t prefix_in;
    // The tree node of a span reuses the prefix product, so the suffix side
    // never reads its own lower half there, and later levels overwrite some
    // arg-mins of the level below.
    /* verilator lint_off UNUSEDSIGNAL */
    matrices_t suffix_in;
    args_t     arg_in;
    /* verilator lint_on UNUSEDSIGNAL */
    matrices_t prefix_d;
    matrices_t suffix_d;
    args_t     arg_d;
    matrices_t prefix_q;
    matrices_t suffix_q;
    args_t     arg_q;

    if (l == 1) begin : g_first
      assign prefix_in = leaf;
      assign suffix_in = leaf;
      assign arg_in    = '0;
    end else begin : g_next
      assign prefix_in = g_level[l-1].prefix_q;
      assign suffix_in = g_level[l-1].suffix_q;
      assign arg_in    = g_level[l-1].arg_q;
    end

    if (l <= Depth) begin : g_work
      localparam int unsigned Half = 1 << (l - 1);
      product_t prefix_product[SubBlock];

      for (genvar k = 0; k < SubBlock; k++) begin : g_slot
        localparam int unsigned Base = (k / (2 * Half)) * (2 * Half);
        if (k - Base >= Half) begin : g_upper
          assign prefix_product[k] = min_plus(prefix_in[Base+Half-1], prefix_in[k]);
          assign prefix_d[k]       = prefix_product[k].matrix;
          assign suffix_d[k]       = suffix_in[k];
        end else if (k == Base) begin : g_node
          assign prefix_product[k] = '0;
          assign prefix_d[k]       = prefix_in[k];
          assign suffix_d[k]       = prefix_product[Base+2*Half-1].matrix;
        end else begin : g_lower
          /* verilator lint_off UNUSEDSIGNAL */  // suffix products keep no arg-min
          product_t suffix_product;
          /* verilator lint_on UNUSEDSIGNAL */
          assign prefix_product[k] = '0;
          assign prefix_d[k]       = prefix_in[k];
          assign suffix_product    = min_plus(suffix_in[k], suffix_in[Base+Half]);
          assign suffix_d[k]       = suffix_product.matrix;
        end
      end

      // The node of span (Base, Base+2*Half) has its midpoint at slot
      // Base+Half-1 and its product at prefix slot Base+2*Half-1.
      for (genvar u = 0; u < Nodes; u++) begin : g_arg
        if ((u + 1) % (2 * Half) == Half) begin : g_new
          assign arg_d[u] = prefix_product[u+Half].arg;
        end else begin : g_keep
          assign arg_d[u] = arg_in[u];
        end
      end
    end else begin : g_pass
      assign prefix_d = prefix_in;
      assign suffix_d = suffix_in;
      assign arg_d    = arg_in;
    end

    always_ff @(posedge clk_i) begin
      prefix_q <= prefix_d;
      suffix_q <= suffix_d;
      arg_q    <= arg_d;
    end
  end

  assign prefix_o = g_level[Stages].prefix_q;
  assign suffix_o = g_level[Stages].suffix_q;
  assign arg_o    = g_level[Stages].arg_q;

  // ASSERTIONS
  function automatic logic in_range(matrices_t matrices);
    logic ok;
    ok = 1'b1;
    for (int k = 0; k < SubBlock; k++) begin
      for (int i = 0; i < States; i++) begin
        for (int j = 0; j < States; j++) begin
          ok &= (matrices[k][i][j] <= MetricW'(MetricMax));
        end
      end
    end
    return ok;
  endfunction

  prefix_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !valid_i || in_range(prefix_o));

  suffix_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !valid_i || in_range(suffix_o));

  root_shared_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !valid_i ||
      (prefix_o[SubBlock-1] == suffix_o[0]));

endmodule
