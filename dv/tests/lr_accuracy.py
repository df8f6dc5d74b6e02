#!/usr/bin/env python3
"""Long-reach BER against the floating-point model of the same architecture."""

import argparse
import json
import math
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))
import channel  # noqa: E402
import float_model  # noqa: E402
import nrx_model  # noqa: E402

TAPS = 24
PRE_TAPS = 3
SUB_BLOCK = 16
PAR = 128
TARGET_BER = 1e-4
MAX_PENALTY_DB = 0.3
BITS_OF_LEVEL = np.array([0b00, 0b01, 0b11, 0b10])
POPCOUNT = np.array([0, 1, 1, 2])


# FLOAT LANE
def mlse_stream(y, levels, a, chunk_blocks=2048, reference=None):
    """float_model.mlse_blocks over a long stream, a chunk of sub-blocks at a time.

    reference, if given, holds the 4x4 references of every sample in place of
    the ones of levels and a.
    """
    y = np.asarray(y, dtype=float)
    count = y.size // SUB_BLOCK
    padded = np.concatenate([np.zeros(SUB_BLOCK), y[:count * SUB_BLOCK], np.zeros(SUB_BLOCK)])
    if reference is None:
        reference = float_model._references(levels, a)
    else:
        edge = np.zeros((SUB_BLOCK, 4, 4))
        reference = np.concatenate([edge, reference[:count * SUB_BLOCK], edge])
    decisions = np.empty(count * SUB_BLOCK, dtype=np.int64)
    for first in range(0, count, chunk_blocks):
        blocks = np.arange(first, min(first + chunk_blocks, count))
        index = blocks[:, None] * SUB_BLOCK + np.arange(3 * SUB_BLOCK)[None, :]
        table = reference if reference.ndim == 2 else reference[index]
        branch = float_model._metric(padded[index], table, "abs")
        path = np.zeros((blocks.size, 4))
        back = np.empty((blocks.size, 3 * SUB_BLOCK, 4), dtype=np.int64)
        for k in range(3 * SUB_BLOCK):
            total = path[:, :, None] + branch[:, k]
            back[:, k] = total.argmin(axis=1)
            path = total.min(axis=1)
        state = path.argmin(axis=1)
        rows = np.arange(blocks.size)
        window = np.empty((blocks.size, 3 * SUB_BLOCK), dtype=np.int64)
        for k in range(3 * SUB_BLOCK - 1, -1, -1):
            window[:, k] = state
            state = back[rows, k, state]
        decisions[first * SUB_BLOCK:(first + blocks.size) * SUB_BLOCK] = \
            window[:, SUB_BLOCK:2 * SUB_BLOCK].reshape(-1)
    return decisions


def float_lane(x, design):
    y = float_model.ffe(x, design.taps, PRE_TAPS)
    return mlse_stream(y, design.levels, design.a)


def float_lane_per_word(x, taps, levels, target):
    """Float lane with register values that change per word.

    taps (1.0 = 256), levels and target (a = target/128) hold one row per word
    of x. The FFE sum and the references are left unrounded and unsaturated.
    """
    x = np.asarray(x, dtype=float)
    taps = np.asarray(taps, dtype=float) / float_model.COEF_ONE
    count = taps.shape[1]
    post = count - PRE_TAPS - 1
    padded = np.concatenate([np.zeros(post), x, np.zeros(PRE_TAPS)])
    window = np.lib.stride_tricks.sliding_window_view(padded, count)[:x.size, ::-1]
    y = np.einsum("kt,kt->k", window, np.repeat(taps, PAR, axis=0))
    levels = np.asarray(levels, dtype=float)
    a = np.asarray(target, dtype=float) / float_model.A_ONE
    reference = levels[:, None, :] + a[:, None, None] * levels[:, :, None]
    return mlse_stream(y, None, None, reference=np.repeat(reference, PAR, axis=0))


def bit_errors(decided, sent):
    return int(POPCOUNT[BITS_OF_LEVEL[decided] ^ BITS_OF_LEVEL[sent]].sum())


# CHANNEL
def channel_params(loss_db, amplitude):
    args = argparse.Namespace(reflection=[], seed_symbols=None, seed_noise=None, seed_jitter=None,
                              bw_ghz=None, loss_db=loss_db, par=PAR, words=0, block_words=64,
                              source="random", precode=False, amplitude=amplitude,
                              skin_fraction=0.4, bw_order=2, snr_db=None, sj_ui_pp=0.0,
                              sj_freq=1e6, ppm=0.0)
    return channel.finish_params(channel.build_params(args))


def sigma_of_snr(snr_db, amplitude):
    return math.sqrt(5.0 * amplitude * amplitude / 10.0 ** (snr_db / 10.0))


def design_for(params, sigma, target, fixed_point=False):
    pulse, cursor = channel.pulse_response(params)
    samples = channel.cursor_taps(pulse, cursor, pre=PRE_TAPS + 2, post=TAPS + 8)
    return float_model.design_taps(samples, PRE_TAPS + 2, TAPS, PRE_TAPS,
                                   params["amplitude_lsb"], max(sigma, 0.5), a=target,
                                   fixed_point=fixed_point)


def adc_samples(params, levels, sigma, rng, phase=0):
    """ADC words at the symbol centres, as the testbench samples the waveform at code 0.

    phase moves the sampling instant by phase/64 UI, as the interpolator code does.
    """
    pulse, cursor = channel.pulse_response(params)
    cursor += phase
    h = np.array(channel.cursor_taps(pulse, cursor, pre=4, post=(pulse.size - cursor) // 64 - 1))
    line = (2.0 * levels - 3.0) * params["amplitude_lsb"]
    clean = np.convolve(line, h)[4:4 + line.size]
    noisy = clean + rng.normal(0.0, sigma, clean.size)
    return np.clip(np.floor(noisy + 0.5), -128, 127), int(np.count_nonzero(np.abs(noisy) > 127.5))


def float_ber(params, design, snr_db, symbols, seed, phase=0):
    rng = np.random.default_rng(seed)
    levels = rng.integers(0, 4, size=symbols)
    x, clipped = adc_samples(params, levels, sigma_of_snr(snr_db, params["amplitude_lsb"]), rng, phase)
    decided = float_lane(x, design)
    # the first and last sub-blocks see the zero padding
    keep = slice(4 * SUB_BLOCK, decided.size - 4 * SUB_BLOCK)
    errors = bit_errors(decided[keep], levels[:decided.size][keep])
    return errors / (2.0 * (keep.stop - keep.start)), errors, clipped


def snr_at_ber(points, ber):
    """SNR at which a BER curve crosses ber, interpolated in log BER."""
    points = sorted(points)
    for (snr0, ber0), (snr1, ber1) in zip(points, points[1:]):
        if ber0 >= ber >= ber1 and ber0 > 0 and ber1 > 0:
            frac = (math.log(ber0) - math.log(ber)) / (math.log(ber0) - math.log(ber1))
            return snr0 + frac * (snr1 - snr0)
    return None


def sweep(args):
    params = channel_params(args.loss_db, args.amplitude)
    points = []
    for snr_db in np.arange(args.snr_low, args.snr_high + 1e-9, args.snr_step):
        design = design_for(params, sigma_of_snr(snr_db, args.amplitude), args.target,
                            args.fixed_point)
        ber, errors, clipped = float_ber(params, design, float(snr_db), args.symbols, args.seed)
        points.append((float(snr_db), ber))
        print(f"loss {args.loss_db} dB, SNR {snr_db:.2f} dB: float BER {ber:.3e} "
              f"({errors} bit errors), a {design.a:.3f}, taps {design.taps_q.tolist()}, "
              f"levels {design.levels_q.tolist()}, clipped {clipped}")
    crossing = snr_at_ber(points, TARGET_BER)
    print(f"float model reaches BER {TARGET_BER:g} at SNR "
          f"{'not in range' if crossing is None else f'{crossing:.2f} dB'}")
    return 0


# TRACE
def read_trace(path, par):
    """ADC words registered and PCS words, both by edge."""
    adc = {}
    pcs = {}
    with open(path) as handle:
        for line in handle:
            if line.startswith("#"):
                continue
            fields = line.split()
            edge = int(fields[0])
            if fields[1] == "1" and fields[2] == "1":
                adc[edge] = nrx_model.to_signed(nrx_model.unpack_bits(int(fields[3], 16), 8, par), 8)
            if fields[17] == "1":
                pcs[edge] = nrx_model.unpack_bits(int(fields[18], 16), 2, par)
    return adc, pcs


def check(args):
    prep = json.loads((args.dir / "prep.json").read_text())
    params = json.loads((args.dir / "channel.json").read_text())
    latency = 15
    symbols = np.frombuffer((args.dir / "channel.sym").read_bytes(), dtype=np.uint8) & 3
    adc, pcs = read_trace(args.dir / "trace.txt", PAR)

    # ADC words in stream order: the testbench sends them on consecutive edges
    edges = sorted(adc)
    if edges != list(range(edges[0], edges[0] + len(edges))):
        print("FAIL: the ADC words of the trace are not on consecutive edges")
        return 1
    words = len(edges)
    x = np.concatenate([adc[edge] for edge in edges]).astype(float)
    sent = symbols[:words * PAR].astype(np.int64)

    # RTL decisions: PCS bits at edge e carry ADC word e-1-N
    rtl_errors = 0
    rtl_bits = 0
    for index, edge in enumerate(edges):
        if index < args.skip_words or index >= words - 1:
            continue
        out = pcs.get(edge + latency + 1)
        if out is None:
            print(f"FAIL: no PCS word for ADC word {index}")
            return 1
        want = BITS_OF_LEVEL[sent[index * PAR:(index + 1) * PAR]]
        rtl_errors += int(POPCOUNT[np.asarray(out) ^ want].sum())
        rtl_bits += 2 * PAR

    # float lane on the same ADC words, counted over the same words
    sigma = params["result"]["noise_sigma_lsb"]
    fixed_point = prep.get("fixed_point", False)
    design = design_for(params, sigma, prep.get("target_a"), fixed_point)
    decided = float_lane(x, design)
    keep = slice(args.skip_words * PAR, (words - 1) * PAR)
    float_errors = bit_errors(decided[keep], sent[keep])
    float_bits = 2 * (keep.stop - keep.start)

    rtl = rtl_errors / rtl_bits
    ref = float_errors / float_bits
    snr_db = params["snr_db"]
    print(f"channel loss {params['loss_db']} dB, SNR {snr_db:.2f} dB, {words} words")
    print(f"RTL BER {rtl:.3e} ({rtl_errors} bit errors in {rtl_bits} bits)")
    print(f"float BER {ref:.3e} ({float_errors} bit errors in {float_bits} bits)")

    # SNR difference: the float model's SNR at the RTL's BER, from a sweep on
    # its own noise draws around the operating point
    points = []
    for step in np.arange(-1.0, 1.01, 0.25):
        ber, _, _ = float_ber(params, design_for(params, sigma_of_snr(snr_db + step,
                                                                          params["amplitude_lsb"]),
                                                 prep.get("target_a"), fixed_point),
                              snr_db + step, args.sweep_symbols, args.seed)
        points.append((snr_db + step, ber))
    float_snr = snr_at_ber(points, rtl)
    status = 0
    if rtl_errors < args.min_errors:
        print(f"FAIL: {rtl_errors} RTL bit errors are too few to judge")
        status = 1
    if float_snr is None:
        print(f"FAIL: the float sweep does not cross the RTL BER {rtl:.3e}")
        return 1
    penalty = snr_db - float_snr
    print(f"float model reaches the RTL BER at {float_snr:.2f} dB: SNR difference {penalty:.2f} dB "
          f"(limit {MAX_PENALTY_DB} dB)")
    if penalty > MAX_PENALTY_DB:
        print(f"FAIL: SNR difference {penalty:.2f} dB above {MAX_PENALTY_DB} dB")
        status = 1
    return status


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    one = sub.add_parser("sweep", help="float BER against SNR on one channel")
    one.add_argument("--loss-db", type=float, required=True)
    one.add_argument("--amplitude", type=float, default=24.0)
    one.add_argument("--target", type=float, default=None)
    one.add_argument("--fixed-point", action="store_true",
                     help="levels and target fitted to the taps, as the long-reach cases use")
    one.add_argument("--snr-low", type=float, default=20.0)
    one.add_argument("--snr-high", type=float, default=30.0)
    one.add_argument("--snr-step", type=float, default=1.0)
    one.add_argument("--symbols", type=int, default=1 << 20)
    one.add_argument("--seed", type=int, default=7)
    two = sub.add_parser("check", help="RTL and float BER of one link run")
    two.add_argument("--dir", type=Path, required=True)
    two.add_argument("--skip-words", type=int, default=8)
    two.add_argument("--min-errors", type=int, default=100)
    two.add_argument("--sweep-symbols", type=int, default=1 << 21)
    two.add_argument("--seed", type=int, default=7)
    args = parser.parse_args()
    return sweep(args) if args.command == "sweep" else check(args)


if __name__ == "__main__":
    sys.exit(main())
