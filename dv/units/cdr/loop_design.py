#!/usr/bin/env python3
"""Clock-recovery loop design: detector curve, linear margins, jitter transfer and pull-in.

The detector curve comes from a Monte Carlo run of PAM4 through the channel of
the jitter runs (the channel model's pulse, the MMSE taps of the low-latency
build, its levels and target) with a serial DFE for the decisions. The loop is
a word-rate difference equation in the fixed-point formats of the unit notes,
with the full delay from an ADC word to the first word sampled with its
correction. Run with --quick for fewer acquisition starts.
"""

import argparse
import math
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))
sys.path.insert(0, str(ROOT / "dv" / "tests"))
import channel  # noqa: E402
import float_model  # noqa: E402
from cdr_prep import channel_params  # noqa: E402

# LINK AND FORMATS
WORD_RATE = 53.125e9 / 128
P = 128
STEPS = 64  # code steps a UI
FRAC = 16  # fraction bits of the phase and frequency accumulators
ONE = 1 << FRAC
FREQ_MAX = int(2.4576 * ONE)
TERM_MAX = 32767  # proportional and direct terms, saturated to 16 bits
TERM_MIN = -32768
SHIFT_OFFSET = 4  # the trim factor 16 + trim carries 4 bits of gain
INTERNAL_EDGES = 9  # ADC input register to the code register
AFE_DELAY = 3
# Word m is sampled with the code loaded at edge m-1-D, which holds the
# corrections of words up to m-1-D-9.
LOOP_DELAY = 1 + AFE_DELAY + INTERNAL_EDGES

# Channel of the jitter runs
CHANNEL_ARGS = ["--loss-db", "12", "--source", "random", "--amplitude", "24"]
JITTER_SNR_DB = 18.5  # the low-latency jitter runs
ACQUIRE_SNR_DB = 30.0  # the acquisition runs
TAPS, PRE_TAPS = 12, 3
TARGET = 0.4

# Gain settings (shift values) and search settings
SETTINGS = {
    "fast": {"kp": 2, "ki": 7, "lead": 2},
    "slow": {"kp": 2, "ki": 7, "lead": 2},
}
SEARCH_STEP = 26843  # 50 ppm in frequency LSB
SEARCH_DWELL = 384
LOCK_LIMIT_PER_WORD = 8
GRID_POINTS = 2 * (FREQ_MAX // SEARCH_STEP) + 1
PHASE_WINDOW = 8  # log2 of the words of a phase-lock window
PHASE_THRESHOLD = 1024


def trim_for_spacing(spacing, kp=2):
    """Gain trim of the rule (16 + trim) x 2^-kp = 7.5 x (48 / s)^2."""
    factor = int(math.floor(7.5 * (48.0 / spacing) ** 2 * 2**kp + 0.5))
    return min(max(factor, 16), 31) - 16


# DETECTOR CURVE
def lane_channel(snr_db):
    params = channel_params(CHANNEL_ARGS + ["--snr-db", str(snr_db)], P, 16)
    pulse, cursor = channel.pulse_response(params)
    samples = channel.cursor_taps(pulse, cursor, pre=PRE_TAPS + 2, post=TAPS + 8)
    sigma = channel.noise_sigma(params)
    design = float_model.design_taps(samples, PRE_TAPS + 2, TAPS, PRE_TAPS,
                                     params["amplitude_lsb"], max(sigma, 0.5), a=TARGET)
    coef = np.array([int(v) for v in design.taps_q]) / 256.0
    levels = np.array([int(v) for v in design.levels_q])
    return pulse, cursor, coef, levels, design.target_q, params["amplitude_lsb"], sigma


def detector_curve(snr_db, symbols=20000, phases=STEPS // 2, seed=1):
    """Mean and spread of the unscaled detector per word, and the slicer-error fraction."""
    pulse, cursor, coef, levels, target_q, amplitude, sigma = lane_channel(snr_db)
    rng = np.random.default_rng(seed)
    sym = rng.integers(0, 4, symbols)
    x = float_model.SYMBOL_VALUES[sym]
    a_level = np.floor(target_q * levels / 128.0 + 0.5).astype(int)
    reference = levels[None, :] + a_level[:, None]  # [previous][current]
    thresholds = np.array([(levels[0] + levels[1]) / 2, 0, (levels[2] + levels[3]) / 2])
    lock_error = (levels[2] - levels[1]) // 4
    noise = rng.normal(0, sigma * math.sqrt(np.sum(coef**2)), symbols)
    offsets = (np.arange(phases) - phases // 2) / phases  # sampling late by this many UI
    mean_e = np.zeros(phases)
    std_e = np.zeros(phases)
    lock_fail = np.zeros(phases)
    span = np.arange(-6, 24)
    for i, tau in enumerate(offsets):
        y = np.zeros(symbols)
        for k in span:
            value = 0.0
            for t, c in enumerate(coef):
                idx = int(round(cursor + tau * STEPS + (k + PRE_TAPS - t) * STEPS))
                if 0 <= idx < pulse.size:
                    value += c * pulse[idx]
            y += value * amplitude * np.roll(x, k)
        y = np.clip(np.floor(y + noise + 0.5), -128, 127).astype(int)
        d = np.zeros(symbols, dtype=int)
        prev = 0
        for k in range(symbols):
            d[k] = int(np.sum(y[k] > thresholds + a_level[prev]))
            prev = d[k]
        r = reference[np.roll(d, 1), d]
        e = (y[1:] * r[:-1] - y[:-1] * r[1:])[32:-32]
        mean_e[i] = e.mean() * P
        std_e[i] = e.std() * math.sqrt(P)
        lock_fail[i] = np.mean((np.abs(y - r) > lock_error)[32:-32])
    return offsets, mean_e, std_e, lock_fail, levels


class Curve:
    def __init__(self, offsets, mean_e, std_e, lock_fail):
        self.offsets = offsets
        self.mean = mean_e
        self.std = std_e
        self.lock_fail = lock_fail

    def at(self, phase_ui):
        e = (phase_ui + 0.5) % 1.0 - 0.5
        mean = np.interp(e, self.offsets, self.mean, period=1.0)
        std = np.interp(e, self.offsets, self.std, period=1.0)
        fail = np.interp(e, self.offsets, self.lock_fail, period=1.0)
        return mean, std, fail


# LINEAR LOOP
def gains(kd_step, setting, trim):
    """Proportional, integral and direct gains in code steps a word for one step of error."""
    factor = (16 + trim) * kd_step / ONE
    kp, ki, lead = setting["kp"], setting["ki"], setting["lead"]
    gp = factor * 2.0 ** -(kp + SHIFT_OFFSET)
    gi = factor * 2.0 ** -(ki + SHIFT_OFFSET)
    gd = factor * 2.0 ** -(kp + SHIFT_OFFSET - lead) if lead else 0.0
    return gp, gi, gd


def linear_loop(gp, gi, gd, delay=LOOP_DELAY):
    w = np.logspace(-5, math.log10(math.pi), 20000)
    z = np.exp(1j * w)
    acc = 1 / (1 - 1 / z)
    # the integral term reaches the phase one word after the proportional one
    open_loop = (gp + gi * acc / z + gd * (1 - 1 / z)) * acc * z ** (-delay)
    mag = np.abs(open_loop)
    cross = np.argmax(mag < 1)
    pm = 180 + np.degrees(np.angle(open_loop[cross]))
    pm = (pm + 180) % 360 - 180
    error = 1 / (1 + open_loop)
    closed = open_loop / (1 + open_loop)
    return {
        "crossover_hz": w[cross] / (2 * math.pi) * WORD_RATE,
        "phase_margin": pm,
        "peaking_db": 20 * math.log10(np.max(np.abs(closed))),
        "w": w,
        "error": error,
    }


def error_at(lin, freq_hz):
    w0 = 2 * math.pi * freq_hz / WORD_RATE
    return float(np.abs(lin["error"][np.argmin(np.abs(lin["w"] - w0))]))


# TIME-DOMAIN LOOP
def simulate(curve, trim, words, rng, ppm=0.0, phase0=0.0, jitter=None, search=False):
    """Sampling error (UI) per word, the word at which the search locked and
    the first word after it at which a phase-lock window passed.

    The loop follows the unit notes: the trimmed detector sum, the shifted and
    saturated proportional and direct terms, the rounded integral term, the
    phase accumulator and the held direct term in the code. With search set
    the fast setting runs with the integral path off while the search surveys
    the grid for its best point (surveying again when its count is over the
    limit), walks the grid again and locks at the end of a dwell on the best
    point. The slow setting then runs with the integral path, as the sequencer
    does. Without search the slow setting runs.
    """
    drift = ppm * 1e-6 * P  # UI a word
    setting = SETTINGS["fast"] if search else SETTINGS["slow"]
    kp, ki, lead = setting["kp"], setting["ki"], setting["lead"]
    factor = 16 + trim
    theta = 0
    freq = 0
    held = 0
    history = [0] * (LOOP_DELAY + 1)
    errors = np.zeros(words)
    searching = search
    integral = not search
    grid_index = 0
    dwell = 0
    fails = 0
    best = None
    best_index = 0
    approach = False
    lock_word = None
    phase_word = None
    window_sum = 0
    window_count = 0
    for m in range(words):
        code = history[-LOOP_DELAY] >> FRAC
        phase_in = phase0 + drift * m + (jitter[m] if jitter is not None else 0.0)
        err = phase_in - code / STEPS  # the line ahead of the instant: sampled early
        errors[m] = err
        mean, std, fail = curve.at(-err)
        s = factor * int(round(mean + rng.normal(0, std)))
        prop = min(TERM_MAX, max(TERM_MIN, s >> (kp + SHIFT_OFFSET)))
        direct = min(TERM_MAX, max(TERM_MIN, s >> (kp + SHIFT_OFFSET - lead))) if lead else 0
        shift = ki + SHIFT_OFFSET
        integ = (s + (1 << (shift - 1))) >> shift if integral else 0
        theta += prop + freq
        held = direct
        freq = max(-FREQ_MAX, min(FREQ_MAX, freq + integ))
        if searching:
            if dwell >= SEARCH_DWELL // 2:
                fails += rng.binomial(P, min(max(fail, 0.0), 1.0))
            dwell += 1
            if dwell == SEARCH_DWELL:
                limit = LOCK_LIMIT_PER_WORD * SEARCH_DWELL // 2
                if not approach and (grid_index == 0 or fails < best):
                    best, best_index = fails, grid_index
                repeat_bound = best + best // 2 + SEARCH_DWELL // 2
                if approach and grid_index == best_index and fails <= repeat_bound:
                    searching = False
                    integral = True
                    lock_word = m
                    kp, ki, lead = (SETTINGS["slow"][key] for key in ("kp", "ki", "lead"))
                elif approach and grid_index == best_index:
                    approach = False
                    grid_index = 0
                elif grid_index < GRID_POINTS - 1:
                    grid_index += 1
                else:
                    approach = not approach and best <= limit
                    grid_index = 0
                half = GRID_POINTS // 2
                if searching:
                    freq = (grid_index if grid_index <= half else half - grid_index) * SEARCH_STEP
                dwell = 0
                fails = 0
        elif lock_word is not None and phase_word is None:
            window_sum += prop
            window_count += 1
            if window_count == 1 << PHASE_WINDOW:
                if abs(window_sum) < PHASE_THRESHOLD << PHASE_WINDOW:
                    phase_word = m
                window_sum = 0
                window_count = 0
        history.append(theta + held)
        history.pop(0)
    return errors, lock_word, phase_word


def tracking_error(errors, freq_hz, start):
    m = np.arange(start, errors.size)
    angle = 2 * math.pi * freq_hz / WORD_RATE * m
    basis = np.column_stack([np.sin(angle), np.cos(angle), np.ones(m.size)])
    coef, *_ = np.linalg.lstsq(basis, errors[start:], rcond=None)
    return math.hypot(coef[0], coef[1])


def settled_word(errors, tolerance=0.1, hold=2000):
    """First word after which the error, taken mod 1 UI, stays within tolerance."""
    wrapped = (errors + 0.5) % 1.0 - 0.5
    bad = np.nonzero(np.abs(wrapped) > tolerance)[0]
    if len(bad) == 0:
        return 0
    last = bad[-1] + 1
    return last if last <= len(errors) - hold else None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--quick", action="store_true")
    args = parser.parse_args()

    offsets, mean_e, std_e, lock_fail, levels = detector_curve(JITTER_SNR_DB)
    curve = Curve(offsets, mean_e, std_e, lock_fail)
    centre = len(offsets) // 2
    step_ui = offsets[1] - offsets[0]
    kd_step = -(mean_e[centre + 1] - mean_e[centre - 1]) / (2 * step_ui) / STEPS
    spacing = int(levels[2] - levels[1])
    trim = trim_for_spacing(spacing)
    print(f"levels {list(levels)}, spacing {spacing}, trim {trim}")
    print(f"detector slope {kd_step:.0f} per word per code step before the trim, "
          f"word noise at the null {std_e[centre]:.0f}")
    early = np.argmax(mean_e)
    late = np.argmin(mean_e)
    print(f"detector peaks {mean_e[early]:.0f} at {offsets[early]:+.3f} UI and "
          f"{mean_e[late]:.0f} at {offsets[late]:+.3f} UI")

    print("\nsetting  trim kp ki lead  gains (prop, integral, direct)   crossover  PM    "
          "peaking  |E| 0.3 / 1 / 4 / 20 MHz")
    for name, setting in list(SETTINGS.items()) + [("earlier", {"kp": 2, "ki": 11, "lead": 0})]:
        t = 0 if name == "earlier" else trim
        gp, gi, gd = gains(kd_step, setting, t)
        if name == "earlier":
            gp, gi = kd_step / 4 / ONE, kd_step / 2048 / ONE
        lin = linear_loop(gp, gi, gd)
        figures = " / ".join(f"{error_at(lin, f):.3f}" for f in (0.3e6, 1e6, 4e6, 20e6))
        print(f"{name:7s} {t:4d} {setting['kp']:2d} {setting['ki']:2d} {setting['lead']:4d}  "
              f"{gp:.4f}, {gi:.5f}, {gd:.3f}      {lin['crossover_hz'] / 1e6:5.2f} MHz "
              f"{lin['phase_margin']:5.1f}  {lin['peaking_db']:4.1f} dB  {figures}")

    slow = SETTINGS["slow"]
    print("\ngain spread of the slow setting")
    for scale in (0.7, 1.0, 1.4):
        gp, gi, gd = gains(kd_step * scale, slow, trim)
        lin = linear_loop(gp, gi, gd)
        print(f"  {scale:.1f} x gain: PM {lin['phase_margin']:5.1f}, |E| at 1 MHz "
              f"{error_at(lin, 1e6):.3f}, at 20 MHz {error_at(lin, 20e6):.3f}")

    rng = np.random.default_rng(7)
    print("\nsinusoidal jitter in the time-domain loop (slow setting, 0 ppm)")
    for freq_hz, amp in ((0.3e6, 0.5), (1e6, 0.5), (4e6, 0.1), (20e6, 0.1)):
        n = 12000
        m = np.arange(n)
        jitter = amp / 2 * np.sin(2 * math.pi * freq_hz / WORD_RATE * m)
        err, _, _ = simulate(curve, trim, n, rng, jitter=jitter)
        tail = err[n // 3:]
        print(f"  {freq_hz / 1e6:4.1f} MHz {amp} UI pp: tracking error "
              f"{tracking_error(err, freq_hz, n // 3) / (amp / 2):.3f} of the jitter, "
              f"{tail.max() - tail.min():.3f} UI pp")

    ok = True
    curve = Curve(*detector_curve(ACQUIRE_SNR_DB)[:4])
    print(f"\nfrequency search at {ACQUIRE_SNR_DB:.0f} dB SNR, then the slow setting with the "
          "integral path")
    phases = np.linspace(-0.5, 0.5, 4 if args.quick else 8, endpoint=False)
    worst = 0
    worst_phase = 0
    early_phase = 0
    for ppm in (-200, -100, 100, 200):
        for phase0 in phases:
            err, lock, phase = simulate(curve, trim, 20000, rng, ppm=ppm, phase0=phase0,
                                        search=True)
            s = settled_word(err)
            if s is None or lock is None or phase is None:
                ok = False
                print(f"  {ppm:+d} ppm phase {phase0:+.3f}: FAILED (search locked at {lock}, "
                      f"phase lock at {phase})")
            else:
                worst = max(worst, s)
                worst_phase = max(worst_phase, phase)
                if phase < s:
                    early_phase += 1
    print(f"  worst settling word over ppm in (-200, -100, 100, 200) and {len(phases)} phases: "
          f"{worst} (limit 20,000)")
    print(f"  phase lock (window 2^{PHASE_WINDOW}, threshold {PHASE_THRESHOLD}): latest at word "
          f"{worst_phase}, {early_phase} runs indicated lock before the settling word")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
