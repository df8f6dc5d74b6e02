#!/usr/bin/env python3
"""Long-reach BER of a lane with adapted coefficients against the floating-point model with designed ones.

The lane's BER is counted over the last words of the run, after the engine
settled. The float lane takes the same ADC words with the coefficients the
float model designs for the channel, at the amplitude and noise that the
gain loop's VGA code left at the ADC, so the comparison holds when the gain
loop ran. The SNR difference is found as in the long-reach accuracy check.
"""

import argparse
import json
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parent
sys.path.insert(0, str(ROOT))
sys.path.insert(0, str(ROOT.parents[1] / "dv" / "model"))
import lr_accuracy as acc  # noqa: E402

VGA_DB_PER_CODE = 0.25
VGA_COLUMN = 14


def vga_codes(path, first_edge):
    """VGA codes on the port at and after first_edge."""
    codes = set()
    with open(path) as handle:
        for line in handle:
            if line.startswith("#"):
                continue
            fields = line.split()
            if int(fields[0]) >= first_edge:
                codes.add(int(fields[VGA_COLUMN], 16))
    return codes


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--dir", type=Path, required=True)
    parser.add_argument("--measure-words", type=int, required=True,
                        help="the last words of the run, counted for the BER")
    parser.add_argument("--min-errors", type=int, default=100)
    parser.add_argument("--sweep-symbols", type=int, default=1 << 21)
    parser.add_argument("--seed", type=int, default=7)
    args = parser.parse_args()

    prep = json.loads((args.dir / "prep.json").read_text())
    params = json.loads((args.dir / "channel.json").read_text())
    symbols = np.frombuffer((args.dir / "channel.sym").read_bytes(), dtype=np.uint8) & 3
    trace = args.dir / "trace.txt"
    adc, pcs = acc.read_trace(trace, acc.PAR)
    latency = 15

    edges = sorted(adc)
    if edges != list(range(edges[0], edges[0] + len(edges))):
        print("FAIL: the ADC words of the trace are not on consecutive edges")
        return 1
    words = len(edges)
    first = words - args.measure_words
    if first < 0:
        print(f"FAIL: {words} words in the run, {args.measure_words} asked")
        return 1
    codes = vga_codes(trace, edges[first] - latency)
    if len(codes) != 1:
        print(f"FAIL: the VGA code moved in the measured words ({sorted(codes)})")
        return 1
    code = codes.pop()
    gain = 10.0 ** (VGA_DB_PER_CODE * code / 20.0)

    # lane decisions over the measured words
    x = np.concatenate([adc[edge] for edge in edges]).astype(float)
    sent = symbols[:words * acc.PAR].astype(np.int64)
    lane_errors = 0
    lane_bits = 0
    for index in range(first, words - 1):
        out = pcs.get(edges[index] + latency + 1)
        if out is None:
            print(f"FAIL: no PCS word for ADC word {index}")
            return 1
        want = acc.BITS_OF_LEVEL[sent[index * acc.PAR:(index + 1) * acc.PAR]]
        lane_errors += int(acc.POPCOUNT[np.asarray(out) ^ want].sum())
        lane_bits += 2 * acc.PAR

    # float lane, designed for the amplitude and noise at the ADC
    scaled = dict(params)
    scaled["amplitude_lsb"] = params["amplitude_lsb"] * gain
    sigma = params["result"]["noise_sigma_lsb"] * gain
    fixed_point = prep.get("fixed_point", False)
    design = acc.design_for(scaled, sigma, prep.get("target_a"), fixed_point)
    decided = acc.float_lane(x, design)
    keep = slice(first * acc.PAR, (words - 1) * acc.PAR)
    float_errors = acc.bit_errors(decided[keep], sent[keep])
    float_bits = 2 * (keep.stop - keep.start)

    lane = lane_errors / lane_bits
    ref = float_errors / float_bits
    snr_db = params["snr_db"]
    print(f"channel loss {params['loss_db']} dB, SNR {snr_db:.2f} dB, {words} words, "
          f"last {args.measure_words} counted, VGA code {code} ({20 * np.log10(gain):.2f} dB)")
    print(f"lane BER {lane:.3e} ({lane_errors} bit errors in {lane_bits} bits), adapted coefficients")
    print(f"float BER {ref:.3e} ({float_errors} bit errors in {float_bits} bits), designed coefficients")

    points = []
    for step in np.arange(-6.0, 1.01, 0.5):
        level = snr_db + step
        ber, _, _ = acc.float_ber(scaled, acc.design_for(scaled, acc.sigma_of_snr(level, scaled["amplitude_lsb"]),
                                                         prep.get("target_a"), fixed_point),
                                  level, args.sweep_symbols, args.seed)
        points.append((level, ber))
    float_snr = acc.snr_at_ber(points, lane)
    status = 0
    if lane_errors < args.min_errors:
        print(f"FAIL: {lane_errors} lane bit errors are too few to judge")
        status = 1
    if float_snr is None:
        print(f"FAIL: the float sweep from {snr_db - 6:.2f} to {snr_db + 1:.2f} dB does not cross "
              f"the lane BER {lane:.3e}")
        return 1
    penalty = snr_db - float_snr
    print(f"float model reaches the lane BER at {float_snr:.2f} dB: SNR difference {penalty:.2f} dB "
          f"(limit {acc.MAX_PENALTY_DB} dB)")
    if penalty > acc.MAX_PENALTY_DB:
        print(f"FAIL: SNR difference {penalty:.2f} dB above {acc.MAX_PENALTY_DB} dB")
        status = 1
    return status


if __name__ == "__main__":
    sys.exit(main())
