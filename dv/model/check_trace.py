#!/usr/bin/env python3
import argparse
import collections
import re
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import nrx_model  # noqa: E402

COLUMNS = ("cycle rst_n adc_valid adc_data psel penable pwrite paddr pwdata pstrb pready prdata "
           "pslverr interp_code vga_code ctle_code skew_code pcs_valid pcs_data pcs_flag pcs_slip "
           "pcs_slip_repeat irq").split()
HEADER = re.compile(r"#\s*nrx-trace v1 cfg=(\S+) P=(\d+)\s*$")
HEX = re.compile(r"^[0-9a-fA-F]+$")

# output groups that can be left out of the comparison
GROUPS = {
    "pcs": ("pcs_valid", "pcs_data", "pcs_flag"),
    "slip": ("pcs_slip", "pcs_slip_repeat"),
    "interp": ("interp_code",),
    "afe": ("vga_code", "ctle_code"),
    "skew": ("skew_code",),
    "apb": ("pready", "pslverr"),
    "apb-read": ("prdata",),
    "irq": ("irq",),
}


class TraceError(Exception):
    pass


def parse_hex(text, name, lineno):
    if not HEX.match(text):
        if re.match(r"^[0-9a-fA-FxXzZ]+$", text):
            return None  # unknown bits
        raise TraceError(f"line {lineno}: field {name} is not hex: {text!r}")
    return int(text, 16)


def parse_line(line, lineno, cfg):
    parts = line.split()
    if len(parts) != len(COLUMNS):
        raise TraceError(f"line {lineno}: {len(parts)} fields, expected {len(COLUMNS)}")
    row = {}
    for name, text in zip(COLUMNS, parts):
        if name == "cycle":
            if not text.isdigit():
                raise TraceError(f"line {lineno}: cycle {text!r} is not decimal")
            row[name] = int(text)
        else:
            row[name] = parse_hex(text, name, lineno)
    for name in ("rst_n", "adc_valid", "psel", "penable"):
        if row[name] is None:
            raise TraceError(f"line {lineno}: input {name} is unknown")
    par = cfg.par
    if row["adc_data"] is not None:
        row["adc_data"] = nrx_model.to_signed(nrx_model.unpack_bits(row["adc_data"], 8, par), 8)
    elif row["adc_valid"] and row["rst_n"]:
        raise TraceError(f"line {lineno}: adc_data unknown on a valid word")
    else:
        row["adc_data"] = np.zeros(par, dtype=np.int64)
    for name, width, count in (("pcs_data", 2, par), ("pcs_flag", 1, par),
                               ("skew_code", nrx_model.SKEW_W, cfg.sub_adcs)):
        if row[name] is not None:
            row[name] = nrx_model.unpack_bits(row[name], width, count)
    if row["psel"]:
        for name in ("penable", "pwrite", "paddr", "pwdata", "pstrb"):
            if row[name] is None:
                raise TraceError(f"line {lineno}: APB input {name} is unknown during a transfer")
    return row


def inputs_of(row):
    apb = nrx_model.Apb(psel=row["psel"], penable=row["penable"], pwrite=row["pwrite"] or 0,
                        paddr=row["paddr"] or 0, pwdata=row["pwdata"] or 0, pstrb=row["pstrb"] or 0)
    return nrx_model.Inputs(rst_n=row["rst_n"], adc_valid=row["adc_valid"],
                            adc_data=row["adc_data"], apb=apb)


def compared_fields(expected, row, fields):
    """Yield (field, slot, expected, seen) for every compared value that differs."""
    apb_access = row["psel"] and row["penable"]
    for name in fields:
        want = getattr(expected, name)
        if name in ("pcs_data", "pcs_flag") and not expected.pcs_valid:
            continue
        if name in ("pready", "pslverr", "prdata") and not apb_access:
            continue
        if name in ("pslverr", "prdata") and not expected.pready:
            continue
        if name == "prdata" and (row["pwrite"] or expected.pslverr):
            continue
        seen = row[name]
        if want is None:
            yield name, None, "not modelled", seen
            continue
        if seen is None:
            yield name, None, want, "unknown bits"
            continue
        if isinstance(want, np.ndarray):
            want_arr = np.asarray(want, dtype=np.int64)
            diff = np.nonzero(want_arr != seen)[0]
            if diff.size:
                slot = int(diff[0])
                yield name, slot, int(want_arr[slot]), int(seen[slot])
        elif int(want) != int(seen):
            yield name, None, int(want), int(seen)


def check(path, skip, out=sys.stdout):
    lines = Path(path).read_text().splitlines()
    if not lines:
        print(f"FAIL {path}: empty trace", file=out)
        return 1
    match = HEADER.match(lines[0].strip())
    if not match:
        print(f"FAIL {path}: first line is not a nrx-trace v1 header", file=out)
        return 1
    name, par = match.group(1), int(match.group(2))
    if name not in nrx_model.CONFIGS:
        print(f"FAIL {path}: unknown configuration {name}", file=out)
        return 1
    cfg = nrx_model.CONFIGS[name]
    if cfg.par != par:
        print(f"FAIL {path}: P={par} but {name} has P={cfg.par}", file=out)
        return 1

    fields = [f for group, names in GROUPS.items() if group not in skip for f in names]
    lane = nrx_model.Lane(cfg)
    recent = collections.deque(maxlen=4)
    cycles = words = 0
    word_index = -1
    for lineno, line in enumerate(lines[1:], start=2):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        try:
            row = parse_line(line, lineno, cfg)
        except TraceError as error:
            print(f"FAIL {path}: {error}", file=out)
            return 1

        # the port reset is asynchronous, so a low rst_n already shows at this edge
        if not row["rst_n"]:
            lane.port_reset()
        apb = inputs_of(row).apb
        expected = lane.outputs(apb)
        for field, slot, want, seen in compared_fields(expected, row, fields):
            where = f" slot {slot}" if slot is not None else ""
            print(f"FAIL {path}: cycle {row['cycle']} (line {lineno}) PCS word {word_index + 1}: "
                  f"{field}{where} expected {want} seen {seen}", file=out)
            for prev in recent:
                print(f"  before: cycle {prev['cycle']} rst_n {prev['rst_n']} adc_valid "
                      f"{prev['adc_valid']} psel {prev['psel']} penable {prev['penable']} "
                      f"pwrite {prev['pwrite']} paddr {prev['paddr']:03x} pwdata {prev['pwdata']:08x}",
                      file=out)
            return 1
        if expected.pcs_valid:
            word_index += 1
            if "pcs" not in skip:
                words += 1
        cycles += 1
        lane.step(inputs_of(row))
        recent.append(row)

    if cycles == 0:
        print(f"FAIL {path}: no cycles in the trace", file=out)
        return 1
    if words == 0:
        print(f"FAIL {path}: no PCS word was compared ({cycles} cycles, every other output "
              f"matched)", file=out)
        return 1
    skipped = ",".join(sorted(skip)) or "none"
    print(f"PASS {path}: cfg {name}, {cycles} cycles, {words} PCS words compared, "
          f"skipped groups: {skipped}", file=out)
    return 0


def main(argv=None):
    parser = argparse.ArgumentParser(description="Compare a testbench trace with the lane model.")
    parser.add_argument("trace")
    for group in GROUPS:
        parser.add_argument(f"--no-{group}", action="store_true",
                            help=f"do not compare {', '.join(GROUPS[group])}")
    args = parser.parse_args(argv)
    skip = {group for group in GROUPS if getattr(args, "no_" + group.replace("-", "_"))}
    return check(args.trace, skip)


if __name__ == "__main__":
    sys.exit(main())
