#!/usr/bin/env python3
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")

CORNER_LINE = re.compile(
    r"corner (\S+) (setup|hold) worst (-?\d+(?:\.\d+)?|-?inf) total (-?\d+(?:\.\d+)?)$"
)
NETS_LINE = re.compile(r"nets (\d+) routed (\d+)$")
UNROUTED_LINE = re.compile(r"unrouted (\S+)$")
VIOLATION_LINE = re.compile(r"violation type: (.+)$")
VIOLATION_DETAIL = re.compile(r"\s+(srcs|bbox|congestion information|comment):?.*$")


class ReportError(Exception):
    pass


def read_signoff(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    slack = {}
    nets = None
    unrouted = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        if match := CORNER_LINE.match(line):
            corner, check, worst, total = match.groups()
            slack[(corner, check)] = (float(worst), float(total))
        elif match := NETS_LINE.match(line):
            nets = (int(match.group(1)), int(match.group(2)))
        elif match := UNROUTED_LINE.match(line):
            unrouted.append(match.group(1))
        else:
            raise ReportError(f"{path}:{number}: not understood: {line}")

    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slack:
                raise ReportError(f"{path}: no {check} slack at corner {corner}")
    if nets is None:
        raise ReportError(f"{path}: no net count")
    if nets[0] - nets[1] != len(unrouted):
        raise ReportError(f"{path}: {nets[0] - nets[1]} nets unrouted but {len(unrouted)} named")
    return slack, nets, unrouted


def read_violations(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    count = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        if VIOLATION_LINE.match(line):
            count += 1
        elif not (count and VIOLATION_DETAIL.match(line)):
            raise ReportError(f"{path}:{number}: not understood: {line}")
    return count


def main(arguments):
    if not arguments or any("=" not in argument for argument in arguments):
        print("usage: check_layout.py BUILD=REPORTS [BUILD=REPORTS ...]", file=sys.stderr)
        return 2

    rows = []
    failed = False
    for argument in arguments:
        build, reports = argument.split("=", 1)
        reports = Path(reports)
        try:
            slack, nets, unrouted = read_signoff(reports / "6_signoff.rpt")
            violations = read_violations(reports / "5_route_drc.rpt")
        except ReportError as error:
            print(f"{build}: {error}", file=sys.stderr)
            failed = True
            continue

        for name in unrouted[:10]:
            print(f"{build}: unrouted net {name}", file=sys.stderr)
        for corner in CORNERS:
            setup_worst, setup_total = slack[(corner, "setup")]
            hold_worst, hold_total = slack[(corner, "hold")]
            passed = (
                nets[0] == nets[1]
                and violations == 0
                and setup_worst >= 0
                and hold_worst >= 0
            )
            failed |= not passed
            rows.append(
                (
                    build,
                    corner,
                    f"{nets[1]}/{nets[0]}",
                    str(violations),
                    f"{setup_worst:.1f}",
                    f"{setup_total:.1f}",
                    f"{hold_worst:.1f}",
                    f"{hold_total:.1f}",
                    "pass" if passed else "FAIL",
                )
            )

    header = ("build", "corner", "routed nets", "DRC", "setup WNS/ps",
              "setup TNS/ps", "hold WNS/ps", "hold TNS/ps", "result")
    widths = [max(len(row[column]) for row in rows + [header]) for column in range(len(header))]
    for row in [header] + rows:
        print("  ".join(cell.rjust(width) for cell, width in zip(row, widths)))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
