#!/usr/bin/env python3
"""Tracking loop at small P after the search hands over off the line's frequency.

A word-rate floating-point loop with the delay of the builds, a sinusoidal
detector curve and a detector noise that grows as the word shrinks. It
compares the proportional boost of the loop filter at P = 8 (1, 4 and 16),
with the direct term lifted alike or left, on the mean of the frequency over
the data-mode hold and on the spread of the sampling instant.
"""

import argparse
import math
import sys

import numpy as np

# LOOP
STEPS = 64                  # code steps a UI
LOOP_WORDS = 13             # a word's correction first moves the sampling of word n + 13
DESIGN_SLOPE = 1950.0       # detector sum a word per code step at P = 128
GAIN = 2.67e-5              # code steps a word per unit detector sum, kp 0 and trim 12
LEAD = 4                    # direct term against the proportional term
INTEGRAL_SHIFT = 5          # integral gain is the reset proportional gain / 2^5
TERM_LIMIT = 0.5            # proportional and direct terms, code steps a word

# START-UP TIMES AT P = 8, FROM THE ENABLE-ONLY RUNS
DATA_WORDS = 10000          # handover to data mode
SETTLE_WORDS = 4000         # the slope moves from its early to its settled value over these
HOLD_WORDS = 3000           # data-mode hold over which the frequency mean is taken
BOUND_PPM = 1.0


def boost_of(par):
    """Proportional and direct boost, the square root of 128 / P in powers of 2."""
    return 1 << (int(math.log2(128 // par)) // 2)


def run(par, boost, case, ppm0, phase0, seed, lift_direct=False):
    """Mean frequency (ppm) over the hold and the spread (UI) of the sampling instant."""
    _, early, settled, noise = case
    rng = np.random.default_rng(seed)
    ppm_steps = par * STEPS * 1e-6
    kp = GAIN * boost
    ki = GAIN / (1 << INTEGRAL_SHIFT)
    theta, freq, held = phase0 * STEPS, ppm0 * ppm_steps, 0.0
    codes = [theta] * LOOP_WORDS
    freq_sum, offsets = 0.0, []
    for n in range(DATA_WORDS + HOLD_WORDS):
        share = early + (settled - early) * min(n / SETTLE_WORDS, 1.0)
        slope = DESIGN_SLOPE * share * par / 128
        sigma = noise * DESIGN_SLOPE * share * math.sqrt(par / 128)
        error = -codes[0] / STEPS   # line at 0 ppm, eye centre at code 0
        total = slope * STEPS / (2 * math.pi) * math.sin(2 * math.pi * error) + rng.normal(0, sigma)
        prop = float(np.clip(kp * total, -TERM_LIMIT, TERM_LIMIT))
        direct = float(np.clip(LEAD * GAIN * (boost if lift_direct else 1) * total,
                               -TERM_LIMIT, TERM_LIMIT))
        theta += prop + freq
        held = direct
        freq += ki * total
        codes = codes[1:] + [theta + held]
        if n >= DATA_WORDS:
            freq_sum += freq
            offsets.append((error + 0.5) % 1.0 - 0.5)
    return freq_sum / HOLD_WORDS / ppm_steps, float(np.std(offsets))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--par", type=int, default=8)
    parser.add_argument("--starts", type=int, default=8)
    args = parser.parse_args()
    # share of the design slope at the handover and settled, and the detector
    # noise a word at P = 128 in code steps of error
    cases = [("flat", 0.37, 0.14, 0.3), ("flat, noisy", 0.37, 0.14, 0.8),
             ("12 dB", 0.92, 0.92, 0.8)]
    boosts = sorted({1, boost_of(args.par), 128 // args.par})
    worst = {}
    print(f"P = {args.par}, {args.starts} starts a case at +-100 to +-150 ppm")
    print(f"{'case':16s} {'boost':>5s} {'direct':>6s} {'worst ppm':>10s} {'spread UI':>10s}")
    for case in cases:
        name = case[0]
        for boost in boosts:
            for lift_direct in (False, True) if boost > 1 else (False,):
                means, spreads = [], []
                for start in range(args.starts):
                    ppm0 = (100 + 50 * start / max(args.starts - 1, 1)) * (-1) ** start
                    mean, spread = run(args.par, boost, case, ppm0, start / args.starts, start + 1,
                                       lift_direct)
                    means.append(mean)
                    spreads.append(spread)
                peak = max(abs(m) for m in means)
                if not lift_direct:
                    worst[(name, boost)] = peak
                lifted = "x" + str(boost if lift_direct else 1)
                print(f"{name:16s} {boost:5d} {lifted:>6s} {peak:10.3f} {max(spreads):10.4f}")
    chosen = boost_of(args.par)
    missed = [name for name, *_ in cases if worst[(name, chosen)] > BOUND_PPM]
    if missed:
        print(f"boost {chosen} misses {BOUND_PPM} ppm: {', '.join(missed)}")
        return 1
    print(f"boost {chosen} holds every case within {BOUND_PPM} ppm")
    return 0


if __name__ == "__main__":
    sys.exit(main())
