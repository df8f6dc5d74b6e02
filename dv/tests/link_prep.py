#!/usr/bin/env python3
"""Write the waveform, the register set-up and the limits of one link test case."""

import argparse
import json
import subprocess
import sys
from pathlib import Path

import numpy as np
import yaml

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))
import channel  # noqa: E402
import float_model  # noqa: E402

# Shipped and proof configurations: P, taps, pre-cursor taps
CONFIGS = {
    "NRX_CFG_LR": (128, 24, 3),
    "NRX_CFG_LL": (128, 12, 3),
    "NRX_CFG_LR_P8": (8, 6, 1),
    "NRX_CFG_LL_P8": (8, 4, 1),
    "NRX_CFG_LL_P4": (4, 4, 1),
}


def register_addresses():
    spec = yaml.safe_load((ROOT / "sw" / "nrx_regs.yaml").read_text())
    addresses = {}
    for block in spec["blocks"]:
        for reg in block.get("registers", []):
            base = block["base"] + reg["offset"]
            if "count_max" in reg:
                for index in range(reg["count_max"]):
                    addresses[f"{block['name']}.{reg['name']}[{index}]"] = base + 4 * index
            else:
                addresses[f"{block['name']}.{reg['name']}"] = base
    return addresses


def to_field(value, width):
    return int(value) & ((1 << width) - 1)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", required=True, type=Path)
    parser.add_argument("--cfg", required=True, choices=sorted(CONFIGS))
    parser.add_argument("--out", required=True, type=Path)
    args = parser.parse_args()

    case = json.loads(args.case.read_text())
    par, taps, pre_taps = CONFIGS[args.cfg]
    args.out.mkdir(parents=True, exist_ok=True)
    prefix = str(args.out / "channel")
    words = case["words"] if "words" in case else case["symbols"] // par

    # Waveform
    command = [sys.executable, str(ROOT / "dv" / "model" / "channel.py"), "--out", prefix,
               "--par", str(par), "--words", str(words + 8)] + case.get("channel", [])
    subprocess.run(command, check=True)
    params = json.loads(Path(prefix + ".json").read_text())

    # Equalizer: main cursor only on the flat channel, else the float model's design,
    # at main cursor 1.0 or at the scale that fits the register widths
    if case.get("design", "main") == "main":
        coef = [256 if t == pre_taps else 0 for t in range(taps)]
        target = 0
        levels = [-96, -32, 32, 96]
    else:
        pulse, cursor = channel.pulse_response(params)
        samples = channel.cursor_taps(pulse, cursor, pre=pre_taps + 2, post=taps + 8)
        sigma = max(params["result"]["noise_sigma_lsb"], 0.5)
        fixed_a = case.get("target")
        design = float_model.design_taps(samples, pre_taps + 2, taps, pre_taps,
                                         params["amplitude_lsb"], sigma, a=fixed_a,
                                         fixed_point=case.get("fixed_point", False))
        coef = [int(value) for value in design.taps_q]
        target = design.target_q
        levels = [int(value) for value in design.levels_q]

    # Register set-up: taps into the shadow bank, swap, levels, target, fixed
    # code, front-end codes and data mode
    addresses = register_addresses()
    writes = []
    for t, value in enumerate(coef):
        writes.append((addresses[f"ffe.SHADOW[{t}]"], to_field(value, 10)))
    writes.append((addresses["ffe.SWAP"], 1))
    for m, value in enumerate(levels):
        writes.append((addresses[f"levels.LEVEL[{m}]"], to_field(value, 8)))
    writes.append((addresses["levels.TARGET"], to_field(target, 8)))
    code = case.get("code", 0) & 0x3F
    writes.append((addresses["cdr.CTRL"], 0x1 | (code << 8)))
    vga = case.get("vga", 0)
    ctle = case.get("ctle", 0)
    writes.append((addresses["agc.CTRL"], (vga << 8) | (ctle << 16)))
    precode = 1 if params["precode"] else 0
    writes.append((addresses["demap.CTRL"], 0x2 | precode))
    with open(args.out / "setup.txt", "w") as handle:
        for addr, data in writes:
            handle.write(f"{addr:03x} {data:08x}\n")

    # Limits for the testbench
    limits = dict(case.get("limits", {}))
    if limits.pop("ser_theory", False):
        limits["ser_theory"] = params["ser_theory"]
    limits["words"] = words
    with open(args.out / "limits.txt", "w") as handle:
        for key, value in limits.items():
            handle.write(f"{key} {value!r}\n")

    summary = {"cfg": args.cfg, "words": words, "coef": coef, "target": target,
               "levels": levels, "fixed_point": case.get("fixed_point", False), "limits": limits}
    (args.out / "prep.json").write_text(json.dumps(summary, indent=2) + "\n")
    print(json.dumps(summary))


if __name__ == "__main__":
    main()
