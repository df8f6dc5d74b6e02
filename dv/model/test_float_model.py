import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import float_model as fm  # noqa: E402


def test_ser_theory_against_monte_carlo():
    rng = np.random.default_rng(11)
    spacing = 2.0
    sigma = fm.sigma_for_ser(spacing, 1e-2)
    symbols = rng.integers(0, 4, 400_000)
    y = fm.SYMBOL_VALUES[symbols] + rng.normal(0, sigma, symbols.size)
    ser = np.mean(fm.slicer(y, fm.SYMBOL_VALUES) != symbols)
    theory = fm.pam4_ser(spacing, sigma)
    print(f"SER Monte Carlo {ser:.5f}, theory {theory:.5f}")
    assert abs(ser / theory - 1) < 0.05


def test_tap_design_on_a_lossy_pulse():
    rng = np.random.default_rng(12)
    pulse = np.array([0.02, -0.06, 0.18, 1.0, 0.55, 0.22, 0.09, 0.03])
    cursor, taps, pre, scale, sigma = 3, 12, 3, 20.0, 1.5
    design = fm.design_taps(pulse, cursor, taps, pre, scale, sigma)
    assert design.taps_q[pre] == fm.COEF_ONE
    assert 0.0 < design.a < 1.0 and design.target_q == round(design.a * 128)
    symbols = rng.integers(0, 4, 64_000)
    x = np.convolve(fm.SYMBOL_VALUES[symbols], pulse * scale)[cursor:cursor + symbols.size]
    x = x + rng.normal(0, sigma, x.size)
    y, decisions = fm.equalize_and_detect(x, design, pre, detector="dfe")
    settled = slice(100, -100)
    error = y - (design.levels[symbols] + design.a * design.levels[np.roll(symbols, 1)])
    assert abs(np.mean(error[settled] ** 2) / design.mse - 1) < 0.1
    assert np.mean(decisions[settled] != symbols[settled]) < 1e-3
    _, mlse = fm.equalize_and_detect(x, design, pre, detector="mlse", sub_block=16)
    assert np.mean(mlse[settled] != symbols[settled]) < 1e-3


def test_block_mlse_equals_full_viterbi_on_clean_input():
    rng = np.random.default_rng(13)
    levels, a = fm.SYMBOL_VALUES * 30, 0.5
    symbols = rng.integers(0, 4, 256)
    y = levels[symbols] + a * levels[np.concatenate([[0], symbols[:-1]])]
    assert np.array_equal(fm.viterbi(y, levels, a), symbols)
    assert np.array_equal(fm.mlse_blocks(y, levels, a, 16)[16:-16], symbols[16:-16])


def test_precode_round_trip():
    gray = np.random.default_rng(14).integers(0, 4, 100)
    assert np.array_equal(fm.unprecode(fm.precode(gray)), gray)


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
