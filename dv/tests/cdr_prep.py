#!/usr/bin/env python3
"""Write the waveform, register set-up and limits of one clock-recovery test case.

The case file takes the link case keys (words, channel, design, target,
limits) and adds events that the channel model has no option for: phase steps,
a gated sinusoidal jitter and runs of one level. The same events go into the
limits file, so the testbench can work out which symbol each sample lands on.
"""

import argparse
import hashlib
import json
import math
import os
import sys
from pathlib import Path

import numpy as np
from scipy import signal, special

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))
sys.path.insert(0, str(ROOT / "dv" / "tests"))
import adapt_model  # noqa: E402
import channel  # noqa: E402
import float_model  # noqa: E402
from link_prep import CONFIGS, register_addresses, to_field  # noqa: E402


def channel_params(arguments, par, words):
    parser = argparse.ArgumentParser(prog="channel")
    parser.add_argument("--source", default="random")
    parser.add_argument("--amplitude", type=float, default=32.0)
    parser.add_argument("--loss-db", type=float, default=0.0)
    parser.add_argument("--bw-ghz", type=float, default=None)
    parser.add_argument("--snr-db", type=float, default=None)
    parser.add_argument("--ppm", type=float, default=0.0)
    parser.add_argument("--pulse", choices=["loss", "raised-cosine"], default="loss")
    parser.add_argument("--rolloff", type=float, default=0.5)
    parser.add_argument("--reflection", action="append", default=[])
    options = parser.parse_args(arguments)
    bw = options.bw_ghz
    if bw is None and options.loss_db != 0:
        bw = 45.0
    if bw is not None and bw <= 0:
        bw = None
    params = {
        "format_version": channel.FORMAT_VERSION, "baud": channel.BAUD,
        "points_per_ui": channel.POINTS_PER_UI, "scale_counts_per_lsb": channel.SCALE,
        "par": par, "words": words, "block_words": 64, "source": options.source,
        "precode": False, "seeds": dict(channel.SEEDS), "amplitude_lsb": options.amplitude,
        "loss_db": options.loss_db, "skin_fraction": 0.4, "bw_ghz": bw, "bw_order": 2,
        "reflections": [[float(value) for value in item.split(":")] for item in options.reflection],
        "snr_db": options.snr_db, "sj_ui_pp": 0.0, "sj_freq_hz": 0.0, "ppm": options.ppm,
    }
    if options.pulse == "raised-cosine":
        params.update({"pulse": "raised_cosine", "rolloff": options.rolloff, "bw_ghz": None})
    return channel.finish_params(params)


VGA_DB_PER_CODE = 0.25
CLIP_AT = 127.0  # a sample rounds to a clipped code from about here


def vga_gain(code):
    return 10 ** (VGA_DB_PER_CODE * code / 20)


def raw_statistics(params, symbols=8192, seed=5):
    """Samples of the noise-free line signal at every point, for a unit
    amplitude, and the noise sigma at that amplitude."""
    pulse, cursor = channel.pulse_response(params)
    rng = np.random.default_rng(seed)
    level = 2.0 * rng.integers(0, 4, symbols) - 3.0
    train = np.zeros(symbols * channel.POINTS_PER_UI)
    train[::channel.POINTS_PER_UI] = level
    smooth = signal.fftconvolve(train, pulse)
    settled = smooth[pulse.size:symbols * channel.POINTS_PER_UI]
    snr_db = params["snr_db"]
    sigma = 0.0 if snr_db is None else math.sqrt(5 / 10 ** (snr_db / 10))
    return settled, sigma


def clip_share(values, sigma, level):
    """Share of samples at or beyond +-level, with Gaussian noise of sigma."""
    if sigma == 0:
        return float(np.mean(np.abs(values) >= level))
    scale = sigma * math.sqrt(2)
    return float(np.mean(0.5 * special.erfc((level - values) / scale)
                         + 0.5 * special.erfc((level + values) / scale)))


def gain_loop_amplitude(params, code, clips, window, par):
    """Line amplitude at VGA code 0 for which a window of 2^window words at
    the given code expects the given number of clipped samples, and the mean
    magnitude at code 0."""
    values, sigma = raw_statistics(params)
    share = clips / (par << window)
    low, high = 0.05, 50.0  # clip level in units of the line amplitude
    for _ in range(60):
        middle = math.sqrt(low * high)
        if clip_share(values, sigma, middle) > share:
            low = middle
        else:
            high = middle
    amplitude = CLIP_AT / (high * vga_gain(code))
    mean = amplitude * float(np.mean(np.abs(values)))
    return amplitude, mean


def cached_generate(params, events, prefix, cache):
    """channel.generate, or links to the files of an earlier run of the same
    line. The builds share a line at the same P, so one waveform serves both."""
    if cache is None:
        return channel.generate(params, prefix)
    key = hashlib.sha256(json.dumps([params, events], sort_keys=True).encode()).hexdigest()[:24]
    stem = cache / key
    names = (".wave", ".sym", ".result.json")
    if not all(Path(str(stem) + name).is_file() for name in names):
        cache.mkdir(parents=True, exist_ok=True)
        partial = str(stem) + f".{os.getpid()}"
        result = channel.generate(params, partial)
        Path(partial + ".result.json").write_text(json.dumps(result))
        # the result file is renamed last, so a reader never takes a partial line
        for name in names:
            os.replace(partial + name, str(stem) + name)
    for name in (".wave", ".sym"):
        target = Path(prefix + name)
        target.unlink(missing_ok=True)
        os.link(str(stem) + name, target)
    return json.loads(Path(str(stem) + ".result.json").read_text())


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", required=True, type=Path)
    parser.add_argument("--cfg", required=True, choices=sorted(CONFIGS))
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("--ppm", type=float, help="overrides the case's frequency offset")
    parser.add_argument("--snr-db", type=float, help="overrides the case's SNR")
    parser.add_argument("--phase-ui", type=float,
                        help="line phase step at word 0, which moves the eye centre "
                             "from code 0 to 64 (1 - PHASE)")
    parser.add_argument("--cache", type=Path,
                        help="folder of waveforms shared by runs with the same line")
    args = parser.parse_args()

    case = json.loads(args.case.read_text())
    par, taps, pre_taps = CONFIGS[args.cfg]
    args.out.mkdir(parents=True, exist_ok=True)
    prefix = str(args.out / "channel")
    words = case["words"]
    channel_args = list(case.get("channel", []))
    if args.ppm is not None:
        channel_args += ["--ppm", str(args.ppm)]
    if args.snr_db is not None:
        channel_args += ["--snr-db", str(args.snr_db)]
    events = dict(case.get("events", {}))
    if args.phase_ui is not None:
        events["steps"] = [[0, args.phase_ui]] + list(events.get("steps", []))

    # With the gain loop running, the line amplitude is set so that the case's
    # VGA code clips the given samples a window. The design is made at that
    # code, or with design_code "settled" at the code where the model's gain
    # loop settles on its target.
    agc = case.get("agc")
    settled = None
    if agc:
        probe = channel_params(channel_args, par, words)
        amplitude, mean = gain_loop_amplitude(probe, agc["code"], agc["clips"],
                                              agc.get("window", 6), par)
        channel_args += ["--amplitude", f"{amplitude:.6f}"]
        design_code = agc.get("design_code", agc["code"])
        if design_code == "settled":
            import startup_model  # slow to load, so only for the cases that need it
            line = startup_model.Line(args.case.stem, probe["loss_db"], probe["bw_ghz"], amplitude,
                                      probe["snr_db"], agc["code"])
            settled = startup_model.settled_code(line)
            design_code = settled

    # The read position runs ahead of the word count by the offset at negative ppm
    probe = channel_params(channel_args, par, words)
    spare = 16 + int(math.ceil(words * abs(probe["ppm"]) * 1e-6)) + 1
    params = channel_params(channel_args, par, words + spare)

    # Events in receiver UI: steps in the line phase, gated jitter, level runs
    steps = [(word * par - 0.5, float(amount)) for word, amount in events.get("steps", [])]
    jitter = events.get("jitter")
    if jitter:
        jitter_start = jitter["start_word"] * par
        jitter_pp = float(jitter["ui_pp"])
        jitter_freq = float(jitter["freq_hz"])

    def warp(params, t_ui):
        u = t_ui * (1 + params["ppm"] * 1e-6)
        for start, amount in steps:
            u = u + np.where(t_ui >= start, amount, 0.0)
        if jitter:
            phase = 2 * np.pi * jitter_freq * (t_ui - jitter_start) / channel.BAUD
            u = u + np.where(t_ui >= jitter_start, 0.5 * jitter_pp * np.sin(phase), 0.0)
        return u

    pulse, cursor = channel.pulse_response(params)
    lead = (pulse.size - cursor) // channel.POINTS_PER_UI + 2 + 4
    plain_symbols = channel.gray_symbols

    def gray_symbols(params, count):
        gray = plain_symbols(params, count)
        for first_word, length, level in events.get("level_runs", []):
            gray[lead + first_word * par:lead + (first_word + length) * par] = level
        return gray

    channel.warp = warp
    channel.gray_symbols = gray_symbols
    params["result"] = cached_generate(params, events, prefix, args.cache)
    with open(prefix + ".json", "w") as handle:
        json.dump(params, handle, indent=2)
        handle.write("\n")

    # Equalizer: main cursor only, or the float model's design to the 1+aD target
    if case.get("design", "main") == "main":
        coef = [256 if t == pre_taps else 0 for t in range(taps)]
        target = 0
        levels = [-96, -32, 32, 96]
    else:
        samples = channel.cursor_taps(pulse, cursor, pre=pre_taps + 2, post=taps + 8)
        gain = vga_gain(design_code) if agc else 1.0
        sigma = max(params["result"]["noise_sigma_lsb"] * gain, 0.5)
        design = float_model.design_taps(samples, pre_taps + 2, taps, pre_taps,
                                         params["amplitude_lsb"] * gain, sigma,
                                         a=case.get("target"),
                                         fixed_point=case.get("fixed_point", False))
        coef = [int(value) for value in design.taps_q]
        target = design.target_q
        levels = [int(value) for value in design.levels_q]
        # The running gain group keeps the outer span the levels are loaded
        # with, so a case that runs it loads the design levels and taps scaled
        # to the design spacing.
        if case.get("design_spacing", False):
            factor = adapt_model.SPACING / float(design.levels[2] - design.levels[1])
            scaled = np.floor(np.asarray(design.taps) * float_model.COEF_ONE * factor + 0.5)
            limit = 1 << (float_model.COEF_W - 1)
            coef = [int(value) for value in np.clip(scaled, -limit, limit - 1)]
            levels = list(adapt_model.RESET_ACC_LEVELS)
    if target < case.get("min_target", -128):
        sys.exit(f"target register {target} below the case's minimum {case['min_target']}")

    # Set-up: taps, swap, levels, target, code held at 0 by manual mode, gain loop
    # off with the front-end codes at 0, data mode
    addresses = register_addresses()
    writes = [(addresses[f"ffe.SHADOW[{t}]"], to_field(value, 10)) for t, value in enumerate(coef)]
    writes.append((addresses["ffe.SWAP"], 1))
    writes += [(addresses[f"levels.LEVEL[{m}]"], to_field(value, 8))
               for m, value in enumerate(levels)]
    writes.append((addresses["levels.TARGET"], to_field(target, 9)))
    writes.append((addresses["cdr.CTRL"], 0x1))
    # gain loop on from code 0 with the CTLE code held at 0, or off
    agc_ctrl = 0x1 | 0x4 | agc.get("window", 6) << 24 if agc else 0x0
    writes.append((addresses["agc.CTRL"], agc_ctrl))
    writes.append((addresses["demap.CTRL"], 0x2))
    with open(args.out / "setup.txt", "w") as handle:
        for addr, data in writes:
            handle.write(f"{addr:03x} {data:08x}\n")

    # Limits, and the line events for the testbench's symbol tracking
    limits = dict(case.get("limits", {}))
    limits["words"] = words
    limits["ppm"] = params["ppm"]
    limits["target"] = target
    limits["level_spacing"] = levels[2] - levels[1]
    limits["design_spacing"] = adapt_model.SPACING
    if agc:
        # signal detect at half the mean magnitude at code 0, loss below a quarter
        limits["agc_code"] = design_code
        if settled is not None:
            limits["agc_settled_code"] = settled
        limits["agc_mean_lsb"] = mean
        limits["detect_level"] = max(int(mean / 2), 1)
        limits["loss_level"] = max(int(mean / 4), 1)
    for index, (start, amount) in enumerate(steps):
        limits[f"step{index}_ui"] = start
        limits[f"step{index}_amount"] = amount
    limits["steps"] = len(steps)
    if jitter:
        limits["jitter_start_ui"] = jitter_start
        limits["jitter_ui_pp"] = jitter_pp
        limits["jitter_freq_hz"] = jitter_freq
    for index, (first_word, length, level) in enumerate(events.get("level_runs", [])):
        limits[f"level_run{index}_word"] = first_word
        limits[f"level_run{index}_length"] = length
    with open(args.out / "limits.txt", "w") as handle:
        for key, value in limits.items():
            handle.write(f"{key} {float(value)!r}\n")

    summary = {"cfg": args.cfg, "words": words, "coef": coef, "target": target,
               "levels": levels, "fixed_point": case.get("fixed_point", False), "limits": limits}
    (args.out / "prep.json").write_text(json.dumps(summary, indent=2) + "\n")
    print(json.dumps(summary))


if __name__ == "__main__":
    main()
