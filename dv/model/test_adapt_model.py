import sys
from dataclasses import replace
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import adapt_model as ad  # noqa: E402
import float_model  # noqa: E402
import mlse_serial  # noqa: E402
import nrx_model as m  # noqa: E402

RESET_LEVELS = [-36, -12, 12, 36]
RUN_ALL = ad.AdaptCtrl(freeze=0)
START_ADDRESS = 0x40C
CTRL_ADDRESS = 0x400
SEQ_CTRL_ADDRESS = 0xB00
ADAPT_MANUAL = 0x2
FREEZE_ALL = 0xF
START_PLAIN = 0x00010040  # gear off, one good window, no large-error test


def sign(value):
    return (value > 0) - (value < 0)


# STIMULUS
class Stimulus:
    """Words and per-edge inputs of the engine.

    Word n has its edge j at absolute edge n + j, so its x is on x_i before
    edge n+3, y before n+6, the decisions before n+8 and its low-density bit
    before n+10. Per-edge lists are indexed by the edge they are held before.
    """

    def __init__(self, cfg, edges, seed=0):
        rng = np.random.default_rng(seed)
        self.cfg = cfg
        self.edges = edges
        count = edges + 1
        par = cfg.par
        self.x = [rng.integers(-128, 128, par) * (rng.random(par) < 0.9) for _ in range(count)]
        self.y = [rng.integers(-128, 128, par) for _ in range(count)]
        self.d = [rng.integers(0, 4, par) for _ in range(count)]
        self.valid = [True] * count
        self.low = [False] * count
        self.tables = [m.level_tables(RESET_LEVELS, 0)] * (edges + 1)
        self.active = [np.array([0] * cfg.pre_taps + [256] + [0] * cfg.post_taps)] * (edges + 1)
        self.ctrl = [ad.AdaptCtrl()] * (edges + 1)
        self.seq = [0] * (edges + 1)
        self.dp = [1] * (edges + 1)
        self.preset = [0] * (edges + 1)

    def word(self, n, kind):
        if n < 0 or n > self.edges:
            return m.INVALID
        data = {"x": self.x, "y": self.y, "d": self.d}[kind][n]
        if kind == "d":
            data = (data, None)
        return m.Word(self.valid[n], data)

    def inputs(self, edge):
        return dict(x_word=self.word(edge - 3, "x"), y_word=self.word(edge - 6, "y"),
                    dec_word=self.word(edge - 8, "d"), table=self.tables[edge],
                    low_density=int(self.low[edge - 10]) if edge >= 10 else 0,
                    active=self.active[edge], ctrl=self.ctrl[edge], seq_freeze=self.seq[edge],
                    dp_rst_n=self.dp[edge], preset=self.preset[edge])


def run_engine(stim):
    """Outputs of the model after every edge 1 .. edges."""
    engine = ad.Adapt(stim.cfg)
    seen = {}
    for edge in range(1, stim.edges + 1):
        engine.edge(**stim.inputs(edge))
        seen[edge] = snapshot(engine)
        if edge < stim.edges:
            # the request as the FFE takes it at the next edge
            ahead = stim.inputs(edge + 1)
            seen[edge]["bank"] = engine.bank_request(ahead["ctrl"], ahead["seq_freeze"], ahead["dp_rst_n"])
    return seen, engine


def snapshot(engine):
    return dict(owns=list(engine.owns), bank=engine.bank, levels=engine.levels, tap=engine.tap,
                target=engine.target, level=engine.level, settled=engine.settled)


# SERIAL REFERENCE
def reference_engine(stim):
    """The engine written word by word from the unit note.

    Each group's ownership comes from its run segments, each word's slot and
    turn from the counters, and each word's update from its own inputs.
    """
    cfg = stim.cfg
    par = cfg.par
    taps = cfg.taps
    edges = stim.edges
    main, first, post = cfg.pre_taps, cfg.pre_taps - 1, cfg.pre_taps + 1
    dp = stim.dp
    run = {g: [0] + [int(dp[e] and not stim.ctrl[e].freeze >> g & 1 and not stim.seq[e] >> g & 1)
                     for e in range(1, edges + 1)] for g in range(4)}
    # preset 0 with the gain group running also ties the first post-cursor and holds the target
    flat = [0] + [int(run[3][e] and stim.preset[e] == 0) for e in range(1, edges + 1)]

    def members(g, flat_now):
        tied = [first, main, post] if flat_now else [first, main]
        return tied if g == 3 else [t for t in range(taps) if t not in tied]

    # counters as held before each edge
    slot, turn = [0] * (edges + 2), [0] * (edges + 2)
    for e in range(1, edges + 1):
        slot[e + 1] = (slot[e] + 1) % par if dp[e] else 0
        turn[e + 1] = (turn[e] + 1) % 3 if dp[e] else 0

    def high(first_edge, last):
        return all(dp[e] for e in range(max(first_edge, 1), last + 1))

    def signs(n, k):
        def samples(w, kept_from):
            if w < 0 or w > edges or not stim.valid[w] or not high(kept_from, n + 3):
                return np.zeros(par, np.int64)
            return np.sign(stim.x[w])
        stream = np.concatenate([samples(n - 1, n + 2), samples(n, n + 3), samples(n + 1, n + 4)])
        return [int(stream[par + k + cfg.pre_taps - t]) for t in range(taps)]

    def seed(n):
        value = 0
        for w in range(n):
            e = w + 8
            if not dp[e] or (not high(e, n + 7)):
                continue
            if stim.valid[w]:
                value = int(stim.d[w][-1])
        return value

    def word_update(n):
        """(turn, fields) of word n at edge n+10, or None."""
        if n < 0 or not stim.valid[n] or stim.low[n] or not high(n + 4, n + 9):
            return None
        k = slot[n + 4]
        d1 = int(stim.d[n][k])
        d0 = int(stim.d[n][k - 1]) if k else seed(n)
        table = stim.tables[n + 9]
        ctrl = stim.ctrl[n + 9]
        full = int(stim.y[n][k]) - int(table.reference[d0][d1])
        level = [int(v) for v in table.level]
        z = full + level[d1]
        sato = sign(z - int(table.threshold[0] if z < 0 else table.threshold[2]))
        return turn[n + 4], dict(error=sign(full), d1=d1, d0=d0, lsign=sign(level[d0]), xs=signs(n, k),
                                 slot=k, blind=ctrl.blind, couple=run[3][n + 9], sato=sato,
                                 gain=sign(full) if d1 >= 2 else -sign(full),
                                 large=int(4 * abs(full) > level[2] - level[1]),
                                 flip=int((d1 >= 2) != (d0 >= 2)))

    acc = {"tap": [0] * taps, "target": 0, "level": [v << 15 for v in ad.RESET_ACC_LEVELS]}
    limits = {"tap": 1 << 24, "level": 1 << 22}

    def clamp(value, kind):
        return max(-limits[kind], min(limits[kind] - 1, value))

    def ints(g, flat_now):
        if g in (0, 3):
            return [acc["tap"][t] >> 15 for t in members(g, flat_now)]
        if g == 1:
            return [acc["target"] >> 15]
        return [v >> 15 for v in acc["level"]]

    def held(e):
        # settle_window and settle_errors are registered one edge ahead of their use
        return stim.ctrl[max(e - 1, 0)]

    def good_window(g, e, still, counts):
        ctrl = stim.ctrl[e]
        if held(e).settle_errors == 0:
            return still
        size = 1 << held(e).settle_window
        quarter = size >> 2
        levels = [int(v) for v in stim.tables[e].level]
        spacing = np.diff(levels)
        even = spacing.min() > 0 and 2 * spacing.min() >= spacing.max()
        outer = counts["d"][0] + counts["d"][3]
        mixed = all(quarter <= c <= size - quarter for c in (outer, counts["flip"]))
        shares = all(0.15 * size <= c <= 0.35 * size for c in counts["d"])
        span = abs(levels[3] - levels[0] - 72) <= 3 or not run[3][e]
        below = int(stim.tables[e].target) < ctrl.target_max
        return (still and counts["large"] <= (size & 0xFFFF) >> held(e).settle_errors and even and mixed
                and shares and span and below)

    def empty():
        return {"large": 0, "flip": 0, "d": [0] * 4}

    start = {g: None for g in range(4)}  # first edge of the present run segment
    load = {g: None for g in range(4)}
    window = {g: (0, [], False) for g in range(4)}  # count, reference, closing
    counts = {g: [empty(), empty()] for g in range(4)}  # open window, closed window
    settled = {g: 0 for g in range(4)}
    streak = {g: 0 for g in range(4)}
    gear = 0
    tie = post_tie = 0
    timer, burst, restore = 0, None, False  # burst: (copy, taps in order, groups, slot, every tap)
    expected = {}
    for e in range(1, edges + 1):
        levels = ad.IDLE_LEVELS
        update = word_update(e - 10)
        tie_used, tie = tie, sign(ad.preset_tap(cfg, stim.preset[e], first) * (acc["tap"][main] >> 15)
                                  - ad.preset_tap(cfg, stim.preset[e], main) * (acc["tap"][first] >> 15))
        post_used, post_tie = post_tie, sign(ad.preset_tap(cfg, 0, post) * (acc["tap"][main] >> 15)
                                             - ad.preset_tap(cfg, 0, main) * (acc["tap"][post] >> 15))
        before = [v >> 15 for v in acc["tap"]]
        live = {g: run[g][e] and load[g] is not None for g in range(4)}
        loads = set()
        for g in range(4):
            if not run[g][e]:
                start[g], load[g] = None, None
                window[g] = (0, [], False)
                counts[g], settled[g], streak[g] = [empty(), empty()], 0, 0
                if g == 0:
                    gear = 0
                continue
            if start[g] is None:
                start[g] = e
            if load[g] is None:
                if e == start[g] + 4:
                    load[g] = e
                    loads.add(g)
                    if g in (0, 3):
                        for t in members(g, flat[e]):
                            acc["tap"][t] = int(stim.active[e][t]) << 15
                    elif g == 1:
                        acc["target"] = int(stim.tables[e].target) << 15
                    else:
                        acc["level"] = [int(v) << 15 for v in stim.tables[e].level]
                    if g == 0:
                        gear = 0
                    window[g] = (0, ints(g, flat[e]), False)
                continue
            number, reference, closing = window[g]
            if closing:
                present = ints(g, flat[e])
                still = all(abs(a - b) <= stim.ctrl[e].settle_limit for a, b in zip(present, reference))
                good = good_window(g, e, still, counts[g][1])
                streak[g] = min(streak[g] + 1, 15) if good else 0
                settled[g] = int(good and streak[g] >= stim.ctrl[e].settle_count)
                reference, closing = present, False
            applies = update is not None and update[0] == (0 if g == 3 else g)
            if applies and g == 1 and update[1]["blind"]:
                applies = False  # a target turn in start-up mode is lost
            if applies and g == 2 and update[1]["blind"] and update[1]["couple"]:
                applies = False  # and a level turn while the gain group owns the scale
            if applies:
                u = update[1]
                ctrl = stim.ctrl[e - 1]  # read before edge 9 of the word
                shift = ctrl.step[g]
                if g == 0 and ctrl.gear_length and gear < 1 << ctrl.gear_length:
                    shift = ctrl.gear_step
                elif g == 0 and ctrl.data:
                    shift = ctrl.data_step
                step = 1 << (15 - shift)
                error = u["sato"] if u["blind"] else u["error"]
                if g == 0:
                    for t in members(0, flat[e]):
                        acc["tap"][t] = clamp(acc["tap"][t] - error * u["xs"][t] * step, "tap")
                    gear = min(gear + 1, 1 << 15)
                elif g == 3:
                    acc["tap"][main] = clamp(acc["tap"][main] - error * u["xs"][main] * step, "tap")
                    acc["tap"][first] = clamp(acc["tap"][first] + tie_used * (1 << 12), "tap")
                    if flat[e]:
                        acc["tap"][post] = clamp(acc["tap"][post] + post_used * (1 << 12), "tap")
                elif g == 1 and flat[e]:
                    pass  # preset 0 holds the target, and the turn still counts
                elif g == 1:
                    value = acc["target"] + u["error"] * u["lsign"] * step
                    limits_now = stim.ctrl[e]  # the limits are read at the update edge
                    acc["target"] = min(max(value, limits_now.target_min << 15), limits_now.target_max << 15)
                    levels = ad.LevelsRequest(target_write=1, target_value=acc["target"] >> 15)
                else:
                    if u["blind"]:
                        for m_, weight in enumerate((-3, -1, 1, 3)):
                            acc["level"][m_] = clamp(acc["level"][m_] + weight * u["gain"] * step, "level")
                        written = [u["slot"] % 4]
                    elif u["couple"] and u["d1"] in (0, 3):
                        moved = [acc["level"][m_] + u["error"] * step for m_ in (0, 3)]
                        if all(clamp(v, "level") == v for v in moved):
                            acc["level"][0], acc["level"][3] = moved
                        written = [0, 3]
                    else:
                        acc["level"][u["d1"]] = clamp(acc["level"][u["d1"]] + u["error"] * step, "level")
                        written = [u["d1"]]
                    levels = ad.LevelsRequest(
                        level_write=sum(1 << m_ for m_ in written),
                        level_value=tuple(acc["level"][m_] >> 15 if m_ in written else 0 for m_ in range(4)))
                opened = counts[g][0]
                opened["large"] += u["large"]
                opened["flip"] += u["flip"]
                opened["d"][u["d1"]] += 1
                closing = number + 1 >= 1 << held(e).settle_window
                number = 0 if closing else number + 1
                if closing:
                    counts[g] = [empty(), opened]
            window[g] = (number, reference, closing)

        # bank bursts of the FFE and gain groups: the taps of the groups
        # loaded at the start, in tap order, cut when one of them stops; after
        # a cut every tap, those of the other groups with their active values
        bank_run = run[0][e] or run[3][e]
        groups = [g for g in (0, 3) if live[g]]
        longest = min(taps, sum(len(members(0, False)) if g == 0 else 3 for g in groups))
        if restore or (burst is not None and burst[4]):
            longest = taps
        interval = max(stim.ctrl[e].bank_interval, longest)
        began = bool(groups) and timer >= interval - 1
        cut = burst is not None and not all(run[g][e] for g in burst[2])
        ended = not bank_run or loads & {0, 3} or cut
        if ended and e > 1 and expected[e - 1]["bank"].swap:
            # the swap of the cycle before is dropped
            expected[e - 1]["bank"] = replace(expected[e - 1]["bank"], swap=0)
        if not bank_run or loads & {0, 3} or (began and not ended):
            timer = 0
        elif groups:
            timer = min(timer + 1, 65535)
        full = restore
        if burst is not None:
            restore = True if ended else (False if burst[3] == len(burst[1]) - 1 else restore)
        if ended:
            burst = None
        elif began:
            copied = [t for g in groups for t in members(g, flat[e])]
            copy = [before[t] if t in copied else int(stim.active[e][t]) for t in range(taps)]
            burst = (copy, list(range(taps)) if full else sorted(copied), groups, 0, full)
        elif burst is not None:
            burst = None if burst[3] == len(burst[1]) - 1 else burst[:3] + (burst[3] + 1, burst[4])
        bank = ad.IDLE_BANK
        if burst is not None:
            t = burst[1][burst[3]]
            bank = ad.BankRequest(1, t, burst[0][t], int(burst[3] == len(burst[1]) - 1))

        expected[e] = dict(owns=[run[g][e] for g in range(4)], bank=bank, levels=levels,
                           tap=[v >> 15 for v in acc["tap"]],
                           target=acc["target"] >> 15, level=[v >> 15 for v in acc["level"]],
                           settled=[settled[g] for g in range(4)])
    return expected


def compare(stim):
    seen, engine = run_engine(stim)
    want = reference_engine(stim)
    for edge in range(1, stim.edges + 1):
        assert seen[edge] == want[edge], (stim.cfg.name, edge, seen[edge], want[edge])
    return seen, engine


# TESTS
def test_slot_and_group_of_each_word():
    cfg = m.CONFIGS["NRX_CFG_LL_P8"]
    stim = Stimulus(cfg, 40, seed=1)
    for e in range(1, 6):
        stim.dp[e] = 0
    stim.dp[20] = 0
    engine = ad.Adapt(cfg)
    slots = {}
    for edge in range(1, stim.edges + 1):
        engine.edge(**stim.inputs(edge))
        word = engine.stages[4]
        if word is not None:
            slots[edge] = (word.slot, word.group)
    # the word whose edge 4 is the first edge out of reset has slot 0 and the FFE group
    assert slots[6] == (0, ad.GROUP_FFE)
    assert slots[7] == (1, ad.GROUP_TARGET) and slots[8] == (2, ad.GROUP_LEVELS)
    assert slots[14] == (0, 2) and slots[19] == (5, 1)
    assert 20 not in slots and slots[21] == (0, ad.GROUP_FFE)


def test_hand_updates_of_each_group():
    # LR_P8: 6 taps, 1 pre-cursor, adapted taps 2 to 5
    cfg = m.CONFIGS["NRX_CFG_LR_P8"]
    stim = Stimulus(cfg, 60, seed=2)
    stim.ctrl = [replace(RUN_ALL, step=(0, 0, 0, 0))] * (stim.edges + 1)
    # every slot on its reference (A = 0), and no x, so only the words below move anything
    for n in range(len(stim.y)):
        stim.y[n] = np.array(RESET_LEVELS)[stim.d[n]]
        stim.x[n] = np.zeros(cfg.par, np.int64)
    # runs from edge 1, so owns after 1, loads at 5, first update at 6: word n updates at
    # n+10 with slot (n+3) mod 8 and group (n+3) mod 3
    n_level = 20  # slot 7, levels
    stim.d[20][6], stim.d[20][7] = 3, 2
    stim.y[20][7] = 40  # reference L(2) = 12, e = +28
    n_target = 13  # slot 0, target, d0 is the seed d(P-1) of word 12
    stim.d[12][-1] = 0
    stim.d[13][0] = 1
    stim.y[13][0] = -40  # reference L(1) = -12, e = -28, lsign = sgn(L(0)) = -1, so A rises
    n_ffe = 24  # slot 3, FFE and gain
    stim.y[24][3] = 127  # e > 0 whatever the decisions
    for n in (23, 24, 25):
        stim.x[n] = np.array([5, -7, 0, 3, -1, 2, 9, -4])
    stream = np.concatenate([stim.x[23], stim.x[24], stim.x[25]])
    x_signs = {t: int(np.sign(stream[8 + 3 + 1 - t])) for t in range(6)}
    assert [x_signs[t] for t in range(6)] == [-1, 1, 0, -1, 1, -1]
    seen, engine = compare(stim)
    assert seen[n_level + 10]["levels"] == ad.LevelsRequest(level_write=0b0100, level_value=(0, 0, 13, 0))
    # preset 0 holds the target, and on preset 1 the same word moves it
    assert seen[n_target + 10]["levels"] == ad.IDLE_LEVELS and seen[n_target + 10]["target"] == 0
    stim.preset = [1] * (stim.edges + 1)
    moved, _ = compare(stim)
    assert moved[n_target + 10]["levels"] == ad.LevelsRequest(target_write=1, target_value=1)
    assert moved[n_target + 10]["target"] == 1
    assert seen[n_ffe + 9]["tap"] == [0, 256, 0, 0, 0, 0]
    # the main cursor steps with the FFE taps, and the first pre-cursor holds at
    # the ratio 0 of preset 0
    assert seen[n_ffe + 10]["tap"] == [0, 255, 0, 1, -1, 1]
    assert seen[stim.edges]["level"] == [-36, -12, 13, 36]


def test_outer_levels_move_together_while_the_gain_group_runs():
    cfg = m.CONFIGS["NRX_CFG_LR_P8"]
    for gain_frozen in (0, 1):
        stim = Stimulus(cfg, 60, seed=2)
        stim.ctrl = [replace(RUN_ALL, freeze=gain_frozen << ad.GROUP_GAIN, step=(0, 0, 0, 0))] * 61
        for n in range(len(stim.y)):
            stim.y[n] = np.array(RESET_LEVELS)[stim.d[n]]
            stim.x[n] = np.zeros(cfg.par, np.int64)
        stim.d[20][6], stim.d[20][7] = 3, 0
        stim.y[20][7] = -28  # slot 7, levels: reference L(0) = -36, e = +8
        seen, _ = compare(stim)
        if gain_frozen:
            assert seen[30]["levels"] == ad.LevelsRequest(level_write=0b0001, level_value=(-35, 0, 0, 0))
            assert seen[60]["level"] == [-35, -12, 12, 36]
        else:
            assert seen[30]["levels"] == ad.LevelsRequest(level_write=0b1001, level_value=(-35, 0, 0, 37))
            assert seen[60]["level"] == [-35, -12, 12, 37]


def test_preset_zero_holds_the_target_and_ties_the_first_post_cursor():
    # LR_P8 with every group running on the same words. On preset 0 no target
    # turn writes, and the first post-cursor walks from 3 to 0 by 1/8 LSB a
    # gain update and then hunts there. On preset 1 the target moves.
    cfg = m.CONFIGS["NRX_CFG_LR_P8"]
    post = cfg.pre_taps + 1
    seen = {}
    for preset in (0, 1):
        stim = Stimulus(cfg, 400, seed=9)
        stim.ctrl = [replace(RUN_ALL, step=(4, 4, 4, 10))] * (stim.edges + 1)
        stim.active = [np.array([0, 256, 3, 0, 0, 0])] * (stim.edges + 1)
        stim.preset = [preset] * (stim.edges + 1)
        seen[preset], _ = compare(stim)
    flat = seen[0]
    assert not any(flat[e]["levels"].target_write for e in flat)
    assert all(flat[e]["target"] == 0 for e in flat)
    assert flat[5]["tap"][post] == 3 and flat[40]["tap"][post] > 0 and flat[400]["tap"][post] in (-1, 0)
    assert any(seen[1][e]["levels"].target_write for e in seen[1])


def test_data_mode_step_follows_the_gear():
    # LR_P8, the FFE group alone with every update of one sign: after a gear of
    # 2^2 updates at 1/4 LSB, tap 2 moves 1/64 LSB an update in the
    # sequencer's data mode and 1/16 LSB outside it.
    cfg = m.CONFIGS["NRX_CFG_LR_P8"]
    moves = {}
    for data in (0, 1):
        stim = Stimulus(cfg, 200, seed=11)
        stim.ctrl = [ad.AdaptCtrl(freeze=0b1110, step=(4, 8, 8, 8), gear_step=2, gear_length=2,
                                  data_step=6, data=data)] * (stim.edges + 1)
        for n in range(len(stim.y)):
            stim.y[n] = np.full(cfg.par, 127)  # e > 0 whatever the decisions
            stim.x[n] = np.full(cfg.par, -5)   # every sign -1, so every tap rises
        seen, engine = compare(stim)
        moves[data] = engine.tap_acc[2]
    after_gear = (moves[0] - 4 * (1 << 13)) >> 11
    assert after_gear > 40 and moves[0] == 4 * (1 << 13) + after_gear * (1 << 11), moves
    assert moves[1] == 4 * (1 << 13) + after_gear * (1 << 9), moves


def test_first_pre_cursor_follows_the_preset_ratio():
    # The gain group alone, with a main-cursor step too small to matter: the
    # first pre-cursor walks 1/8 LSB an update to p(-1)/p(0) of the preset
    # times the main cursor, and then hunts around it.
    cfg = m.CONFIGS["NRX_CFG_LL_P8"]
    for preset in range(4):
        stim = Stimulus(cfg, 1500, seed=40 + preset)
        stim.ctrl = [ad.AdaptCtrl(freeze=0b0111, step=(8, 8, 8, 15))] * 1501
        stim.preset = [preset] * 1501
        seen, _ = compare(stim)
        first, main = ad.preset_tap(cfg, preset, cfg.pre_taps - 1), ad.preset_tap(cfg, preset, cfg.pre_taps)
        tap = seen[1500]["tap"]
        assert tap[1] in (255, 256) and abs(tap[0] - first * tap[1] / main) <= 1, (preset, tap)


def test_random_streams_against_serial_reference():
    random_streams(start_fields=False)


def test_random_streams_with_start_up_mode_gear_and_settle_fields():
    random_streams(start_fields=True)


def random_streams(start_fields):
    cases = [("NRX_CFG_LR_P8", 3), ("NRX_CFG_LL_P8", 4), ("NRX_CFG_LL_P4", 5), ("NRX_CFG_LL", 6)]
    applied = blind_writes = counted_settles = swapped = 0
    for name, seed in cases:
        cfg = m.CONFIGS[name]
        rng = np.random.default_rng(seed)
        edges = 400 if cfg.par < 128 else 150
        stim = Stimulus(cfg, edges, seed=seed)
        stim.valid = [bool(rng.random() < 0.9) for _ in stim.valid]
        stim.low = [bool(rng.random() < 0.1) for _ in stim.low]
        freeze = 0
        seq = 0
        preset = 0
        ctrl = ad.AdaptCtrl(freeze=0, step=(2, 1, 0, 3), bank_interval=int(rng.integers(0, 20)),
                            settle_window=2, settle_limit=1)
        table = stim.tables[0]
        for e in range(1, edges + 1):
            if rng.random() < 0.02:
                freeze = int(rng.integers(0, 16))
            if rng.random() < 0.02:
                seq = int(rng.integers(0, 16))
            if rng.random() < 0.02:
                preset = int(rng.integers(0, 4))
            if rng.random() < 0.05:
                ctrl = replace(ctrl, step=tuple(int(v) for v in rng.integers(0, 16, 4)),
                               settle_window=int(rng.integers(0, 4)), settle_limit=int(rng.integers(0, 3)))
            if rng.random() < 0.02:
                low = int(rng.integers(-256, 64))
                ctrl = replace(ctrl, target_min=low, target_max=int(rng.integers(low, 256)))
            if start_fields and rng.random() < 0.02:
                ctrl = replace(ctrl, settle_count=int(rng.integers(0, 4)), settle_errors=int(rng.choice([0, 0, 1, 3])),
                               blind=int(rng.random() < 0.4), gear_step=int(rng.integers(0, 16)),
                               gear_length=int(rng.integers(0, 6)), data_step=int(rng.integers(0, 16)),
                               data=int(rng.random() < 0.5))
            if rng.random() < 0.1:
                levels = np.sort(rng.integers(-128, 128, 4))
                table = m.level_tables(levels, int(rng.integers(-256, 256)))
            stim.ctrl[e] = replace(ctrl, freeze=freeze)
            stim.seq[e] = seq
            stim.preset[e] = preset
            stim.tables[e] = table
            stim.active[e] = rng.integers(-512, 512, cfg.taps)
            stim.dp[e] = int(not (150 <= e < 154))
        seen, _ = compare(stim)
        applied += sum(1 for e in seen if seen[e]["levels"] != ad.IDLE_LEVELS)
        blind_writes += sum(1 for e in seen if seen[e]["levels"].level_write and stim.ctrl[e - 1].blind)
        counted_settles += sum(1 for e in seen if e > 1 and any(
            now and not before for now, before in zip(seen[e]["settled"], seen[e - 1]["settled"]))
            and stim.ctrl[e].settle_count > 1)
        swapped += any(seen[e]["bank"].swap for e in seen)
    assert applied > 100
    # the bursts are the first test's aim; the second aims at the start-up fields
    assert swapped == len(cases) if not start_fields else swapped > 0, swapped
    if start_fields:
        assert blind_writes > 0 and counted_settles > 0, (blind_writes, counted_settles)


def test_load_and_first_update_edges():
    cfg = m.CONFIGS["NRX_CFG_LL_P8"]
    stim = Stimulus(cfg, 50, seed=7)
    release = 20  # freeze bits read 0 from edge 21 on
    for e in range(release + 1, stim.edges + 1):
        stim.ctrl[e] = replace(RUN_ALL, step=(0, 0, 0, 0))
    stim.tables = [m.level_tables([-90, -30, 30, 90], 17)] * (stim.edges + 1)
    stim.preset = [1] * (stim.edges + 1)  # preset 0 would hold the target
    seen, engine = compare(stim)
    assert seen[release]["owns"] == [0, 0, 0, 0] and seen[release + 1]["owns"] == [1, 1, 1, 1]
    # loaded at U+4 = 25 from the table, so the status shows the table values
    assert seen[release + 4]["level"] == RESET_LEVELS
    assert seen[release + 5]["level"] == [-90, -30, 30, 90] and seen[release + 5]["target"] == 17
    writes = [e for e in seen if seen[e]["levels"] != ad.IDLE_LEVELS]
    assert min(writes) == release + 6


def test_bank_bursts_and_cut():
    cfg = m.CONFIGS["NRX_CFG_LR_P8"]  # 6 taps, the gain group's are 0 and 1
    stim = Stimulus(cfg, 80, seed=8)
    for e in range(1, stim.edges + 1):
        stim.ctrl[e] = ad.AdaptCtrl(freeze=0b0110 if e <= 60 else 0b1111, step=(0, 8, 8, 0),
                                    bank_interval=6)
    seen, _ = compare(stim)
    load = 5  # owns after 1, load at 5
    writes = {e: seen[e]["bank"] for e in seen if seen[e]["bank"].write}
    starts = [load + 6 * j for j in range(1, 10) if load + 6 * j <= 60]
    assert sorted(writes) == [b + i for b in starts for i in range(6) if b + i <= 60]
    for b in starts:
        if b + 5 <= 60:
            assert [writes[b + i].tap for i in range(6)] == list(range(6))
            assert [writes[b + i].swap for i in range(6)] == [0, 0, 0, 0, 0, 1]
            # the copy is the taps held before the start edge
            assert [writes[b + i].value for i in range(6)] == seen[b - 1]["tap"]
    # the burst started at 59 is cut by the freeze read at 61
    assert 59 in starts and 61 not in writes and not any(w.swap for e, w in writes.items() if e > 58)


def test_bank_bursts_of_one_tap_group():
    # A burst writes the taps of the groups loaded at its start: the gain
    # group's two alone (three on preset 0), or the FFE group's with the gain
    # group's skipped.
    cfg = m.CONFIGS["NRX_CFG_LR_P8"]  # 6 taps, the gain group's are 0 and 1
    stim = Stimulus(cfg, 40, seed=8)
    stim.ctrl = [ad.AdaptCtrl(freeze=0b0111, step=(0, 8, 8, 0), bank_interval=8)] * 41
    stim.preset = [1] * 41
    seen, _ = compare(stim)
    slots = [(e, seen[e]["bank"]) for e in seen if seen[e]["bank"] != ad.IDLE_BANK]
    assert [e for e, _ in slots[:4]] == [13, 14, 21, 22]
    assert [(b.tap, b.swap) for _, b in slots[:4]] == [(0, 0), (1, 1), (0, 0), (1, 1)]
    stim.preset = [0] * 41
    seen, _ = compare(stim)
    slots = [(e, seen[e]["bank"]) for e in seen if seen[e]["bank"] != ad.IDLE_BANK]
    assert [e for e, _ in slots[:6]] == [13, 14, 15, 21, 22, 23]
    assert [(b.tap, b.swap) for _, b in slots[:6]] == [(0, 0), (1, 0), (2, 1)] * 2
    stim.ctrl = [ad.AdaptCtrl(freeze=0b1110, step=(0, 8, 8, 0), bank_interval=1)] * 41
    seen, _ = compare(stim)
    slots = [(e, seen[e]["bank"]) for e in seen if seen[e]["bank"] != ad.IDLE_BANK]
    assert [e for e, _ in slots[:8]] == list(range(9, 17))
    assert [(b.tap, b.swap) for _, b in slots[:8]] == [(2, 0), (3, 0), (4, 0), (5, 1)] * 2


def test_interval_below_the_tap_count_is_the_tap_count():
    cfg = m.CONFIGS["NRX_CFG_LR_P8"]
    stim = Stimulus(cfg, 40, seed=9)
    stim.ctrl = [ad.AdaptCtrl(freeze=0b0110, bank_interval=1)] * (stim.edges + 1)
    seen, _ = compare(stim)
    writes = sorted(e for e in seen if seen[e]["bank"].write)
    assert writes[:12] == list(range(11, 23))
    assert [seen[e]["bank"].swap for e in writes[:12]] == [0, 0, 0, 0, 0, 1] * 2
    # with the FFE group alone the burst is its four taps
    stim.ctrl = [ad.AdaptCtrl(freeze=0b1110, bank_interval=1)] * (stim.edges + 1)
    seen, _ = compare(stim)
    writes = sorted(e for e in seen if seen[e]["bank"].write)
    assert writes[:8] == list(range(9, 17))
    assert [seen[e]["bank"].swap for e in writes[:8]] == [0, 0, 0, 1] * 2


def test_cut_leaves_the_bank_timer_counting():
    # With bank_interval 0 and both tap groups live, I = T and the bursts run
    # back to back. A cut at E of the burst started at B neither clears the
    # timer nor starts a burst, so the next one starts at max(B+T, E+1) and
    # writes every tap.
    cfg = m.CONFIGS["NRX_CFG_LR_P8"]
    taps = cfg.taps
    first = 23  # the third burst of both groups, loaded at 5
    for frozen in (0b0111, 0b1110):
        for k in range(taps):
            cut = first + k + 1
            stim = Stimulus(cfg, 70, seed=12)
            stim.preset = [1] * 71
            for e in range(1, stim.edges + 1):
                stim.ctrl[e] = ad.AdaptCtrl(freeze=frozen if e >= cut else 0b0110,
                                            step=(2, 8, 8, 2), bank_interval=0)
            seen, _ = compare(stim)
            writes = sorted(e for e in seen if seen[e]["bank"].write)
            # the cut burst starts at the swap edge of the one before
            assert seen[first - 1]["bank"].swap and seen[first - 1]["bank"].tap == taps - 1
            assert [seen[e]["bank"].tap for e in range(first, cut)] == list(range(k + 1))
            start = max(first + taps, cut + 1)
            after = [e for e in writes if e >= cut]
            assert after[:taps] == list(range(start, start + taps)), (frozen, k, after[:taps])
            assert [seen[e]["bank"].tap for e in after[:taps]] == list(range(taps))
            assert [seen[e]["bank"].swap for e in after[:taps]] == [0] * (taps - 1) + [1]


def bank_after(stim, seen):
    """Shadow and active banks of an FFE that takes the engine's requests."""
    shadow, active = list(stim.active[1]), list(stim.active[1])
    owns_before = owns = [0] * 4
    banks = {}
    for e in range(1, stim.edges + 1):
        bank = seen[e - 1]["bank"] if e > 1 else ad.IDLE_BANK
        owned = owns[0] or owns[3]
        if bank.write and owned and (owns_before[0] or owns_before[3]):
            shadow[bank.tap] = bank.value
        if bank.swap:
            active = list(shadow)
        owns_before, owns = owns, seen[e]["owns"]
        banks[e] = (list(shadow), list(active))
    return banks


def test_freeze_on_each_cycle_of_a_burst():
    # A freeze read before any edge of a burst, the last write's edge
    # included, gives no swap, and a later swap of the other group still
    # activates whole bursts only.
    cfg = m.CONFIGS["NRX_CFG_LR_P8"]
    first = 30  # the second burst of both groups writes at edges 30 to 35
    for frozen in (0b1001, 0b0001, 0b1000):
        for freeze_edge in range(first, first + 6):
            stim = Stimulus(cfg, 80, seed=8)
            stim.preset = [1] * 81
            for e in range(1, stim.edges + 1):
                stim.ctrl[e] = ad.AdaptCtrl(freeze=frozen if e >= freeze_edge else 0,
                                            step=(2, 8, 8, 2), bank_interval=12)
            # the engine reads the active bank that its own swaps build
            for _ in range(10):
                seen, _ = compare(stim)
                banks = bank_after(stim, seen)
                active = [stim.active[1]] + [np.array(banks[e][1]) for e in range(1, stim.edges + 1)]
                if all((active[e] == stim.active[e + 1]).all() for e in range(stim.edges)):
                    break
                stim.active = [stim.active[1]] + active[:-1]
            else:
                raise AssertionError("active bank did not settle")
            writes = [e + 1 for e in seen if seen[e]["bank"].write and e + 1 >= first]
            swaps = [e + 1 for e in seen if seen[e]["bank"].swap and e < stim.edges]
            assert writes[:freeze_edge - first + 1] == list(range(first, freeze_edge + 1))
            assert first + 5 not in swaps, (frozen, freeze_edge)
            assert swaps[0] == first - 12 + 5
            # the active bank after a later swap of the running group holds
            # that burst's copy of its own taps and the older active values of
            # the frozen group's taps
            old_active = banks[first - 1][1]
            later = [e for e in swaps if e > first + 5]
            if frozen == 0b1001:
                assert not later
                continue
            running = 0 if frozen == 0b1000 else 3
            own = set(ad.adapted_taps(cfg)) if running == 0 else set(ad.gain_taps(cfg))
            for swap in later:
                written, e = {}, swap - 1
                while seen[e]["bank"].write:
                    written[seen[e]["bank"].tap] = seen[e]["bank"].value
                    e -= 1
                active = banks[swap][1]
                assert own <= set(written), (frozen, freeze_edge, swap)
                for t in range(6):
                    want = written[t] if t in own else old_active[t]
                    assert active[t] == want, (frozen, freeze_edge, swap, t)


def test_low_density_and_invalid_words_hold():
    cfg = m.CONFIGS["NRX_CFG_LL_P8"]
    stim = Stimulus(cfg, 80, seed=10)
    stim.ctrl = [replace(RUN_ALL, step=(0, 0, 0, 0))] * (stim.edges + 1)
    stim.low = [n % 2 == 0 for n in range(len(stim.low))]
    stim.valid = [n % 4 != 1 for n in range(len(stim.valid))]
    seen, _ = compare(stim)
    writes = [e for e in seen if seen[e]["levels"] != ad.IDLE_LEVELS]
    assert writes and all((e - 10) % 4 == 3 for e in writes)


def test_saturation_of_each_accumulator():
    cfg = m.CONFIGS["NRX_CFG_LL_P8"]  # adapted taps 2 and 3

    def run(levels, target, decision, freeze=0, target_min=-256, target_max=255):
        stim = Stimulus(cfg, 60, seed=11)
        ctrl = replace(RUN_ALL, freeze=freeze, step=(0, 0, 0, 0), target_min=target_min,
                       target_max=target_max)
        stim.ctrl = [ctrl] * (stim.edges + 1)
        stim.tables = [m.level_tables(levels, target)] * (stim.edges + 1)
        stim.active = [np.array([500, 500, 505, 510])] * (stim.edges + 1)
        stim.preset = [1] * (stim.edges + 1)  # preset 0 would tie tap 2 and hold the target
        for n in range(len(stim.y)):
            stim.y[n][:] = 127
            stim.d[n][:] = decision
            stim.x[n][:] = -100
        return compare(stim)

    # reference L(3) + aL(3) = 127 - 10 below y: L(3) rises past 127, and e > 0 with x < 0
    # raises the taps past 511. With the gain group frozen L(3) saturates alone.
    seen, engine = run([120, 124, 125, 127], -10, 3, freeze=1 << ad.GROUP_GAIN)
    assert seen[60]["level"] == [120, 124, 125, 127] and engine.level_acc[3] == (1 << 22) - 1
    assert seen[60]["tap"] == [0, 0, 511, 511] and engine.tap_acc[3] == (1 << 24) - 1  # gain group never loaded
    # with it running the outer pair would lose its span, so neither moves, and
    # the main cursor saturates too
    seen, engine = run([120, 124, 125, 127], -10, 3)
    assert engine.level_acc[3] == 127 << 15 and engine.level_acc[0] == 120 << 15
    assert seen[60]["tap"][1:] == [511, 511, 511] and engine.tap_acc[1] == (1 << 24) - 1
    # reference L(0) + aL(0) = -128 + 250 below y with L(0) < 0: A falls past -256
    seen, engine = run([-128, -127, -126, -125], -250, 0)
    assert seen[60]["target"] == -256 and engine.target_acc == -(1 << 23)
    # and is held at its limits
    seen, engine = run([-128, -127, -126, -125], -250, 0, target_min=-32)
    assert seen[60]["target"] == -32 and engine.target_acc == -32 << 15
    seen, engine = run([1, 2, 3, 4], 105, 3, target_max=112)
    assert seen[60]["target"] == 112 and engine.target_acc == 112 << 15


def test_settle_window():
    cfg = m.CONFIGS["NRX_CFG_LL_P8"]
    stim = Stimulus(cfg, 120, seed=12)
    stim.ctrl = [ad.AdaptCtrl(freeze=0b1011, step=(8, 8, 15, 8), settle_window=2, settle_limit=1)] * 121
    seen, _ = compare(stim)
    updates = [e for e in seen if seen[e]["levels"] != ad.IDLE_LEVELS]
    # the fourth update closes the first window, settled shows it one edge later
    close = updates[3]
    assert seen[close]["settled"] == [0, 0, 0, 0]
    # steps of 2^-15 move an integer part by at most one within a window
    assert all(seen[e]["settled"] == [0, 0, 1, 0] for e in range(close + 1, 121))
    # whole-LSB steps with a limit of 0 leave some windows unsettled
    stim.ctrl = [ad.AdaptCtrl(freeze=0b1011, step=(8, 8, 0, 8), settle_window=2, settle_limit=0)] * 121
    seen, _ = compare(stim)
    states = {seen[e]["settled"][2] for e in range(close + 1, 121)}
    assert states == {0, 1} or states == {0}


def test_datapath_reset_drops_ownership_one_edge_later():
    cfg = m.CONFIGS["NRX_CFG_LL_P8"]
    stim = Stimulus(cfg, 60, seed=13)
    stim.ctrl = [RUN_ALL] * 61
    for e in range(31, 36):
        stim.dp[e] = 0  # the reset register falls after edge 30
    seen, engine = compare(stim)
    assert seen[30]["owns"] == [1, 1, 1, 1] and seen[31]["owns"] == [0, 0, 0, 0]
    assert seen[36]["owns"] == [1, 1, 1, 1]
    writes = [e for e in seen if seen[e]["levels"] != ad.IDLE_LEVELS or seen[e]["bank"].write]
    assert not [e for e in writes if 31 <= e <= 40]


# CLOSED LOOP IN THE LANE
class LaneRun:
    """A lane fed with PAM4 through an ISI channel, with words streamed while APB accesses run."""

    def __init__(self, name, pulse, amplitude, seed, noise=1.0):
        self.cfg = m.CONFIGS[name]
        self.lane = m.Lane(self.cfg)
        self.rng = np.random.default_rng(seed)
        self.pulse = np.asarray(pulse, dtype=float)
        self.amplitude = amplitude
        self.noise = noise
        self.symbols = []
        self.history = np.zeros(len(pulse) - 1)
        self.decided = []  # decisions of every valid tentative word
        self.samples = []  # ADC words from the first valid one
        self.edge_count = 0
        zeros = np.zeros(self.cfg.par, np.int64)
        self.lane.step(m.Inputs(0, 0, zeros))
        for _ in range(2):
            self.lane.step(m.Inputs(1, 0, zeros))
        # Software runs the groups with the sequencer disabled, so it freezes
        # them and sets ADAPT_MANUAL. The closed loops were designed without the
        # gear and with the one-window settle rule, and on a unity main cursor
        # where the reset bank of preset 0 has 128. The writes take the last ten
        # edges before the first word.
        writes = ((CTRL_ADDRESS, self.lane.fields.word("adapt.CTRL") | FREEZE_ALL),
                  (SEQ_CTRL_ADDRESS, ADAPT_MANUAL), (START_ADDRESS, START_PLAIN),
                  (0x320 + 4 * self.cfg.pre_taps, 256), (0x300, 1))
        for address, value in writes:
            for enable in (0, 1):
                self.lane.step(m.Inputs(1, 0, zeros, m.Apb(1, enable, 1, address, value, 0xF)))
        assert self.lane.fields.word("adapt.START") == START_PLAIN
        assert self.lane.fields.word("seq.CTRL") == ADAPT_MANUAL

    def word(self):
        par = self.cfg.par
        symbols = self.rng.integers(0, 4, par)
        self.symbols.append(symbols)
        line = np.concatenate([self.history, 2.0 * symbols - 3.0])
        samples = np.convolve(line, self.pulse)[len(self.history):len(self.history) + par]
        self.history = line[-(len(self.pulse) - 1):]
        noisy = samples * self.amplitude + self.rng.normal(0, self.noise, par)
        return np.clip(np.floor(noisy + 0.5), -128, 127).astype(np.int64)

    def step(self, apb=None):
        word = self.word()
        self.samples.append(word)
        out = self.lane.step(m.Inputs(1, 1, word, apb or m.Apb()))
        self.edge_count += 1
        dec = self.lane.dec_line[0]
        if dec.valid:
            self.decided.append(np.array(dec.data[0]))
        return out

    def access(self, addr, data=0, write=True):
        self.step(m.Apb(1, 0, int(write), addr, data, 0xF))
        apb = m.Apb(1, 1, int(write), addr, data, 0xF)
        seen = self.lane.outputs(apb)
        self.step(apb)
        return seen

    def run(self, words):
        for _ in range(words):
            self.step()

    def symbol_errors(self, last_words):
        """Errors of the tentative decisions in the last words, at the alignment with the fewest."""
        sent = np.concatenate(self.symbols)
        got = np.concatenate(self.decided[-last_words:])
        best = None
        for lag in range(0, 12 * self.cfg.par):
            end = sent.size - lag
            errors = int(np.count_nonzero(sent[end - got.size:end] != got))
            best = errors if best is None else min(best, errors)
        return best


def closed_loop(name, pulse, levels, target, freeze, phases, seed=21, gain_step=None):
    """Frozen for 200 words from the given values, then the groups not in freeze adapt.

    freeze holds the FFE, target and level bits, and the gain group runs only
    with a gain_step. phases: (words, step field) in turn. Returns the run and
    the symbol errors of the last 150 frozen words.
    """
    if gain_step is None:
        freeze |= 1 << ad.GROUP_GAIN
        gain_step = 0
    run = LaneRun(name, pulse, 20.0, seed)
    run.access(0x804, 0x1801)  # density floor 1, so words of a small P are never low density
    run.access(0x404, 8)       # bank bursts every 8 edges
    for index, value in enumerate(levels):
        run.access(0x500 + 4 * index, value & 0xFF)
    run.access(0x510, target & 0x1FF)
    run.run(200)
    frozen = run.symbol_errors(150)
    for words, step in phases:
        run.access(0x400, step << 8 | step << 12 | step << 16 | gain_step << 20 | freeze)
        run.run(words)
    return run, frozen


CHANNEL_LEVELS = [-60, -20, 20, 60]  # 20 LSB a unit symbol
MISREAD_LEVELS = [-96, -32, 32, 96]
RESET_BANK = {"NRX_CFG_LL_P8": [0, 256, 0, 0], "NRX_CFG_LR_P8": [0, 256, 0, 0, 0, 0]}


def residual_errors(name, frozen):
    """Errors allowed after adaptation on the channel 1, 0.45, 0.35.

    The long-reach size adapts four post-cursor taps and must decide every
    symbol. The low-latency size adapts two, which leave about 14 LSB of the
    third and fourth post-cursor products against a half spacing of 20 LSB, so
    it must cut the errors of the frozen lane by 20 times.
    """
    return 0 if m.CONFIGS[name].has_mlse else frozen // 20


def test_closed_loop_each_group_alone():
    # Each group starts where the lane misreads the channel, with the other two
    # groups frozen at the channel's values, and must bring the errors to 0.
    for name in ("NRX_CFG_LL_P8", "NRX_CFG_LR_P8"):
        pre = m.CONFIGS[name].pre_taps
        run, frozen = closed_loop(name, [1.0, 0.45], CHANNEL_LEVELS, 0, 0b101, [(1500, 0), (500, 4)])
        lane = run.lane
        assert frozen > 0 and run.symbol_errors(300) == 0, (name, frozen)
        assert abs(lane.fields.target - 58) <= 4, lane.fields.target  # 0.45 x 128
        assert list(lane.fields.level) == CHANNEL_LEVELS and list(lane.fields.active) == RESET_BANK[name]

        run, frozen = closed_loop(name, [1.0, 0.45], MISREAD_LEVELS, 58, 0b011, [(1500, 0), (500, 4)])
        lane = run.lane
        assert frozen > 0 and run.symbol_errors(300) == 0, (name, frozen)
        assert np.abs(np.array(lane.fields.level) - CHANNEL_LEVELS).max() <= 2, lane.fields.level
        assert lane.fields.target == 58 and list(lane.fields.active) == RESET_BANK[name]

        run, frozen = closed_loop(name, [1.0, 0.45, 0.35], CHANNEL_LEVELS, 58, 0b110, [(1500, 0), (500, 4)])
        lane = run.lane
        assert frozen > 0 and run.symbol_errors(300) <= residual_errors(name, frozen), (name, frozen)
        assert -110 <= lane.fields.active[pre + 2] <= -60, lane.fields.active  # about -0.35 x 256
        assert list(lane.fields.level) == CHANNEL_LEVELS and lane.fields.target == 58
        assert list(lane.fields.active[:pre + 1]) == RESET_BANK[name][:pre + 1]  # held taps


def test_closed_loop_all_groups():
    for name in ("NRX_CFG_LL_P8", "NRX_CFG_LR_P8"):
        run, frozen = closed_loop(name, [1.0, 0.45, 0.35], [-70, -25, 25, 70], 40, 0b000,
                                  [(1500, 0), (1000, 4)])
        lane = run.lane
        assert frozen > 0 and run.symbol_errors(300) <= residual_errors(name, frozen), (name, frozen)
        # the engine's accumulators are the values the lane uses
        assert list(lane.adapt.level) == list(lane.fields.level)
        assert lane.adapt.target == lane.fields.target
        levels = np.array(lane.fields.level)
        assert abs(levels[3] + levels[0]) <= 4 and abs(levels[2] + levels[1]) <= 4, levels


def test_closed_loop_gain_group():
    # The channel's unit symbol is 20 LSB at a main cursor of 256, so the
    # design spacing of 24 needs about 154. With the FFE and the target frozen
    # the gain group must scale the main cursor there while the outer levels
    # keep their span, and the lane must decide every symbol.
    for name in ("NRX_CFG_LL_P8", "NRX_CFG_LR_P8"):
        pre = m.CONFIGS[name].pre_taps
        run, _ = closed_loop(name, [1.0, 0.45], RESET_LEVELS, 58, 0b011, [(2000, 2), (1000, 4)],
                             gain_step=2)
        lane = run.lane
        levels = [int(v) for v in lane.fields.level]
        assert run.symbol_errors(300) == 0, name
        assert levels[3] - levels[0] == 72, levels
        assert abs(int(lane.fields.active[pre]) - 154) <= 8, lane.fields.active
        assert lane.fields.active[pre - 1] == 0  # preset 0 ties the first pre-cursor to 0
        # the bank takes the accumulators once a burst, and the main cursor
        # moves by less than one LSB between two bursts at this step
        assert all(abs(int(a) - int(b)) <= 1 for a, b in zip(lane.adapt.tap, lane.fields.active))


def test_apb_writes_refused_while_a_group_runs():
    run, _ = closed_loop("NRX_CFG_LL_P8", [1.0, 0.45], CHANNEL_LEVELS, 58, 0b000, [(100, 6)])
    lane = run.lane
    assert run.access(0x500, 5).pslverr == 1            # levels.LEVEL[0]
    assert run.access(0x510, 5).pslverr == 1            # levels.TARGET
    assert run.access(0x320 + 4 * 3, 7).pslverr == 1    # ffe.SHADOW[3]
    run.run(2)
    # the lane holds the engine's values, whatever was refused
    for _ in range(30):
        run.step()
        levels = lane.adapt.levels
        if not levels.level_write & 1:
            assert lane.fields.level[0] == lane.adapt.level[0]
        if not levels.target_write:
            assert lane.fields.target == lane.adapt.target
    # frozen again, the writes go through and the group owns nothing
    run.access(0x400, 0x0006660F)
    run.run(2)
    assert run.access(0x500, 5).pslverr == 0
    run.run(2)
    assert lane.fields.level[0] == 5


def test_unfreeze_steps_no_value():
    run, _ = closed_loop("NRX_CFG_LL_P8", [1.0, 0.45], CHANNEL_LEVELS, 58, 0b111, [(10, 6)])
    lane = run.lane
    # software moves a level, the target and an adapted tap far from the channel, then unfreezes
    run.access(0x504, (-20) & 0xFF)
    run.access(0x510, 60)
    run.access(0x320 + 4 * 3, 40)
    run.access(0x300, 1)
    run.run(4)
    writes = []
    run.access(0x400, 0x00066608)
    for _ in range(60):
        run.step()
        bank, levels = lane.adapt.bank, lane.adapt.levels
        if bank.write and bank.tap == 3:
            writes.append(("tap", bank.value, 40))
        if levels.level_write & 2:
            writes.append(("level", levels.level_value[1], -20))
        if levels.target_write:
            writes.append(("target", levels.target_value, 60))
    assert {kind for kind, _, _ in writes} == {"tap", "level", "target"}
    for kind, value, software in writes[:6]:
        assert abs(value - software) <= 1, (kind, value, software)


def residual_isi(pulse, taps, pre, a):
    """The channel through the taps, less the 1+aD target, from the main cursor on."""
    response = np.convolve(pulse, taps)[pre:]
    response[0] -= 1.0
    response[1] -= a
    return response


def test_lane_engine_follows_the_float_engine():
    # The fixed-point engine in the lane and the floating-point engine of the
    # accuracy model, on the same ADC words from the same start, with the same
    # step sizes, must settle to the same equalized channel and levels. The
    # target and the first post-cursor tap trade along one valley of the error,
    # so the channel left over after the 1+aD target is compared, not the taps.
    pulse = [1.0, 0.45, 0.35]
    for name in ("NRX_CFG_LR_P8", "NRX_CFG_LL_P8"):
        cfg = m.CONFIGS[name]
        run = LaneRun(name, pulse, 20.0, 21)
        run.access(0x804, 0x1801)
        run.access(0x404, 8)
        for index, value in enumerate([-70, -25, 25, 70]):
            run.access(0x500 + 4 * index, value & 0xFF)
        run.access(0x510, 40)
        run.run(20)
        first = len(run.samples)
        run.access(0x400, 1 << 8 | 1 << 12 | 2 << 16 | 8)  # steps of 1/2, 1/2 and 1/4 LSB, gain frozen
        run.run(6000)
        x = np.concatenate(run.samples[first:]).astype(float)
        start = float_model.Adapted(taps=np.eye(cfg.taps)[cfg.pre_taps],
                                    levels=np.array([-70.0, -25, 25, 70]), a=40 / 128)
        reference = float_model.adapt_sign_sign(x, start, cfg.pre_taps, cfg.par,
                                                (0.5 / 256, 0.5 / 128, 0.25), len(run.samples) - first)
        lane = run.lane
        taps = np.array(lane.fields.active) / 256.0
        got = residual_isi(pulse, taps, cfg.pre_taps, lane.fields.target / 128.0)
        want = residual_isi(pulse, reference.taps, cfg.pre_taps, reference.a)
        assert np.abs(got - want).max() < 0.05, (name, got, want)
        assert np.abs(np.array(lane.fields.level) - reference.levels).max() <= 3, (name, lane.fields.level)
        assert abs(got[1]) < 0.03, (name, got)  # the target takes the first post-cursor


# TARGET RANGE
def test_tables_over_the_whole_target_range():
    # A from -256 to 255 with every level from -128 to 127: aL(h) fits 10 bits
    # (-255 to 256) and every threshold and reference stays within 384
    levels = np.arange(-128, 128)
    for target in (-256, -255, -129, -1, 0, 1, 127, 128, 200, 255):
        a_levels = (target * levels + 64) >> 7
        assert a_levels.min() >= -255 and a_levels.max() <= 256
        for low, high in ((-128, 127), (-128, -128), (127, 127), (-5, 90)):
            table = m.level_tables([low, low, high, high], target)
            assert np.abs(table.reference).max() <= 384 and np.abs(table.spec_threshold).max() <= 384
    table = m.level_tables([-128, -1, 1, 127], -256)
    assert table.reference[0][3] == 127 + 256 and table.reference[3][0] == -128 - 254
    table = m.level_tables([-128, -1, 1, 127], 255)
    assert table.reference[0][0] == -128 - 255 and table.reference[3][3] == 127 + 253  # 253.5 rounds down


def test_mlse_over_the_whole_target_range():
    # The branch metric saturation alone bounds the window metrics, so the tree
    # form still equals the serial Viterbi with references up to 384 in size.
    rng = np.random.default_rng(30)
    for trial in range(120):
        sub_block = int(rng.choice([4, 8, 16]))
        target = int(rng.choice([-256, -255, -200, 160, 254, 255]))
        levels = np.sort(rng.integers(-128, 128, 4)) if trial % 3 else np.array([-128, -40, 40, 127])
        table = m.level_tables(levels, target)
        symbols = rng.integers(0, 4, 3 * sub_block + 1)
        y = levels[symbols[1:]] + (target * levels[symbols[:-1]] + 64 >> 7)
        y = np.clip(y + np.round(rng.normal(0, 30, y.size)).astype(int), -128, 127)
        metric = m.branch_metrics(y, table.reference)
        trees = [m.segment_trees(metric[i * sub_block:(i + 1) * sub_block], sub_block) for i in range(3)]
        decisions, margins = m.mlse_word(*trees, sub_block)  # asserts the metric range itself
        serial, _ = mlse_serial.viterbi_window(metric, sub_block)
        assert list(decisions) == list(serial), (trial, target)
        assert list(margins) == mlse_serial.window_margins(metric, sub_block, serial)
        assert margins.max() < 1 << m.METRIC_W


if __name__ == "__main__":
    failed = 0
    for name, func in sorted(globals().items()):
        if name.startswith("test_") and callable(func):
            try:
                func()
                print(f"ok   {name}")
            except Exception as error:  # report every failure, then exit non-zero
                failed += 1
                print(f"FAIL {name}: {error!r}")
    sys.exit(1 if failed else 0)
