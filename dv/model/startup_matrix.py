import argparse
import json
import math
import sys
import time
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
        return {"kind": kind, "line": name, "ppm": ppm, "phase": phase, "state": "CRASH " + repr(error),
                "detect": -1, "lock": -1, "data": -1, "preset": -1, "errors": 0, "counted": 0,
                "mlse_errors": 0, "mlse_counted": 0, "clipped": 0, "slips": 0, "kicks": 0,
                "freq_ppm": float("nan"), "code_ppm": float("nan"), "main": float("nan"), "seconds": 0.0}


def run_job(job):
    kind, name, ppm, phase, seed, mismatch, data_words, step = job[:8]
    rule = job[8] if len(job) > 8 else "hold"
    began = time.time()
    options = model.Options(ppm=ppm, start_phase=phase, seed=seed, data_words=data_words,
                            words=model.DATA_BOUND + data_words + 2000, phase_step=step,
                            detect_rule=rule,
                            mismatch=model.Mismatch.drawn(seed) if mismatch else None)
    lane = model.StartupModel(model.LINES[name], options)
    result = lane.run()
    row = {"kind": kind, "line": name, "ppm": ppm, "phase": phase, "mismatch": mismatch,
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


def main():
    parser = argparse.ArgumentParser(description="Start-up matrix of the floating-point lane")
    parser.add_argument("--processes", type=int, default=2)
    parser.add_argument("--quick", action="store_true", help="long runs of a tenth the length")
    parser.add_argument("--only", default="", help="run the jobs of these kinds only (comma-separated)")
    parser.add_argument("--lines", default="", help="run the jobs of these lines only (comma-separated)")
    parser.add_argument("--detect-rule", choices=("hold", "break"), default="hold",
                        help="signal detect rule: a word between the levels holds or breaks the run")
    parser.add_argument("--rows", help="write each finished run to this file as a JSON line")
    parser.add_argument("--table", help="print the table of a rows file and stop")
    args = parser.parse_args()
    if args.table:
        with open(args.table) as handle:
            rows = [json.loads(line) for line in handle]
        order = ("start", "mismatch", "step", "long")
        rows.sort(key=lambda row: order.index(row["kind"]))
        table(rows)
        return 0
    kinds = args.only.split(",") if args.only else None
    names = args.lines.split(",") if args.lines else None
    listed = [job + (args.detect_rule,) for job in jobs(args.quick)
              if (kinds is None or job[0] in kinds) and (names is None or job[1] in names)]
    began = time.time()
    rows = []
    with Pool(min(args.processes, 3)) as pool:
        for row in pool.imap_unordered(start, listed):
            rows.append(row)
            if args.rows:
                with open(args.rows, "a") as handle:
                    handle.write(json.dumps(row) + "\n")
    order = ("start", "mismatch", "step", "long")
    rows.sort(key=lambda row: order.index(row["kind"]))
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
