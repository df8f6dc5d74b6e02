import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import adapt_model as ad  # noqa: E402
import channel  # noqa: E402
import float_model  # noqa: E402
import nrx_model as m  # noqa: E402

# Settle fields of the engine's converge lines: windows of 256 updates, at
# most 16 large errors, four good windows in a row
CTRL = ad.AdaptCtrl(settle_window=8, settle_limit=2, settle_count=4, settle_errors=4)
PLAIN = ad.AdaptCtrl(settle_window=8, settle_limit=2, settle_count=4, settle_errors=0)
WINDOWS = 40
STRIDE = 3  # samples between two updates, as the slot moves through the words
CFG = m.CONFIGS["NRX_CFG_LR"]


# EYES
class Eye:
    """Equalized samples, the lane's decisions on them and the table in use."""

    def __init__(self, y, symbols, levels, target, seed=0):
        self.y = np.asarray(y, dtype=np.int64)
        self.symbols = np.asarray(symbols, dtype=np.int64)
        self.table = m.level_tables(levels, target)
        self.decisions, _ = m.dfe_serial(self.y, self.table.spec_threshold, 0, seed)

    @property
    def ser(self):
        return float(np.mean(self.decisions != self.symbols))


def line_params(loss_db):
    params = {
        "format_version": channel.FORMAT_VERSION, "baud": channel.BAUD,
        "points_per_ui": channel.POINTS_PER_UI, "scale_counts_per_lsb": channel.SCALE,
        "par": CFG.par, "words": 1, "block_words": 64, "source": "random", "precode": False,
        "seeds": dict(channel.SEEDS), "amplitude_lsb": 32.0 if loss_db == 0 else 12.0,
        "loss_db": float(loss_db), "skin_fraction": 0.4, "bw_ghz": None if loss_db == 0 else 45.0,
        "bw_order": 2, "reflections": [], "snr_db": 30.0, "sj_ui_pp": 0.0, "sj_freq_hz": 0.0,
        "ppm": 0.0,
    }
    return channel.finish_params(params)


def designed_eye(loss_db, count, rng):
    """A good eye: the line through the designed FFE in the lane's widths."""
    params = line_params(loss_db)
    pulse, cursor = channel.pulse_response(params)
    pre = CFG.pre_taps + 2
    samples = np.array(channel.cursor_taps(pulse, cursor, pre=pre, post=CFG.taps + 8))
    scale = params["amplitude_lsb"]
    sigma = max(channel.noise_sigma(params), 0.5)
    design = float_model.design_taps(samples, pre, CFG.taps, CFG.pre_taps, scale, sigma,
                                     fixed_point=True)
    symbols = rng.integers(0, 4, count + samples.size)
    line = np.convolve((2 * symbols - 3) * scale, samples)
    x = line[pre:pre + count] + rng.normal(0.0, sigma, count)
    x = np.clip(np.floor(x + 0.5), -128, 127)
    y = float_model.ffe(x, design.taps_q / 256.0, CFG.pre_taps)
    y = np.clip(np.floor(y + 0.5), -128, 127)
    return Eye(y, symbols[:count], design.levels_q, design.target_q)


def alternating_eye(count, rng):
    """The 30 dB start from a target of 128 in the engine's unit testbench:
    a = 128/128 on the levels -114, -37, 37 and 112 with the equalized samples
    near 0 (7.16 LSB rms). The decisions follow the inner levels in turn, whose
    references are all 0, and three in four are wrong."""
    symbols = rng.integers(0, 4, count)
    y = np.clip(np.floor(rng.normal(0.0, 7.16, count) + 0.5), -128, 127)
    return Eye(y, symbols, [-114, -37, 37, 112], 128, seed=1)


def other_sequence_eye(count, rng):
    """A 1+D line at a = 1 whose decisions keep to the other sequence
    d(k) = s(k) + (-1)^k delta, which fits every sample until it leaves the
    alphabet. The samples fit the wrong sequence as well as the right one."""
    levels = np.array([-60, -20, 20, 60])
    symbols = rng.integers(0, 4, count)
    previous = np.concatenate([[0], symbols[:-1]])
    y = levels[symbols] + levels[previous] + rng.normal(0.0, 3.0, count)
    y = np.clip(np.floor(y + 0.5), -128, 127)
    eye = Eye(y, symbols, levels, 128)
    delta = 1
    decisions = np.zeros(count, dtype=np.int64)
    for k, symbol in enumerate(symbols):
        turn = 1 if k % 2 == 0 else -1
        if not 0 <= symbol + turn * delta <= 3:
            delta = min((v for v in (-3, -2, -1, 1, 2, 3) if 0 <= symbol + turn * v <= 3),
                        key=lambda v: abs(v - delta))
        decisions[k] = symbol + turn * delta
    eye.decisions = decisions
    return eye


def collapsed_eye(count, rng):
    """Levels collapsed onto a narrow spread while the samples keep their
    amplitude: every decision is an outer one."""
    symbols = rng.integers(0, 4, count)
    y = (2 * symbols - 3) * 30 + rng.normal(0.0, 3.0, count)
    y = np.clip(np.floor(y + 0.5), -128, 127)
    return Eye(y, symbols, [-6, -2, 2, 6], 0)


def inner_collapsed_eye(count, rng):
    """The inner levels collapsed onto 0 with the outer ones kept, as a
    decision-directed start on a closed eye leaves them."""
    symbols = rng.integers(0, 4, count)
    y = (2 * symbols - 3) * 30 + rng.normal(0.0, 3.0, count)
    y = np.clip(np.floor(y + 0.5), -128, 127)
    return Eye(y, symbols, [-90, -1, 1, 90], 0)


# SETTLE RULE
def windows_of(eye):
    """The large-error counts, the decisions on each level and the
    polarity-change counts of each window of 2^8 updates, one update every
    STRIDE samples, as the engine counts them."""
    size = 1 << CTRL.settle_window
    index = np.arange(1, WINDOWS * size * STRIDE, STRIDE)
    assert index[-1] < eye.y.size
    d1 = eye.decisions[index]
    d0 = eye.decisions[index - 1]
    error = eye.y[index] - eye.table.reference[d0, d1]
    level = [int(v) for v in eye.table.level]
    large = 4 * np.abs(error) > level[2] - level[1]
    marks = np.array([ad.decision_marks(int(a), int(b)) for a, b in zip(d1, d0)])
    shape = (WINDOWS, size)
    decisions = np.stack([(d1 == m_).reshape(shape).sum(axis=1) for m_ in range(4)], axis=1)
    return (large.reshape(shape).sum(axis=1), decisions, marks[:, 1].reshape(shape).sum(axis=1))


def settle_run(eye, ctrl):
    """Good windows and the settled flag of each window, with the values still."""
    good = [ad.window_good(True, ctrl, int(large), [int(n) for n in decisions], int(flips),
                           eye.table.level, eye.table.target, scaled=False)
            for large, decisions, flips in zip(*windows_of(eye))]
    streak = 0
    settled = []
    for flag in good:
        streak = min(streak + 1, ad.STREAK_MAX) if flag else 0
        settled.append(flag and streak >= max(ctrl.settle_count, 1))
    return np.array(good), np.array(settled)


def previous_rule(window_large, levels):
    """The settle test before the decision test, with the values still."""
    allowed = (1 << CTRL.settle_window) >> CTRL.settle_errors
    return window_large <= allowed and ad.even(levels)


def samples_needed():
    return WINDOWS * (1 << CTRL.settle_window) * STRIDE + 2


# TESTS
def test_good_eyes_settle():
    rng = np.random.default_rng(11)
    for loss_db in (0, 12, 22):
        eye = designed_eye(loss_db, samples_needed(), rng)
        assert eye.ser < 1e-3, (loss_db, eye.ser)
        good, settled = settle_run(eye, CTRL)
        # four good windows in a row, and at most one window in twenty rejected
        assert settled[:8].any(), (loss_db, good)
        assert good.mean() >= 0.95, (loss_db, good.mean())
        _, decisions, flips = windows_of(eye)
        size = 1 << CTRL.settle_window
        outer = decisions[:, 0] + decisions[:, 3]
        assert abs(outer.mean() / size - 0.5) < 0.05 and abs(flips.mean() / size - 0.5) < 0.05
        assert np.abs(decisions.mean(axis=0) / size - 0.25).max() < 0.03


def test_the_reported_wrong_eye_is_rejected():
    eye = alternating_eye(samples_needed(), np.random.default_rng(12))
    assert eye.ser > 0.7
    # the slicer error, the large errors and the level spread all pass, so the
    # rule without the decision test settles on it
    large, decisions, flips = windows_of(eye)
    assert all(previous_rule(int(n), eye.table.level) for n in large)
    # the decisions never take an outer level and change polarity every time
    outer = decisions[:, 0] + decisions[:, 3]
    assert outer.max() == 0 and flips.min() == 1 << CTRL.settle_window
    # from an outer seed they alternate on the outer levels instead
    eye = Eye(eye.y, eye.symbols, eye.table.level, 128, seed=0)
    _, decisions, flips = windows_of(eye)
    outer = decisions[:, 0] + decisions[:, 3]
    assert outer.min() == flips.min() == 1 << CTRL.settle_window
    assert not settle_run(eye, CTRL)[0].any()
    good, settled = settle_run(eye, CTRL)
    assert not good.any() and not settled.any()


def test_other_sequence_is_rejected():
    eye = other_sequence_eye(samples_needed(), np.random.default_rng(13))
    assert eye.ser > 0.9
    good, settled = settle_run(eye, CTRL)
    assert not good.any() and not settled.any()


def test_collapsed_levels_are_rejected():
    for make in (collapsed_eye, inner_collapsed_eye):
        eye = make(samples_needed(), np.random.default_rng(14))
        good, settled = settle_run(eye, CTRL)
        assert not good.any() and not settled.any(), make.__name__


def test_plain_rule_is_unchanged():
    # settle_errors 0 keeps the movement test alone, whatever the decisions
    eye = alternating_eye(samples_needed(), np.random.default_rng(15))
    good, settled = settle_run(eye, PLAIN)
    assert good.all() and settled[3:].all()


def test_level_shares_span_and_target():
    # 15% to 35% of a window on every level: 20 n within 3 W and 7 W
    assert ad.shares_even([39, 89, 64, 64], 8) and ad.shares_even([89, 39, 64, 64], 8)
    assert not ad.shares_even([38, 90, 64, 64], 8) and not ad.shares_even([64, 64, 90, 38], 8)
    assert ad.shares_even([1, 1, 1, 1], 2) and not ad.shares_even([2, 0, 1, 1], 2)
    # the outer span within D/8 of 3D, and tested only while the gain group runs
    assert ad.span_right([-36, -12, 12, 36]) and ad.span_right([-39, -12, 12, 36])
    assert ad.span_right([-33, -12, 12, 36]) and not ad.span_right([-40, -12, 12, 36])
    assert not ad.span_right([-32, -12, 12, 36])
    eye = designed_eye(12, samples_needed(), np.random.default_rng(16))
    large, decisions, flips = [v[0] for v in windows_of(eye)]
    args = (CTRL, int(large), [int(n) for n in decisions], int(flips))
    assert ad.window_good(True, *args, eye.table.level, 0, scaled=False)
    assert not ad.window_good(True, *args, [-60, -20, 20, 60], 0, scaled=True)
    assert ad.window_good(True, *args, [-37, -13, 11, 34], 0, scaled=True)
    # a target at its upper limit never settles
    assert not ad.window_good(True, *args, eye.table.level, CTRL.target_max, scaled=False)
    assert ad.window_good(True, *args, eye.table.level, CTRL.target_max - 1, scaled=False)


def test_quarter_bounds():
    assert ad.within_quarters(64, 8) and ad.within_quarters(192, 8)
    assert not ad.within_quarters(63, 8) and not ad.within_quarters(193, 8)
    assert ad.within_quarters(0, 1) and ad.within_quarters(2, 1) and ad.within_quarters(1, 0)
    assert ad.decision_marks(0, 3) == (1, 1) and ad.decision_marks(1, 0) == (0, 0)
    assert ad.decision_marks(2, 1) == (0, 1) and ad.decision_marks(3, 2) == (1, 0)


if __name__ == "__main__":
    failed = 0
    for name, test in list(globals().items()):
        if name.startswith("test_") and callable(test):
            try:
                test()
                print(f"ok   {name}")
            except AssertionError as error:
                failed += 1
                print(f"FAIL {name}: {error!r}")
    sys.exit(1 if failed else 0)
