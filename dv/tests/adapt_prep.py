#!/usr/bin/env python3
"""Write a link test with the adaptation engine: the link set-up, then the engine's registers."""

import argparse
import json
import subprocess
import sys
from pathlib import Path

import yaml

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "tests"))
import link_prep  # noqa: E402

TARGET_WIDTH = 9
ADAPT_MANUAL = 0x2  # seq.CTRL: the software freeze bits alone decide while the sequencer is disabled
FREEZE_ALL = 0xF    # adapt.CTRL freeze bits of the four groups


def target_limit_resets():
    spec = yaml.safe_load((ROOT / "sw" / "nrx_regs.yaml").read_text())
    block = next(block for block in spec["blocks"] if block["name"] == "adapt")
    register = next(reg for reg in block["registers"] if reg["name"] == "TARGET_LIMITS")
    return {field["name"]: int(field["reset"]) for field in register["fields"]}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", required=True, type=Path)
    parser.add_argument("--cfg", required=True, choices=sorted(link_prep.CONFIGS))
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("--ctrl", type=lambda text: int(text, 0),
                        help="adapt.CTRL written last, in place of the case's value")
    parser.add_argument("--interval", type=lambda text: int(text, 0),
                        help="adapt.INTERVAL, in place of the case's value")
    parser.add_argument("--start", type=lambda text: int(text, 0),
                        help="adapt.START, written before adapt.CTRL, in place of the case's value")
    parser.add_argument("--clock-recovery", action="store_true",
                        help="write the case with the clock-recovery preparation, for the sequencer tests")
    parser.add_argument("--seq-ctrl", type=lambda text: int(text, 0),
                        help="seq.CTRL written before the engine's fields; 0x2 (ADAPT_MANUAL) by default, "
                             "nothing with --clock-recovery, where the test enables the sequencer")
    args = parser.parse_args()

    case = json.loads(args.case.read_text())
    prep_script = "cdr_prep.py" if args.clock_recovery else "link_prep.py"
    subprocess.run([sys.executable, str(ROOT / "dv" / "tests" / prep_script), "--case", str(args.case),
                    "--cfg", args.cfg, "--out", str(args.out)], check=True)
    addresses = link_prep.register_addresses()
    prep = json.loads((args.out / "prep.json").read_text())

    # The link set-up writes the target field with 8 bits; write it again at its width
    setup = args.out / "setup.txt"
    lines = setup.read_text().splitlines()
    target_address = f"{addresses['levels.TARGET']:03x}"
    lines = [line for line in lines if not line.startswith(target_address + " ")]
    lines.append(f"{target_address} {link_prep.to_field(prep['target'], TARGET_WIDTH):08x}")

    adapt = case.get("adapt", {})
    ctrl = args.ctrl if args.ctrl is not None else adapt.get("ctrl")
    if isinstance(ctrl, str):
        ctrl = int(ctrl, 0)

    # A disabled sequencer holds every group unless ADAPT_MANUAL is set, and
    # the software freeze bits reset to running. The software flow therefore
    # freezes every group first and then sets ADAPT_MANUAL, so that no group
    # runs before the engine control of the case is written.
    seq_ctrl = args.seq_ctrl if args.seq_ctrl is not None else (None if args.clock_recovery else ADAPT_MANUAL)
    if seq_ctrl is not None:
        if ctrl is None:
            sys.exit("adapt_prep: a case without the clock recovery needs adapt.CTRL")
        lines.append(f"{addresses['adapt.CTRL']:03x} {ctrl | FREEZE_ALL:08x}")
        lines.append(f"{addresses['seq.CTRL']:03x} {seq_ctrl:08x}")

    # A designed target outside the reset target limits would be clamped by
    # the first update, so that side of the limits opens to the end of the
    # field. A limit just past the design still clamps the target as it
    # adapts around it, which the float references, with a free, do not.
    limits = target_limit_resets()
    field_low, field_high = -(1 << (TARGET_WIDTH - 1)), (1 << (TARGET_WIDTH - 1)) - 1
    low = field_low if prep["target"] < limits["MIN"] else limits["MIN"]
    high = field_high if prep["target"] >= limits["MAX"] else limits["MAX"]
    if (low, high) != (limits["MIN"], limits["MAX"]):
        lines.append(f"{addresses['adapt.TARGET_LIMITS']:03x} "
                     f"{link_prep.to_field(low, TARGET_WIDTH) | link_prep.to_field(high, TARGET_WIDTH) << 16:08x}")

    # Extra writes of the case, then the interval and the engine control last
    for name, value in adapt.get("writes", []):
        lines.append(f"{addresses[name]:03x} {int(value, 0) if isinstance(value, str) else value:08x}")
    interval = args.interval if args.interval is not None else adapt.get("interval")
    if interval is not None:
        lines.append(f"{addresses['adapt.INTERVAL']:03x} {interval:08x}")
    start = args.start if args.start is not None else adapt.get("start")
    if isinstance(start, str):
        start = int(start, 0)
    if start is not None:
        lines.append(f"{addresses['adapt.START']:03x} {start:08x}")
    if ctrl is not None:
        lines.append(f"{addresses['adapt.CTRL']:03x} {ctrl:08x}")
    setup.write_text("\n".join(lines) + "\n")

    prep["adapt"] = {"ctrl": ctrl, "interval": interval, "start": start, "seq_ctrl": seq_ctrl,
                     "target_limits": [low, high]}
    prep["fixed_point"] = case.get("fixed_point", prep.get("fixed_point", False))
    (args.out / "prep.json").write_text(json.dumps(prep, indent=2) + "\n")
    print(json.dumps(prep["adapt"]))


if __name__ == "__main__":
    main()
