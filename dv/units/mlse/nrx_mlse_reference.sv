// Serial reference for one MLSE window: register-exchange Viterbi and margins by constrained passes.
class nrx_mlse_reference;

  int unsigned sub_block;
  int unsigned priority_order[$];
  int unsigned key_ties;  // equal metrics resolved by the key at an own position

  function new(int unsigned sub_block);
    int unsigned span;
    this.sub_block = sub_block;
    priority_order.push_back(sub_block - 1);
    priority_order.push_back(2 * sub_block - 1);
    span = sub_block;
    while (span > 1) begin
      for (int unsigned low = 0; low < sub_block; low += span) begin
        priority_order.push_back(sub_block - 1 + low + span / 2);
      end
      span /= 2;
    end
    key_ties = 0;
  endfunction

  // -1, 0 or 1 as the first path's key is smaller, equal or larger, over the
  // positions up to the given slot.
  function int compare_keys(const ref int path_a[$], const ref int path_b[$], input int upto);
    foreach (priority_order[n]) begin
      int unsigned position = priority_order[n];
      if (position <= upto && path_a[position] != path_b[position]) begin
        return (path_a[position] < path_b[position]) ? -1 : 1;
      end
    end
    return 0;
  endfunction

  // metric[t*16 + i*4 + j] is the branch metric of window slot t from state i to j.
  function void decide(const ref int metric[], output int decision[], output int best);
    int slots = 3 * sub_block;
    int state_metric[4];
    int path[4][$];
    for (int s = 0; s < 4; s++) begin
      state_metric[s] = 0;
      path[s] = {};
    end
    for (int t = 0; t < slots; t++) begin
      int next_metric[4];
      int next_path  [4] [$];
      for (int j = 0; j < 4; j++) begin
        for (int i = 0; i < 4; i++) begin
          int candidate = state_metric[i] + metric[t*16+i*4+j];
          int candidate_path[$] = path[i];
          candidate_path.push_back(j);
          if (i == 0 || candidate < next_metric[j]) begin
            next_metric[j] = candidate;
            next_path[j]   = candidate_path;
          end else if (candidate == next_metric[j]) begin
            int order = compare_keys(candidate_path, next_path[j], t);
            if (order != 0) key_ties++;
            if (order < 0) next_path[j] = candidate_path;
          end
        end
      end
      state_metric = next_metric;
      path = next_path;
    end
    best = state_metric[0];
    begin
      int chosen = 0;
      for (int j = 1; j < 4; j++) begin
        if (state_metric[j] < best) begin
          best   = state_metric[j];
          chosen = j;
        end else if (state_metric[j] == best) begin
          int order = compare_keys(path[j], path[chosen], slots);
          if (order != 0) key_ties++;
          if (order < 0) chosen = j;
        end
      end
      decision = new[sub_block];
      for (int k = 0; k < sub_block; k++) decision[k] = path[chosen][sub_block+k];
    end
  endfunction

  // Least window metric over the paths whose state after slot forced_slot is forced_state.
  function int constrained_best(const ref int metric[], input int forced_slot,
                                input int forced_state);
    int state_metric[4] = '{0, 0, 0, 0};
    int slots = 3 * sub_block;
    int result;
    for (int t = 0; t < slots; t++) begin
      int next_metric[4];
      for (int j = 0; j < 4; j++) begin
        next_metric[j] = 1 << 30;
        for (int i = 0; i < 4; i++) begin
          if (state_metric[i] + metric[t*16+i*4+j] < next_metric[j]) begin
            next_metric[j] = state_metric[i] + metric[t*16+i*4+j];
          end
        end
        if (t == forced_slot && j != forced_state) next_metric[j] = 1 << 30;
      end
      state_metric = next_metric;
    end
    result = state_metric[0];
    for (int j = 1; j < 4; j++) if (state_metric[j] < result) result = state_metric[j];
    return result;
  endfunction

  function void margins(const ref int metric[], const ref int decision[], input int best,
                        output int margin[]);
    margin = new[sub_block];
    for (int k = 0; k < sub_block; k++) begin
      int other = 1 << 30;
      for (int x = 0; x < 4; x++) begin
        if (x != decision[k]) begin
          int value = constrained_best(metric, sub_block + k, x);
          if (value < other) other = value;
        end
      end
      margin[k] = other - best;
    end
  endfunction

endclass
