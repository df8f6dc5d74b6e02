// Lemmas that tie the tree form of an MLSE window to the serial Viterbi, for free metrics and a free path.
module nrx_mlse_viterbi_lemma #(
    parameter int unsigned SubBlock = 2,
    parameter int unsigned BranchW  = 8,
    parameter int          Lemma    = 0
) (
    input logic [3*SubBlock-1:0][3:0][3:0][BranchW-1:0] metric_i,
    input logic [3*SubBlock-1:0][1:0]                   path_i,
    input logic [             1:0]                      start_i  // state before slot 0
);

  localparam int unsigned Slots = 3 * SubBlock;
  localparam int unsigned SumW = $clog2(3 * SubBlock * ((1 << BranchW) - 1) + 1);
  localparam int unsigned MetricW = $clog2(((1 << BranchW) - 1) * SubBlock + 1);
  localparam int unsigned WindowW = 14;
  localparam int unsigned Depth = $clog2(SubBlock);
  localparam int unsigned Entry = SubBlock - 1;  // path position of the entry state
  localparam int unsigned Last = 2 * SubBlock - 1;  // and of the last own state
  localparam int unsigned Trace = 2 * SubBlock;  // first traceback slot

  // LEMMA CODES
  // SerialBound + t and SerialExact + t cover slot t of the serial Viterbi.
  localparam int SerialBound = 0;
  localparam int SerialExact = 100;
  localparam int SerialFinal = 200;
  localparam int AlphaBound = 201;
  localparam int OwnBound = 202;
  localparam int BetaBound = 203;
  localparam int PairBound = 204;
  localparam int TreeCost = 205;
  localparam int TreeWitness = 206;
  localparam int Decision = 207;
  localparam int WarmWitness = 208;
  localparam int OwnWitness = 209;
  localparam int TraceWitness = 210;
  localparam int PairWitness = 211;
  localparam int SerialWitness = 212;
  localparam int TreeTie = 213;
  localparam int SerialCost = 500;  // SerialCost + t covers slot t
  localparam int TieCover = 300;
  localparam int PairScan = 400;  // PairScan + k covers the first k+1 pairs
  localparam int Regroup = 600;
  localparam int PartBound = 601;
  localparam int PairCase = 700;  // PairCase + k: the selection when the scan ends at pair k
  localparam int NodeBound = 1000;  // NodeBound + 100 s + 16 l + n: node n of level l of segment s
  localparam int NodeWitness = 2000;  // NodeWitness + 100 s + 16 l + n
  localparam int NodeMin = 3000;  // NodeMin + 100 s + 16 l + n
  localparam int RootMin = 4000;

  // Past one tree level the part lemmas follow from the node lemmas of the
  // segment roots, so each task holds one min-plus product.
  localparam bit Split = Depth > 1;

  typedef logic [SumW-1:0] sum_t;
  typedef logic [Slots-1:0][1:0] path_t;
  typedef logic [SubBlock-2:0][3:0][3:0][1:0] args_t;
  typedef logic [SubBlock:0][1:0] span_t;

  if ((1 << Depth) != SubBlock || SubBlock < 2) begin : g_size_check
    $error("nrx_mlse_viterbi_lemma: the sub-block must be a power of two");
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
  args_t                              arg;
  args_t                              warm_arg;
  logic [3:0][3:0][MetricW-1:0]       warm_root;
  logic [3:0][3:0][MetricW-1:0]       trace_root;
  args_t                              trace_arg;
  logic [15:0][WindowW-1:0]           pair;
  logic [3:0]                         pair_index;
  logic [WindowW-1:0]                 pair_best;
  logic [SubBlock-1:0][1:0]           tree_symbol;
  logic [2:0][Depth:0][SubBlock-1:0][3:0][3:0][MetricW-1:0] node;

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
      .node_o      (node),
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

  // Cost of slots first to last, slot 0 from the best start state
  function automatic sum_t part_metric(path_t path, int first, int last);
    sum_t value;
    value = (first == 0) ? start_metric(path[0]) : '0;
    for (int u = 1; u < Slots; u++) begin
      if (u >= first && u <= last) value = value + sum_t'(metric_i[u][path[u-1]][path[u]]);
    end
    return value;
  endfunction

  function automatic sum_t warm_metric(path_t path);
    return part_metric(path, 0, Entry);
  endfunction

  function automatic sum_t own_metric(path_t path);
    return part_metric(path, SubBlock, Last);
  endfunction

  function automatic sum_t trace_metric(path_t path);
    return part_metric(path, Trace, Slots - 1);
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

  // TREE DESCENT
  // state[0] and state[SubBlock] bound a span of one segment, and the tree's
  // arg-mins give the states between them, root first.
  function automatic span_t descend(args_t args, logic [1:0] first, logic [1:0] last);
    span_t       state;
    int unsigned span;
    state           = '0;
    state[0]        = first;
    state[SubBlock] = last;
    for (int l = Depth; l >= 1; l--) begin
      span = 1 << l;
      for (int base = 0; base < SubBlock; base++) begin
        if (base % span == 0) begin
          state[base+span/2] = args[base+span/2-1][state[base]][state[base+span]];
        end
      end
    end
    return state;
  endfunction

  // The own part of a path replaced by the tree's best one between its entry
  // and last own state
  function automatic path_t own_best(path_t path, logic [1:0] entry, logic [1:0] last);
    span_t state;
    path_t result;
    state  = descend(arg, entry, last);
    result = path;
    for (int k = 0; k <= SubBlock; k++) begin
      result[Entry+k] = state[k];
    end
    return result;
  endfunction

  // NODE LEMMAS
  // A node's cost runs from the state before its first slot, which is
  // start_i for slot 0.
  function automatic logic [1:0] preceding(path_t path, int t);
    return (t == 0) ? start_i : path[(t == 0) ? 0 : t-1];
  endfunction

  function automatic sum_t chain_metric(path_t path, int first, int last);
    sum_t value;
    value = '0;
    for (int u = 0; u < Slots; u++) begin
      if (u >= first && u <= last) value = value + sum_t'(metric_i[u][preceding(path, u)][path[u]]);
    end
    return value;
  endfunction

  // The states inside node n of level l of segment s replaced by the tree's
  // descent between the node's ends
  function automatic path_t node_best(path_t path, int s, int l, int n);
    args_t       args;
    span_t       state;
    path_t       result;
    int unsigned span;
    args = (s == 0) ? warm_arg : (s == 1) ? arg : trace_arg;
    for (int k = 0; k <= SubBlock; k++) begin
      state[k] = preceding(path, s * SubBlock + k);
    end
    for (int m = Depth; m >= 1; m--) begin
      span = 1 << m;
      for (int base = 0; base < SubBlock; base++) begin
        if (m <= l && base % span == 0 && base >= (n << l) && base < ((n + 1) << l)) begin
          state[base+span/2] = args[base+span/2-1][state[base]][state[base+span]];
        end
      end
    end
    result = path;
    for (int k = 1; k < SubBlock; k++) begin
      if (k > (n << l) && k < ((n + 1) << l)) result[s*SubBlock+k-1] = state[k];
    end
    return result;
  endfunction

  // A node's entry for its ends is at most the sum of its children through
  // the path's midpoint state, and a midpoint that ties is not below the
  // node's arg-min. This is the product alone, so the node bound above one
  // level need not see the children's trees.
  function automatic logic node_min(path_t path, int s, int l, int n);
    args_t      args;
    logic [1:0] from;
    logic [1:0] middle;
    logic [1:0] to;
    sum_t       value;
    sum_t       through;
    int         first;
    args    = (s == 0) ? warm_arg : (s == 1) ? arg : trace_arg;
    first   = s * SubBlock + (n << l);
    from    = preceding(path, first);
    middle  = path[first+(1<<(l-1))-1];
    to      = path[first+(1<<l)-1];
    value   = sum_t'(node[s][l][n][from][to]);
    through = sum_t'(node[s][l-1][2*n][from][middle]) + sum_t'(node[s][l-1][2*n+1][middle][to]);
    return (value < through) ||
        (value == through && middle >= args[(n<<l)+(1<<(l-1))-1][from][to]);
  endfunction

  // Every path through a node costs at least the node's entry for its ends.
  // In the own segment a path that costs as much has a key not below the
  // descent's.
  function automatic logic node_bound(path_t path, int s, int l, int n);
    sum_t value;
    sum_t cost;
    int   first;
    int   last;
    first = s * SubBlock + (n << l);
    last  = first + (1 << l) - 1;
    value = sum_t'(node[s][l][n][preceding(path, first)][path[last]]);
    cost  = chain_metric(path, first, last);
    return (value < cost) ||
        (value == cost && (s != 1 || !key_t::less(path, node_best(path, s, l, n))));
  endfunction

  // The descent through a node costs the node's entry.
  function automatic logic node_witness(path_t path, int s, int l, int n);
    int first;
    int last;
    first = s * SubBlock + (n << l);
    last  = first + (1 << l) - 1;
    return chain_metric(node_best(path, s, l, n), first, last) ==
        sum_t'(node[s][l][n][preceding(path, first)][path[last]]);
  endfunction

  // TREE LEMMAS
  function automatic logic alpha_bound(path_t path);
    return sum_t'(alpha[path[Entry]]) <= warm_metric(path);
  endfunction

  function automatic logic own_bound(path_t path);
    sum_t value;
    value = own_metric(path);
    return (sum_t'(root[path[Entry]][path[Last]]) < value) ||
        (sum_t'(root[path[Entry]][path[Last]]) == value && !key_t::less(path, own_best(path, path[Entry], path[Last])));
  endfunction

  function automatic logic beta_bound(path_t path);
    return sum_t'(beta[path[Last]]) <= trace_metric(path);
  endfunction

  function automatic logic pair_bound(path_t path);
    return (pair[{path[Entry], path[Last]}] > pair_best) ||
        (pair[{path[Entry], path[Last]}] == pair_best && {path[Entry], path[Last]} >= pair_index);
  endfunction

  // The window cost as the sum of its warm-up, own and traceback parts
  function automatic logic regroup(path_t path);
    return prefix_metric(path, Slots - 1) == warm_metric(path) + own_metric(path) + trace_metric(path);
  endfunction

  // A path costs at least its pair sum, and only as much when every part is tight.
  function automatic logic part_bound(path_t path);
    return (WindowW'(prefix_metric(path, Slots - 1)) > pair[{path[Entry], path[Last]}]) ||
        (warm_metric(path) == sum_t'(alpha[path[Entry]]) &&
         own_metric(path) == sum_t'(root[path[Entry]][path[Last]]) &&
         trace_metric(path) == sum_t'(beta[path[Last]]));
  endfunction

  // Every path costs at least the tree's best pair. One that costs as much
  // has the best pair sum and a tight own part, which is what the tie part
  // needs.
  function automatic logic tree_cost(path_t path);
    sum_t value;
    value = prefix_metric(path, Slots - 1);
    return (value > pair_best) ||
        (value == pair_best && pair[{path[Entry], path[Last]}] == pair_best &&
         own_metric(path) == sum_t'(root[path[Entry]][path[Last]]));
  endfunction

  // A path that ties with the tree's best pair has a key not below the tree's.
  function automatic logic tree_tie(path_t path);
    return (prefix_metric(path, Slots - 1) != pair_best) || !key_t::less(path, tree_path);
  endfunction

  // A best path of the tree form: the own symbols from the descent, and the
  // warm-up and traceback through the arg-mins below the column and row
  // minima. The witness lemmas hold for every boundary state, not only the
  // best pair.
  function automatic logic [1:0] warm_first(logic [1:0] entry);
    logic [1:0] first;
    first = '0;
    for (int i = 1; i < 4; i++) begin
      if (warm_root[i][entry] < warm_root[first][entry]) first = 2'(i);
    end
    return first;
  endfunction

  function automatic logic [1:0] trace_final(logic [1:0] last);
    logic [1:0] final_state;
    final_state = '0;
    for (int j = 1; j < 4; j++) begin
      if (trace_root[last][j] < trace_root[last][final_state]) final_state = 2'(j);
    end
    return final_state;
  endfunction

  function automatic logic [1:0] start_arg(logic [1:0] state);
    logic [1:0] first;
    first = '0;
    for (int i = 1; i < 4; i++) begin
      if (metric_i[0][i][state] < metric_i[0][first][state]) first = 2'(i);
    end
    return first;
  endfunction

  function automatic path_t warm_path(logic [1:0] entry);
    span_t state;
    path_t result;
    state  = descend(warm_arg, warm_first(entry), entry);
    result = '0;
    for (int k = 1; k <= SubBlock; k++) begin
      result[k-1] = state[k];
    end
    return result;
  endfunction

  function automatic path_t trace_path(logic [1:0] last);
    span_t state;
    path_t result;
    state  = descend(trace_arg, last, trace_final(last));
    result = '0;
    for (int k = 0; k <= SubBlock; k++) begin
      result[Last+k] = state[k];
    end
    return result;
  endfunction

  always_comb begin
    path_t warm;
    path_t trace;
    warm      = warm_path(pair_index[3:2]);
    trace     = trace_path(pair_index[1:0]);
    tree_path = '0;
    for (int u = 0; u < Slots; u++) begin
      if (u < SubBlock) begin
        tree_path[u] = warm[u];
      end else if (u <= Last) begin
        tree_path[u] = tree_symbol[u-SubBlock];
      end else begin
        tree_path[u] = trace[u];
      end
    end
  end

  function automatic logic warm_witness(logic [1:0] entry);
    return warm_metric(warm_path(entry)) <= sum_t'(alpha[entry]);
  endfunction

  function automatic logic own_witness(logic [1:0] entry, logic [1:0] last);
    return own_metric(own_best('0, entry, last)) == sum_t'(root[entry][last]);
  endfunction

  function automatic logic trace_witness(logic [1:0] last);
    return trace_metric(trace_path(last)) == sum_t'(beta[last]);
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
    for (int s = 0; s < 3; s++) begin
      for (int l = 1; l <= Depth; l++) begin
        for (int n = 0; n < (SubBlock >> l); n++) begin
          if (Lemma == NodeBound + 100 * s + 16 * l + n) begin
            if (l > 1) begin
              assume (node_bound(path_i, s, l - 1, 2 * n) && node_bound(path_i, s, l - 1, 2 * n + 1));
              assume (node_min(path_i, s, l, n));
            end
            assert (node_bound(path_i, s, l, n));
          end
          if (Lemma == NodeMin + 100 * s + 16 * l + n && l > 1) assert (node_min(path_i, s, l, n));
          if (Lemma == NodeWitness + 100 * s + 16 * l + n) begin
            if (l > 1) begin
              assume (node_witness(node_best(path_i, s, l, n), s, l - 1, 2 * n));
              assume (node_witness(node_best(path_i, s, l, n), s, l - 1, 2 * n + 1));
            end
            assert (node_witness(path_i, s, l, n));
          end
        end
      end
    end
    if (Lemma == RootMin) begin
      assert (sum_t'(alpha[path_i[Entry]]) == sum_t'(warm_root[warm_first(path_i[Entry])][path_i[Entry]]));
      assert (sum_t'(beta[path_i[Last]]) == sum_t'(trace_root[path_i[Last]][trace_final(path_i[Last])]));
    end
    if (Split) begin
      if (Lemma == WarmWitness || Lemma == TraceWitness) begin
        assume (sum_t'(alpha[path_i[Entry]]) == sum_t'(warm_root[warm_first(path_i[Entry])][path_i[Entry]]));
        assume (sum_t'(beta[path_i[Last]]) == sum_t'(trace_root[path_i[Last]][trace_final(path_i[Last])]));
      end
      // The lowest best start state makes the warm-up root an upper bound of
      // alpha. Each segment root node holds for every start state.
      if (Lemma == AlphaBound || Lemma == WarmWitness) begin
        assume (start_i == ((Lemma == AlphaBound) ? start_arg(path_i[0]) : warm_first(path_i[Entry])));
      end
      if (Lemma == TraceWitness) assume (path_i[Slots-1] == trace_final(path_i[Last]));
      if (Lemma == AlphaBound) assume (node_bound(path_i, 0, Depth, 0));
      if (Lemma == OwnBound) assume (node_bound(path_i, 1, Depth, 0));
      if (Lemma == BetaBound) assume (node_bound(path_i, 2, Depth, 0));
      if (Lemma == WarmWitness) assume (node_witness(path_i, 0, Depth, 0));
      if (Lemma == OwnWitness) assume (node_witness(path_i, 1, Depth, 0));
      if (Lemma == TraceWitness) assume (node_witness(path_i, 2, Depth, 0));
    end
    if (Lemma == AlphaBound) assert (alpha_bound(path_i));
    if (Lemma == OwnBound) assert (own_bound(path_i));
    if (Lemma == BetaBound) assert (beta_bound(path_i));
    if (Lemma == PairBound) assert (pair_bound(path_i));
    if (Lemma == TreeCost) begin
      assume (pair_bound(path_i) && part_bound(path_i) && regroup(path_i));
      assert (tree_cost(path_i));
    end
    if (Lemma == TreeTie) begin
      assume (pair_bound(path_i) && own_bound(path_i) && tree_cost(path_i));
      assert (tree_tie(path_i));
    end
    if (Lemma == WarmWitness) assert (warm_witness(path_i[Entry]));
    if (Lemma == OwnWitness) assert (own_witness(path_i[Entry], path_i[Last]));
    if (Lemma == TraceWitness) assert (trace_witness(path_i[Last]));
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
      assume (pair[pair_index] == pair_best && regroup(tree_path));
      assert (prefix_metric(tree_path, Slots - 1) <= pair_best);
    end
    if (Lemma == Decision) begin
      assume (serial_final(tree_path) && prefix_metric(survivor, Slots - 1) == best);
      assume (tree_cost(survivor) && tree_cost(tree_path));
      assume (tree_tie(survivor) && tree_tie(tree_path));
      assume (prefix_metric(tree_path, Slots - 1) <= pair_best);
      assert (symbol == tree_symbol);
    end
    if (Lemma == TieCover) begin
      assume (serial_final(tree_path) && prefix_metric(survivor, Slots - 1) == best);
      assume (tree_cost(survivor) && tree_cost(tree_path));
      assume (tree_tie(survivor) && tree_tie(tree_path));
      assume (prefix_metric(tree_path, Slots - 1) <= pair_best);
      cover (prefix_metric(path_i, Slots - 1) == best && key_t::less(survivor, path_i));
    end
  end

endmodule
