#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the RTL and run its test."""

import argparse
import concurrent.futures
import difflib
import os
import shutil
import subprocess
import sys
from pathlib import Path
from types import SimpleNamespace

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from mutants_table import TableError, read_table  # noqa: E402
from run_tests import ListError, parse_list, run_one  # noqa: E402

# Folders copied into each tree; everything else is linked
COPIED = ("rtl", "dv")


def make_tree(root, tree):
    if tree.exists():
        shutil.rmtree(tree)
    tree.mkdir(parents=True)
    for entry in sorted(root.iterdir()):
        if entry.name.startswith(".") or entry.name == "build" or tree.is_relative_to(entry):
            continue
        if entry.name in COPIED:
            shutil.copytree(entry, tree / entry.name,
                            ignore=shutil.ignore_patterns("__pycache__", "build"))
        else:
            (tree / entry.name).symlink_to(entry)


def drawn_text(root, table, row):
    """The row's file as it was when the row was drawn, or None without history."""
    key = ",".join(row[column] for column in ("id", "unit", "file", "line")) + ","
    try:
        relative = table.resolve().relative_to(root).as_posix()
        commits = subprocess.run(["git", "log", "--reverse", "--format=%H", f"-S{key}", "--",
                                  relative], cwd=root, capture_output=True, text=True,
                                 check=True).stdout.split()
        if not commits:
            return None
        return subprocess.run(["git", "show", f"{commits[0]}:{row['file']}"], cwd=root,
                              capture_output=True, text=True, check=True).stdout
    except (ValueError, subprocess.CalledProcessError):
        return None


def moved_line(drawn, lines, number, old):
    """Follow the drawn line through the edits since the draw."""
    before = drawn.splitlines()
    after = [line.rstrip("\n") for line in lines]
    matcher = difflib.SequenceMatcher(None, before, after, autojunk=False)
    for tag, start, end, new_start, _ in matcher.get_opcodes():
        if tag == "equal" and start < number <= end:
            moved = new_start + number - start
            return moved if after[moved - 1].strip() == old else None
    return None


def apply(tree, row, drawn=None):
    """Plant the fault; return a note, or raise LookupError if the line is gone."""
    path = tree / row["file"]
    if not path.is_file():
        raise LookupError(f"{row['file']} is gone")
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"])
    note = ""
    if not (0 < number <= len(lines) and lines[number - 1].strip() == row["old"]):
        matches = [index + 1 for index, line in enumerate(lines) if line.strip() == row["old"]]
        # Several lines hold the same text, so the edits since the draw decide
        if len(matches) > 1 and drawn is not None:
            moved = moved_line(drawn, lines, number, row["old"])
            matches = [moved] if moved else []
        if len(matches) != 1:
            raise LookupError(f"{row['file']}:{number} no longer holds the old text"
                              + (f" ({len(matches)} matches elsewhere)" if matches else ""))
        note = f"line moved from {number} to {matches[0]}"
        number = matches[0]
    line = lines[number - 1]
    indent = line[:len(line) - len(line.lstrip())]
    ending = "\n" if line.endswith("\n") else ""
    lines[number - 1] = indent + row["new"] + ending
    path.write_text("".join(lines))
    return note


def run_test(test, tree, out, sim, jobs):
    """Run every seed of the test in the tree; stop at the first one that does not pass."""
    args = SimpleNamespace(out=out, sim=sim)
    for seed in test.seeds:
        result = run_one(test, seed, args, tree, jobs)
        if result.outcome != "pass":
            return result
    return result


def prove(row, proof, gold, gate, out, eqy, timeout):
    """Run the row's equivalence proof of the unchanged against the planted tree."""
    folder = out / row["id"] / "equiv"
    folder.mkdir(parents=True, exist_ok=True)
    text = proof.read_text().format(gold=gold, gate=gate, equiv=gate / "dv" / "mutants" / "equiv")
    config = folder / "proof.eqy"
    config.write_text(text)
    log = folder / "eqy.log"
    with open(log, "w") as stream:
        try:
            code = subprocess.run([eqy, "-f", "-d", str(folder / "work"), str(config)], cwd=folder,
                                  stdout=stream, stderr=subprocess.STDOUT,
                                  timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            return False, f"equivalence proof passed the {timeout} s limit (log: {log})"
    proved = code == 0 and "Successfully proved designs equivalent" in log.read_text()
    return proved, f"equivalence {'proved' if proved else 'not proved'} (log: {log})"


def tidy(folder):
    """Keep only the logs of a judged row, so a run needs the space of a few trees."""
    for path in sorted(folder.rglob("*"), key=lambda entry: len(entry.parts), reverse=True):
        if path.is_symlink() or (path.is_file() and path.suffix != ".log"):
            path.unlink()
        elif path.is_dir() and not any(path.iterdir()):
            path.rmdir()


def judge(row, tests, root, out, sim, proofs):
    try:
        return judge_row(row, tests, root, out, sim, proofs)
    finally:
        if (out / row["id"]).is_dir():
            tidy(out / row["id"])


def judge_row(row, tests, root, out, sim, proofs):
    test = tests.get(row["test"])
    if test is None:
        return "no-test", f"test '{row['test']}' is not in the test list"
    tree = out / row["id"] / "tree"
    make_tree(root, tree)
    try:
        note = apply(tree, row, drawn_text(root, proofs.table, row))
    except LookupError as error:
        return "line-gone", str(error)
    result = run_test(test, tree, (out / row["id"] / "tests").resolve(), sim, 1)
    detail = f"{result.reason} (log: {result.log})" if result.reason else ""
    if note:
        detail = f"{note}; {detail}" if detail else note
    outcome = {"pass": "survived", "fail": "killed", "build": "build-error",
               "timeout": "timeout", "missing": "error"}[result.outcome]

    # A survivor with a proof is equivalent only if the proof passes in this run
    proof = root / "dv" / "mutants" / "equiv" / f"{row['id']}.eqy"
    if outcome == "survived" and proof.is_file():
        proved, detail = prove(row, proof, out / "baseline" / "tree", tree, out, proofs.eqy,
                               proofs.timeout)
        if proved:
            outcome = "equivalent"
    return outcome, detail


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", type=Path, required=True)
    parser.add_argument("--list", type=Path, required=True)
    parser.add_argument("--sim", type=Path, required=True)
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--root", type=Path, default=Path.cwd())
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--eqy", default="eqy", help="equivalence checker for the proofs")
    parser.add_argument("--proof-timeout", type=int, default=1800)
    parser.add_argument("--ci", action="store_true", help="only rows with in_ci set")
    parser.add_argument("--ids", default="", help="only these ids, comma separated")
    args = parser.parse_args()

    root = args.root.resolve()
    out = args.out.resolve()
    sim = args.sim.resolve()
    try:
        rows = read_table(args.table)
        tests = {test.name: test for test in parse_list(args.list)}
    except (TableError, ListError, OSError) as error:
        print(f"error: {error}")
        return 1

    if args.ci:
        rows = [row for row in rows if row["in_ci"] == "1"]
    if args.ids:
        wanted = set(args.ids.split(","))
        rows = [row for row in rows if row["id"] in wanted]
    if not rows:
        print("mutants: no row selected" + (" for CI" if args.ci else ""))
        return 0 if args.ci else 1

    # BASELINE
    # Each test must pass on an unchanged copy, or its kills mean nothing.
    baseline = {}
    tree = out / "baseline" / "tree"
    make_tree(root, tree)
    names = sorted({row["test"] for row in rows if row["test"] in tests})
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {name: pool.submit(run_test, tests[name], tree,
                                     (out / "baseline" / "tests").resolve(), sim, 1)
                   for name in names}
        for name, future in futures.items():
            baseline[name] = future.result()
            if baseline[name].outcome != "pass":
                print(f"BASELINE FAIL {name}: {baseline[name].reason} (log: {baseline[name].log})")

    # MUTANTS
    results = {}
    runnable = [row for row in rows
                if row["test"] not in baseline or baseline[row["test"]].outcome == "pass"]
    for row in rows:
        if row not in runnable:
            results[row["id"]] = ("baseline-fail", f"test {row['test']} fails unchanged")
    # Rows with an equivalence proof take longest, so they start first
    equiv = root / "dv" / "mutants" / "equiv"
    order = sorted(runnable, key=lambda row: not (equiv / f"{row['id']}.eqy").is_file())
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        proofs = SimpleNamespace(eqy=args.eqy, timeout=args.proof_timeout, table=args.table)
        futures = {row["id"]: pool.submit(judge, row, tests, root, out, sim, proofs)
                   for row in order}
        for row in runnable:
            results[row["id"]] = futures[row["id"]].result()

    # REPORT
    counts = {}
    failed = 0
    for row in rows:
        outcome, detail = results[row["id"]]
        waived = outcome == "survived" and row["waiver"].strip()
        label = "survived (waived)" if waived else outcome
        counts[label] = counts.get(label, 0) + 1
        if outcome not in ("killed", "equivalent") and not waived:
            failed += 1
        text = f"{label:17} {row['id']:>3} {row['unit']:8} {row['file']}:{row['line']} {row['operator']}"
        print(text + (f": {detail}" if detail and outcome != "killed" else ""))
        if waived:
            print(f"    waiver: {row['waiver']}")
    order = ["killed", "equivalent", "survived", "survived (waived)", "build-error", "timeout", "line-gone",
             "no-test", "baseline-fail", "error"]
    print(", ".join(f"{counts.get(name, 0)} {name}" for name in order if counts.get(name) or
                    name in ("killed", "survived")))
    print(f"{len(rows)} mutants, {failed} not killed or waived")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
