LEVELS = 4


def tree_priority(sub_block):
    """Survivor positions in tie order: the boundary pair, then tree midpoints root first.

    Position t is the state after window slot t. The window holds the previous
    segment (warm-up), the own segment and the next segment (traceback).
    """
    start = sub_block - 1
    order = [start, start + sub_block]
    spans = [(0, sub_block)]
    while spans and spans[0][1] - spans[0][0] > 1:
        next_spans = []
        for low, high in spans:
            mid = (low + high) // 2
            order.append(start + mid)
            next_spans += [(low, mid), (mid, high)]
        spans = next_spans
    return order


def viterbi_window(metric, sub_block, pair_order="pq"):
    """Serial add-compare-select over one window with register-exchange survivors.

    metric[t][i][j] is the branch metric of slot t from state i to state j.
    Returns the decisions of the own segment and the best window metric.
    Equal path metrics are resolved by comparing the two survivors at the
    positions of tree_priority, lower state first. Tied survivors share their
    whole future, so this comparison picks the same path as the tree.
    """
    slots = len(metric)
    assert slots == 3 * sub_block
    priority = tree_priority(sub_block)
    if pair_order == "qp":
        priority[0], priority[1] = priority[1], priority[0]

    def key(path, upto):
        return tuple(path[t] for t in priority if t <= upto)

    metrics = [0] * LEVELS
    paths = [[] for _ in range(LEVELS)]
    for t in range(slots):
        new_metrics = []
        new_paths = []
        for j in range(LEVELS):
            best = None
            best_path = None
            for i in range(LEVELS):
                value = metrics[i] + int(metric[t][i][j])
                path = paths[i] + [j]
                if best is None or value < best:
                    best, best_path = value, path
                elif value == best and key(path, t) < key(best_path, t):
                    best_path = path
            new_metrics.append(best)
            new_paths.append(best_path)
        metrics, paths = new_metrics, new_paths

    best = min(metrics)
    survivor = None
    for j in range(LEVELS):
        if metrics[j] == best and (survivor is None or key(paths[j], slots) < key(survivor, slots)):
            survivor = paths[j]
    return survivor[sub_block:2 * sub_block], best


def window_margins(metric, sub_block, decisions):
    """Brute-force margins of the own slots by exhaustive forward and backward passes."""
    slots = len(metric)
    inf = 1 << 30
    forward = [[0] * LEVELS]
    for t in range(slots):
        prev = forward[-1]
        forward.append([min(prev[i] + int(metric[t][i][j]) for i in range(LEVELS)) for j in range(LEVELS)])
    backward = [[0] * LEVELS]
    for t in range(slots - 1, -1, -1):
        nxt = backward[0]
        backward.insert(0, [min(int(metric[t][i][j]) + nxt[j] for j in range(LEVELS)) for i in range(LEVELS)])
    margins = []
    for k in range(sub_block):
        t = sub_block + k
        totals = [forward[t + 1][s] + backward[t + 1][s] for s in range(LEVELS)]
        best = min(totals)
        other = min((totals[s] if s != decisions[k] else inf) for s in range(LEVELS))
        margins.append(other - best)
    return margins
