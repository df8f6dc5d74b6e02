#!/usr/bin/env python3
"""Clock-recovery loop design: detector curve, linear margins and pull-in.

The detector curve comes from a Monte Carlo run of a PAM4 stream through a
band-limited 1+aD pulse and a serial DFE. The loop itself is a word-rate
difference equation in the fixed-point formats of the unit notes, with the
full delay from an ADC word to the first word sampled with its correction.
Run with --quick for a shorter acquisition sweep.
"""

import argparse
import math
import sys

import numpy as np

# LINK AND FORMATS
WORD_RATE = 53.125e9 / 128
P = 128
STEPS = 64  # code steps a UI
FRAC = 16  # fraction bits of the phase and frequency accumulators
ONE = 1 << FRAC
FREQ_MAX = int(2.4576 * ONE)
PROP_MAX = 4 * ONE - FREQ_MAX
INTERNAL_EDGES = 9  # ADC input register to the code register
AFE_DELAY = 3
# Word m is sampled with the code loaded at edge m-1-D, which holds the
# corrections of words up to m-1-D-9.
LOOP_DELAY = 1 + AFE_DELAY + INTERNAL_EDGES

LEVELS = np.array([-96, -32, 32, 96])
TARGET_A = 64  # a = 0.5

# Gain settings (shift values) and search settings chosen below
SETTINGS = {
    "fast": {"kp": 2, "ki": 9},
    "slow": {"kp": 2, "ki": 11},
}
SEARCH_STEP = 26843  # 50 ppm in frequency LSB
SEARCH_DWELL = 384
LOCK_ERROR = 24
LOCK_LIMIT_PER_WORD = 8


# DETECTOR CURVE
def raised_cosine(t, beta):
    t = np.asarray(t, dtype=float)
    out = np.sinc(t) * np.cos(np.pi * beta * t)
    denom = 1.0 - (2.0 * beta * t) ** 2
    near = np.abs(denom) < 1e-9
    out = np.where(near, np.pi / 4 * np.sinc(1 / (2 * beta)), out / np.where(near, 1, denom))
    return out


def detector_curve(beta=0.5, snr_db=30.0, symbols=24000, phases=STEPS, seed=1):
    """Mean and spread of the detector per slot and of the slicer-error test."""
    rng = np.random.default_rng(seed)
    sym = rng.integers(0, 4, symbols)
    x = LEVELS[sym].astype(float)
    a = TARGET_A / 128
    a_level = (TARGET_A * LEVELS + 64) >> 7
    thresholds = np.array([-64, 0, 64])
    reference = LEVELS[None, :] + a_level[:, None]  # [previous][current]
    span = 16
    noise_sigma = math.sqrt(np.mean(x**2) / 10 ** (snr_db / 10))
    noise = rng.normal(0, noise_sigma, symbols)
    mean_e = np.zeros(phases)
    std_e = np.zeros(phases)
    lock_fail = np.zeros(phases)
    offsets = (np.arange(phases) - phases // 2) / phases  # sampling late by this many UI
    taps = np.arange(-span, span + 1)
    for i, tau in enumerate(offsets):
        pulse = raised_cosine(taps + tau, beta) + a * raised_cosine(taps - 1 + tau, beta)
        y = np.convolve(x, pulse, mode="same") + noise
        y = np.clip(np.floor(y + 0.5), -128, 127).astype(int)
        d = np.zeros(symbols, dtype=int)
        prev = 0
        for k in range(symbols):
            d[k] = int(np.sum(y[k] > thresholds + a_level[prev]))
            prev = d[k]
        r = reference[np.roll(d, 1), d]
        e = y[:-1] * r[1:] - y[1:] * r[:-1]
        e = e[span:-span]
        mean_e[i] = e.mean()
        std_e[i] = e.std()
        lock_fail[i] = np.mean(np.abs(y - r)[span:-span] > LOCK_ERROR)
    return offsets, mean_e, std_e, lock_fail


# LINEAR LOOP
def linear_loop(kd_word, kp, ki):
    """Gain, crossover, phase margin and jitter transfer of the fixed-point loop."""
    gp = kd_word * 2.0**-kp / ONE  # steps of correction a word for 1 step of error
    gi = kd_word * 2.0**-ki / ONE
    w = np.logspace(-5, math.log10(math.pi), 20000)
    z = np.exp(1j * w)
    acc = 1 / (1 - 1 / z)
    open_loop = (gp + gi * acc) * acc * z ** (-(LOOP_DELAY - 1)) / z
    mag = np.abs(open_loop)
    cross = np.argmax(mag < 1)
    pm = 180 + np.degrees(np.angle(open_loop[cross]))
    pm = (pm + 180) % 360 - 180
    error_transfer = 1 / (1 + open_loop)
    closed = open_loop / (1 + open_loop)
    bw3 = w[np.argmax(np.abs(closed) < 1 / math.sqrt(2))]
    return {
        "gp": gp,
        "gi": gi,
        "crossover_hz": w[cross] / (2 * math.pi) * WORD_RATE,
        "phase_margin": pm,
        "bw3_hz": bw3 / (2 * math.pi) * WORD_RATE,
        "peaking_db": 20 * math.log10(np.max(np.abs(closed))),
        "w": w,
        "error": error_transfer,
    }


def tracking_residual(lin, freq_hz, amp_pp):
    w0 = 2 * math.pi * freq_hz / WORD_RATE
    idx = np.argmin(np.abs(lin["w"] - w0))
    return amp_pp * np.abs(lin["error"][idx])


# TIME-DOMAIN LOOP
class Curve:
    def __init__(self, offsets, mean_e, std_e, lock_fail):
        self.mean = mean_e * P
        self.std = std_e * math.sqrt(P)
        self.lock_fail = lock_fail
        self.n = len(offsets)

    def index(self, phase_ui):
        return int(math.floor((phase_ui + 0.5) * self.n)) % self.n


def simulate(curve, ppm, phase0, words, rng, mode, jitter=None, kp_kind="fast"):
    """Returns the sampling error (UI) per word and the word of lock, if any.

    mode 'pi' runs the plain proportional-integral loop from frequency 0.
    mode 'search' steps the frequency over the grid with the proportional
    path alone, then turns the integral path on after the first lock.
    """
    drift = ppm * 1e-6 * P  # UI a word
    kp = SETTINGS[kp_kind]["kp"]
    ki = SETTINGS[kp_kind]["ki"]
    theta = 0  # phase accumulator, unwrapped, in 2^-FRAC steps
    freq = 0
    history = [0] * (LOOP_DELAY + 1)
    errors = np.zeros(words)
    searching = mode == "search"
    integral = mode == "pi"
    grid_index = 0
    dwell = 0
    fails = 0
    lock_word = None
    for m in range(words):
        code = history[-LOOP_DELAY] >> FRAC
        phase_in = phase0 + drift * m
        if jitter is not None:
            phase_in += jitter[m]
        err = phase_in - code / STEPS
        errors[m] = err
        i = curve.index(err)
        det = int(round(curve.mean[i] + rng.normal(0, curve.std[i])))
        prop = max(-PROP_MAX, min(PROP_MAX, det >> kp))
        integ = (det >> ki) if integral else 0
        theta += prop + freq
        freq = max(-FREQ_MAX, min(FREQ_MAX, freq + integ))
        if searching:
            if dwell >= SEARCH_DWELL // 2:
                fails += rng.binomial(P, curve.lock_fail[i])
            dwell += 1
            if dwell == SEARCH_DWELL:
                if fails <= LOCK_LIMIT_PER_WORD * SEARCH_DWELL // 2:
                    searching = False
                    integral = True
                    lock_word = m
                else:
                    grid_index += 1
                    step = (grid_index + 1) // 2 * SEARCH_STEP
                    freq = step if grid_index % 2 else -step
                    if abs(freq) > FREQ_MAX:
                        grid_index = 0
                        freq = 0
                dwell = 0
                fails = 0
        history.append(theta)
        history.pop(0)
    return errors, lock_word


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

    offsets, mean_e, std_e, lock_fail = detector_curve()
    curve = Curve(offsets, mean_e, std_e, lock_fail)
    centre = STEPS // 2
    slope_slot = (mean_e[centre + 1] - mean_e[centre - 1]) / (2 / STEPS)  # per UI
    kd_word = slope_slot * P / STEPS  # detector sum per code step
    print(f"detector slope {slope_slot:.0f} per slot per UI, {kd_word:.0f} per word per step")
    print(f"detector peak {curve.mean.max():.0f} at {offsets[np.argmax(curve.mean)]:+.3f} UI, "
          f"word noise at lock {curve.std[centre]:.0f}")
    print(f"slicer-error fraction at lock {lock_fail[centre]:.4f}, worst {lock_fail.max():.3f}, "
          f"mean over the UI {lock_fail.mean():.3f}")

    ok = True
    print("\ncandidate shifts")
    for kp in (1, 2, 3, 4):
        for ki in range(kp + 5, kp + 10):
            lin = linear_loop(kd_word, kp, ki)
            print(f"  kp {kp} ki {ki:2d}: crossover {lin['crossover_hz']/1e6:5.2f} MHz PM {lin['phase_margin']:5.1f} "
                  f"peaking {lin['peaking_db']:4.2f} dB resid 1MHz {tracking_residual(lin, 1e6, 0.5):.3f} "
                  f"20MHz {tracking_residual(lin, 20e6, 0.1):.3f}")
    print("\nsetting  kp  ki  gain/word  crossover  PM     -3dB BW   peaking  resid 1MHz  resid 20MHz")
    for name, s in SETTINGS.items():
        lin = linear_loop(kd_word, s["kp"], s["ki"])
        r1 = tracking_residual(lin, 1e6, 0.5)
        r20 = tracking_residual(lin, 20e6, 0.1)
        print(f"{name:7s} {s['kp']:3d} {s['ki']:3d}  {lin['gp']:.4f}     {lin['crossover_hz']/1e6:5.2f} MHz "
              f"{lin['phase_margin']:5.1f}  {lin['bw3_hz']/1e6:5.2f} MHz  {lin['peaking_db']:4.2f} dB "
              f"  {r1:.3f} UIpp   {r20:.3f} UIpp")

    rng = np.random.default_rng(7)
    words = 20000
    print("\nplain PI loop from frequency 0 (fast setting)")
    for ppm in (-200, 200):
        for phase0 in (0.0, 0.25, -0.4):
            err, _ = simulate(curve, ppm, phase0, words, rng, "pi")
            s = settled_word(err)
            print(f"  {ppm:+d} ppm phase {phase0:+.2f}: "
                  f"{'settled at word ' + str(s) if s is not None else 'no lock in 20,000 words'}")

    print("\nfrequency search, then PI (fast setting)")
    phases = np.linspace(-0.5, 0.5, 4 if args.quick else 8, endpoint=False)
    worst = 0
    for ppm in (-200, -100, 100, 200):
        for phase0 in phases:
            err, lock = simulate(curve, ppm, phase0, words, rng, "search")
            s = settled_word(err)
            if s is None or lock is None:
                ok = False
                print(f"  {ppm:+d} ppm phase {phase0:+.3f}: FAILED (lock word {lock})")
            else:
                worst = max(worst, s)
    print(f"  worst settling word over ppm in (-200, -100, 100, 200) and {len(phases)} phases: {worst}"
          f" (limit 20,000)")

    print("\nsinusoidal jitter in the time-domain loop (slow setting, locked, 0 ppm)")
    for freq_hz, amp in ((1e6, 0.5), (20e6, 0.1)):
        n = 40000
        m = np.arange(n)
        jitter = amp / 2 * np.sin(2 * math.pi * freq_hz / WORD_RATE * m)
        err, _ = simulate(curve, 0, 0.0, n, rng, "pi", jitter=jitter, kp_kind="slow")
        tail = err[n // 2:]
        print(f"  {freq_hz/1e6:4.0f} MHz {amp} UIpp: residual {tail.max() - tail.min():.3f} UIpp, "
              f"rms {tail.std():.4f} UI")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
