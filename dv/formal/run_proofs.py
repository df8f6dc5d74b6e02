#!/usr/bin/env python3
"""Run the tasks of SymbiYosys proofs and report each one.

A task passes only when the solver log ends in DONE (PASS). A failed
assertion, an error, a tool that cannot start, or a task still running at
its time bound fails the run. The last case is reported as undecided.
"""

import argparse
import concurrent.futures
import pathlib
import re
import subprocess
import sys
import time

DONE_LINE = re.compile(r"DONE \((\w+)")


def list_tasks(sby, sby_file):
    result = subprocess.run(
        [sby, "--dumptasks", sby_file.name],
        cwd=sby_file.parent,
        capture_output=True,
        text=True,
        check=False,
    )
    if result.returncode != 0:
        return None
    tasks = result.stdout.split()
    return tasks if tasks else [""]


def run_task(sby, sby_file, task, out_dir, time_bound):
    name = sby_file.stem + (f"_{task}" if task else "")
    # Tasks of one file run at once, so each gets a folder of its own for the
    # status database that sby keeps beside its work folder.
    work = out_dir / name / sby_file.stem
    work.parent.mkdir(parents=True, exist_ok=True)
    log = out_dir / f"{name}.log"
    command = [sby, "-f", "--prefix", str(work.resolve()), sby_file.name]
    if task:
        command.append(task)
    start = time.monotonic()
    with open(log, "w") as handle:
        try:
            process = subprocess.run(
                ["timeout", "--kill-after=30", str(time_bound)] + command,
                cwd=sby_file.parent,
                stdout=handle,
                stderr=subprocess.STDOUT,
                check=False,
            )
            code = process.returncode
        except OSError as error:
            handle.write(f"cannot start: {error}\n")
            code = -1
    seconds = time.monotonic() - start
    text = log.read_text(errors="replace")
    done = DONE_LINE.findall(text)
    if code in (124, 137):
        result = "undecided"
        detail = f"no result within {time_bound} s"
    elif done and all(status == "PASS" for status in done) and code == 0:
        result = "passed"
        detail = ""
    elif done and done[-1] in ("UNKNOWN", "TIMEOUT"):
        result = "undecided"
        detail = f"solver returned {done[-1]}"
    else:
        result = "failed"
        detail = f"status {done[-1] if done else 'missing'}, exit code {code}"
    return name, result, seconds, detail, log


def read_list(path):
    # One proof file a line, relative to the list, optionally with its task
    # after a colon. A hash starts a comment.
    entries = []
    for line in path.read_text().splitlines():
        text = line.split("#", 1)[0].strip()
        if text:
            entries.append(str(path.parent / text))
    return entries


def split_entry(entry):
    file_name, _, task = str(entry).partition(":")
    return pathlib.Path(file_name), task


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--sby", default="sby")
    parser.add_argument("--out", type=pathlib.Path, required=True)
    parser.add_argument("--timeout", type=int, default=1200, help="seconds per task")
    parser.add_argument("--jobs", type=int, default=2, help="tasks run at once")
    parser.add_argument("--list", type=pathlib.Path, action="append", default=[],
                        help="file of proofs, one FILE.sby or FILE.sby:TASK a line")
    parser.add_argument("proofs", nargs="*", help="FILE.sby or FILE.sby:TASK")
    args = parser.parse_args()

    entries = list(args.proofs)
    for list_file in args.list:
        entries.extend(read_list(list_file))
    if not entries:
        print("formal: no proof given")
        return 1
    args.out.mkdir(parents=True, exist_ok=True)

    # TASK LIST
    jobs = []
    failures = []
    for entry in entries:
        sby_file, task = split_entry(entry)
        tasks = list_tasks(args.sby, sby_file) if sby_file.is_file() else None
        if tasks is None:
            failures.append((str(entry), "failed", 0.0, "cannot list the tasks", None))
            continue
        if task and task not in tasks:
            failures.append((str(entry), "failed", 0.0, "no such task", None))
            continue
        jobs.extend((sby_file, name) for name in ([task] if task else tasks))

    for name, result, _, detail, _ in failures:
        print(f"{result:9s} {name} ({detail})", flush=True)

    # RUNS
    start = time.monotonic()
    results = list(failures)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [
            pool.submit(run_task, args.sby, sby_file, task, args.out, args.timeout)
            for sby_file, task in jobs
        ]
        for future in concurrent.futures.as_completed(futures):
            name, result, seconds, detail, log = future.result()
            results.append((name, result, seconds, detail, log))
            note = f" ({detail}, log {log})" if result != "passed" else ""
            print(f"{result:9s} {name} {seconds:.0f} s{note}", flush=True)

    # SUMMARY
    counts = {kind: sum(1 for entry in results if entry[1] == kind)
              for kind in ("passed", "failed", "undecided")}
    print(f"formal: {counts['passed']} passed, {counts['failed']} failed, "
          f"{counts['undecided']} undecided, {time.monotonic() - start:.0f} s wall")
    return 0 if counts["passed"] == len(results) and results else 1


if __name__ == "__main__":
    sys.exit(main())
