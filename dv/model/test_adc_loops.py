import sys
from pathlib import Path
from types import SimpleNamespace

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import adc_model as adc  # noqa: E402
import nrx_model as m  # noqa: E402

LEVELS = [-96, -32, 32, 96]
RANGES = {"offset": (-(1 << 23), (1 << 23) - 1), "gain": (0, (1 << 26) - 1),
          "skew": (-(1 << 21), (1 << 21) - 1)}
FREEZE_BIT = {"offset": 0, "gain": 1, "skew": 2}
STEP_SHIFT = {"offset": 8, "gain": 12, "skew": 16}
ALL_RUNNING = 0x000FEF00


# SERIAL REFERENCE
def corrected(raw, offsets, gains, sub_adcs):
    out = []
    for k, sample in enumerate(raw):
        j = k % sub_adcs
        value = ((4 * int(sample) - offsets[j]) * gains[j] + 1024) // 2048
        out.append(max(-128, min(127, value)))
    return out


def word_requests(x, last, sub_adcs):
    level = [0] * sub_adcs
    size = [0] * sub_adcs
    skew = [0] * sub_adcs
    for k, sample in enumerate(x):
        j = k % sub_adcs
        level[j] += sample
        size[j] += abs(sample)
        earlier = x[k - 1] if k else last
        if earlier is not None:
            skew[(k - 1) % sub_adcs] += earlier * sample
            skew[j] -= earlier * sample

    def sign(value):
        return (value > 0) - (value < 0)

    # sub-ADC 0 is the reference of the gain and skew loops
    return {"offset": [sign(v) for v in level],
            "gain": [0] + [sign(size[0] - v) for v in size[1:]],
            "skew": [0] + [sign(v) for v in skew[1:]]}


def reference_run(cfg, raws, valids, ctrl_before, hold_before):
    """Values after every edge t. Each *_before[t] is the field as held before edge t.

    The ADC word of edge t is corrected at t+1 with the values held before t,
    its requests are formed at t+3 and applied at t+4.
    """
    sub = cfg.sub_adcs
    values = {"offset": [0] * sub, "gain": [512] * sub, "skew": [0] * sub}
    fractions = {name: [0] * sub for name in values}
    running = {name: False for name in values}
    after = {-1: {name: list(v) for name, v in values.items()}}
    history = []
    for t in range(len(raws)):
        # requests of the word registered at edge t-4
        source = t - 4
        requests = None
        if source >= 0 and valids[source]:
            used = after[source - 1]
            x = corrected(raws[source], used["offset"], used["gain"], sub)
            last = None
            if source >= 1 and valids[source - 1]:
                earlier = after[source - 2] if source >= 2 else after[-1]
                last = corrected(raws[source - 1], earlier["offset"], earlier["gain"], sub)[-1]
            requests = word_requests(x, last, sub)

        ctrl = ctrl_before[t]
        for name in values:
            frozen = ctrl >> FREEZE_BIT[name] & 1
            if frozen:
                running[name] = False
                continue
            if not running[name]:
                fractions[name] = [0] * sub
                running[name] = True
                continue
            if requests is None or hold_before[t]:
                continue
            step = 1 << (ctrl >> STEP_SHIFT[name] & 0xF)
            low, high = RANGES[name]
            for j in range(sub):
                total = (values[name][j] << 16) + fractions[name][j] + requests[name][j] * step
                total = max(low, min(high, total))
                values[name][j] = total >> 16
                fractions[name][j] = total & 0xFFFF
        after[t] = {name: list(v) for name, v in values.items()}
        history.append(after[t])
    return history


# BENCH
class LoopBench:
    """The ADC input register, the correction and the loops, edge by edge as the lane runs them."""

    def __init__(self, cfg, ctrl=0x000AAA07):
        self.cfg = cfg
        self.fields = SimpleNamespace(offset=np.zeros(cfg.sub_adcs, np.int64),
                                      gain=np.full(cfg.sub_adcs, 512, np.int64), adc_ctrl=ctrl)
        self.loops = adc.AdcLoops(cfg)
        self.adc_word = m.INVALID
        self.x_line = [m.INVALID, m.INVALID]

    def edge(self, raw, valid, ctrl_after, hold=0):
        source = self.adc_word
        x_new = m.INVALID
        if source.valid:
            x_new = m.Word(True, m.correct(source.data, *self.loops.corrections, self.cfg.sub_adcs))
        self.loops.edge(self.x_line[0], self.x_line[1], self.fields, hold=hold)
        self.adc_word = m.Word(bool(valid), np.asarray(raw, np.int64))
        self.x_line = [x_new, self.x_line[0]]
        self.fields.adc_ctrl = ctrl_after
        return {"offset": list(self.fields.offset), "gain": list(self.fields.gain),
                "skew": list(self.loops.skew)}


def raw_words(cfg, count, seed, scale=0.9):
    rng = np.random.default_rng(seed)
    sub = cfg.sub_adcs
    offset_error = rng.integers(-6, 7, sub)
    gain_error = rng.uniform(0.8, 1.2, sub)
    words = []
    for _ in range(count):
        symbols = rng.integers(0, 4, cfg.par)
        line = np.array(LEVELS)[symbols] * scale + rng.normal(0, 4, cfg.par)
        index = np.arange(cfg.par) % sub
        words.append(np.clip(np.round(line * gain_error[index] + offset_error[index]), -128, 127).astype(np.int64))
    return words


def run_case(name, writes, count, seed, invalid=(), holds=()):
    """writes: {edge: CTRL value}, the value held after that edge."""
    cfg = m.CONFIGS[name]
    bench = LoopBench(cfg)
    raws = raw_words(cfg, count, seed)
    valids = [int(t not in invalid) for t in range(count)]
    ctrl = 0x000AAA07
    ctrl_before, hold_before = [], []
    seen = []
    for t in range(count):
        ctrl_before.append(ctrl)
        hold_before.append(int(t in holds))
        ctrl = writes.get(t, ctrl)
        seen.append(bench.edge(raws[t], valids[t], ctrl, hold_before[t]))
    want = reference_run(cfg, raws, valids, ctrl_before, hold_before)
    for t in range(count):
        assert seen[t] == want[t], (name, t, seen[t], want[t])
    return seen, bench


def lane_after_reset(name):
    cfg = m.CONFIGS[name]
    lane = m.Lane(cfg)
    lane.step(m.Inputs(0, 0, np.zeros(cfg.par, np.int64)))
    for _ in range(4):
        lane.step(m.Inputs(1, 0, np.zeros(cfg.par, np.int64)))
    return cfg, lane


# TESTS
def test_loops_against_serial_reference():
    moves = 0
    cases = [
        ("NRX_CFG_LL_P8", {3: ALL_RUNNING, 40: ALL_RUNNING | 2, 52: ALL_RUNNING, 70: 0x000FEF05}, 90, 1, ()),
        ("NRX_CFG_LR_P8", {2: 0x000CDE00}, 60, 2, (30, 31, 45)),
        ("NRX_CFG_LL_P4", {6: 0x000FFF00, 30: 0x000FFF07, 31: 0x000FFF00}, 60, 3, (7, 8, 9)),
        ("NRX_CFG_LR", {2: ALL_RUNNING, 30: ALL_RUNNING | 4}, 45, 4, (12,)),
    ]
    for name, writes, count, seed, holds in cases:
        seen, _ = run_case(name, writes, count, seed, invalid=(10, 11, 25), holds=holds)
        for loop in ("offset", "gain", "skew"):
            moves += sum(a[loop] != b[loop] for a, b in zip(seen, seen[1:]))
    assert moves > 100


def test_requests_of_a_hand_word():
    # P = 8, S = 4, Q = 2: sub-ADC j holds slots j and j+4
    x = np.array([10, -3, 0, 70, -10, -5, 2, 60])
    before = m.Word(True, np.array([0, 0, 0, 4]))
    requests = adc.adc_directions(x, before, 4)
    # V = 0, -8, 2, 130; M = 20, 8, 2, 130 against M(0) = 20
    assert requests[0].tolist() == [0, -1, 1, 1]
    assert requests[1].tolist() == [0, 1, 1, -1]
    # pairs (k-1, k): c = 40, -30, 0, 0, -700, 50, -10, 120 for k = 0..7
    # E(j) = pairs starting at j minus pairs ending at j:
    # E(0) = -30 - 0 (reference, 0); E(1) = 0 - (-30 + 50) ... computed below
    c = [4 * 10, 10 * -3, -3 * 0, 0 * 70, 70 * -10, -10 * -5, -5 * 2, 2 * 60]
    first = {j: sum(c[k] for k in range(8) if (k - 1) % 4 == j) for j in range(4)}
    second = {j: sum(c[k] for k in range(8) if k % 4 == j) for j in range(4)}
    assert requests[2].tolist() == [0] + [int(np.sign(first[j] - second[j])) for j in (1, 2, 3)]
    assert requests[2].tolist() == [0, -1, 1, -1]
    # with the earlier word invalid, c(0) is 0 and sub-ADC 3 loses its term
    invalid = adc.adc_directions(x, m.INVALID, 4)
    assert invalid[2][3] == np.sign(first[3] - 40 - second[3])


def test_values_move_by_at_most_one():
    seen, _ = run_case("NRX_CFG_LL_P8", {2: 0x000FFF00}, 80, 5)
    for a, b in zip(seen, seen[1:]):
        for loop in ("offset", "gain", "skew"):
            assert max(abs(x - y) for x, y in zip(a[loop], b[loop])) <= 1


def test_saturation_leaves_the_fraction_at_the_end():
    cfg = m.CONFIGS["NRX_CFG_LL_P8"]
    bench = LoopBench(cfg, ctrl=0x000FFF00)
    bench.fields.offset[:] = [127, -128, 0, 0]
    bench.fields.gain[:] = [512, 1023, 512, 512]
    # sub-ADC 0 reads above zero, sub-ADC 1 below zero and below sub-ADC 0's magnitude
    word = np.array([120, -40, 0, 0] * 2)
    for _ in range(12):
        bench.edge(word, 1, 0x000FFF00)
    loops = bench.loops
    assert bench.fields.offset[0] == 127 and loops.fraction["offset"][0] == 0xFFFF
    assert bench.fields.gain[1] == 1023 and loops.fraction["gain"][1] == 0xFFFF
    assert bench.fields.offset[1] == -128 and loops.fraction["offset"][1] == 0
    assert bench.fields.gain[0] == 512 and loops.fraction["gain"][0] == 0


def test_offset_and_gain_reach_their_references():
    cfg = m.CONFIGS["NRX_CFG_LL_P8"]
    bench = LoopBench(cfg)
    rng = np.random.default_rng(9)
    offset_error = np.array([3, -2, 0, 5] * 2)
    gain_error = np.array([1.0, 1.1, 0.9, 1.0] * 2)
    for t in range(3000):
        symbols = rng.choice([-64, 64], cfg.par)
        raw = np.round(symbols * gain_error + offset_error + rng.uniform(-1, 1, cfg.par))
        bench.edge(raw.astype(np.int64), 1, 0x000DDD04 if t >= 2 else 0x000AAA07)
    offset, gain = bench.fields.offset, bench.fields.gain
    # offsets in quarter LSB remove the error of each sub-ADC, gains bring the
    # magnitude to that of sub-ADC 0, whose gain stays at 512
    assert np.all(np.abs(offset - 4 * offset_error[:4] * 512 / gain) <= 8), offset
    assert gain[0] == 512 and np.all(np.abs(gain * gain_error[:4] - 512) <= 16), gain


def test_one_sub_adc_far_off_moves_no_other():
    cfg = m.CONFIGS["NRX_CFG_LL_P8"]
    bench = LoopBench(cfg)
    rng = np.random.default_rng(10)
    offset_error = np.array([0, 40, 0, 0] * 2)
    gain_error = np.array([1.0, 0.45, 1.0, 1.0] * 2)
    for t in range(1400):
        signs = np.concatenate([rng.permutation([1, -1]) for _ in range(cfg.sub_adcs)])
        symbols = 64 * signs.reshape(cfg.sub_adcs, 2).T.reshape(-1)
        raw = np.round(symbols * gain_error + offset_error + rng.uniform(-1, 1, cfg.par))
        after = bench.edge(raw.astype(np.int64), 1, 0x0000FF04)
        others = [0, 2, 3]
        assert all(abs(after["offset"][j]) <= 8 for j in others), (t, after)
        assert all(abs(after["gain"][j] - 512) <= 16 for j in others), (t, after)
    assert bench.fields.offset[1] == 127 and bench.fields.gain[1] == 1023


def test_hold_skips_only_its_edge():
    seen, _ = run_case("NRX_CFG_LL_P8", {2: ALL_RUNNING}, 40, 6, holds=range(10, 40))
    assert seen[9] == seen[-1]
    seen, _ = run_case("NRX_CFG_LL_P8", {2: ALL_RUNNING}, 40, 6, holds=range(10, 40, 2))
    assert seen[9] != seen[-1]


def test_datapath_reset_stops_and_clears_fractions():
    cfg, lane = lane_after_reset("NRX_CFG_LL_P8")
    raws = raw_words(cfg, 80, 7)

    def write(addr, data, word):
        lane.step(m.Inputs(1, 1, word, m.Apb(1, 0, 1, addr, data, 0xF)))
        lane.step(m.Inputs(1, 1, word, m.Apb(1, 1, 1, addr, data, 0xF)))

    write(0x100, 0x000FFF00, raws[0])
    for word in raws[:30]:
        lane.step(m.Inputs(1, 1, word))
    write(0x010, 1, raws[0])
    lane.step(m.Inputs(1, 1, raws[0]))  # the reset register follows the field one edge later
    held = (lane.fields.offset.copy(), lane.fields.gain.copy(), lane.adc.skew.copy())
    assert not any(lane.adc.run.values())
    for word in raws[30:40]:
        lane.step(m.Inputs(1, 1, word))
    assert np.array_equal(held[0], lane.fields.offset) and np.array_equal(held[2], lane.adc.skew)
    # a write is accepted during the reset and kept
    write(0x180, 0x02000005, raws[0])
    lane.step(m.Inputs(1, 1, raws[0]))
    assert lane.fields.offset[0] == 5
    write(0x010, 0, raws[0])
    lane.step(m.Inputs(1, 1, raws[40]))
    assert not any(lane.adc.run.values())
    lane.step(m.Inputs(1, 1, raws[41]))
    # the first edge after release clears the fractions, so nothing has moved yet
    assert lane.fields.offset[0] == 5 and all(lane.adc.run.values())
    assert all(np.all(fraction == 0) for fraction in lane.adc.fraction.values())


def test_skew_and_corr_reads():
    cfg, lane = lane_after_reset("NRX_CFG_LR_P8")
    raws = raw_words(cfg, 40, 8)
    lane.step(m.Inputs(1, 0, raws[0], m.Apb(1, 0, 1, 0x100, 0x000FFF00, 0xF)))
    lane.step(m.Inputs(1, 0, raws[0], m.Apb(1, 1, 1, 0x100, 0x000FFF00, 0xF)))
    for word in raws:
        lane.step(m.Inputs(1, 1, word))
    codes = [int(c) & 0x3F for c in lane.adc.skew]
    assert any(codes)
    value, error = lane.registers.read(0x140)
    assert not error and value == codes[0] | codes[1] << 8 | codes[2] << 16 | codes[3] << 24
    assert lane.registers.read(0x144) == (0, 1)  # one SKEW register for four sub-ADCs
    for j in range(4):
        value, error = lane.registers.read(0x180 + 4 * j)
        assert value == (int(lane.fields.offset[j]) & 0xFF) | int(lane.fields.gain[j]) << 16
    assert lane.registers.read(0x190)[1] == 1
    out = lane.outputs()
    assert list(out.skew_code) == codes


def test_reference_sub_adc_sets_the_common_gain():
    # Sub-ADC 0 reads 10% low: the others follow it down and its own gain never moves
    cfg = m.CONFIGS["NRX_CFG_LL_P8"]
    bench = LoopBench(cfg)
    rng = np.random.default_rng(11)
    gain_error = np.array([0.9, 1.0, 1.0, 1.0] * 2)
    for t in range(3000):
        symbols = rng.choice([-64, -32, 32, 64], cfg.par)
        raw = np.round(symbols * gain_error + rng.uniform(-1, 1, cfg.par))
        after = bench.edge(raw.astype(np.int64), 1, 0x0000DD05 if t >= 2 else 0x000AAA07)
        assert after["gain"][0] == 512, (t, after)
    assert np.all(np.abs(bench.fields.gain[1:] - 0.9 * 512) <= 8), bench.fields.gain


def test_lane_gain_loop_ignores_the_gain_loop_target():
    # A write of agc.GAIN.TARGET leaves the sub-ADC gain loop alone, which the
    # serial reference, having no target, checks edge by edge.
    cfg, lane = lane_after_reset("NRX_CFG_LL_P8")
    raws = raw_words(cfg, 120, 15)
    ctrl = 0x000FFF04  # offset and gain loops run with steps of 15, skew frozen
    ctrl_before, hold_before = [], []
    state = {"ctrl": 0x000AAA07}
    changes = {0: ("ctrl", 0x100, ctrl), 30: ("target", 0x204, 0x00001040 | 40),
               70: ("target", 0x204, 0x00001040 | 100)}
    bench_values = []
    for t_, raw in enumerate(raws):
        ctrl_before.append(state["ctrl"])
        hold_before.append(0)
        apb = m.Apb()
        if t_ in changes:
            name, addr, data = changes[t_]
            apb = m.Apb(1, 1, 1, addr, data, 0xF)
        elif t_ + 1 in changes:
            name, addr, data = changes[t_ + 1]
            apb = m.Apb(1, 0, 1, addr, data, 0xF)
        lane.step(m.Inputs(1, 1, raw, apb))
        if t_ in changes and changes[t_][0] == "ctrl":
            state["ctrl"] = changes[t_][2]
        bench_values.append({"offset": list(lane.fields.offset), "gain": list(lane.fields.gain),
                             "skew": list(lane.adc.skew)})
    want = reference_run(cfg, raws, [1] * len(raws), ctrl_before, hold_before)
    for t_ in range(len(raws)):
        assert bench_values[t_] == want[t_], (t_, bench_values[t_], want[t_])
    assert lane.registers.read(0x204)[0] & 0xFF == 100
    assert bench_values[-1]["gain"] != bench_values[60]["gain"]
    assert all(values["gain"][0] == 512 for values in bench_values)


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
