import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import channel  # noqa: E402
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


def fixed_point_residual(design, x, symbols, pre):
    acc = np.convolve(x, design.taps_q)[pre:pre + x.size]
    y = np.clip(np.floor((acc + 128) / 256), -128, 127)
    levels = design.levels_q.astype(float)
    a_levels = np.floor((design.target_q * levels + 64) / 128)
    error = y - (levels[symbols] + a_levels[np.roll(symbols, 1)])
    return np.mean(error[100:-100] ** 2), np.mean(np.abs(y) >= 127)


def test_fixed_point_scale_on_a_30_db_channel():
    rng = np.random.default_rng(15)
    params = {"loss_db": 30.0, "bw_ghz": None, "skin_fraction": 0.4, "bw_order": 2,
              "reflections": []}
    pulse, cursor = channel.pulse_response(params)
    samples = np.array(channel.cursor_taps(pulse, cursor, pre=5, post=32))
    taps, pre, scale, sigma = 24, 3, 12.0, 1.5
    unit = fm.design_taps(samples, 5, taps, pre, scale, sigma)
    fixed = fm.design_taps(samples, 5, taps, pre, scale, sigma, fixed_point=True)

    # the design at main cursor 1.0 needs taps beyond the register range
    assert np.abs(unit.taps).max() * fm.COEF_ONE > fm.TAP_MAX + 1
    assert np.array_equal(fixed.taps, unit.taps) and fixed.a > unit.a
    assert np.abs(fixed.taps_q).max() <= fm.TAP_MAX and fixed.taps_q[pre] < fm.COEF_ONE
    assert fixed.levels_q[3] * (1.0 + fixed.target_q / 128) <= fm.REFERENCE_MAX + 1

    # the residual of the register values, measured against the predicted one
    symbols = rng.integers(0, 4, 200_000)
    x = np.convolve(fm.SYMBOL_VALUES[symbols], samples * scale)[5:5 + symbols.size]
    x = np.clip(np.floor(x + rng.normal(0, sigma, x.size) + 0.5), -128, 127)
    measured, saturated = fixed_point_residual(fixed, x, symbols, pre)
    print(f"fixed-point residual {measured:.2f}, predicted {fixed.mse_q:.2f} + 1/12")
    assert abs(measured / (fixed.mse_q + 1.0 / 12) - 1) < 0.1

    # the unbiased float levels and target, measured in the same way
    y = fm.ffe(x, fixed.taps, pre)
    error = y - (fixed.levels[symbols] + fixed.a * fixed.levels[np.roll(symbols, 1)])
    print(f"float residual {np.mean(error[100:-100] ** 2):.4f}, predicted {fixed.mse:.4f}")
    assert abs(np.mean(error[100:-100] ** 2) / fixed.mse - 1) < 0.1
    assert saturated < 1e-3

    # against the clipped design, relative to the level spacing of each
    clipped, _ = fixed_point_residual(unit, x, symbols, pre)
    assert measured / fixed.levels_q[3] ** 2 < 0.85 * clipped / unit.levels_q[3] ** 2


def test_target_above_one_at_high_snr():
    # At high SNR the joint design of the 30 dB channel puts a above 1, which the
    # 9-bit target holds and an 8-bit one would clip at 127/128.
    rng = np.random.default_rng(16)
    params = {"loss_db": 30.0, "bw_ghz": None, "skin_fraction": 0.4, "bw_order": 2,
              "reflections": []}
    pulse, cursor = channel.pulse_response(params)
    samples = np.array(channel.cursor_taps(pulse, cursor, pre=5, post=32))
    taps, pre, scale, sigma = 24, 3, 12.0, 0.5
    fixed = fm.design_taps(samples, 5, taps, pre, scale, sigma, fixed_point=True)
    assert fixed.a > 1.0 and 128 <= fixed.target_q <= (1 << (fm.A_W - 1)) - 1
    assert fixed.target_q == round(fixed.a * fm.A_ONE)
    assert fixed.levels_q[3] * (1.0 + fixed.target_q / 128) <= fm.REFERENCE_MAX + 1

    symbols = rng.integers(0, 4, 100_000)
    x = np.convolve(fm.SYMBOL_VALUES[symbols], samples * scale)[5:5 + symbols.size]
    x = np.clip(np.floor(x + rng.normal(0, sigma, x.size) + 0.5), -128, 127)
    measured, saturated = fixed_point_residual(fixed, x, symbols, pre)
    assert saturated < 1e-3

    # the same taps with the target clipped to 8 bits leave a larger residual
    clipped = fm.TapDesign(**{**fixed.__dict__, "target_q": 127})
    clipped_residual, _ = fixed_point_residual(clipped, x, symbols, pre)
    print(f"high-SNR residual {measured:.2f}, with the target clipped {clipped_residual:.2f}")
    assert clipped_residual > 1.5 * measured


def isi_stream(pulse, scale, sigma, count, seed):
    rng = np.random.default_rng(seed)
    symbols = rng.integers(0, 4, count)
    x = np.convolve(fm.SYMBOL_VALUES[symbols], np.asarray(pulse) * scale)[:count]
    return symbols, x + rng.normal(0, sigma, count)


def target_residual(x, symbols, taps, levels, a, pre, skip=1000):
    y = fm.ffe(x, taps, pre)
    levels = np.asarray(levels)
    error = y - (levels[symbols] + a * levels[np.concatenate([[0], symbols[:-1]])])
    return float(np.mean(error[skip:-skip] ** 2))


def test_sign_sign_adaptation_reaches_the_mmse_design():
    # The engine's sign-sign loop, in floating point, settles at the MMSE taps for
    # the target it reaches. The target and the first post-cursor tap share one
    # direction of the error surface, so the taps are compared at that target.
    pulse, scale, sigma, par = [1.0, 0.45, 0.35], 20.0, 1.0, 8
    symbols, x = isi_stream(pulse, scale, sigma, 6000 * par, 3)
    for taps, pre in ((6, 1), (4, 1)):
        start = fm.Adapted(taps=np.eye(taps)[pre], levels=np.array([-70.0, -25, 25, 70]), a=40 / 128)
        adapted = fm.adapt_sign_sign(x, start, pre, par, (0.5 / 256, 0.5 / 128, 0.25), 6000)
        design = fm.design_taps(pulse, 0, taps, pre, scale, sigma, a=adapted.a, fixed_point=True)
        assert adapted.taps[pre] == 1.0 and adapted.taps[pre - 1] == 0.0
        assert np.abs(adapted.taps - design.taps).max() < 0.05, (adapted.taps, design.taps)
        assert np.abs(adapted.levels - design.levels).max() < 1.5, (adapted.levels, design.levels)
        measured = target_residual(x, symbols, adapted.taps, adapted.levels, adapted.a, pre)
        best = target_residual(x, symbols, design.taps, design.levels, design.a, pre)
        print(f"{taps} taps: residual {measured:.2f} adapted, {best:.2f} MMSE at a = {adapted.a:.3f}")
        assert measured < 1.15 * best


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
