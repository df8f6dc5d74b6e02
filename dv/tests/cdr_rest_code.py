#!/usr/bin/env python3
"""Code at which the clock-recovery loop rests over the jitter-free words of a
jitter run, from its phase trace, held against the eye centre of the line."""

import argparse
import json
import math
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
from link_prep import CONFIGS  # noqa: E402

CODES = 64


def read_limits(path):
    limits = {}
    for line in path.read_text().splitlines():
        if line.strip():
            key, value = line.split()
            limits[key] = float(value)
    return limits


def circular_mean(codes):
    angles = [2 * math.pi * code / CODES for code in codes]
    x = sum(math.cos(angle) for angle in angles)
    y = sum(math.sin(angle) for angle in angles)
    if math.hypot(x, y) < 1e-9 * len(codes):
        sys.exit("the codes spread round the whole UI, so they have no rest code")
    return (math.atan2(y, x) * CODES / (2 * math.pi)) % CODES


def distance(code, other):
    return (code - other + CODES / 2) % CODES - CODES / 2


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True, type=Path,
                        help="run folder with limits.txt, prep.json and the trace")
    parser.add_argument("--trace", default="phase.txt")
    parser.add_argument("--within", type=float, default=4.0,
                        help="codes the rest code may lie from the line's eye centre")
    args = parser.parse_args()

    limits = read_limits(args.dir / "limits.txt")
    prep = json.loads((args.dir / "prep.json").read_text())
    par = CONFIGS[prep["cfg"]][0]
    settle = int(limits["settle_words"])
    jitter_word = int(math.floor(limits["jitter_start_ui"] / par + 0.5))

    # Eye centre of the line, from the phase step at word 0 alone
    phase = 0.0
    for index in range(int(limits["steps"])):
        if limits[f"step{index}_ui"] < 0:
            phase += limits[f"step{index}_amount"]
    centre = (-CODES * phase) % CODES

    codes = []
    offsets = []
    for line in (args.dir / args.trace).read_text().splitlines():
        fields = line.split()
        if len(fields) != 4:
            sys.exit(f"trace line does not parse: {line!r}")
        word = int(fields[0])
        if settle <= word < jitter_word:
            codes.append(int(fields[1]))
            offsets.append(float(fields[2]))
    expected = jitter_word - settle
    if len(codes) != expected:
        sys.exit(f"{len(codes)} jitter-free words in the trace against {expected}")

    rest = circular_mean(codes)
    seen = circular_mean([code - CODES * offset for code, offset in zip(codes, offsets)])
    spread = [distance(code, rest) for code in codes]
    print(f"rest code {rest:.2f} over {len(codes)} jitter-free words "
          f"(codes {rest + min(spread):.0f} to {rest + max(spread):.0f} about it), "
          f"eye centre at code {seen:.2f} in the trace and {centre:.2f} from the line, "
          f"mean offset {sum(offsets) / len(offsets):.4f} UI")
    if abs(distance(seen, centre)) > 0.5:
        sys.exit(f"the trace puts the eye centre at code {seen:.2f}, not {centre:.2f}")
    if abs(distance(rest, centre)) > args.within:
        sys.exit(f"rest code {rest:.2f} is more than {args.within:g} codes "
                 f"from the eye centre at {centre:.2f}")


if __name__ == "__main__":
    main()
