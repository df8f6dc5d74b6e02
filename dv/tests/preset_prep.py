#!/usr/bin/env python3
"""Write the presets of the start-up model for the tap shape of a build, one preset a line: target (x128), then the taps."""

import argparse
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))
sys.path.insert(0, str(ROOT / "dv" / "tests"))
import startup_model  # noqa: E402
from link_prep import CONFIGS  # noqa: E402


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--cfg", required=True, choices=sorted(CONFIGS))
    parser.add_argument("--out", required=True, type=Path)
    args = parser.parse_args()

    _, taps, pre_taps = CONFIGS[args.cfg]
    try:
        rows, targets = startup_model.build_presets(taps=taps, pre_taps=pre_taps)
    except TypeError:
        sys.exit(f"preset_prep: the start-up model designs no presets for {taps} taps with {pre_taps} pre-cursor taps")
    args.out.parent.mkdir(parents=True, exist_ok=True)
    with open(args.out, "w") as handle:
        for row, target in zip(rows, targets):
            values = " ".join(str(int(v)) for v in row)
            handle.write(f"{int(round(target * 128))} {values}\n")
    print(args.out.read_text(), end="")


if __name__ == "__main__":
    main()
