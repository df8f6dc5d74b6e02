import argparse
import json
import math
import sys
import time
from dataclasses import replace
from multiprocessing import Pool

import numpy as np

import startup_model as model

PPMS = (-200.0, 0.0, 200.0)
PHASES = (0.0, 0.25, 0.5, 0.75)
ACQUIRE_BOUND = 20000
DATA_WORDS = 3000
LONG_WORDS = 100000
STEP_UI = 0.45


def start(job):
    try:
        return run_job(job)
    except Exception as error:  # a crashed run is listed as failing, never left out
        kind, name, ppm, phase = job[:4]
        return [{"kind": kind, "line": name, "ppm": ppm, "phase": phase, "rule": rule_name(loop),
                 "state": "CRASH " + repr(error), "detect": -1, "lock": -1, "data": -1, "preset": -1,
                 "errors": 0, "counted": 0, "mlse_errors": 0, "mlse_counted": 0, "clipped": 0,
                 "slips": 0, "kicks": 0, "freq_ppm": float("nan"), "code_ppm": float("nan"),
                 "main": float("nan"), "seconds": 0.0} for loop in job[9]]


def rule_name(loop):
    return f"{loop['lock_rule']}/{loop['trust_rule']}"


def run_job(job):
    kind, name, ppm, phase, seed, mismatch, data_words, step = job[:8]
    rule, loops = job[8:10]
    began = time.time()
    options = model.Options(ppm=ppm, start_phase=phase, seed=seed, data_words=data_words,
                            words=model.DATA_BOUND + data_words + 2000, phase_step=step,
                            detect_rule=rule, **loops[0],
                            mismatch=model.Mismatch.drawn(seed) if mismatch else None)
    lane = model.StartupModel(model.LINES[name], options)
    if len(loops) == 1:
        return [row_of(job, loops[0], lane.run(), began)]

    # The rules part at the phase step, so the acquisition before it is run once. A trust exit
    # is run only where the present gate's run shows a word or window it would have taken
    # differently; elsewhere its lane is that run, word for word.
    first = [loop for loop in loops if loop["trust_rule"] == "present"]
    exits = [loop for loop in loops if loop["trust_rule"] != "present"]
    ran = list(first)
    if exits and ({"lock_rule": "rtl", "trust_rule": "present"} not in first
                  or any(loop["lock_rule"] != "rtl" for loop in exits)):
        raise ValueError("a trust exit runs under the rtl lock rule beside rtl/present")

    def more(result):
        if result.diverge is None:
            return []
        taken = [loop for loop in exits if result.diverge[loop["trust_rule"]] >= 0]
        ran.extend(taken)
        return [lambda opt, loop=loop: replace(opt, **loop) for loop in taken]

    variants = [lambda opt, loop=loop: replace(opt, **loop) for loop in first]
    results = model.run_branches(lane, "PHASE", variants, more)
    rows = {rule_name(loop): row_of(job, loop, result, began) for loop, result in zip(ran, results)}
    for loop in exits:
        name = rule_name(loop)
        if name not in rows:
            base = rule_name({"lock_rule": loop["lock_rule"], "trust_rule": "present"})
            rows[name] = dict(rows[base], rule=name, same_as=base)
    return [rows[rule_name(loop)] for loop in loops]


def row_of(job, loop, result, began):
    kind, name, ppm, phase, seed, mismatch = job[:6]
    row = {"kind": kind, "rule": rule_name(loop), "line": name, "ppm": ppm, "phase": phase,
           "mismatch": mismatch,
           "state": result.state, "detect": result.detect_word, "lock": result.lock_word,
           "data": result.data_word,
           "preset": result.preset, "errors": result.errors, "counted": result.counted,
           "mlse_errors": result.mlse_errors, "mlse_counted": result.mlse_counted,
           "clipped": result.clipped, "slips": result.slips, "kicks": result.kicks,
           "freq_ppm": result.freq_ppm_mean,
           "code_ppm": result.code_ppm, "main": result.main_value, "main_tap": result.main_tap,
           "first_drift": result.c_first_drift, "phase_ui": result.sampling_phase,
           "a": result.a, "vga": result.vga, "seconds": time.time() - began}
    if kind == "long" and result.state == "DATA":
        presets, targets = model.build_presets()
        chosen = presets[result.preset]
        ratio = chosen[model.FIRST_PRE] / chosen[model.MAIN]
        post = held_a = None
        if result.preset == 0:
            post, held_a = chosen[model.FIRST_POST] / chosen[model.MAIN], targets[0]
        line = model.LINES[name]
        rule, best = model.phase_reference_cost(line, ratio, result.sampling_phase, result.vga,
                                                post, held_a)
        row["rule_cost_db"] = rule
        row["adapted_cost_db"] = model.adapted_cost(line, result.taps, result.a,
                                                    result.sampling_phase, result.vga, best)
        row["rounding_db"], row["adaptation_db"] = model.adapted_parts(
            line, ratio, result.taps, result.a, result.sampling_phase, result.vga, best, post, held_a)
        row["gain_track"] = model.detector_gain(line, result.taps, result.levels, result.a,
                                                result.sampling_phase, result.vga)
        row["gain_acquire"] = model.detector_gain(line, chosen, model.GRID,
                                                  model._targets()[result.preset],
                                                  result.sampling_phase, result.vga)
        row["max_tap"] = int(np.max(np.abs(np.floor(result.taps + 0.5))))
    return row


def passes(row):
    if row["state"] != "DATA" or row["data"] < 0 or row["data"] > model.DATA_BOUND:
        return False
    if row["lock"] > ACQUIRE_BOUND:
        return False
    if row["mlse_errors"] or math.isnan(row["code_ppm"]):
        return False
    return abs(row["code_ppm"] - row["ppm"]) <= 1.0


def jobs(quick):
    lines = ("flat", "flat_bw45", "loss12", "loss22", "loss30")
    long_words = LONG_WORDS // 10 if quick else LONG_WORDS
    listed = [("long", name, 200.0, 0.25, 41, False, long_words, 0.0) for name in lines]
    for name in lines + ("flat_bw45_19lsb", "flat_bw45_12lsb"):
        for ppm in PPMS:
            for index, phase in enumerate(PHASES):
                listed.append(("start", name, ppm, phase, 1 + index, False, DATA_WORDS, 0.0))
    for ppm in PPMS:
        for index, phase in enumerate(PHASES):
            listed.append(("mismatch", "loss22", ppm, phase, 21 + index, True, DATA_WORDS, 0.0))
    for name in ("loss12", "loss22", "loss30"):
        listed.append(("step", name, 0.0, 0.0, 31, False, DATA_WORDS, STEP_UI))
    return listed


def table(rows):
    head = ("kind", "line", "ppm", "phase", "state", "detect", "lock", "data", "preset", "slips",
            "kicks", "dfe err", "mlse err/count", "clipped", "freq ppm", "code ppm", "main", "pass")
    print(" | ".join(head))
    for row in rows:
        print(" | ".join([row["kind"], row["line"], f"{row['ppm']:+.0f}", f"{row['phase']:.2f}",
                          row["state"], str(row.get("detect", -1)), str(row["lock"]),
                          str(row["data"]), str(row["preset"]),
                          str(row["slips"]), str(row["kicks"]), str(row["errors"]),
                          f"{row['mlse_errors']}/{row['mlse_counted']}", str(row["clipped"]),
                          f"{row['freq_ppm']:+.2f}", f"{row['code_ppm']:+.2f}",
                          f"{row['main']:.1f}", "yes" if passes(row) else "NO"]))
    print()
    print("long runs: line | words | first pre-cursor ratio drift | main tap | main | max tap |"
          " freq ppm | code ppm | rule cost dB | adapted cost dB (rounding + adaptation) |"
          " detector gain acquire / track")
    for row in rows:
        if row["kind"] != "long" or "rule_cost_db" not in row:
            continue
        print(f"{row['line']} | {row['mlse_counted'] // model.PAR} | {row['first_drift']:+.5f} | "
              f"{row['main_tap']} | {row['main']:.1f} | {row['max_tap']} | {row['freq_ppm']:+.3f} | "
              f"{row['code_ppm']:+.3f} | {row['rule_cost_db']:.2f} | {row['adapted_cost_db']:.2f} "
              f"({row['rounding_db']:.2f} + {row['adaptation_db']:.2f}) | "
              f"{row['gain_acquire']:.0f} / {row['gain_track']:.0f}")


def compare(rows, rules):
    """Passes under each rule, and the starts whose verdict differs from the first rule's."""
    def key(row):
        return (row["kind"], row["line"], row["ppm"], row["phase"])
    first = {key(row): passes(row) for row in rows if row.get("rule") == rules[0]}
    for rule in rules:
        own = [row for row in rows if row.get("rule") == rule and row["kind"] != "long"]
        changed = [row for row in own if passes(row) != first.get(key(row))]
        kicks = sum(row["kicks"] for row in own)
        same = sum("same_as" in row for row in own)
        print(f"{rule}: {sum(passes(row) for row in own)} of {len(own)} pass, {kicks} kicks,"
              f" {len(own) - same} run from the phase step, {same} the present gate's lane")
        for row in changed:
            print(f"    {'now passes' if passes(row) else 'now fails'}: {row['kind']} {row['line']}"
                  f" {row['ppm']:+.0f} ppm {row['phase']:.2f} UI, {row['state']},"
                  f" code {row['code_ppm']:+.2f} ppm, kicks {row['kicks']}")
    for row in rows:
        if row["kind"] == "long":
            print(f"long {row['rule']} {row['line']}: {row['state']}, freq {row['freq_ppm']:+.3f} ppm,"
                  f" kicks {row['kicks']}, MLSE errors {row['mlse_errors']}")


def read_rows(path):
    """The runs of a rows file, one JSON line each."""
    with open(path) as handle:
        return [json.loads(line) for line in handle]


def run_pool(start, listed, processes, rows_path=None):
    """Every row of the listed jobs, on at most three processes. The rows of a
    job are added to rows_path as JSON lines as soon as it finishes."""
    rows = []
    with Pool(min(processes, 3)) as pool:
        for finished in pool.imap_unordered(start, listed):
            rows.extend(finished)
            if rows_path:
                with open(rows_path, "a") as handle:
                    for row in finished:
                        handle.write(json.dumps(row) + "\n")
    return rows


def main():
    parser = argparse.ArgumentParser(description="Start-up matrix of the floating-point lane")
    parser.add_argument("--processes", type=int, default=2)
    parser.add_argument("--quick", action="store_true", help="long runs of a tenth the length")
    parser.add_argument("--only", default="", help="run the jobs of these kinds only (comma-separated)")
    parser.add_argument("--lines", default="", help="run the jobs of these lines only (comma-separated)")
    parser.add_argument("--detect-rule", choices=("hold", "break"), default="hold",
                        help="signal detect rule: a word between the levels holds or breaks the run")
    defaults = model.Options()
    parser.add_argument("--lock-rule", choices=("rtl", "model"), default=defaults.lock_rule,
                        help="phase lock and kick: the unit's lock flag and kick or the scheme's escape")
    parser.add_argument("--trust-rule", choices=("steady", "window", "present"),
                        default=defaults.trust_rule, help="integral trust gate exit (startup_model.Options)")
    parser.add_argument("--rules", default="",
                        help="run every start under each of these lock/trust rules, such as"
                             " model/present,rtl/steady (comma-separated)")
    parser.add_argument("--rows", help="write each finished run to this file as a JSON line")
    parser.add_argument("--table", help="print the table of a rows file and stop")
    args = parser.parse_args()
    if args.table:
        rows = read_rows(args.table)
        order = ("start", "mismatch", "step", "long")
        rows.sort(key=lambda row: order.index(row["kind"]))
        table(rows)
        return 0
    kinds = args.only.split(",") if args.only else None
    names = args.lines.split(",") if args.lines else None
    loops = [{"lock_rule": args.lock_rule, "trust_rule": args.trust_rule}]
    if args.rules:
        loops = [dict(zip(("lock_rule", "trust_rule"), rule.split("/")))
                 for rule in args.rules.split(",")]
    listed = [job + (args.detect_rule, loops) for job in jobs(args.quick)
              if (kinds is None or job[0] in kinds) and (names is None or job[1] in names)]
    began = time.time()
    rows = run_pool(start, listed, args.processes, args.rows)
    order = ("start", "mismatch", "step", "long")
    rows.sort(key=lambda row: order.index(row["kind"]))
    if len(loops) > 1:
        compare(rows, [rule_name(loop) for loop in loops])
        return 1 if any(row["state"].startswith("CRASH") for row in rows) else 0
    table(rows)
    starts = [row["seconds"] for row in rows if row["kind"] != "long"]
    print(f"\n{len(rows)} runs in {time.time() - began:.0f} s, one start {np.median(starts):.0f} s"
          f" median, {max(starts):.0f} s at most")
    failed = [row for row in rows if row["kind"] != "long" and not passes(row)]
    print(f"{len(rows) - len(failed)} of {len(rows)} pass" if not failed else
          f"{len(failed)} of {len(rows)} fail")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
