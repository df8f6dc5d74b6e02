#!/usr/bin/env python3
"""Check a lane trace against the model, then check from the model that the engine did what the test meant.

The trace check makes the lane and the model agree on every port. The replay
here counts what the model's engine did in that run, so that a test of a
running group fails when the group never moved and a test of a frozen group
fails when it wrote anything.
"""

import argparse
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))
import check_trace  # noqa: E402
import nrx_model  # noqa: E402

GROUP_NAMES = ("ffe", "target", "levels")


def replay(path):
    """Engine activity of the model over the trace, per group."""
    lines = Path(path).read_text().splitlines()
    name = check_trace.HEADER.match(lines[0].strip()).group(1)
    cfg = nrx_model.CONFIGS[name]
    lane = nrx_model.Lane(cfg)
    activity = {g: {"writes": 0, "moves": 0, "owned_edges": 0} for g in GROUP_NAMES}
    activity["ffe"]["swaps"] = 0
    before = None
    for lineno, line in enumerate(lines[1:], start=2):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        row = check_trace.parse_line(line, lineno, cfg)
        if not row["rst_n"]:
            lane.port_reset()
        lane.outputs(check_trace.inputs_of(row).apb)
        lane.step(check_trace.inputs_of(row))
        engine = lane.adapt
        bank, levels = engine.bank, engine.levels
        activity["ffe"]["writes"] += bank.write
        activity["ffe"]["swaps"] += bank.swap
        activity["target"]["writes"] += levels.target_write
        activity["levels"]["writes"] += bin(levels.level_write).count("1")
        now = (list(engine.tap), engine.target, list(engine.level))
        for g, (old, new) in enumerate(zip(before or now, now)):
            if old != new:
                activity[GROUP_NAMES[g]]["moves"] += 1
        for g in range(3):
            activity[GROUP_NAMES[g]]["owned_edges"] += engine.owns[g]
        before = now
    final = {"tap": list(lane.adapt.tap), "target": lane.adapt.target, "level": list(lane.adapt.level)}
    return activity, final


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("trace")
    parser.add_argument("--running", default="",
                        help="comma-separated groups released in the test (ffe, target, levels)")
    parser.add_argument("--min-moves", type=int, default=2,
                        help="integer changes a running group must show")
    args = parser.parse_args(argv)

    code = check_trace.check(args.trace, set())
    if code:
        return code

    running = {name for name in args.running.split(",") if name}
    unknown = running - set(GROUP_NAMES)
    if unknown:
        print(f"FAIL: unknown groups {sorted(unknown)}")
        return 1
    activity, final = replay(args.trace)
    print(f"engine activity in the model: {activity}")
    print(f"engine integers at the end: {final}")
    failures = []
    for g in GROUP_NAMES:
        seen = activity[g]
        if g in running:
            if seen["owned_edges"] == 0:
                failures.append(f"{g} never ran")
            if seen["moves"] < args.min_moves:
                failures.append(f"{g} moved {seen['moves']} times, fewer than {args.min_moves}")
            if g == "ffe" and seen["swaps"] == 0:
                failures.append("the engine never swapped the FFE bank")
        else:
            if seen["owned_edges"] or seen["writes"] or seen.get("swaps", 0):
                failures.append(f"{g} is frozen but owned {seen['owned_edges']} edges and wrote {seen['writes']} values")
    for failure in failures:
        print(f"FAIL {args.trace}: {failure}")
    if failures:
        return 1
    print(f"PASS {args.trace}: running groups {sorted(running) or 'none'}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
