#!/usr/bin/env python3
"""Check a lane trace against the model, then check from the model that the engine did what the test meant.

The trace check makes the lane and the model agree on every port. The replay
here counts what the model's engine did in that run, so that a test of a
running group fails when the group never moved and a test of a frozen group
fails when it wrote anything.

With --symbols the replay also follows the symbol error rate of the model's
final decisions over time (MLSE in LR, look-ahead DFE in LL), which exist
before data mode too, and judges each rise of a group's settled flag: the
errors of the window before the rise must not be clearly fewer than those of
the window before that, because a falling error rate means the cold start was
still converging. Every group that ran must rise at least once.
"""

import argparse
import math
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))
import check_trace  # noqa: E402
import nrx_model  # noqa: E402

GROUP_NAMES = ("ffe", "target", "levels", "gain")
MAX_OFFSET = 4  # symbols a word may sit from its place in the line, after slips


def word_errors(decisions, line, index, last_offset):
    """Symbol errors of decided word index against the line, and its offset.

    The offset moves from the last word's only where another one has fewer
    than half the errors, so a slip moves it and a word of many errors at
    every offset does not.
    """
    par = decisions.size
    counts = {}
    for offset in range(-MAX_OFFSET, MAX_OFFSET + 1):
        start = index * par + offset
        if 0 <= start and start + par <= line.size:
            counts[offset] = int(np.count_nonzero(decisions != line[start:start + par]))
    best = min(counts, key=lambda offset: (counts[offset], abs(offset - last_offset)))
    offset = last_offset if last_offset in counts and 2 * counts[best] >= counts[last_offset] else best
    return counts[offset], offset


def judge_settle(settle, window):
    cfg, errors, rises, ran = settle
    failures = []
    symbols_per_window = window * cfg.par
    print(f"symbol errors of the decided words, windows of {window} words:")
    for first in range(0, errors.size, window):
        print(f"  words {first} to {min(first + window, errors.size) - 1}: {int(errors[first:first + window].sum())}")
    for name in GROUP_NAMES:
        if name in ran and not rises[name]:
            failures.append(f"{name} ran but its settled flag never rose")
        for edge, words in rises[name]:
            if words < 2 * window:
                early = late = None
            else:
                early = int(errors[words - 2 * window:words - window].sum())
                late = int(errors[words - window:words].sum())
            after = int(errors[words:words + window].sum()) if words + window <= errors.size else None
            print(f"{name} settled rose at edge {edge} after {words} decided words: errors {early} and "
                  f"{late} in the two windows before, {after} in the window after "
                  f"({symbols_per_window} symbols a window)")
            if early is None:
                failures.append(f"{name} settled at edge {edge}, only {words} words after the start")
            elif early - late > 3.0 * math.sqrt(early + late) and early > 1.2 * late:
                failures.append(f"{name} settled at edge {edge} while the error count was still falling "
                                f"({early} then {late} in {window}-word windows)")
    return failures


def replay(path, line_symbols=None):
    """Engine activity of the model over the trace, per group, and with line_symbols the settle data."""
    lines = Path(path).read_text().splitlines()
    name = check_trace.HEADER.match(lines[0].strip()).group(1)
    cfg = nrx_model.CONFIGS[name]
    lane = nrx_model.Lane(cfg)
    activity = {g: {"writes": 0, "moves": 0, "owned_edges": 0} for g in GROUP_NAMES}
    activity["ffe"]["swaps"] = 0
    before = None
    errors = []
    offset = 0
    rises = {g: [] for g in GROUP_NAMES}
    ran = set()
    settled_before = [0] * len(GROUP_NAMES)
    for lineno, line in enumerate(lines[1:], start=2):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        row = check_trace.parse_line(line, lineno, cfg)
        if not row["rst_n"]:
            lane.port_reset()
        lane.outputs(check_trace.inputs_of(row).apb)
        lane.step(check_trace.inputs_of(row))
        engine = lane.adapt
        if line_symbols is not None:
            final = lane.mlse_line[-1] if cfg.has_mlse else lane.dec_line[0]
            if lane.dp_rst_n and final.valid:
                count, offset = word_errors(np.asarray(final.data[0]), line_symbols, len(errors), offset)
                errors.append(count)
            for g in range(len(GROUP_NAMES)):
                if engine.owns[g]:
                    ran.add(GROUP_NAMES[g])
                if engine.settled[g] and not settled_before[g]:
                    rises[GROUP_NAMES[g]].append((row["cycle"], len(errors)))
            settled_before = list(engine.settled)
        bank, levels = engine.bank, engine.levels
        gain_taps = engine.gain  # with the first post-cursor under preset 0's rules
        # a burst writes every tap, but only a group copied from its accumulators writes values
        tap_group = 3 if bank.tap in gain_taps else 0
        copied = engine.burst is not None and tap_group in engine.burst[2]
        activity[GROUP_NAMES[tap_group]]["writes"] += bank.write and copied
        # a swap belongs to the FFE group when it runs, else to the gain group
        activity["ffe" if engine.owns[0] else "gain"]["swaps"] = (
            activity["ffe" if engine.owns[0] else "gain"].get("swaps", 0) + bank.swap)
        activity["target"]["writes"] += levels.target_write
        activity["levels"]["writes"] += bin(levels.level_write).count("1")
        taps = list(engine.tap)
        now = (taps, engine.target, list(engine.level))
        old = before or now
        moved_taps = {t for t in range(len(taps)) if taps[t] != old[0][t]}
        if moved_taps - set(gain_taps):
            activity["ffe"]["moves"] += 1
        if moved_taps & set(gain_taps):
            activity["gain"]["moves"] += 1
        if now[1] != old[1]:
            activity["target"]["moves"] += 1
        if now[2] != old[2]:
            activity["levels"]["moves"] += 1
        for g in range(len(GROUP_NAMES)):
            activity[GROUP_NAMES[g]]["owned_edges"] += engine.owns[g]
        before = now
    final = {"tap": list(lane.adapt.tap), "target": lane.adapt.target, "level": list(lane.adapt.level)}
    return activity, final, (cfg, np.array(errors), rises, ran)


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("trace")
    parser.add_argument("--running", default="",
                        help="comma-separated groups released in the test (ffe, target, levels, gain)")
    parser.add_argument("--lost", default="",
                        help="comma-separated groups released whose turns are all lost (the target in start-up mode)")
    parser.add_argument("--min-moves", type=int, default=2,
                        help="integer changes a running group must show")
    parser.add_argument("--symbols", help="line symbols of the run; judge each rise of settled")
    parser.add_argument("--window", type=int, default=200, help="words in a window of the settle judgement")
    args = parser.parse_args(argv)

    code = check_trace.check(args.trace, set())
    if code:
        return code

    running = {name for name in args.running.split(",") if name}
    lost = {name for name in args.lost.split(",") if name}
    unknown = (running | lost) - set(GROUP_NAMES)
    if unknown:
        print(f"FAIL: unknown groups {sorted(unknown)}")
        return 1
    line_symbols = None
    if args.symbols:
        line_symbols = np.frombuffer(Path(args.symbols).read_bytes(), dtype=np.uint8).astype(np.int64) & 3
    activity, final, settle = replay(args.trace, line_symbols)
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
        elif g in lost:
            if seen["owned_edges"] == 0:
                failures.append(f"{g} never ran")
            # the load from the table may move the integer part once
            if seen["writes"] or seen["moves"] > 1:
                failures.append(f"{g} ran with its turns lost but wrote {seen['writes']} values and moved "
                                f"{seen['moves']} times")
        else:
            if seen["owned_edges"] or seen["writes"] or seen.get("swaps", 0):
                failures.append(f"{g} is frozen but owned {seen['owned_edges']} edges and wrote {seen['writes']} values")
    if args.symbols:
        failures += judge_settle(settle, args.window)
    for failure in failures:
        print(f"FAIL {args.trace}: {failure}")
    if failures:
        return 1
    print(f"PASS {args.trace}: running groups {sorted(running) or 'none'}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
