#!/usr/bin/env python3
"""Merge the coverage of a test run and check it against the target.

Every passing run must have left its coverage data, every line of the merged
lcov file must parse, every module of rtl/ must appear in it, and every
exclusion must still match a source line. Line and branch coverage of rtl/
must each reach the target, and every cover point must be hit or listed as a
miss with its reason. Anything else fails the run.
"""

import argparse
import csv
import re
import subprocess
import sys
from dataclasses import dataclass, field
from pathlib import Path

COVER_LABEL = re.compile(r"^\s*(\w+)\s*:\s*cover\s+property\b")
MODULE_LINE = re.compile(r"^\s*module\s+\w+")
STRUCTURAL = "structural"  # a file of instances and wiring alone, with no point
LCOV_IGNORED = {"TN", "FN", "FNDA", "FNF", "FNH", "LF", "LH", "BRF", "BRH"}


class ReportError(Exception):
    pass


@dataclass
class Unit:
    lines: dict = field(default_factory=dict)  # line number: count
    branches: dict = field(default_factory=dict)  # (line, block, branch): count
    excluded_lines: int = 0
    excluded_branches: int = 0


@dataclass
class Exclusion:
    source: str
    text: str
    kind: str
    reason: str
    where: str
    lines: set = field(default_factory=set)


# RUNS AND MERGE
def coverage_files(times, tests_dir):
    """Coverage data of every passing run; a passing run without data is an error."""
    if not times.is_file():
        raise ReportError(f"missing run table {times}")
    files, missing, failed = [], [], []
    with open(times) as stream:
        for row in csv.DictReader(stream):
            data = tests_dir / row["name"] / f"seed{row['seed']}" / "coverage.dat"
            if row["outcome"] != "pass":
                failed.append(f"{row['name']} seed {row['seed']} ({row['outcome']})")
                if data.is_file() and data.stat().st_size:
                    files.append(data)
            elif data.is_file() and data.stat().st_size:
                files.append(data)
            else:
                missing.append(f"{row['name']} seed {row['seed']}")
    if missing:
        raise ReportError("passing runs without coverage data: " + ", ".join(missing))
    if not files:
        raise ReportError(f"no coverage data listed in {times}")
    return files, failed


def merge(merge_script, out_dir, files):
    data_list = out_dir / "data.list"
    data_list.write_text("".join(f"{path}\n" for path in files))
    result = subprocess.run([str(merge_script), str(out_dir), str(data_list)],
                            capture_output=True, text=True, check=False)
    if result.returncode != 0:
        raise ReportError(f"merge failed (exit {result.returncode}): "
                          f"{result.stderr.strip() or result.stdout.strip()}")
    info = out_dir / "merged.info"
    if not info.is_file() or not info.stat().st_size:
        raise ReportError(f"merge wrote no {info}")
    return info


# LCOV
def parse_info(info, root):
    """Line and branch counts of every source file, keyed by its path from the root."""
    sources = {}
    current = None
    for number, raw in enumerate(info.read_text().splitlines(), 1):
        line = raw.strip()
        if not line:
            continue
        key, _, value = line.partition(":")
        try:
            if line == "end_of_record":
                current = None
            elif key == "SF":
                path = Path(value)
                if not path.is_absolute():
                    path = (root / path)
                path = path.resolve()
                try:
                    name = str(path.relative_to(root))
                except ValueError:
                    name = str(path)
                current = sources.setdefault(name, Unit())
            elif key == "DA" and current is not None:
                line_number, count = value.split(",")[:2]
                line_number = int(line_number)
                current.lines[line_number] = max(current.lines.get(line_number, 0), int(count))
            elif key == "BRDA" and current is not None:
                line_number, block, branch, count = value.split(",")
                entry = (int(line_number), block, branch)
                hits = 0 if count == "-" else int(count)
                current.branches[entry] = current.branches.get(entry, 0) + hits
            elif key in LCOV_IGNORED:
                pass
            else:
                raise ValueError("unknown record")
        except ValueError as error:
            raise ReportError(f"{info}:{number}: cannot parse '{raw}' ({error})") from None
    return sources


# EXCLUSIONS
def parse_exclusions(path):
    """Read 'file | source text | kind | reason' rows and 'cover | name | reason' rows."""
    if not path.is_file():
        raise ReportError(f"missing exclusion file {path}")
    exclusions, cover_misses = [], {}
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        fields = [part.strip() for part in line.split("|")]
        where = f"{path}:{number}"
        if fields[0] == "cover" and len(fields) == 3 and all(fields):
            cover_misses[fields[1]] = fields[2]
        elif len(fields) == 4 and all(fields):
            exclusions.append(Exclusion(*fields, where=where))
        else:
            raise ReportError(f"{where}: cannot parse '{raw}'")
    return exclusions, cover_misses


def match_exclusions(exclusions, root):
    for exclusion in exclusions:
        source = root / exclusion.source
        if not source.is_file():
            raise ReportError(f"{exclusion.where}: missing source {exclusion.source}")
        for number, text in enumerate(source.read_text().splitlines(), 1):
            if exclusion.text in text:
                exclusion.lines.add(number)
        if not exclusion.lines:
            raise ReportError(f"{exclusion.where}: '{exclusion.text}' matches no line of "
                              f"{exclusion.source}")


def apply_exclusions(sources, exclusions):
    """Remove the excluded points; return the files excluded as structural."""
    structural = set()
    for exclusion in exclusions:
        if exclusion.kind == STRUCTURAL:
            if exclusion.source in sources:
                raise ReportError(f"{exclusion.where}: {exclusion.source} is listed as "
                                  "structural but has coverage points")
            structural.add(exclusion.source)
            continue
        unit = sources.get(exclusion.source)
        if unit is None:
            raise ReportError(f"{exclusion.where}: {exclusion.source} has no coverage data")
        found = False
        for number in exclusion.lines:
            if number in unit.lines:
                del unit.lines[number]
                unit.excluded_lines += 1
                found = True
            for entry in [entry for entry in unit.branches if entry[0] == number]:
                del unit.branches[entry]
                unit.excluded_branches += 1
                found = True
        if not found:
            raise ReportError(f"{exclusion.where}: '{exclusion.text}' in {exclusion.source} "
                              "excludes no coverage point")
    return structural


# REPORT
def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def rtl_table(sources, rtl_files, root, structural):
    rows, missing = [], []
    total = [0, 0, 0, 0, 0, 0]
    for path in rtl_files:
        name = str(path.relative_to(root))
        unit = sources.get(name)
        if unit is None and name in structural:
            continue
        if unit is None:
            if any(MODULE_LINE.match(text) for text in path.read_text().splitlines()):
                missing.append(f"{name} holds a module but has no coverage data")
            continue
        lines_hit = sum(1 for count in unit.lines.values() if count > 0)
        branches_hit = sum(1 for count in unit.branches.values() if count > 0)
        row = [lines_hit, len(unit.lines), branches_hit, len(unit.branches),
               unit.excluded_lines, unit.excluded_branches]
        total = [a + b for a, b in zip(total, row)]
        rows.append((path.stem, row))
    return rows, total, missing


def cover_points(covers, sources, root):
    name = str(covers.relative_to(root))
    unit = sources.get(name)
    if unit is None:
        raise ReportError(f"{name} has no coverage data")
    points = []
    for number, text in enumerate(covers.read_text().splitlines(), 1):
        match = COVER_LABEL.match(text)
        if match:
            points.append((match[1], unit.lines.get(number)))
    if not points:
        raise ReportError(f"no cover point found in {name}")
    return points


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--times", type=Path, required=True, help="run table of the test runner")
    parser.add_argument("--tests", type=Path, required=True, help="run folders of the test runner")
    parser.add_argument("--merge", type=Path, required=True, help="coverage merge script")
    parser.add_argument("--out", type=Path, required=True, help="output folder")
    parser.add_argument("--exclusions", type=Path, required=True)
    parser.add_argument("--covers", type=Path, required=True, help="cover point source")
    parser.add_argument("--rtl", type=Path, default=Path("rtl"))
    parser.add_argument("--root", type=Path, default=Path.cwd())
    parser.add_argument("--target", type=float, default=90.0)
    args = parser.parse_args()
    root = args.root.resolve()
    args.out.mkdir(parents=True, exist_ok=True)

    report = []

    def say(text=""):
        report.append(text)
        print(text, flush=True)

    try:
        files, failed_runs = coverage_files(args.times, args.tests)
        info = merge(args.merge.resolve(), args.out.resolve(), files)
        sources = parse_info(info, root)
        exclusions, cover_misses = parse_exclusions(args.exclusions)
        match_exclusions(exclusions, root)
        structural = apply_exclusions(sources, exclusions)
        rtl_files = sorted((root / args.rtl).glob("*.sv"))
        if not rtl_files:
            raise ReportError(f"no source in {args.rtl}")
        rows, total, failures = rtl_table(sources, rtl_files, root, structural)
        points = cover_points(args.covers.resolve(), sources, root)
    except ReportError as error:
        print(f"error: {error}")
        print("coverage check failed")
        return 1

    say(f"coverage of {len(files)} runs, merged into {args.out}/merged.dat")
    for label in failed_runs:
        say(f"note: {label} did not pass")
    say()
    say(f"{'unit':22} {'lines':>15} {'%':>6} {'branches':>15} {'%':>6} {'excluded':>9}")
    for stem, row in rows:
        lines = f"{row[0]}/{row[1]}"
        branches = f"{row[2]}/{row[3]}"
        flag = "" if min(percent(row[0], row[1]), percent(row[2], row[3])) >= args.target else \
            "  below target"
        say(f"{stem:22} {lines:>15} {percent(row[0], row[1]):6.1f} {branches:>15} "
            f"{percent(row[2], row[3]):6.1f} {row[4] + row[5]:9d}{flag}")
    line_cov = percent(total[0], total[1])
    branch_cov = percent(total[2], total[3])
    say(f"{'total':22} {f'{total[0]}/{total[1]}':>15} {line_cov:6.1f} "
        f"{f'{total[2]}/{total[3]}':>15} {branch_cov:6.1f} {total[4] + total[5]:9d}")
    kinds = {}
    for exclusion in exclusions:
        kinds[exclusion.kind] = kinds.get(exclusion.kind, 0) + 1
    say(f"exclusions: {len(exclusions)} entries (" +
        ", ".join(f"{count} {kind}" for kind, count in sorted(kinds.items())) + ")")

    say()
    hit = [name for name, count in points if count]
    say(f"cover points: {len(hit)} of {len(points)} hit")
    for name, count in points:
        if count is None:
            say(f"  {name:36} {'-':>10}  not built in any run")
            failures.append(f"cover point {name} has no count")
        elif count > 0:
            status = "hit" if name not in cover_misses else "hit, although listed as a miss"
            say(f"  {name:36} {count:10d}  {status}")
        elif name in cover_misses:
            say(f"  {name:36} {count:10d}  miss: {cover_misses[name]}")
        else:
            say(f"  {name:36} {count:10d}  miss with no reason listed")
            failures.append(f"cover point {name} missed with no reason listed")
    for name in sorted(set(cover_misses) - {name for name, _ in points}):
        failures.append(f"listed miss {name} is no cover point")

    if line_cov < args.target:
        failures.append(f"line coverage {line_cov:.1f}% below {args.target:g}%")
    if branch_cov < args.target:
        failures.append(f"branch coverage {branch_cov:.1f}% below {args.target:g}%")
    say()
    for failure in failures:
        say(f"error: {failure}")
    say("coverage check failed" if failures else "coverage check passed")
    (args.out / "summary.txt").write_text("\n".join(report) + "\n")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
