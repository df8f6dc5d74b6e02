#!/usr/bin/env python3

import argparse
import hashlib
import json
import math
import sys

import numpy as np
from scipy import signal, special

FORMAT_VERSION = 1
BAUD = 53.125e9
NYQUIST = BAUD / 2
POINTS_PER_UI = 64
SCALE = 64  # int16 counts per ADC LSB

# Named seeds
SEEDS = {
    "symbols": 20261,
    "noise": 20262,
    "jitter_phase": 20263,
}

PRBS_EXPONENTS = {
    "prbs13": (13, 12, 2, 1),
    "prbs31": (31, 28),
}

GRAY_FROM_BITS = np.array([0, 1, 3, 2], dtype=np.uint8)  # bits 00,01,10,11 -> 0,1,3,2


# SYMBOL SOURCES

def prbs_bits(name, seed, count):
    exps = PRBS_EXPONENTS[name]
    order = exps[0]
    state = seed & ((1 << order) - 1)
    if state == 0:
        state = 1
    bits = np.zeros(count + order, dtype=np.uint8)
    bits[:order] = [(state >> (order - 1 - i)) & 1 for i in range(order)]
    chunk = min(exps)
    if chunk < 4:
        # Low tap: build one period serially and repeat it.
        period = (1 << order) - 1
        length = min(count + order, period + order)
        for n in range(order, length):
            value = 0
            for e in exps:
                value ^= bits[n - e]
            bits[n] = value
        if count + order > length:
            base = bits[order:order + period].copy()
            reps = (count + period - 1) // period
            bits[order:] = np.tile(base, reps)[:count]
    else:
        n = order
        while n < count + order:
            m = min(chunk, count + order - n)
            value = np.zeros(m, dtype=np.uint8)
            for e in exps:
                value ^= bits[n - e:n - e + m]
            bits[n:n + m] = value
            n += m
    return bits[order:]


def gray_symbols(params, count):
    source = params["source"]
    if source == "random":
        rng = np.random.default_rng(params["seeds"]["symbols"])
        return rng.integers(0, 4, size=count, dtype=np.uint8)
    bits = prbs_bits(source, params["seeds"]["symbols"], 2 * count)
    pairs = (bits[0::2] << 1) | bits[1::2]
    return GRAY_FROM_BITS[pairs]


def precode(gray):
    g = gray.astype(np.int64)
    sign = np.where(np.arange(g.size) % 2 == 0, 1, -1)
    q = np.cumsum(sign * g)
    return np.mod(sign * q, 4).astype(np.uint8)


# PULSE RESPONSE

def raised_cosine(rolloff, span_ui=32):
    """Raised-cosine symbol response over +-span_ui UI, 1 at the cursor and 0 at
    every other whole UI."""
    t = np.arange(-span_ui * POINTS_PER_UI, span_ui * POINTS_PER_UI + 1) / POINTS_PER_UI
    denominator = 1.0 - (2.0 * rolloff * t) ** 2
    edge = np.abs(denominator) < 1e-9
    safe = np.where(edge, 1.0, denominator)
    pulse = np.sinc(t) * np.cos(np.pi * rolloff * t) / safe
    if rolloff > 0:
        pulse = np.where(edge, np.pi / 4 * np.sinc(1.0 / (2.0 * rolloff)), pulse)
    return pulse, span_ui * POINTS_PER_UI


def pulse_response(params):
    loss = params["loss_db"]
    bw = params["bw_ghz"]
    fs = BAUD * POINTS_PER_UI
    span_ui = 512
    n = span_ui * POINTS_PER_UI
    f = np.abs(np.fft.fftfreq(n, d=1.0 / fs))

    if params.get("pulse") == "raised_cosine":
        pulse, cursor = raised_cosine(params["rolloff"])
    elif loss == 0 and bw is None:
        pulse = np.ones(POINTS_PER_UI)
        cursor = POINTS_PER_UI // 2
    else:
        skin = params["skin_fraction"]
        il_db = loss * (skin * np.sqrt(f / NYQUIST) + (1 - skin) * (f / NYQUIST))
        mag_db = -il_db
        if bw is not None:
            order = params["bw_order"]
            mag_db = mag_db - 10 * np.log10(1 + (f / (bw * 1e9)) ** (2 * order))
        mag_db = np.maximum(mag_db, -240.0)
        log_mag = mag_db * (np.log(10) / 20)
        cep = np.fft.ifft(log_mag).real
        fold = np.zeros(n)
        fold[0] = 1
        fold[1:n // 2] = 2
        fold[n // 2] = 1
        impulse = np.fft.ifft(np.exp(np.fft.fft(cep * fold))).real
        pulse = np.convolve(impulse, np.ones(POINTS_PER_UI))[:n]
        peak = np.max(pulse)
        cursor = int(np.round(np.mean(np.flatnonzero(pulse >= 0.999 * peak))))
        start = max(cursor - 16 * POINTS_PER_UI, 0)
        stop = min(cursor + 256 * POINTS_PER_UI, n)
        pulse = pulse[start:stop]
        cursor -= start

    total = pulse.copy()
    for delay_ui, amplitude in params["reflections"]:
        shift = int(round(delay_ui * POINTS_PER_UI))
        extended = np.zeros(total.size + shift)
        extended[:total.size] = total
        extended[shift:shift + pulse.size] += amplitude * pulse
        total = extended
    total = total / total[cursor]
    return total, cursor


def cursor_taps(pulse, cursor, pre=3, post=8):
    """Pulse values at whole-UI offsets from the cursor, for the tap design."""
    taps = []
    for k in range(-pre, post + 1):
        idx = cursor + k * POINTS_PER_UI
        taps.append(float(pulse[idx]) if 0 <= idx < pulse.size else 0.0)
    return taps


# WAVEFORM STREAM

def noise_sigma(params):
    if params["snr_db"] is None:
        return 0.0
    amp = params["amplitude_lsb"]
    return math.sqrt(5 * amp * amp / 10 ** (params["snr_db"] / 10))


def warp(params, t_ui):
    u = t_ui * (1 + params["ppm"] * 1e-6)
    if params["sj_ui_pp"]:
        u = u + 0.5 * params["sj_ui_pp"] * np.sin(
            2 * np.pi * params["sj_freq_hz"] * t_ui / BAUD + params["jitter_phase_rad"])
    return u


def generate(params, prefix):
    par = params["par"]
    words = params["words"]
    block_words = params["block_words"]
    n_ui = words * par
    pulse, cursor = pulse_response(params)
    post_ui = (pulse.size - cursor) // POINTS_PER_UI + 2
    pre_ui = cursor // POINTS_PER_UI + 2

    # Symbols for the whole run are small; only the waveform is streamed.
    lead = post_ui + 4
    span = int(math.ceil(n_ui * (1 + abs(params["ppm"]) * 1e-6) + params["sj_ui_pp"] + 8))
    count = lead + span + pre_ui + 4
    gray = gray_symbols(params, count)
    line = precode(gray) if params["precode"] else gray
    level = (2.0 * line.astype(np.float64) - 3.0) * params["amplitude_lsb"]

    sym_bytes = (line[lead:lead + n_ui] | (gray[lead:lead + n_ui] << 2)).astype(np.uint8)
    with open(prefix + ".sym", "wb") as handle:
        handle.write(sym_bytes.tobytes())

    sigma = noise_sigma(params)
    noise_rng = np.random.default_rng(params["seeds"]["noise"])
    sha = hashlib.sha256()
    clipped = 0
    with open(prefix + ".wave", "wb") as handle:
        for first_word in range(0, words, block_words):
            nwords = min(block_words, words - first_word)
            j0 = first_word * par * POINTS_PER_UI
            j1 = j0 + nwords * par * POINTS_PER_UI
            t_ui = np.arange(j0, j1, dtype=np.float64) / POINTS_PER_UI
            u = warp(params, t_ui)

            i_lo = int(math.floor(u.min() * POINTS_PER_UI)) - 2
            i_hi = int(math.ceil(u.max() * POINTS_PER_UI)) + 2
            k_lo = (i_lo + cursor - pulse.size) // POINTS_PER_UI - 1
            k_hi = (i_hi + cursor) // POINTS_PER_UI + 1
            train = np.zeros((k_hi - k_lo + 1) * POINTS_PER_UI)
            train[::POINTS_PER_UI] = level[lead + k_lo:lead + k_hi + 1]
            smooth = signal.fftconvolve(train, pulse)
            # smooth[idx] is the point i = 64*k_lo - cursor + idx
            base = POINTS_PER_UI * k_lo - cursor
            grid = np.arange(i_lo, i_hi + 1)
            wave = np.interp(u * POINTS_PER_UI, grid, smooth[grid - base])

            if sigma > 0:
                wave = wave + noise_rng.normal(0.0, sigma, wave.size)
            counts = np.round(wave * SCALE)
            clipped += int(np.count_nonzero(np.abs(counts) > 32767))
            data = np.clip(counts, -32767, 32767).astype("<i2").tobytes()
            sha.update(data)
            handle.write(data)

    with open(prefix + ".sym", "rb") as handle:
        sym_sha = hashlib.sha256(handle.read()).hexdigest()
    return {
        "wave_sha256": sha.hexdigest(),
        "sym_sha256": sym_sha,
        "wave_points_clipped": clipped,
        "noise_sigma_lsb": sigma,
        "pulse_cursor_point": cursor,
        "pulse_points": int(pulse.size),
        "pulse_taps_pre3_post8": cursor_taps(pulse, cursor),
    }


# PARAMETERS

def ser_theory(params):
    """PAM4 symbol error rate at the slicer for a flat channel, ADC rounding included."""
    if params["snr_db"] is None:
        return 0.0
    sigma = math.sqrt(noise_sigma(params) ** 2 + 1.0 / 12)
    arg = params["amplitude_lsb"] / sigma
    return 0.75 * special.erfc(arg / math.sqrt(2))


def build_params(args):
    reflections = []
    for item in args.reflection:
        delay, amplitude = item.split(":")
        reflections.append([float(delay), float(amplitude)])
    if len(reflections) > 2:
        sys.exit("at most two reflections")
    seeds = dict(SEEDS)
    if args.seed_symbols is not None:
        seeds["symbols"] = args.seed_symbols
    if args.seed_noise is not None:
        seeds["noise"] = args.seed_noise
    if args.seed_jitter is not None:
        seeds["jitter_phase"] = args.seed_jitter
    bw = args.bw_ghz
    if bw is None and args.loss_db != 0:
        bw = 45.0
    if bw is not None and bw <= 0:
        bw = None
    if args.pulse == "raised-cosine" and args.loss_db != 0:
        sys.exit("a raised-cosine pulse takes no insertion loss")
    params = {
        "format_version": FORMAT_VERSION,
        "baud": BAUD,
        "points_per_ui": POINTS_PER_UI,
        "scale_counts_per_lsb": SCALE,
        "par": args.par,
        "words": args.words,
        "block_words": args.block_words,
        "source": args.source,
        "precode": args.precode,
        "seeds": seeds,
        "amplitude_lsb": args.amplitude,
        "loss_db": args.loss_db,
        "skin_fraction": args.skin_fraction,
        "bw_ghz": bw,
        "bw_order": args.bw_order,
        "reflections": reflections,
        "snr_db": args.snr_db,
        "sj_ui_pp": args.sj_ui_pp,
        "sj_freq_hz": args.sj_freq,
        "ppm": args.ppm,
    }
    if args.pulse == "raised-cosine":
        params["pulse"] = "raised_cosine"
        params["rolloff"] = args.rolloff
        params["bw_ghz"] = None
    return params


def finish_params(params):
    rng = np.random.default_rng(params["seeds"]["jitter_phase"])
    params["jitter_phase_rad"] = float(rng.uniform(0, 2 * np.pi))
    params["ser_theory"] = ser_theory(params)
    return params


def snr_for_ser(ser, amplitude=32.0):
    """SNR in dB at which ser_theory gives ser, for the flat channel."""
    arg = math.sqrt(2) * special.erfcinv(ser / 0.75)
    sigma_total = amplitude / arg
    sigma = math.sqrt(sigma_total ** 2 - 1.0 / 12)
    return 10 * math.log10(5 * amplitude * amplitude / sigma ** 2)


def main():
    parser = argparse.ArgumentParser(description="Oversampled PAM4 line waveform and symbol files")
    parser.add_argument("--out", required=True, help="output prefix")
    parser.add_argument("--from-json", help="regenerate from a parameter file")
    parser.add_argument("--check", action="store_true",
                        help="with --from-json: fail unless the hashes match")
    parser.add_argument("--par", type=int, default=128)
    parser.add_argument("--words", type=int, default=1000)
    parser.add_argument("--block-words", type=int, default=64)
    parser.add_argument("--source", choices=["random", "prbs13", "prbs31"], default="random")
    parser.add_argument("--precode", action="store_true")
    parser.add_argument("--amplitude", type=float, default=32.0,
                        help="main cursor of level +1 in ADC LSB")
    parser.add_argument("--loss-db", type=float, default=0.0, help="insertion loss at Nyquist")
    parser.add_argument("--skin-fraction", type=float, default=0.4)
    parser.add_argument("--bw-ghz", type=float, default=None,
                        help="bandwidth limit corner; 45 for a lossy channel, 0 for none")
    parser.add_argument("--bw-order", type=int, default=2)
    parser.add_argument("--pulse", choices=["loss", "raised-cosine"], default="loss",
                        help="the pulse of the insertion loss, or a raised-cosine symbol response")
    parser.add_argument("--rolloff", type=float, default=0.5, help="roll-off of the raised cosine")
    parser.add_argument("--reflection", action="append", default=[],
                        help="DELAY_UI:AMPLITUDE, up to two")
    parser.add_argument("--snr-db", type=float, default=None)
    parser.add_argument("--ser", type=float, default=None,
                        help="set the SNR for this flat-channel slicer SER")
    parser.add_argument("--sj-ui-pp", type=float, default=0.0)
    parser.add_argument("--sj-freq", type=float, default=1e6)
    parser.add_argument("--ppm", type=float, default=0.0)
    parser.add_argument("--seed-symbols", type=int, default=None)
    parser.add_argument("--seed-noise", type=int, default=None)
    parser.add_argument("--seed-jitter", type=int, default=None)
    args = parser.parse_args()

    if args.from_json:
        with open(args.from_json) as handle:
            recorded = json.load(handle)
        params = {key: recorded[key] for key in recorded if key not in (
            "result", "jitter_phase_rad", "ser_theory")}
    else:
        params = build_params(args)
        if args.ser is not None:
            params["snr_db"] = snr_for_ser(args.ser, params["amplitude_lsb"])
    params = finish_params(params)

    result = generate(params, args.out)
    if args.from_json and args.check:
        for key in ("wave_sha256", "sym_sha256"):
            if result[key] != recorded["result"][key]:
                sys.exit(f"{key} differs from {args.from_json}")
    params["result"] = result
    with open(args.out + ".json", "w") as handle:
        json.dump(params, handle, indent=2)
        handle.write("\n")


if __name__ == "__main__":
    main()
