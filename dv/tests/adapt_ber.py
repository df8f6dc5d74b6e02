#!/usr/bin/env python3
"""Long-reach BER of a lane with adapted coefficients against two floating-point references.

The lane's BER is counted over the last words of the run, after the engine
settled. Both float lanes take the same ADC words at the amplitude and noise
that the gain loop's VGA code left at the ADC, so the comparison holds when
the gain loop ran. The first reference is the float model's joint design,
with every tap free. The second holds the first pre-cursor tap at its ratio
to the main cursor, as the engine does, and designs the other taps, the
levels and the target in floating point at the lane's sampling phase. The
ratio is that of the taps software programmed or, where the sequencer ran,
that of the preset it loaded last, as the model's replay of the trace gives
it for the counted words. On preset 0 a running gain group also ties the
first post-cursor tap (ratio 0) and holds the target at the preset's value,
and the second reference then does the same. The SNR difference against
each is found as in the long-reach accuracy check, from a sweep of the same
reference.

The split then places the lane's BER on the first reference's curve in
steps: the held taps (second reference against the first), rounding of the
second reference to the register widths, the point the engine settles at
(the lane's values averaged over the counted words, run through the float
lane, against the rounded reference), the wander of the values around it
(the lane's own values of every word against their average), and the
datapath (the lane against the float lane with its own values). The lane's
values of every word come from the model's replay of the trace. The held
reference is designed at the interpolator code held most often in the
counted words.
"""

import argparse
import json
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parent
sys.path.insert(0, str(ROOT))
sys.path.insert(0, str(ROOT.parents[1] / "dv" / "model"))
import channel  # noqa: E402
import check_trace  # noqa: E402
import float_model  # noqa: E402
import lr_accuracy as acc  # noqa: E402
import nrx_model  # noqa: E402

VGA_DB_PER_CODE = 0.25
CODE_COLUMN = 13
VGA_COLUMN = 14
LATENCY = 15
MAX_OFFSET = 4  # symbols a word may sit from its place in the line, after slips


def port_codes(path, first_edge, column):
    """Codes on one port column at and after first_edge, with their edge counts."""
    codes = {}
    with open(path) as handle:
        for line in handle:
            if line.startswith("#"):
                continue
            fields = line.split()
            if int(fields[0]) >= first_edge:
                code = int(fields[column], 16)
                codes[code] = codes.get(code, 0) + 1
    return codes


def vga_codes(path, first_edge):
    """VGA codes on the port at and after first_edge."""
    return set(port_codes(path, first_edge, VGA_COLUMN))


def sampling_phase(path, first_edge):
    """The interpolator code held most often over the counted words, as a signed offset in 1/64 UI."""
    codes = port_codes(path, first_edge, CODE_COLUMN)
    code = max(codes, key=codes.get)
    return code - 64 if code >= 32 else code, len(codes)


def lane_values(path):
    """The model's corrected words, active bank, level table and preset of every word, in stream order.

    The FFE of a word is recorded at the edge that forms its sums and the
    table at the edge of its speculative compare and branch metrics, as the
    model holds them before those edges. The preset is the sequencer's last
    load, or None while the sequencer is disabled, with the engine's flag of
    preset 0 with the gain group running.
    """
    lines = Path(path).read_text().splitlines()
    cfg = nrx_model.CONFIGS[check_trace.HEADER.match(lines[0].strip()).group(1)]
    lane = nrx_model.Lane(cfg)
    x_words, banks, tables, presets = [], [], [], []
    for lineno, line in enumerate(lines[1:], start=2):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        row = check_trace.parse_line(line, lineno, cfg)
        if not row["rst_n"]:
            lane.port_reset()
        inputs = check_trace.inputs_of(row)
        lane.outputs(inputs.apb)
        if lane.dp_rst_n and lane.x_line[1].valid:
            x_words.append(lane.x_line[1].data.copy())
            banks.append(lane.fields.active.copy())
            presets.append((lane.seq.preset_stat if lane.fields.seq_enable else None, lane.adapt.flat))
        if lane.dp_rst_n and lane.y_line[1].valid:
            tables.append((lane.table.level.copy(), lane.table.target))
        lane.step(inputs)
    count = min(len(x_words), len(tables))
    return (np.concatenate(x_words[:count]).astype(float), np.array(banks[:count]),
            np.array([level for level, _ in tables[:count]]), np.array([target for _, target in tables[:count]]),
            presets[:count])


def held_values(prep, preset, flat):
    """Held taps relative to the main cursor and the held target (None where it is free).

    The first pre-cursor takes the ratio of the preset, or of the software
    taps, and preset 0 with the gain group running also ties the first
    post-cursor and holds the target.
    """
    cfg = nrx_model.CONFIGS[prep["cfg"]]
    coef = prep["coef"] if preset is None else nrx_model.preset_bank(cfg, preset)
    main = acc.PRE_TAPS
    held = {main: 1.0, main - 1: float(coef[main - 1]) / float(coef[main])}
    if flat:
        held[main + 1] = float(coef[main + 1]) / float(coef[main])
        return held, nrx_model.preset_target(cfg, 0) / float_model.A_ONE
    return held, None


def design_held_for(params, sigma, target, held, phase):
    pulse, cursor = channel.pulse_response(params)
    samples = channel.cursor_taps(pulse, cursor + phase, pre=acc.PRE_TAPS + 2, post=acc.TAPS + 8)
    return float_model.design_held(samples, acc.PRE_TAPS + 2, acc.TAPS, acc.PRE_TAPS,
                                   params["amplitude_lsb"], max(sigma, 0.5), held, a=target)


def rounded(design):
    """A held design at the register widths, with the levels and target fitted to the rounded taps."""
    taps = design.taps_q.astype(float) / float_model.COEF_ONE
    return float_model.TapDesign(taps=taps, taps_q=design.taps_q, a=design.target_q / float_model.A_ONE,
                                 target_q=design.target_q, levels=design.levels_q.astype(float),
                                 levels_q=design.levels_q, mse=float("nan"))


def sweep(scaled, snr_db, designer, symbols, seed, phase=0):
    points = []
    for step in np.arange(-6.0, 1.01, 0.5):
        level = snr_db + step
        design = designer(acc.sigma_of_snr(level, scaled["amplitude_lsb"]))
        ber, _, _ = acc.float_ber(scaled, design, level, symbols, seed, phase)
        points.append((level, ber))
    return points


def penalty_text(snr_db, points, ber):
    crossing = acc.snr_at_ber(points, ber)
    return (None, "beyond the sweep") if crossing is None else (snr_db - crossing, f"{snr_db - crossing:.2f} dB")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--dir", type=Path, required=True)
    parser.add_argument("--measure-words", type=int, required=True,
                        help="the last words of the run, counted for the BER")
    parser.add_argument("--min-errors", type=int, default=100)
    parser.add_argument("--sweep-symbols", type=int, default=1 << 21)
    parser.add_argument("--seed", type=int, default=7)
    args = parser.parse_args()

    prep = json.loads((args.dir / "prep.json").read_text())
    params = json.loads((args.dir / "channel.json").read_text())
    symbols = np.frombuffer((args.dir / "channel.sym").read_bytes(), dtype=np.uint8) & 3
    trace = args.dir / "trace.txt"
    adc, pcs = acc.read_trace(trace, acc.PAR)

    edges = sorted(adc)
    if edges != list(range(edges[0], edges[0] + len(edges))):
        print("FAIL: the ADC words of the trace are not on consecutive edges")
        return 1
    words = len(edges)
    first = words - args.measure_words
    if first < 0:
        print(f"FAIL: {words} words in the run, {args.measure_words} asked")
        return 1
    codes = vga_codes(trace, edges[first] - LATENCY)
    if len(codes) != 1:
        print(f"FAIL: the VGA code moved in the measured words ({sorted(codes)})")
        return 1
    code = codes.pop()
    gain = 10.0 ** (VGA_DB_PER_CODE * code / 20.0)

    # lane decisions over the measured words, each word at the symbol offset
    # that fits it best, because a wrap of the code repeats or drops a symbol
    x = np.concatenate([adc[edge] for edge in edges]).astype(float)
    sent = symbols.astype(np.int64)
    lane_errors = 0
    lane_bits = 0
    offsets = {}
    offset = 0
    for index in range(first, words - 1):
        out = pcs.get(edges[index] + LATENCY + 1)
        if out is None:
            print(f"FAIL: no PCS word for ADC word {index}")
            return 1
        counts = {}
        for candidate in range(-MAX_OFFSET, MAX_OFFSET + 1):
            start = index * acc.PAR + candidate
            if 0 <= start and start + acc.PAR <= sent.size:
                counts[candidate] = int(acc.POPCOUNT[np.asarray(out) ^
                                                     acc.BITS_OF_LEVEL[sent[start:start + acc.PAR]]].sum())
        # a slip moves the offset; a word of many errors at every offset does not
        best = min(counts, key=lambda candidate: (counts[candidate], abs(candidate - offset)))
        if offset not in counts or 2 * counts[best] < counts[offset]:
            offset = best
        lane_errors += counts[offset]
        lane_bits += 2 * acc.PAR
        offsets[index] = offset
    lane = lane_errors / lane_bits
    keep = slice(first * acc.PAR, (words - 1) * acc.PAR)
    bits = 2 * (keep.stop - keep.start)
    aligned = np.concatenate([sent[index * acc.PAR + offsets[index]:(index + 1) * acc.PAR + offsets[index]]
                              for index in range(first, words - 1)])
    moved = sorted(set(offsets.values()))

    def float_ber_of(decided):
        return acc.bit_errors(decided[keep], aligned) / bits

    # references at the amplitude and noise at the ADC
    scaled = dict(params)
    scaled["amplitude_lsb"] = params["amplitude_lsb"] * gain
    sigma = params["result"]["noise_sigma_lsb"] * gain
    fixed_point = prep.get("fixed_point", False)
    target = prep.get("target_a")
    x_lane, banks, lane_levels, lane_targets, presets = lane_values(trace)
    if x_lane.size != x.size:
        print(f"FAIL: the model replay gave {x_lane.size // acc.PAR} words, the trace {words}")
        return 1
    counted_presets = set(presets[first:])
    if len(counted_presets) != 1:
        print(f"FAIL: the preset changed in the counted words ({sorted(counted_presets, key=str)})")
        return 1
    preset, flat = counted_presets.pop()
    held, held_target = held_values(prep, preset, flat)
    held_a = target if held_target is None else held_target
    phase, phases = sampling_phase(trace, edges[first] - LATENCY)
    free = acc.design_for(scaled, sigma, target, fixed_point)
    fixed = design_held_for(scaled, sigma, held_a, held, phase)
    free_ber = float_ber_of(acc.float_lane(x, free))
    held_ber = float_ber_of(acc.float_lane(x, fixed))

    snr_db = params["snr_db"]
    print(f"channel loss {params['loss_db']} dB, SNR {snr_db:.2f} dB, {words} words, "
          f"last {args.measure_words} counted, VGA code {code} ({20 * np.log10(gain):.2f} dB)")
    print(f"lane BER {lane:.3e} ({lane_errors} bit errors in {lane_bits} bits), adapted coefficients, "
          f"symbol offsets of the counted words {moved}")
    print(f"float BER {free_ber:.3e} ({round(free_ber * bits)} bit errors in {bits} bits), "
          f"designed coefficients, every tap free")
    source = "the software taps" if preset is None else f"preset {preset}"
    if held_target is not None:
        source += f", first post-cursor at {held[acc.PRE_TAPS + 1]:.3f} and a at {held_target:.3f}"
    print(f"float BER {held_ber:.3e} ({round(held_ber * bits)} bit errors in {bits} bits), "
          f"main cursor and first pre-cursor held at {held[acc.PRE_TAPS]:.3f} and "
          f"{held[acc.PRE_TAPS - 1]:.3f} ({source}) at code {phase} ({phases} codes in the counted words), "
          f"taps {fixed.taps_q.tolist()}, a {fixed.a:.3f}, levels {np.round(fixed.levels, 2).tolist()}")

    free_points = sweep(scaled, snr_db, lambda s: acc.design_for(scaled, s, target, fixed_point),
                        args.sweep_symbols, args.seed)
    held_points = sweep(scaled, snr_db, lambda s: design_held_for(scaled, s, held_a, held, phase),
                        args.sweep_symbols, args.seed, phase)

    status = 0
    if lane_errors < args.min_errors:
        print(f"FAIL: {lane_errors} lane bit errors are too few to judge")
        status = 1
    for name, points in (("every tap free", free_points), ("held taps", held_points)):
        penalty, text = penalty_text(snr_db, points, lane)
        if penalty is None:
            print(f"FAIL: the float sweep ({name}) from {snr_db - 6:.2f} to {snr_db + 1:.2f} dB does "
                  f"not cross the lane BER {lane:.3e}")
            status = 1
            continue
        print(f"float model ({name}) reaches the lane BER at {snr_db - penalty:.2f} dB: SNR difference "
              f"{text} (limit {acc.MAX_PENALTY_DB} dB)")
        if penalty > acc.MAX_PENALTY_DB:
            print(f"FAIL: SNR difference {text} against the float model ({name}) above "
                  f"{acc.MAX_PENALTY_DB} dB")
            status = 1

    # split of the difference on the curve of the free design
    quantized_ber = float_ber_of(acc.float_lane(x, rounded(fixed)))
    own_ber = float_ber_of(acc.float_lane_per_word(x_lane, banks, lane_levels, lane_targets))
    count = len(banks)
    mean_ber = float_ber_of(acc.float_lane_per_word(
        x_lane, np.repeat(banks[first:].mean(axis=0)[None], count, axis=0),
        np.repeat(lane_levels[first:].mean(axis=0)[None], count, axis=0),
        np.full(count, lane_targets[first:].mean())))
    print(f"lane values over the counted words: taps mean {np.round(banks[first:].mean(axis=0), 1).tolist()}, "
          f"rms wander {np.round(banks[first:].std(axis=0), 1).tolist()}, levels mean "
          f"{np.round(lane_levels[first:].mean(axis=0), 1).tolist()}, target mean {lane_targets[first:].mean():.1f}")
    steps = [("float, every tap free", free_ber), ("float, held taps", held_ber),
             ("float, held taps at register widths", quantized_ber),
             ("float, the lane's values averaged over the counted words", mean_ber),
             ("float, the lane's own values of every word", own_ber), ("lane", lane)]
    print("split on the curve of the free design (SNR difference at each BER):")
    before = None
    for name, ber in steps:
        penalty, text = penalty_text(snr_db, free_points, ber)
        step = "" if before is None or penalty is None else f", step {penalty - before:+.2f} dB"
        print(f"  {name}: BER {ber:.3e}, {text}{step}")
        before = penalty
    return status


if __name__ == "__main__":
    sys.exit(main())
