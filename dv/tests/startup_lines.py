#!/usr/bin/env python3
"""Lines of the start-up scheme tests.

``list`` writes the test lines of the enable-only matrix from the table below
(``--check`` compares them with the committed list instead), and ``prep``
writes the waveform and limits of one line through cdr_prep.py, adding the
bounds of the start-up note and, on request, the presets of the start-up
model.
"""

import argparse
import json
import math
import subprocess
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))
import channel  # noqa: E402

MATRIX_LIST = ROOT / "dv" / "tests" / "slow_startup_matrix.list"

# LINES
# The unattended start-up cases at 30 dB SNR. The lossy lines take the
# amplitude of the other start-up cases, 8 clipped samples in a 64-word window
# at VGA code 20.
FLAT = ["--source", "random", "--amplitude", "32", "--snr-db", "30"]
# The flat line at unit symbols of 19 and 12 LSB has a mean magnitude of about
# 38 and 24 LSB at VGA code 0 near the eye centre, so it leaves the gain step
# at code 0 and at the gain loop's target, below the line preset 0 was built
# from.
LOW = {name: ["--loss-db", "0", "--bw-ghz", "45", "--source", "random", "--amplitude", amplitude,
              "--snr-db", "30"] for name, amplitude in (("flat_bw45_19lsb", "19"),
                                                          ("flat_bw45_12lsb", "12"))}
GAIN_LOOP = {"code": 20, "clips": 8, "window": 6}
MISMATCH = {"adc_offset_lsb": 2.0, "adc_gain_span": 0.02, "adc_skew_ui": 0.02,
            "skew_code_ui": 1.0 / 256}

LINES = {
    "flat": {"channel": ["--loss-db", "0"] + FLAT},
    "flat_bw45": {"channel": ["--loss-db", "0", "--bw-ghz", "45"] + FLAT},
    "flat_bw45_19lsb": {"channel": LOW["flat_bw45_19lsb"]},
    "flat_bw45_12lsb": {"channel": LOW["flat_bw45_12lsb"]},
    "loss12": {"channel": ["--loss-db", "12", "--source", "random", "--snr-db", "30"],
               "agc": GAIN_LOOP},
    "loss22": {"channel": ["--loss-db", "22", "--source", "random", "--snr-db", "30"],
               "agc": GAIN_LOOP},
    "loss22_mismatch": {"channel": ["--loss-db", "22", "--source", "random", "--snr-db", "30"],
                        "agc": GAIN_LOOP, "limits": MISMATCH},
    "loss30": {"channel": ["--loss-db", "30", "--source", "random", "--snr-db", "30"],
               "agc": GAIN_LOOP},
    # raised cosine with a first post-cursor echo, levels +-30 and +-90, noise of 1 LSB
    "rc_echo": {"channel": ["--pulse", "raised-cosine", "--rolloff", "0.5", "--reflection", "1:0.05",
                            "--source", "random", "--amplitude", "30", "--snr-db", "36.5321"]},
}

# BOUNDS OF THE START-UP NOTE
# Words from the enable to data mode and to the end of the phase step, the
# frequency error of the mean of the frequency register, and the hold in
# data mode over which the symbols, the latency and the frequency are checked.
BOUNDS = {"data_bound": 40000, "lock_bound": 20000, "freq_tol_ppm": 1.0, "hold_words": 3000,
          "max_errors": 0, "freq_sample_words": 64}

# MATRIX
# The offsets and start phases (sixteenths of a UI) of every line. At P = 128
# each build takes two of the four phases of a line and offset. At P = 8 the
# 50 ppm grid register is 800 ppm apart and the loop's gain a word is a
# sixteenth, so only a line at 0 ppm keeps the note's scaling there. The
# lossy lines stay at P = 128, because 22 and 30 dB need the 24-tap presets.
# The 12 dB line runs at P = 8 in the CI list.
OFFSETS = (-200, 0, 200)
PHASES = (0, 4, 8, 12)
BUILDS = {128: ("lr", "ll"), 8: ("lr_p8", "ll_p8")}
CONFIG = {"lr": "NRX_CFG_LR", "ll": "NRX_CFG_LL", "lr_p8": "NRX_CFG_LR_P8",
          "ll_p8": "NRX_CFG_LL_P8"}
MATRIX = (
    # line             P    offsets
    ("flat",            128, OFFSETS),
    ("flat_bw45",       128, (-200, 200)),
    ("flat_bw45",       8,   (0,)),
    ("flat_bw45_19lsb", 128, OFFSETS),
    ("flat_bw45_19lsb", 8,   (0,)),
    ("flat_bw45_12lsb", 128, OFFSETS),
    ("flat_bw45_12lsb", 8,   (0,)),
    ("loss12",          128, OFFSETS),
    ("loss22",          128, OFFSETS),
    ("loss22_mismatch", 128, OFFSETS),
    ("loss30",          128, OFFSETS),
)


# Known failures of the matrix with their figures, by line, build, offset and
# phase. At P = 8 the start phase does not change the run.
XFAIL = {}
for _build, _phases in (("lr", (0, 8)), ("ll", (4, 12))):
    for _ppm in OFFSETS:
        for _phase in _phases:
            XFAIL[("flat", _build, _ppm, _phase)] = (
                "the ideal flat line's rectangular pulse gives the detector almost no slope, so the "
                "phase step never ends: the lane fails at the acquisition limit or has no data mode "
                "within 40,000 words, in the floating-point model as in the RTL")
XFAIL[("loss30", "ll", -200, 4)] = (
    "phase lock after 8,920 words and data mode after 18,912, but the hold counts 1 symbol error "
    "away from slips in 388,608 symbols (103 in all, 102 within 4 slots of a slip, latency 7, "
    "cdr.FREQ mean -199.903 ppm), seq.STATUS 30030007 with preset 3")
XFAIL[("loss30", "ll", 200, 4)] = (
    "phase lock after 10,840 words and data mode after 20,830, but the hold counts 3 symbol "
    "errors away from slips in 388,608 symbols (70 in all, 67 within 4 slots of a slip, latency 7, "
    "cdr.FREQ mean 200.012 ppm), seq.STATUS 30030007 with preset 3")

XFAIL[("loss30", "ll", -200, 12)] = (
    "phase lock after 8,920 words and data mode after 18,912, but the hold counts 1 symbol error "
    "away from slips in 388,608 symbols (96 in all, 95 within 4 slots of a slip, latency 7, "
    "cdr.FREQ mean -200.063 ppm), seq.STATUS 30030007 with preset 3")
XFAIL[("loss30", "ll", 200, 12)] = (
    "phase lock after 10,840 words and data mode after 20,830, but the hold counts 5 symbol "
    "errors away from slips in 388,608 symbols (75 in all, 70 within 4 slots of a slip, latency 7, "
    "cdr.FREQ mean 200.106 ppm), seq.STATUS 30030007 with preset 3")

def offset_name(ppm):
    return "0" if ppm == 0 else f"{'p' if ppm > 0 else 'm'}{abs(ppm)}"


def matrix_rows():
    for line, par, offsets in MATRIX:
        for ppm in offsets:
            for index, phase in enumerate(PHASES):
                builds = BUILDS[par]
                if par == 128:
                    builds = (builds[index % 2],)
                for build in builds:
                    yield line, build, ppm, phase


def test_line(name, build, test, line, ppm, phase, timeout, extra="", xfail=""):
    cache = " --cache {dir}/../../wave_cache" if not build.endswith("_p8") else ""
    known = f" \\\n  \"xfail={xfail}\"" if xfail else ""
    return (
        f"{name}  rtl/nrx_common.f,dv/tb/nrx_tb.f  tb_{build}  1  +test={test} "
        f"+start_phase={phase} \\\n"
        "  +wave={dir}/channel.wave +symbols={dir}/channel.sym +limits={dir}/limits.txt \\\n"
        f"  +trace={{dir}}/trace.txt timeout={timeout} \\\n"
        f"  \"pre=python3 {{root}}/dv/tests/startup_lines.py prep --line {line} "
        f"--cfg {CONFIG[build]} --ppm {ppm} --out {{dir}}{cache}{extra}\" \\\n"
        f"  \"check=python3 {{root}}/dv/model/check_trace.py {{dir}}/trace.txt\"{known}\n")


def matrix_text():
    text = ["# Generated by dv/tests/startup_lines.py from its table. Do not edit.\n"]
    for line, build, ppm, phase in matrix_rows():
        name = f"top_startup_enable_only_{build}_{line}_{offset_name(ppm)}_ph{phase}"
        timeout = 900 if build.endswith("_p8") else 7200
        text.append(test_line(name, build, "startup_enable_only", line, ppm, phase, timeout,
                              xfail=XFAIL.get((line, build, ppm, phase), "")))
    return "".join(text)


# CLOSED EYE
# Worst-case opening of the inner eye with the FFE at a bare main cursor and
# target 0, at the best of the 64 phases of a UI, as a share of the cursor.
def reset_eye_opening(channel_args):
    parser = argparse.ArgumentParser()
    parser.add_argument("--loss-db", type=float, default=0.0)
    parser.add_argument("--bw-ghz", type=float, default=None)
    parser.add_argument("--pulse", default="loss")
    parser.add_argument("--rolloff", type=float, default=0.5)
    parser.add_argument("--reflection", action="append", default=[])
    options, _ = parser.parse_known_args(channel_args)
    bw = options.bw_ghz if options.bw_ghz is not None else (45.0 if options.loss_db else None)
    params = {"loss_db": options.loss_db, "bw_ghz": bw, "skin_fraction": 0.4, "bw_order": 2,
              "reflections": [[float(value) for value in item.split(":")]
                              for item in options.reflection]}
    if options.pulse == "raised-cosine":
        params.update({"pulse": "raised_cosine", "rolloff": options.rolloff})
    pulse, cursor = channel.pulse_response(params)
    best = -math.inf
    for phase in range(channel.POINTS_PER_UI):
        samples = pulse[(cursor + phase) % channel.POINTS_PER_UI::channel.POINTS_PER_UI]
        main = int(np.argmax(np.abs(samples)))
        isi = np.sum(np.abs(samples)) - abs(samples[main])
        best = max(best, (abs(samples[main]) - 3 * isi) / abs(samples[main]))
    return best


# The testbench's file reader seeks with 32-bit offsets, so a waveform past
# 2 GB is split into parts PATH.0, PATH.1 and so on of 1 GiB. A file of its
# own is cut from the end, so the disk never holds it twice; a link into the
# waveform cache is copied part by part.
PART_BYTES = 1 << 30


def split_waveform(path):
    size = path.stat().st_size
    if size < 1 << 31:
        return
    count = (size + PART_BYTES - 1) // PART_BYTES
    shared = path.stat().st_nlink > 1
    with open(path, "r+b") as source:
        for index in reversed(range(count)):
            first = index * PART_BYTES
            source.seek(first)
            with open(f"{path}.{index}", "wb") as part:
                left = min(PART_BYTES, size - first)
                while left:
                    chunk = source.read(min(left, 1 << 26))
                    part.write(chunk)
                    left -= len(chunk)
            if not shared:
                source.truncate(first)
    path.unlink()
    print(f"{path.name}: {size} bytes split into {count} parts")


def prep(args):
    spec = LINES[args.line]
    limits = dict(BOUNDS)
    limits.update(spec.get("limits", {}))
    for item in args.limit:
        key, value = item.split("=")
        limits[key] = float(value)
    case = {"words": args.words or int(limits["data_bound"] + limits["hold_words"] + 2000),
            "channel": spec["channel"], "design": "main", "limits": limits}
    if "agc" in spec:
        case["agc"] = spec["agc"]
    args.out.mkdir(parents=True, exist_ok=True)
    case_path = args.out / "startup_case.json"
    case_path.write_text(json.dumps(case, indent=2) + "\n")
    command = [sys.executable, str(ROOT / "dv" / "tests" / "cdr_prep.py"), "--case", str(case_path),
               "--cfg", args.cfg, "--out", str(args.out), "--ppm", str(args.ppm)]
    if args.cache:
        command += ["--cache", str(args.cache)]
    subprocess.run(command, check=True)
    split_waveform(args.out / "channel.wave")

    if args.presets:
        subprocess.run([sys.executable, str(ROOT / "dv" / "tests" / "preset_prep.py"), "--cfg",
                        args.cfg, "--out", str(args.out / "presets.txt")], check=True)

    extra = {}
    opening = reset_eye_opening(spec["channel"])
    extra["reset_eye_opening"] = opening
    print(f"{args.line}: inner eye at the reset taps {opening:+.3f} of the cursor at its best phase")
    if args.closed_eye and opening >= 0:
        sys.exit(f"{args.line}: the eye is open at the reset taps ({opening:+.3f} of the cursor)")
    with open(args.out / "limits.txt", "a") as handle:
        for key, value in extra.items():
            handle.write(f"{key} {float(value)!r}\n")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    listing = commands.add_parser("list", help="write the matrix lines")
    listing.add_argument("--check", action="store_true",
                         help="fail unless the committed list matches the table")
    one = commands.add_parser("prep", help="waveform and limits of one line")
    one.add_argument("--line", required=True, choices=sorted(LINES))
    one.add_argument("--cfg", required=True)
    one.add_argument("--ppm", required=True, type=float)
    one.add_argument("--out", required=True, type=Path)
    one.add_argument("--cache", type=Path)
    one.add_argument("--words", type=int, help="waveform length, the note's bounds by default")
    one.add_argument("--closed-eye", action="store_true",
                     help="fail unless the reset taps leave the eye closed")
    one.add_argument("--limit", action="append", default=[], metavar="KEY=VALUE")
    one.add_argument("--presets", action="store_true",
                     help="also write the model's presets for the build to presets.txt")
    args = parser.parse_args()

    if args.command == "list":
        text = matrix_text()
        if args.check:
            if MATRIX_LIST.read_text() != text:
                sys.exit(f"{MATRIX_LIST.name} does not match the table, rerun without --check")
            return
        MATRIX_LIST.write_text(text)
        return
    prep(args)


if __name__ == "__main__":
    main()
