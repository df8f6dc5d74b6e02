#!/usr/bin/env python3
"""Words per second of the lane in the simulator, at P = 128, for both builds.

Each build runs the flat link case twice, with a short and a long waveform,
and the rate is the difference in words over the difference in wall time, so
the compile and the set-up drop out.
"""

import argparse
import json
import os
import subprocess
import sys
import tempfile
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
BUILDS = {"NRX_CFG_LL": "tb_ll", "NRX_CFG_LR": "tb_lr"}


def run_link(sim, config, top, words, folder):
    case = json.loads((ROOT / "dv" / "tests" / "cases" / "flat_speed.json").read_text())
    case["words"] = words
    folder = folder.resolve()
    folder.mkdir(parents=True, exist_ok=True)
    case_file = folder / "case.json"
    case_file.write_text(json.dumps(case))
    subprocess.run([sys.executable, str(ROOT / "dv" / "tests" / "link_prep.py"), "--case",
                    str(case_file), "--cfg", config, "--out", str(folder)], check=True,
                   stdout=subprocess.DEVNULL)
    command = [str(Path(sim).resolve()), "-f", str(ROOT / "rtl" / "nrx_common.f"), "-f",
               str(ROOT / "dv" / "tb" / "nrx_tb.f"), "--top", top, "--seed", "1", "--build-dir",
               str(folder / "build"), "--plusarg", "+test=link", "--plusarg",
               f"+wave={folder}/channel.wave", "--plusarg", f"+symbols={folder}/channel.sym",
               "--plusarg", f"+setup={folder}/setup.txt", "--plusarg",
               f"+limits={folder}/limits.txt"]
    begin = time.monotonic()
    with open(folder / "sim.log", "w") as log:
        result = subprocess.run(command, cwd=folder, stdout=log, stderr=subprocess.STDOUT,
                                env={**os.environ, "NRX_ROOT": str(ROOT)})
    seconds = time.monotonic() - begin
    if result.returncode != 0:
        raise SystemExit(f"{config}: simulation of {words} words failed, see {folder}/sim.log")
    return seconds


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sim", required=True, help="simulation wrapper of the tools folder")
    parser.add_argument("--short", type=int, default=1000)
    parser.add_argument("--long", type=int, default=5000)
    parser.add_argument("--out", type=Path)
    args = parser.parse_args()

    out = args.out or Path(tempfile.mkdtemp(prefix="nrx_speed_"))
    for config, top in BUILDS.items():
        short = run_link(args.sim, config, top, args.short, out / config / "short")
        long = run_link(args.sim, config, top, args.long, out / config / "long")
        if long <= short:
            raise SystemExit(f"{config}: the long run was not slower than the short one")
        rate = (args.long - args.short) / (long - short)
        print(f"{config} simulator: {rate:.0f} words/s "
              f"({args.short} words in {short:.1f} s, {args.long} in {long:.1f} s)")


if __name__ == "__main__":
    main()
