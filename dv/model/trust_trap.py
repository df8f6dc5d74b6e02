import argparse
import sys
import time
from dataclasses import replace

import numpy as np

import startup_matrix as matrix
import startup_model as model

LINES = ("loss12", "loss22", "loss30")
PPMS = (-200.0, 0.0, 200.0)
OFFSETS = (1.0, 1.5, 2.0, 2.5, 3.0, 4.0)
STEPS = (0.0, 0.5)
RULES = ("present", "window", "steady")
START_PHASE = 0.75
SEED = 4
INJECT_WORDS = {"ADAPT": 512, "DATA": 1024}
HORIZON = 4096
NEAR_PPM = 0.5                 # escaped once the loop's 256-word means stay this close to the line
BLOCK = 256
TRUSTED_SHARE = 0.9            # and this share of the last 1,024 words is trusted


def escape(after, ppm):
    error = -after["freq"] / model.CODES_PER_WORD_PPM - ppm
    blocks = error[:error.size // BLOCK * BLOCK].reshape(-1, BLOCK).mean(axis=1)
    far = np.flatnonzero(np.abs(blocks) >= NEAR_PPM)
    tail = after["trusted"][-1024:]
    settled = after["state"][-1] != model.FAIL and tail.mean() >= TRUSTED_SHARE
    first = (int(far[-1]) + 1) * BLOCK if far.size else 0
    escaped = settled and first <= error.size - 1024
    return {"escaped": bool(escaped), "escape_words": first if escaped else -1,
            "excursion_ppm": float(np.abs(error).max()),
            "final_error_ppm": float(error[-256:].mean()),
            "untrusted_share": float(1.0 - tail.mean())}


def run_job(job):
    """Every disturbance and rule of one line and offset, from one acquisition."""
    name, ppm, state, cases = job
    began = time.time()
    options = model.Options(ppm=ppm, start_phase=START_PHASE, seed=SEED,
                            words=model.DATA_BOUND + INJECT_WORDS[state] + HORIZON, lock_rule="rtl")

    def variant(offset, step, rule):
        return lambda opt: replace(opt, trust_rule=rule, inject_state=state,
                                   inject_words=INJECT_WORDS[state], inject_ppm=offset,
                                   inject_ui=step, inject_horizon=HORIZON)

    # An exit is run only where the present gate's run shows a word or window it would have taken
    # differently; elsewhere its lane is that run, word for word.
    first = [case for case in cases if case[2] == "present"]
    exits = [case for case in cases if case[2] != "present"]
    ran, done = list(first), []

    def more(result):
        case = ran[len(done)]
        done.append(case)
        if result.diverge is None:
            return []
        taken = [other for other in exits
                 if other[:2] == case[:2] and result.diverge[other[2]] >= 0]
        ran.extend(taken)
        return [variant(*other) for other in taken]

    results = model.run_branches(model.StartupModel(model.LINES[name], options), state,
                                 [variant(*case) for case in first], more)
    rows = {}
    for case, result in zip(ran, results):
        offset, step, rule = case
        row = {"line": name, "ppm": ppm, "offset": offset, "step": step, "rule": rule,
               "into": state, "state": result.state, "inject": result.inject_word, "kicks": result.kicks,
               "words": result.words}
        if result.after is None:
            row.update(escaped=False, escape_words=-1, excursion_ppm=float("nan"),
                       final_error_ppm=float("nan"), untrusted_share=float("nan"))
        else:
            row.update(escape(result.after, ppm))
        row["seconds"] = time.time() - began
        rows[case] = row
    for case in exits:
        if case not in rows:
            rows[case] = dict(rows[(case[0], case[1], "present")], rule=case[2], same_as="present")
    return [rows[case] for case in cases]


def start(job):
    try:
        return run_job(job)
    except Exception as error:  # a crashed run is listed as trapped, never left out
        name, ppm, state, cases = job
        return [{"line": name, "ppm": ppm, "offset": offset, "step": step, "rule": rule,
                 "into": state, "state": "CRASH " + repr(error), "inject": -1, "kicks": 0, "words": 0,
                 "escaped": False, "escape_words": -1, "excursion_ppm": float("nan"),
                 "final_error_ppm": float("nan"), "untrusted_share": float("nan"),
                 "seconds": 0.0} for offset, step, rule in cases]


def table(rows):
    print("rule | line | ppm | offset ppm | step UI | into | state | kicks | escaped | words to escape |"
          " largest excursion ppm | final error ppm | untrusted share | lane")
    for row in rows:
        print(f"{row['rule']} | {row['line']} | {row['ppm']:+.0f} | {row['offset']:.1f} | "
              f"{row['step']:.2f} | {row.get('into', 'ADAPT')} | {row['state']} | {row['kicks']} | "
              f"{'yes' if row['escaped'] else 'NO'} | {row['escape_words']} | "
              f"{row['excursion_ppm']:.2f} | {row['final_error_ppm']:+.2f} | "
              f"{row['untrusted_share']:.2f} | {row.get('same_as', 'own')}")
    print()
    for rule in dict.fromkeys(row["rule"] for row in rows):
        own = [row for row in rows if row["rule"] == rule]
        out = [row for row in own if row["escaped"]]
        words = [row["escape_words"] for row in out]
        excursion = [row["excursion_ppm"] for row in own if row["inject"] >= 0]
        same = sum("same_as" in row for row in own)
        print(f"{rule}: {len(out)} of {len(own)} escape ({same} the present gate's lane)"
              + (f", {min(words)} to {max(words)} words" if words else "")
              + (f", largest excursion {max(excursion):.2f} ppm" if excursion else ""))


def main():
    parser = argparse.ArgumentParser(description="Trust-gate trap injections in the start-up model")
    parser.add_argument("--processes", type=int, default=2)
    parser.add_argument("--state", choices=("ADAPT", "DATA"), default="DATA",
                        help="disturb the lane 512 words into ADAPT or 1,024 words into DATA")
    parser.add_argument("--rules", default=",".join(RULES))
    parser.add_argument("--lines", default=",".join(LINES))
    parser.add_argument("--steps", default=",".join(str(step) for step in STEPS))
    parser.add_argument("--offsets", default=",".join(str(offset) for offset in OFFSETS))
    parser.add_argument("--rows", help="write each finished run to this file as a JSON line")
    parser.add_argument("--table", help="print the table of a rows file and stop")
    args = parser.parse_args()
    if args.table:
        rows = matrix.read_rows(args.table)
    else:
        rules = list(dict.fromkeys(["present"] + args.rules.split(",")))
        cases = [(float(offset), float(step), rule) for rule in rules
                 for step in args.steps.split(",") for offset in args.offsets.split(",")]
        listed = [(name, ppm, args.state, cases) for name in args.lines.split(",") for ppm in PPMS]
        rows = matrix.run_pool(start, listed, args.processes, args.rows)
    rows.sort(key=lambda row: (row["rule"], row["line"], row["ppm"], row["step"], row["offset"]))
    table(rows)
    # A trap that holds is the finding of this run, so every finished run exits 0; a crash does not.
    return 1 if any(row["state"].startswith("CRASH") for row in rows) else 0


if __name__ == "__main__":
    sys.exit(main())
