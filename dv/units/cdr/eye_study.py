#!/usr/bin/env python3
"""Slicer failures and detector output of the clock recovery against a fixed sampling phase.

PAM4 through the channel model's pulse at the symbol rate, with the taps,
levels and target of the start-up runs' design (or that design scaled so that
no tap clips, with --unclipped), the FFE and serial DFE in the lane's formats,
and the lock error that the sequencer derives from the levels. For each phase
it prints the share of slots whose slicer error exceeds the lock error, the
DFE symbol error rate, and the mean Mueller-Muller term with the DFE decisions
and with the true symbols.
"""

import argparse
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))
sys.path.insert(0, str(ROOT / "dv" / "tests"))
import channel  # noqa: E402
import float_model  # noqa: E402
from cdr_prep import channel_params  # noqa: E402
from link_prep import CONFIGS  # noqa: E402

COEF_FRAC = 8
Y_MAX = 127
ADC_MAX = 127
A_FRAC = 7
EDGE_SYMBOLS = 200  # symbols left out at each end of the error count


def design(args, pulse, cursor, sigma, taps, pre):
    samples = channel.cursor_taps(pulse, cursor, pre=pre + 2, post=taps + 8)
    result = float_model.design_taps(samples, pre + 2, taps, pre, args.amplitude,
                                     max(sigma, 0.5), a=args.target,
                                     fixed_point=args.unclipped)
    return ([int(v) for v in result.taps_q], int(result.target_q),
            [int(v) for v in result.levels_q])


def phase_point(pulse, cursor, phase, symbols, noise, amplitude, coef, pre, tables):
    levels, a_levels, thresholds, reference, lock_error = tables
    count = symbols.size
    offsets = np.arange(-16, 200)
    index = cursor + phase + offsets * channel.POINTS_PER_UI
    inside = (index >= 0) & (index < pulse.size)
    response = np.where(inside, pulse[np.clip(index, 0, pulse.size - 1)], 0.0)
    values = 2.0 * symbols - 3.0
    line = np.convolve(values, response)[16:16 + count] * amplitude + noise
    x = np.clip(np.floor(line + 0.5), -ADC_MAX - 1, ADC_MAX).astype(np.int64)
    acc = np.convolve(x, np.asarray(coef, dtype=np.int64))[pre:pre + count]
    y = np.clip((acc + (1 << (COEF_FRAC - 1))) >> COEF_FRAC, -Y_MAX - 1, Y_MAX)

    decisions = np.zeros(count, dtype=np.int64)
    previous = 0
    for k in range(count):
        previous = int(np.count_nonzero(y[k] > thresholds + a_levels[previous]))
        decisions[k] = previous
    before = np.concatenate([[0], decisions[:-1]])
    ref = reference[before, decisions]
    failures = float(np.mean(np.abs(y - ref) > lock_error))
    errors = float(np.mean(decisions[EDGE_SYMBOLS:-EDGE_SYMBOLS]
                           != symbols[EDGE_SYMBOLS:-EDGE_SYMBOLS]))
    detector = float(np.mean(y[1:] * ref[:-1] - y[:-1] * ref[1:]))
    true_ref = reference[np.concatenate([[0], symbols[:-1]]), symbols]
    ideal = float(np.mean(y[1:] * true_ref[:-1] - y[:-1] * true_ref[1:]))
    return failures, errors, detector, ideal


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--cfg", default="NRX_CFG_LR", choices=sorted(CONFIGS))
    parser.add_argument("--loss-db", type=float, default=30.0)
    parser.add_argument("--amplitude", type=float, default=12.0)
    parser.add_argument("--snr-db", type=float, default=30.0)
    parser.add_argument("--target", type=float, default=None, help="1+aD target, free if left out")
    parser.add_argument("--unclipped", action="store_true",
                        help="scale the design so that no tap clips")
    parser.add_argument("--symbols", type=int, default=4000)
    parser.add_argument("--phase-step", type=int, default=4, help="in 1/64 UI")
    args = parser.parse_args()

    par, taps, pre = CONFIGS[args.cfg]
    line = ["--loss-db", str(args.loss_db), "--amplitude", str(args.amplitude),
            "--snr-db", str(args.snr_db)]
    params = channel_params(line, par, 100)
    pulse, cursor = channel.pulse_response(params)
    sigma = channel.noise_sigma(params)
    coef, target, levels = design(args, pulse, cursor, sigma, taps, pre)

    level = np.asarray(levels, dtype=np.int64)
    a_levels = (target * level + (1 << (A_FRAC - 1))) >> A_FRAC
    thresholds = (level[:-1] + level[1:]) >> 1
    reference = level[None, :] + a_levels[:, None]
    spacing = int(np.min(np.diff(level)))
    lock_error = (3 * spacing) >> 3
    tables = (level, a_levels, thresholds, reference, lock_error)
    print(f"taps {coef}, target {target}, levels {levels}, lock error {lock_error}, "
          f"noise {sigma:.2f} LSB")

    rng = np.random.default_rng(3)
    symbols = rng.integers(0, 4, args.symbols)
    noise = rng.normal(0.0, sigma, args.symbols)
    print("phase/64  failures  DFE errors  detector  detector (true symbols)")
    for phase in range(-32, 32, args.phase_step):
        failures, errors, detector, ideal = phase_point(pulse, cursor, phase, symbols, noise,
                                                        args.amplitude, coef, pre, tables)
        print(f"{phase:+4d}      {failures:.3f}     {errors:.3f}    {detector:+9.1f}  {ideal:+9.1f}",
              flush=True)


if __name__ == "__main__":
    main()
