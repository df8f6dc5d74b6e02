import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import nrx_model as m  # noqa: E402

LEVELS = [-96, -32, 32, 96]
RANGES = {"offset": (-(1 << 23), (1 << 23) - 1), "gain": (0, (1 << 26) - 1),
          "skew": (-(1 << 21), (1 << 21) - 1)}
FREEZE_BIT = {"offset": 0, "gain": 1, "skew": 2}
STEP_SHIFT = {"offset": 8, "gain": 12, "skew": 16}


# SERIAL REFERENCE
def corrected(raw, offsets, gains, sub_adcs):
    out = []
    for k, sample in enumerate(raw):
        j = k % sub_adcs
        value = ((4 * int(sample) - offsets[j]) * gains[j] + 1024) // 2048
        out.append(max(-128, min(127, value)))
    return out


def word_directions(x, last, sub_adcs):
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

    # sub-ADC 0 is the reference and never moves
    return {"offset": [0] + [sign(sub_adcs * v - sum(level)) for v in level[1:]],
            "gain": [0] + [sign(sum(size) - sub_adcs * v) for v in size[1:]],
            "skew": [0] + [sign(v) for v in skew[1:]]}


def reference_run(cfg, raws, valids, ctrl_before):
    """Values after every step. ctrl_before[t] is adc_if.CTRL as held before step t.

    The ADC word of step t is corrected at step t+1 and updates at step t+5.
    """
    sub = cfg.sub_adcs
    values = {"offset": [0] * sub, "gain": [512] * sub, "skew": [0] * sub}
    accumulators = {name: [0] * sub for name in values}
    running = {name: False for name in values}
    directions = {}
    last_x = None
    history = []
    for t in range(len(raws)):
        # correction of the word registered one step earlier, with the values before this edge
        if t >= 1 and valids[t - 1]:
            x = corrected(raws[t - 1], values["offset"], values["gain"], sub)
            directions[t - 1] = word_directions(x, last_x, sub)
            last_x = x[-1]
        else:
            last_x = None

        # loop update of the word registered five steps earlier
        ctrl = ctrl_before[t]
        for name in values:
            frozen = ctrl >> FREEZE_BIT[name] & 1
            if frozen:
                running[name] = False
                continue
            if not running[name]:
                accumulators[name] = [v << 16 for v in values[name]]
                running[name] = True
                continue
            if t - 5 in directions:
                step = 1 << (ctrl >> STEP_SHIFT[name] & 0xF)
                low, high = RANGES[name]
                for j in range(sub):
                    total = accumulators[name][j] + directions[t - 5][name][j] * step
                    accumulators[name][j] = max(low, min(high, total))
                    values[name][j] = accumulators[name][j] >> 16
        history.append({name: list(v) for name, v in values.items()})
    return history


def raw_words(cfg, count, seed):
    rng = np.random.default_rng(seed)
    sub = cfg.sub_adcs
    offset_error = rng.integers(-6, 7, sub)
    gain_error = rng.uniform(0.8, 1.2, sub)
    words = []
    for _ in range(count):
        symbols = rng.integers(0, 4, cfg.par)
        line = np.array(LEVELS)[symbols] * 0.9 + rng.normal(0, 4, cfg.par)
        index = np.arange(cfg.par) % sub
        words.append(np.clip(np.round(line * gain_error[index] + offset_error[index]), -128, 127).astype(np.int64))
    return words


def run_case(name, writes, count, seed, invalid=()):
    """writes: {step: CTRL value}, the write completing at that step."""
    cfg = m.CONFIGS[name]
    lane = m.Lane(cfg)
    lane.step(m.Inputs(0, 0, np.zeros(cfg.par, np.int64)))
    for _ in range(4):
        lane.step(m.Inputs(1, 0, np.zeros(cfg.par, np.int64)))
    raws = raw_words(cfg, count, seed)
    valids = [int(t not in invalid) for t in range(count)]
    ctrl = 0x000AAA07
    ctrl_before = []
    seen = []
    for t in range(count):
        apb = m.Apb()
        if t in writes:
            apb = m.Apb(1, 1, 1, 0x100, writes[t], 0xF)
        elif t + 1 in writes:
            apb = m.Apb(1, 0, 1, 0x100, writes[t + 1], 0xF)
        ctrl_before.append(ctrl)
        lane.step(m.Inputs(1, valids[t], raws[t], apb))
        if t in writes:
            ctrl = writes[t] & 0x000FFF07
        seen.append({"offset": list(lane.fields.offset), "gain": list(lane.fields.gain),
                     "skew": list(lane.adc.skew)})
    want = reference_run(cfg, raws, valids, ctrl_before)
    for t in range(count):
        assert seen[t] == want[t], (name, t)
    return seen, lane


# TESTS
def test_loops_against_serial_reference():
    moves = 0
    all_running = 0x000FEF00
    cases = [
        ("NRX_CFG_LL_P8", {3: all_running, 40: all_running | 2, 52: all_running, 70: 0x000FEF05}, 90, 1),
        ("NRX_CFG_LR_P8", {2: 0x000CDE00}, 60, 2),
        ("NRX_CFG_LL_P4", {6: 0x000FFF00, 30: 0x000FFF07, 31: 0x000FFF00}, 60, 3),
        ("NRX_CFG_LR", {2: all_running, 30: all_running | 4}, 45, 4),
    ]
    for name, writes, count, seed in cases:
        seen, _ = run_case(name, writes, count, seed, invalid=(10, 11, 25))
        for loop in ("offset", "gain", "skew"):
            moves += sum(a[loop] != b[loop] for a, b in zip(seen, seen[1:]))
    assert moves > 100


def test_values_move_by_at_most_one():
    seen, _ = run_case("NRX_CFG_LL_P8", {2: 0x000FFF00}, 80, 5)
    for a, b in zip(seen, seen[1:]):
        for loop in ("offset", "gain", "skew"):
            assert max(abs(x - y) for x, y in zip(a[loop], b[loop])) <= 1


def test_offset_loop_removes_a_known_offset():
    cfg = m.CONFIGS["NRX_CFG_LL_P8"]
    lane = m.Lane(cfg)
    lane.step(m.Inputs(0, 0, np.zeros(8)))
    for _ in range(4):
        lane.step(m.Inputs(1, 0, np.zeros(8)))
    word = np.array([35, 32, 32, 32] * 2)
    writes = {0: m.Apb(1, 0, 1, 0x100, 0x000FFF06, 0xF), 1: m.Apb(1, 1, 1, 0x100, 0x000FFF06, 0xF)}
    for t in range(200):
        lane.step(m.Inputs(1, 1, word, writes.get(t, m.Apb())))
    # quarter-LSB offsets: sub-ADC 0 reads 3 LSB above the others
    spread = lane.fields.offset[0] - np.mean(lane.fields.offset[1:])
    assert 9 <= spread <= 15, lane.fields.offset
    assert lane.fields.offset[0] == 0
    x = m.correct(word, lane.fields.offset, lane.fields.gain, 4)
    assert x.max() - x.min() <= 1


def test_datapath_reset_stops_and_reloads():
    cfg = m.CONFIGS["NRX_CFG_LL_P8"]
    lane = m.Lane(cfg)
    lane.step(m.Inputs(0, 0, np.zeros(8)))
    for _ in range(4):
        lane.step(m.Inputs(1, 0, np.zeros(8)))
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
    # the first edge after release reloads, so nothing has moved yet
    assert lane.fields.offset[0] == 5 and all(lane.adc.run.values())
    assert all(lane.adc.accumulator["offset"] == lane.fields.offset << 16)


def test_skew_and_corr_reads():
    seen, lane = run_case("NRX_CFG_LR_P8", {2: 0x000FFF00}, 40, 8)
    codes = [int(c) & 0x3F for c in lane.adc.skew]
    value, error = lane.registers.read(0x140)
    assert not error and value == codes[0] | codes[1] << 8 | codes[2] << 16 | codes[3] << 24
    assert lane.registers.read(0x144) == (0, 1)  # one SKEW register for four sub-ADCs
    for j in range(4):
        value, error = lane.registers.read(0x180 + 4 * j)
        assert value == (int(lane.fields.offset[j]) & 0xFF) | int(lane.fields.gain[j]) << 16
    assert lane.registers.read(0x190)[1] == 1
    out = lane.outputs()
    assert list(out.skew_code) == codes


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
