#!/usr/bin/env python3
"""Wrap hold against 0.1 UI pp of jitter at 20 MHz, with the eye centre beside the wrap.

A word-rate loop in the formats of loop_design.py, with the code taken modulo
64, the wrap counted and the hold of the clock-recovery notes applied. The
error rate of a word comes from the error curve of the 12 dB line at its
sampling offset, and every wrap adds WRAP_COST bit errors, the burst measured
on the RTL jitter lines. The figures rank hold depths, they do not replace the
RTL lines. Run with --snr-db 19.4 or 18.8.
"""

import argparse
import math
import sys
from pathlib import Path

import numpy as np
from scipy.special import erfc

sys.path.insert(0, str(Path(__file__).resolve().parent))
import loop_design as design  # noqa: E402
from loop_design import float_model  # noqa: E402

ONE = 1 << 16
WRAP_COST = 0.36  # bit errors a wrap, on the RTL 20 MHz lines before the hold
REST = int(128 * 10e-6 * 64 * ONE)  # 10 ppm at P = 128
PHASES = 64


def error_curve(snr_db, symbols=40000, seed=3):
    """Symbol error probability against the sampling offset, from the noise-free
    samples of a serial DFE with correct feedback and Gaussian noise."""
    pulse, cursor, coef, levels, target_q, amplitude, sigma = design.lane_channel(snr_db)
    rng = np.random.default_rng(seed)
    sym = rng.integers(0, 4, symbols)
    x = float_model.SYMBOL_VALUES[sym]
    a_level = np.floor(target_q * levels / 128.0 + 0.5).astype(int)
    thresholds = np.array([(levels[0] + levels[1]) / 2, 0, (levels[2] + levels[3]) / 2])
    noise = sigma * math.sqrt(np.sum(coef**2))
    offsets = (np.arange(PHASES) - PHASES // 2) / PHASES
    ser = np.zeros(PHASES)
    rows = np.arange(symbols)
    for i, tau in enumerate(offsets):
        y = np.zeros(symbols)
        for k in range(-6, 24):
            value = 0.0
            for t, c in enumerate(coef):
                idx = int(round(cursor + tau * 64 + (k + design.PRE_TAPS - t) * 64))
                if 0 <= idx < pulse.size:
                    value += c * pulse[idx]
            y += value * amplitude * np.roll(x, k)
        th = thresholds[None, :] + a_level[np.roll(sym, 1)][:, None]
        low = np.where(sym > 0, th[rows, np.maximum(sym - 1, 0)], -1e9)
        high = np.where(sym < 3, th[rows, np.minimum(sym, 2)], 1e9)
        p = 0.5 * erfc((y - low) / noise / math.sqrt(2)) + 0.5 * erfc((high - y) / noise / math.sqrt(2))
        ser[i] = np.mean(p[32:-32])
    return offsets, ser


def next_code(code, raw, hold, resting):
    """Unwrapped code after one word: the hold of depth hold beside the wrap,
    then a move of at most 4 steps."""
    low = code % 64
    target = code + (raw - code + 32) % 64 - 32
    if hold and resting and low <= 3 and raw % 64 >= 64 - hold:
        target = code - low
    elif hold and resting and low >= 60 and raw % 64 <= hold - 1:
        target = code - low + 63
    return code + max(-4, min(4, target - code))


def run(curve, ser, trim, hold, centre, seed, clean_words=10000, jitter_words=18860):
    rng = np.random.default_rng(seed)
    factor = 16 + trim
    setting = design.SETTINGS["slow"]
    kp, ki, lead = setting["kp"], setting["ki"], setting["lead"]
    start = 300
    words = start + clean_words + jitter_words
    theta = int(round(centre * ONE)) + ONE // 2
    freq = 0
    code = theta >> 16
    history = [code] * (design.LOOP_DELAY + 1)
    age = np.arange(words) - (start + clean_words)
    jitter = np.where(age >= 0, 0.05 * np.sin(2 * math.pi * 20e6 / design.WORD_RATE * age), 0.0)
    errors = np.zeros(words)
    wraps = np.zeros(words)
    for m in range(words):
        err = centre / 64 + jitter[m] - history[-design.LOOP_DELAY] / 64
        mean, std, _ = curve.at(-err)
        errors[m] = np.interp((-err + 0.5) % 1.0 - 0.5, ser[0], ser[1], period=1.0) * design.P
        s = factor * int(round(mean + rng.normal(0, std)))
        prop = max(-32768, min(32767, s >> (kp + 4)))
        direct = max(-32768, min(32767, s >> (kp + 4 - lead)))
        shift = ki + 4
        resting = abs(freq) < REST
        theta += prop + freq
        freq = max(-design.FREQ_MAX, min(design.FREQ_MAX, freq + ((s + (1 << (shift - 1))) >> shift)))
        new = next_code(code, (theta + direct) >> 16, hold, resting)
        wraps[m] = new // 64 != code // 64
        code = new
        history = history[1:] + [code]
    clean = slice(start, start + clean_words)
    jittered = slice(start + clean_words + 100, words)
    ber = [(errors[part].sum() + WRAP_COST * wraps[part].sum()) / (errors[part].size * 2 * design.P)
           for part in (clean, jittered)]
    return ber[0], ber[1] / ber[0], int(wraps[clean].sum()), int(wraps[jittered].sum())


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--snr-db", type=float, default=19.4)
    args = parser.parse_args()
    offsets, mean_e, std_e, lock_fail, levels = design.detector_curve(args.snr_db, phases=PHASES)
    curve = design.Curve(offsets, mean_e, std_e, lock_fail)
    ser = error_curve(args.snr_db)
    trim = design.trim_for_spacing(int(levels[2] - levels[1]))
    print("hold  centre (steps)  jitter-free BER  ratio  wraps jitter-free / jittered")
    for hold in (0, 1, 2):
        for centre in (-0.5, -0.25, 0.0, 0.25, 0.5, 1.0):
            runs = [run(curve, ser, trim, hold, centre, seed) for seed in (1, 2)]
            ber, ratio, clean, jittered = (np.mean(values) for values in zip(*runs))
            print(f"{hold:4d}  {centre:+14.2f}  {ber:15.2e}  {ratio:5.2f}  {clean:.0f} / {jittered:.0f}",
                  flush=True)


if __name__ == "__main__":
    main()
