#!/usr/bin/env python3
"""Run the test list under one simulator wrapper, in parallel, and summarize."""

import argparse
import concurrent.futures
import fnmatch
import hashlib
import json
import os
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time
from dataclasses import dataclass, field
from pathlib import Path

DEFAULT_TIMEOUT_S = 600
DEFAULT_BUILD_TIMEOUT_S = 3600
DEFAULT_BUILD_MEMORY_GB = 4.0
OPTION_KEYS = {"pre", "check", "timeout", "random_init", "xfail", "xfail_verilator",
               "skip_verilator", "build_memory"}

# Wrapper exit codes
EXIT_PASS = 0
EXIT_FAIL = 1
EXIT_USAGE = 2
EXIT_BUILD = 3


class ListError(Exception):
    pass


@dataclass
class Test:
    name: str
    filelists: list
    top: str
    seeds: list
    defines: list = field(default_factory=list)
    plusargs: list = field(default_factory=list)
    pre: str = ""
    check: str = ""
    timeout: int = DEFAULT_TIMEOUT_S
    random_init: str = ""
    xfail: str = ""
    xfail_verilator: str = ""
    skip_verilator: str = ""
    build_memory: float = DEFAULT_BUILD_MEMORY_GB  # peak GB of a shared build, for --build-memory
    where: str = ""
    command: str = ""  # a shell command run from the root in place of a simulation


@dataclass
class Build:
    folder: Path
    tests: list
    outcome: str = ""  # pass, build, timeout, missing
    reason: str = ""
    seconds: float = 0.0
    cpu: float = 0.0
    memory: float = 0.0  # GB reserved against --build-memory
    peak: float = 0.0  # GB of the largest process the build ran
    log: Path = None


@dataclass
class Result:
    test: Test
    seed: int
    outcome: str  # pass, fail, build, timeout, missing
    reason: str
    seconds: float
    log: Path
    cpu: dict = field(default_factory=dict)  # processor seconds of each step


# TEST LIST
def parse_seeds(text, where):
    seeds = []
    for part in text.split(","):
        try:
            if "-" in part:
                first, last = (int(value) for value in part.split("-", 1))
                if last < first:
                    raise ValueError
                seeds.extend(range(first, last + 1))
            else:
                seeds.append(int(part))
        except ValueError:
            raise ListError(f"{where}: bad seed list '{text}'") from None
    return seeds


def logical_lines(path):
    pending = ""
    start = 0
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.rstrip()
        if not pending:
            start = number
        if line.endswith("\\"):
            pending += line[:-1] + " "
            continue
        yield start, pending + line
        pending = ""
    if pending:
        raise ListError(f"{path}:{start}: line continues past the end of the file")


def parse_list(path):
    tests = []
    names = set()
    for number, line in logical_lines(path):
        where = f"{path}:{number}"
        try:
            words = shlex.split(line, comments=True)
        except ValueError as error:
            raise ListError(f"{where}: {error}") from None
        if not words:
            continue
        if words[0] == "include":
            if len(words) != 2:
                raise ListError(f"{where}: expected include PATH")
            for test in parse_list(path.parent / words[1]):
                if test.name in names:
                    raise ListError(f"{test.where}: test {test.name} is listed twice")
                names.add(test.name)
                tests.append(test)
            continue
        if len(words) < 4:
            raise ListError(f"{where}: expected NAME FILELISTS TOP SEEDS [OPTIONS]")
        name, filelists, top, seeds = words[:4]
        if name in names:
            raise ListError(f"{where}: test {name} is listed twice")
        names.add(name)
        test = Test(name=name, filelists=filelists.split(","), top=top,
                    seeds=parse_seeds(seeds, where), where=where)
        for word in words[4:]:
            if word.startswith("+define+"):
                test.defines.append(word[len("+define+"):])
            elif word.startswith("+"):
                test.plusargs.append(word)
            elif "=" in word and word.split("=", 1)[0] in OPTION_KEYS:
                key, value = word.split("=", 1)
                if key == "timeout":
                    try:
                        value = int(value)
                    except ValueError:
                        raise ListError(f"{where}: bad timeout '{value}'") from None
                elif key == "build_memory":
                    try:
                        value = float(value)
                    except ValueError:
                        raise ListError(f"{where}: bad build_memory '{value}'") from None
                setattr(test, key, value)
            else:
                raise ListError(f"{where}: cannot parse '{word}'")
        tests.append(test)
    return tests


def select(tests, patterns):
    if not patterns:
        return tests
    return [test for test in tests
            if any(fnmatch.fnmatchcase(test.name, pattern) for pattern in patterns)]


# RUNNING
def expand(text, values):
    for key, value in values.items():
        text = text.replace("{" + key + "}", str(value))
    return text


def wait_with_usage(process, deadline):
    """Wait for the process; return its exit code (None past the deadline), processor
    seconds and the resident size in GB of the largest process among it and its descendants.

    The usage of a reaped child includes every descendant it waited for, so the
    figures cover the wrapper and the simulator, compiler or script it started.
    """
    code = None
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            code = process.returncode = os.waitstatus_to_exitcode(status)
            break
        if time.monotonic() >= deadline:
            os.killpg(process.pid, signal.SIGKILL)
            _, _, usage = os.wait4(process.pid, 0)
            process.returncode = -signal.SIGKILL
            break
        time.sleep(0.02)
    return code, usage.ru_utime + usage.ru_stime, usage.ru_maxrss / 2**20


def run_command(command, cwd, log, deadline, root, shell=False, usage=None, step="", peak=None):
    """Run one command into the log; return its exit code or None on time-out.

    With a usage dict, the processor seconds are added to usage[step]. With a
    peak dict, peak["memory"] takes the largest resident size in GB.
    """
    remaining = deadline - time.monotonic()
    if remaining <= 0:
        return None
    # File lists written with ${NRX_ROOT} must see the tree under test
    environment = dict(os.environ, NRX_ROOT=str(root))
    with open(log, "a") as stream:
        stream.write(f"\n$ {command if shell else shlex.join(command)}\n")
        stream.flush()
        process = subprocess.Popen(command, cwd=cwd, stdout=stream, stderr=subprocess.STDOUT,
                                   shell=shell, env=environment, start_new_session=True)
        code, seconds, memory = wait_with_usage(process, deadline)
    if usage is not None:
        usage[step] = usage.get(step, 0.0) + seconds
    if peak is not None:
        peak["memory"] = max(peak.get("memory", 0.0), memory)
    return code


# SHARED PRE-COMMANDS
# A pre-command that names neither the seed nor the test writes the same files
# for every run that has it, so it runs once per runner call into a folder of
# its own, and each run gets links to those files.
PER_RUN_FIELDS = ("{seed}", "{name}", "{log}")
shared_lock = threading.Lock()
shared_pre = {}


def link_files(source, target):
    for entry in source.iterdir():
        destination = target / entry.name
        if destination.exists() or destination.is_symlink():
            if destination.is_dir() and not destination.is_symlink():
                shutil.rmtree(destination)
            else:
                destination.unlink()
        if entry.is_dir():
            shutil.copytree(entry, destination)
            continue
        try:
            os.link(entry, destination)
        except OSError:
            shutil.copy2(entry, destination)


def run_pre(test, values, run_dir, log, deadline, root, usage, shared_dir):
    """Run the test's pre-command for one run; return its exit code or None on time-out."""
    if shared_dir is None or any(text in test.pre for text in PER_RUN_FIELDS):
        return run_command(expand(test.pre, values), run_dir, log, deadline, root, shell=True,
                           usage=usage, step="pre")
    key = hashlib.sha1(f"{root}\n{test.pre}".encode()).hexdigest()[:12]
    with shared_lock:
        entry = shared_pre.setdefault(key, {"lock": threading.Lock(), "done": False})
    folder = shared_dir / key
    with entry["lock"]:
        if not entry["done"]:
            if folder.exists():
                shutil.rmtree(folder)
            folder.mkdir(parents=True)
            entry["code"] = run_command(expand(test.pre, dict(values, dir=folder.resolve())),
                                        folder, log, deadline, root, shell=True, usage=usage,
                                        step="pre")
            entry["done"] = True
            entry["log"] = log
        else:
            with open(log, "a") as stream:
                stream.write(f"\npre-command shared with {entry['log']} ({folder})\n")
        code = entry["code"]
    if code == 0:
        link_files(folder, run_dir)
    return code


def run_script(test, args, root):
    """Run a command line of the runner (a model test) from the root."""
    test_dir = args.out / test.name
    test_dir.mkdir(parents=True, exist_ok=True)
    log = test_dir / "run.log"
    log.write_text(f"command {test.name}\n")
    start = time.monotonic()
    usage = {}
    code = run_command(test.command, root, log, start + test.timeout, root, shell=True,
                       usage=usage, step="command")
    if code is None:
        outcome, reason = "timeout", f"command passed the {test.timeout} s limit"
    elif code != 0:
        outcome, reason = "fail", f"command exit {code}"
    else:
        outcome, reason = "pass", ""
    return Result(test, 0, outcome, reason, time.monotonic() - start, log, usage)


def build_key(test, root):
    """Folder name of the model that a test line builds: top and a digest of its inputs."""
    defines = [expand(define, {"root": root}) for define in test.defines]
    digest = hashlib.sha1(json.dumps([test.filelists, test.top, defines]).encode()).hexdigest()
    return f"{test.top}_{digest[:10]}"


def build_one(build, args, root, threads):
    """Build one shared model with the wrapper's --build-only."""
    test = build.tests[0]
    build.folder.mkdir(parents=True, exist_ok=True)
    build.log = build.folder / "build.log"
    names = " ".join(other.name for other in build.tests)
    build.log.write_text(f"build {build.folder.name} for {names}\n")
    start = time.monotonic()
    for filelist in test.filelists:
        if not (root / filelist).is_file():
            build.outcome, build.reason = "missing", f"missing file list {filelist}"
            return build
    command = [str(args.sim)]
    for filelist in test.filelists:
        command += ["-f", str(root / filelist)]
    command += ["--top", test.top, "--build-dir", str(build.folder.resolve()),
                "--threads", str(threads), "--build-only"] + getattr(args, "sim_option", [])
    for define in test.defines:
        command += ["--define", expand(define, {"root": root})]
    usage = {}
    peak = {}
    code = run_command(command, build.folder, build.log, start + args.build_timeout, root,
                       usage=usage, step="build", peak=peak)
    build.seconds = time.monotonic() - start
    build.cpu = usage.get("build", 0.0)
    build.peak = peak.get("memory", 0.0)
    if code is None:
        build.outcome, build.reason = "timeout", f"build passed the {args.build_timeout} s limit"
    elif code == EXIT_PASS:
        build.outcome = "pass"
    elif code == EXIT_USAGE:
        build.outcome, build.reason = "missing", "wrapper refused its arguments or a file is missing"
    else:
        build.outcome, build.reason = "build", f"build refused (exit {code})"
    return build


def run_one(test, seed, args, root, threads, build=None):
    test_dir = args.out / test.name
    run_dir = test_dir / f"seed{seed}"
    run_dir.mkdir(parents=True, exist_ok=True)
    log = test_dir / f"seed{seed}.log"
    log.write_text(f"test {test.name} seed {seed} ({test.where})\n")
    start = time.monotonic()
    deadline = start + test.timeout
    usage = {}

    def result(outcome, reason):
        return Result(test, seed, outcome, reason, time.monotonic() - start, log, usage)

    values = {"root": root, "dir": run_dir.resolve(), "seed": seed, "name": test.name,
              "log": log.resolve()}

    for filelist in test.filelists:
        if not (root / filelist).is_file():
            return result("missing", f"missing file list {filelist}")

    build_dir = test_dir
    if build is not None:
        if build.outcome != "pass":
            return result(build.outcome, f"{build.reason} (log: {build.log})")
        build_dir = build.folder

    if test.pre:
        code = run_pre(test, values, run_dir, log, deadline, root, usage,
                       getattr(args, "shared_pre", None))
        if code is None:
            return result("timeout", f"pre-command passed the {test.timeout} s limit")
        if code != 0:
            return result("fail", f"pre-command exit {code}")

    command = [str(args.sim)]
    for filelist in test.filelists:
        command += ["-f", str(root / filelist)]
    command += ["--top", test.top, "--seed", str(seed), "--build-dir", str(build_dir.resolve()),
                "--threads", str(threads)] + getattr(args, "sim_option", [])
    for define in test.defines:
        command += ["--define", expand(define, values)]
    for plusarg in test.plusargs:
        command += ["--plusarg", expand(plusarg, values)]
    if test.random_init:
        command += ["--random-init", test.random_init]
    if getattr(args, "cache", None) and build is None:
        command += ["--cache", str(args.cache)]
    if build is not None:
        command.append("--run-only")

    code = run_command(command, run_dir, log, deadline, root, usage=usage, step="sim")
    if code is None:
        return result("timeout", f"simulation passed the {test.timeout} s limit")
    if code == EXIT_BUILD:
        return result("build", "build refused")
    if code == EXIT_USAGE:
        return result("missing", "wrapper refused its arguments or a file is missing")
    if code != EXIT_PASS:
        return result("fail", f"simulation failed (exit {code})")

    if test.check:
        code = run_command(expand(test.check, values), run_dir, log, deadline, root, shell=True,
                           usage=usage, step="check")
        if code is None:
            return result("timeout", f"check passed the {test.timeout} s limit")
        if code != 0:
            return result("fail", f"check exit {code}")

    return result("pass", "")


def known_issue(test, flavour):
    if test.xfail:
        return test.xfail
    if flavour == "verilator" and test.xfail_verilator:
        return test.xfail_verilator
    return ""


class MemoryBudget:
    """Admit builds while the GB they reserve stay within the budget.

    A build larger than the whole budget still runs, alone. Without a budget
    every build is admitted at once.
    """

    def __init__(self, total):
        self.total = total
        self.reserved = 0.0
        self.condition = threading.Condition()

    def run(self, need, function, *arguments):
        if self.total is None:
            return function(*arguments)
        with self.condition:
            while self.reserved > 0 and self.reserved + need > self.total:
                self.condition.wait()
            self.reserved += need
        try:
            return function(*arguments)
        finally:
            with self.condition:
                self.reserved -= need
                self.condition.notify_all()


def build_all(tests, args, root):
    """Build every distinct model once; return the build of each test by name.

    The largest builds start first, because they take the longest as well.
    """
    builds = {}
    for test in tests:
        key = build_key(test, root)
        if key not in builds:
            builds[key] = Build(folder=args.out / "builds" / key, tests=[])
        builds[key].tests.append(test)
        builds[key].memory = max(builds[key].memory, test.build_memory)
    order = sorted(builds.values(), key=lambda build: -build.memory)
    threads = max(1, args.jobs // max(1, len(builds)))
    budget = MemoryBudget(args.build_memory)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(budget.run, build.memory, build_one, build, args, root, threads)
                   for build in order]
        for future in concurrent.futures.as_completed(futures):
            build = future.result()
            names = ", ".join(test.name for test in build.tests)
            if build.outcome == "pass":
                print(f"BUILT  {build.folder.name} ({build.seconds:.1f} s, {build.peak:.1f} GB) "
                      f"for {names}", flush=True)
            else:
                print(f"NOBLD  {build.folder.name}: {build.reason} (log: {build.log}) for {names}",
                      flush=True)
    return {test.name: build for build in builds.values() for test in build.tests}


def expected_cost(test):
    """Rank of a run's expected length, so that the longest start first.

    Commands (the model tests) and channel pre-commands take the most processor
    time, a trace check adds more, and a lane top is longer than a unit
    testbench. Runs of one rank keep the order of the list.
    """
    if test.command:
        return 8
    return 4 * bool(test.pre) + 2 * bool(test.check) + (test.top != "tb")


def run_all(tests, args, root):
    simulated = [test for test in tests if not test.command]
    builds = build_all(simulated, args, root) if args.shared_builds else {}
    runs = [(test, seed) for test in tests for seed in test.seeds]
    runs.sort(key=lambda run: -expected_cost(run[0]))
    threads = max(1, args.jobs // max(1, len(runs)))
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_script, test, args, root) if test.command else
                   pool.submit(run_one, test, seed, args, root, threads, builds.get(test.name)):
                   (test, seed) for test, seed in runs}
        for future in concurrent.futures.as_completed(futures):
            # A run that breaks the runner itself fails alone and the others go on
            try:
                outcome = future.result()
            except Exception as error:  # noqa: BLE001
                test, seed = futures[future]
                outcome = Result(test, seed, "fail", f"runner error: {error!r}", 0.0,
                                 args.out / test.name)
            results.append(outcome)
            report(outcome, args.flavour)
    return results, builds


def report(result, flavour):
    label = result.test.name if result.test.command else f"{result.test.name} seed {result.seed}"
    issue = known_issue(result.test, flavour)
    # A missing file or a time-out is never a known issue
    excusable = result.outcome in ("fail", "build")
    if result.outcome == "pass":
        tag = "XPASS" if issue else "PASS"
        print(f"{tag:6} {label} ({result.seconds:.1f} s, {sum(result.cpu.values()):.1f} s CPU)",
              flush=True)
    elif issue and excusable:
        print(f"XFAIL  {label}: {result.reason} (known issue: {issue})", flush=True)
    else:
        print(f"FAIL   {label}: {result.reason} (log: {result.log})", flush=True)


# PROFILE
PROFILE_LINES = 12


def profile(results, builds, seconds, times_path):
    """Print where the processor time went, and write every run's times if asked."""
    steps = {}
    per_line = {}
    for result in results:
        for step, cpu in result.cpu.items():
            steps[step] = steps.get(step, 0.0) + cpu
        line = per_line.setdefault(result.test.name, {"runs": 0, "cpu": 0.0, "wall": 0.0})
        line["runs"] += 1
        line["cpu"] += sum(result.cpu.values())
        line["wall"] += result.seconds
    build_cpu = sum(build.cpu for build in {id(b): b for b in builds.values()}.values())
    if build_cpu:
        steps["build"] = steps.get("build", 0.0) + build_cpu
    total = sum(steps.values())
    parts = ", ".join(f"{step} {cpu:.0f} s" for step, cpu in sorted(steps.items()))
    print(f"time: {seconds:.0f} s wall, {total:.0f} s CPU ({parts})")
    ranked = sorted(per_line.items(), key=lambda item: -item[1]["cpu"])
    for name, line in ranked[:PROFILE_LINES]:
        share = 100.0 * line["cpu"] / total if total else 0.0
        print(f"  {line['cpu']:7.1f} s CPU {share:5.1f}%  {line['runs']:3d} runs  {name}")
    if times_path:
        times_path.parent.mkdir(parents=True, exist_ok=True)
        with open(times_path, "w") as stream:
            stream.write("name,seed,outcome,wall_s,pre_cpu_s,sim_cpu_s,check_cpu_s\n")
            for result in sorted(results, key=lambda r: (r.test.name, r.seed)):
                cpu = [f"{result.cpu.get(step, 0.0):.2f}" for step in ("pre", "sim", "check")]
                stream.write(f"{result.test.name},{result.seed},{result.outcome},"
                             f"{result.seconds:.2f},{','.join(cpu)}\n")


def skip_reason(test, flavour):
    if flavour == "verilator":
        return test.skip_verilator
    return ""


def summarize(results, flavour, skipped):
    passed = failed = xfailed = 0
    xpassed = []
    for result in results:
        issue = known_issue(result.test, flavour)
        if result.outcome == "pass":
            passed += 1
            if issue:
                xpassed.append(f"{result.test.name} seed {result.seed}")
        elif issue and result.outcome in ("fail", "build"):
            xfailed += 1
        else:
            failed += 1
    for label in xpassed:
        print(f"note: {label} passed although it is marked as a known issue")
    if skipped:
        print(f"{len(skipped)} skipped (skip_{flavour})")
    print(f"{xfailed} known issues (xfail)")
    print(f"{passed} passed, {failed} failed")
    return failed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", type=Path, required=True, help="test list")
    parser.add_argument("--sim", type=Path, required=True, help="simulation wrapper script")
    parser.add_argument("--out", type=Path, required=True, help="build folder for logs")
    parser.add_argument("--root", type=Path, default=Path.cwd(), help="root of the file lists")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--filter", default="", help="test names or patterns, comma or space separated")
    parser.add_argument("--flavour", default="default",
                        help="selects the xfail_<flavour> and skip_<flavour> markers")
    parser.add_argument("--shared-builds", action="store_true",
                        help="build each distinct model once with the wrapper's --build-only")
    parser.add_argument("--build-timeout", type=int, default=DEFAULT_BUILD_TIMEOUT_S,
                        help="wall-clock limit of one shared build in seconds")
    parser.add_argument("--build-memory", type=float, default=None, metavar="GB",
                        help="run shared builds together only while the build_memory of their "
                             f"lines (default {DEFAULT_BUILD_MEMORY_GB:g} GB) sums to at most GB")
    parser.add_argument("--no-skip", action="store_true",
                        help="run the lines marked skip_<flavour> as well")
    parser.add_argument("--times", type=Path, default=None,
                        help="write the wall and processor seconds of every run to this CSV file")
    parser.add_argument("--cache", type=Path, default=None,
                        help="folder in which the wrapper keeps compiled models for later runs")
    parser.add_argument("--share-pre", action="store_true",
                        help="run a pre-command that names neither seed nor test once per call")
    parser.add_argument("--sim-option", action="append", default=[], metavar="OPTION",
                        help="pass this option to every build and run of the wrapper")
    parser.add_argument("--command", action="append", default=[], metavar="NAME=COMMAND",
                        help="also run this shell command from the root as a test of its own")
    args = parser.parse_args()

    root = args.root.resolve()
    args.sim = args.sim.resolve()
    args.out = args.out.resolve()
    args.jobs = max(1, args.jobs)
    args.cache = args.cache.resolve() if args.cache else None
    args.shared_pre = args.out / "shared-pre" if args.share_pre else None
    commands = []
    for text in args.command:
        name, separator, command = text.partition("=")
        if not separator or not name.strip() or not command.strip():
            print(f"error: --command needs NAME=COMMAND, got '{text}'")
            print("0 passed, 1 failed")
            return 1
        commands.append(Test(name=name.strip(), filelists=[], top="", seeds=[0],
                             where="command line", command=command.strip()))
    try:
        tests = parse_list(args.list)
    except (ListError, OSError) as error:
        print(f"error: {error}")
        print("0 passed, 1 failed")
        return 1

    patterns = args.filter.replace(",", " ").split()
    tests = select(tests, patterns)
    if not tests:
        print(f"error: no test selected from {args.list}" + (f" by '{args.filter}'" if patterns else ""))
        print("0 passed, 0 failed")
        return 1

    skipped = [] if args.no_skip else [test for test in tests if skip_reason(test, args.flavour)]
    for test in skipped:
        print(f"SKIP   {test.name}: {skip_reason(test, args.flavour)}", flush=True)
    tests = [test for test in tests if test not in skipped]
    if not tests:
        print(f"error: every selected test is marked skip_{args.flavour}")
        print(f"{len(skipped)} skipped (skip_{args.flavour})")
        print("0 passed, 0 failed")
        return 1

    start = time.monotonic()
    results, builds = run_all(commands + tests, args, root)
    profile(results, builds, time.monotonic() - start, args.times)
    failed = summarize(results, args.flavour, skipped)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
