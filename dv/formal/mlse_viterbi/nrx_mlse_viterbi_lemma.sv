// Lemmas that tie the tree form of an MLSE window to the serial Viterbi, for free metrics and a free path.
module nrx_mlse_viterbi_lemma #(
    parameter int unsigned SubBlock = 2,
    parameter int unsigned BranchW  = 8,
    parameter int          Lemma    = 0
) (
    input logic [3*SubBlock-1:0][3:0][3:0][BranchW-1:0] metric_i,
    input logic [3*SubBlock-1:0][1:0]                   path_i
);

  localparam int unsigned Slots = 3 * SubBlock;
  localparam int unsigned SumW = $clog2(3 * SubBlock * ((1 << BranchW) - 1) + 1);
  localparam int unsigned MetricW = $clog2(((1 << BranchW) - 1) * SubBlock + 1);
  localparam int unsigned WindowW = 14;

  // LEMMA CODES
  // SerialBound + t and SerialExact + t cover slot t of the serial Viterbi.
  localparam int SerialBound = 0;
  localparam int SerialExact = 100;
  localparam int SerialFinal = 200;
  localparam int AlphaBound = 201;
  localparam int OwnBound = 202;
  localparam int BetaBound = 203;
  localparam int PairBound = 204;
  localparam int TreeBound = 205;
  localparam int TreeWitness = 206;
  localparam int Decision = 207;
  localparam int WarmWitness = 208;
  localparam int OwnWitness = 209;
  localparam int TraceWitness = 210;
  localparam int PairWitness = 211;
  localparam int SerialWitness = 212;
  localparam int SerialCost = 500;  // SerialCost + t covers slot t
  localparam int TieCover = 300;
  localparam int PairScan = 400;  // PairScan + k covers the first k+1 pairs
  localparam int Regroup = 600;
  localparam int PartBound = 601;
  localparam int PairCase = 700;  // PairCase + k: the selection when the scan ends at pair k

  typedef logic [SumW-1:0] sum_t;
  typedef logic [Slots-1:0][1:0] path_t;

  if (SubBlock != 2) begin : g_size_check
    $error("nrx_mlse_viterbi_lemma: the tree lemmas are written for a sub-block of 2");
  end

  // SERIAL VITERBI
  path_t                  tree_path;
  sum_t  [Slots-1:0][3:0] metric;
  path_t [Slots-1:0][3:0] survivor_path;
  sum_t                   best;
  path_t                  survivor;
  logic  [SubBlock-1:0][1:0] symbol;

  nrx_mlse_viterbi_ref #(
      .SubBlock(SubBlock),
      .BranchW (BranchW)
  ) u_ref (
      .metric_i  (metric_i),
      .symbol_o  (symbol),
      .metric_o  (metric),
      .path_o    (survivor_path),
      .best_o    (best),
      .survivor_o(survivor)
  );

  // TREE FORM
  logic [3:0][MetricW-1:0]            alpha;
  logic [3:0][MetricW-1:0]            beta;
  logic [3:0][3:0][MetricW-1:0]       root;
  logic [SubBlock-2:0][3:0][3:0][1:0] arg;
  logic [3:0][3:0][1:0]               warm_arg;
  logic [3:0][3:0][MetricW-1:0]       warm_root;
  logic [3:0][3:0][MetricW-1:0]       trace_root;
  logic [3:0][3:0][1:0]               trace_arg;
  logic [15:0][WindowW-1:0]           pair;
  logic [3:0]                         pair_index;
  logic [WindowW-1:0]                 pair_best;
  logic [SubBlock-1:0][1:0]           tree_symbol;

  nrx_mlse_viterbi_tree #(
      .SubBlock(SubBlock),
      .BranchW (BranchW),
      .WindowW (WindowW)
  ) u_tree (
      .metric_i    (metric_i),
      .alpha_o     (alpha),
      .beta_o      (beta),
      .root_o      (root),
      .arg_o       (arg),
      .warm_root_o (warm_root),
      .trace_root_o(trace_root),
      .warm_arg_o  (warm_arg),
      .trace_arg_o (trace_arg),
      .pair_o      (pair),
      .pair_index_o(pair_index),
      .best_o      (pair_best),
      .symbol_o    (tree_symbol)
  );

  // KEYS
  typedef nrx_mlse_viterbi_key_pkg::key#(SubBlock) key_t;

  function automatic path_t upto(path_t path, int t);
    path_t result;
    result = path;
    for (int u = 0; u < Slots; u++) begin
      if (u > t) result[u] = '0;
    end
    return result;
  endfunction

  // PATH METRICS
  // Slot 0 takes the best start state, as the serial Viterbi does.
  function automatic sum_t start_metric(logic [1:0] state);
    sum_t value;
    value = sum_t'(metric_i[0][0][state]);
    for (int i = 1; i < 4; i++) begin
      if (sum_t'(metric_i[0][i][state]) < value) value = sum_t'(metric_i[0][i][state]);
    end
    return value;
  endfunction

  function automatic sum_t prefix_metric(path_t path, int t);
    sum_t value;
    value = start_metric(path[0]);
    for (int u = 1; u < Slots; u++) begin
      if (u <= t) value = value + sum_t'(metric_i[u][path[u-1]][path[u]]);
    end
    return value;
  endfunction

  function automatic sum_t branch(int t, path_t path);
    return sum_t'(metric_i[t][path[t-1]][path[t]]);
  endfunction

  // SERIAL LEMMAS
  // Every prefix path ending in state j costs at least the survivor of j,
  // and on a tie its key is not below the survivor's.
  function automatic logic serial_bound(path_t path, int t);
    sum_t value;
    value = prefix_metric(path, t);
    return (value > metric[t][path[t]]) ||
        (value == metric[t][path[t]] && !key_t::less(upto(path, t), survivor_path[t][path[t]]));
  endfunction

  // Each survivor ends in its state, is zero past its slot, and extends the
  // survivor of its predecessor by one branch.
  function automatic logic serial_exact(int t);
    logic       ok;
    logic [1:0] previous;
    ok = 1'b1;
    for (int j = 0; j < 4; j++) begin
      ok &= (survivor_path[t][j][t] == 2'(j));
      ok &= (upto(survivor_path[t][j], t) == survivor_path[t][j]);
      if (t == 0) begin
        ok &= (metric[t][j] == start_metric(2'(j)));
      end else begin
        previous = survivor_path[t][j][(t == 0) ? 0 : t-1];
        ok &= (upto(survivor_path[t][j], t - 1) == survivor_path[(t == 0) ? 0 : t-1][previous]);
        ok &= (metric[t][j] == metric[(t == 0) ? 0 : t-1][previous] +
               sum_t'(metric_i[t][previous][j]));
      end
    end
    return ok;
  endfunction

  // A path that agrees with the survivor of its state costs the survivor's
  // metric.
  function automatic logic serial_cost(path_t path, int t);
    return (upto(path, t) != survivor_path[t][path[t]]) ||
        (prefix_metric(path, t) == metric[t][path[t]]);
  endfunction

  function automatic logic serial_final(path_t path);
    sum_t value;
    value = prefix_metric(path, Slots - 1);
    return (value > best) || (value == best && !key_t::less(path, survivor));
  endfunction

  // TREE LEMMAS
  function automatic logic alpha_bound(path_t path);
    return sum_t'(alpha[path[1]]) <= start_metric(path[0]) + branch(1, path);
  endfunction

  function automatic logic own_bound(path_t path);
    sum_t value;
    value = branch(2, path) + branch(3, path);
    return (sum_t'(root[path[1]][path[3]]) < value) ||
        (sum_t'(root[path[1]][path[3]]) == value && path[2] >= arg[0][path[1]][path[3]]);
  endfunction

  function automatic logic beta_bound(path_t path);
    return sum_t'(beta[path[3]]) <= branch(4, path) + branch(5, path);
  endfunction

  function automatic logic pair_bound(path_t path);
    return (pair[{path[1], path[3]}] > pair_best) ||
        (pair[{path[1], path[3]}] == pair_best && {path[1], path[3]} >= pair_index);
  endfunction

  // The window cost as the sum of its warm-up, own and traceback parts
  function automatic logic regroup(path_t path);
    return prefix_metric(path, Slots - 1) == (start_metric(path[0]) + branch(1, path)) +
        (branch(2, path) + branch(3, path)) + (branch(4, path) + branch(5, path));
  endfunction

  // A path costs at least its pair sum, and only as much when every part is tight.
  function automatic logic part_bound(path_t path);
    sum_t warm;
    sum_t own;
    sum_t trace;
    warm  = start_metric(path[0]) + branch(1, path);
    own   = branch(2, path) + branch(3, path);
    trace = branch(4, path) + branch(5, path);
    return (WindowW'(prefix_metric(path, Slots - 1)) > pair[{path[1], path[3]}]) ||
        (warm == sum_t'(alpha[path[1]]) && own == sum_t'(root[path[1]][path[3]]) &&
         trace == sum_t'(beta[path[3]]));
  endfunction

  function automatic logic tree_bound(path_t path);
    sum_t value;
    value = prefix_metric(path, Slots - 1);
    return (value > pair_best) || (value == pair_best && !key_t::less(path, tree_path));
  endfunction

  // A best path of the tree form: the own symbols from the descent, and the
  // warm-up and traceback through the arg-mins of the column and row minima.
  // The witness lemmas hold for every boundary state, not only the best pair.
  function automatic logic [1:0] warm_start(logic [1:0] entry);
    logic [1:0] first;
    first = '0;
    for (int i = 1; i < 4; i++) begin
      if (warm_root[i][entry] < warm_root[first][entry]) first = 2'(i);
    end
    return warm_arg[first][entry];
  endfunction

  function automatic logic [1:0] trace_end(logic [1:0] last);
    logic [1:0] final_state;
    final_state = '0;
    for (int j = 1; j < 4; j++) begin
      if (trace_root[last][j] < trace_root[last][final_state]) final_state = 2'(j);
    end
    return final_state;
  endfunction

  always_comb begin
    tree_path    = '0;
    tree_path[0] = warm_start(pair_index[3:2]);
    tree_path[1] = pair_index[3:2];
    tree_path[2] = tree_symbol[0];
    tree_path[3] = pair_index[1:0];
    tree_path[4] = trace_arg[pair_index[1:0]][trace_end(pair_index[1:0])];
    tree_path[5] = trace_end(pair_index[1:0]);
  end

  function automatic logic warm_witness(logic [1:0] entry);
    logic [1:0] start;
    start = warm_start(entry);
    return start_metric(start) + sum_t'(metric_i[1][start][entry]) <= sum_t'(alpha[entry]);
  endfunction

  function automatic logic own_witness(logic [1:0] entry, logic [1:0] last);
    logic [1:0] middle;
    middle = arg[0][entry][last];
    return sum_t'(metric_i[2][entry][middle]) + sum_t'(metric_i[3][middle][last]) ==
        sum_t'(root[entry][last]);
  endfunction

  function automatic logic trace_witness(logic [1:0] last);
    logic [1:0] final_state;
    logic [1:0] middle;
    final_state = trace_end(last);
    middle      = trace_arg[last][final_state];
    return sum_t'(metric_i[4][last][middle]) + sum_t'(metric_i[5][middle][final_state]) ==
        sum_t'(beta[last]);
  endfunction

  // BEST PAIR BY SCAN
  // The scan keeps the first of the least pairs. PairScan + k shows that its
  // index after pair k would win the selection among pairs 0 to k, so the
  // selection always has a winner.
  logic [15:0][3:0] scan_index;

  always_comb begin
    scan_index[0] = '0;
    for (int k = 1; k < 16; k++) begin
      scan_index[k] = (pair[k] < pair[scan_index[k-1]]) ? 4'(k) : scan_index[k-1];
    end
  end

  function automatic logic scan_wins(int k);
    logic ok;
    ok = 1'b1;
    for (int j = 0; j < 16; j++) begin
      if (j <= k && 4'(j) < scan_index[k]) ok &= (pair[scan_index[k]] < pair[j]);
      if (j <= k && 4'(j) > scan_index[k]) ok &= !(pair[j] < pair[scan_index[k]]);
    end
    return ok;
  endfunction

  // LEMMAS
  always_comb begin
    for (int k = 0; k < 16; k++) begin
      if (Lemma == PairScan + k) assert (scan_wins(k));
      if (Lemma == PairScan + k + 1) assume (scan_wins(k));
    end
    for (int t = 0; t < Slots; t++) begin
      if (Lemma == SerialBound + t) assert (serial_bound(path_i, t));
      if (Lemma == SerialBound + t + 1) assume (serial_bound(path_i, t));
      if (Lemma == SerialExact + t) assert (serial_exact(t));
      if (Lemma == SerialCost + t) assume (serial_exact(t));
      if (Lemma == SerialCost + t) assert (serial_cost(path_i, t));
      if (Lemma == SerialCost + t + 1) assume (serial_cost(path_i, t));
    end
    if (Lemma == SerialFinal) begin
      assume (serial_bound(path_i, Slots - 1));
      assert (serial_final(path_i));
    end
    if (Lemma == SerialWitness) begin
      assume (serial_exact(Slots - 1) && serial_cost(survivor, Slots - 1));
      assert (prefix_metric(survivor, Slots - 1) == best);
    end
    if (Lemma == AlphaBound) assert (alpha_bound(path_i));
    if (Lemma == OwnBound) assert (own_bound(path_i));
    if (Lemma == BetaBound) assert (beta_bound(path_i));
    if (Lemma == PairBound) assert (pair_bound(path_i));
    if (Lemma == TreeBound) begin
      assume (alpha_bound(path_i) && own_bound(path_i) && beta_bound(path_i) && pair_bound(path_i));
      assume (part_bound(path_i));
      assert (tree_bound(path_i));
    end
    if (Lemma == WarmWitness) assert (warm_witness(path_i[1]));
    if (Lemma == OwnWitness) assert (own_witness(path_i[1], path_i[3]));
    if (Lemma == TraceWitness) assert (trace_witness(path_i[3]));
    for (int k = 0; k < 16; k++) begin
      if (Lemma == PairCase + k) begin
        assume (scan_wins(15));
        assert (scan_index[15] != 4'(k) || (pair_index == 4'(k) && pair_best == pair[k]));
      end
      if (Lemma == PairWitness) begin
        assume (scan_index[15] != 4'(k) || (pair_index == 4'(k) && pair_best == pair[k]));
      end
    end
    if (Lemma == PairWitness) begin
      assert (pair[pair_index] == pair_best);
    end
    if (Lemma == Regroup) assert (regroup(path_i));
    if (Lemma == PartBound) begin
      assume (alpha_bound(path_i) && own_bound(path_i) && beta_bound(path_i));
      assume (regroup(path_i));
      assert (part_bound(path_i));
    end
    if (Lemma == TreeWitness) begin
      assume (warm_witness(pair_index[3:2]) && trace_witness(pair_index[1:0]));
      assume (own_witness(pair_index[3:2], pair_index[1:0]));
      assume (pair[pair_index] == pair_best);
      assert (prefix_metric(tree_path, Slots - 1) <= pair_best);
    end
    if (Lemma == Decision) begin
      assume (serial_final(tree_path) && prefix_metric(survivor, Slots - 1) == best);
      assume (tree_bound(survivor) && tree_bound(tree_path));
      assume (prefix_metric(tree_path, Slots - 1) <= pair_best);
      assert (symbol == tree_symbol);
    end
    if (Lemma == TieCover) begin
      assume (serial_final(tree_path) && prefix_metric(survivor, Slots - 1) == best);
      assume (tree_bound(survivor) && tree_bound(tree_path));
      assume (prefix_metric(tree_path, Slots - 1) <= pair_best);
      cover (prefix_metric(path_i, Slots - 1) == best && key_t::less(survivor, path_i));
    end
  end

endmodule
