import math
import os
import sys
from dataclasses import dataclass, field
from pathlib import Path

# The products are small, and on a loaded machine the start-up of the
# library's threads takes longer than the products, so one thread is used.
os.environ.setdefault("OPENBLAS_NUM_THREADS", "1")

import numpy as np  # noqa: E402

sys.path.insert(0, str(Path(__file__).resolve().parent))
import channel  # noqa: E402
import float_model  # noqa: E402
from nrx_model import COMPOSE_FLAT, level_tables  # noqa: E402

PAR = 128
TRIM_MAX = 15
LOOP_DELAY = 13  # words from a word to the first word sampled with its correction
STEPS_PER_UI = 64
FRAC = 16
FREQ_MAX = 161061
TERM_MAX = 32767
PHASE_SPAN = 1 << 22
KICK_STEP = 1  # a kick edge adds this and the frequency, within the step limit
SPAN = 24  # symbols of the equalized pulse either side of the cursor
PHASES = 256  # phase table points per UI



def lock_error_of_spacing(spacing):
    """Lock error that the earlier sequencer derived from the level spacing."""
    return (3 * spacing) >> 3 & 0xFF


def trim_of_spacing(spacing):
    """Gain trim for a proportional shift of 2: (16 + trim) / 4 = 7.5 (48 / s)^2,
    rounded half up and clamped to 0..15. Exact in integers: 4 x 7.5 x 48^2 = 69120."""
    if spacing == 0:
        return TRIM_MAX
    value = (2 * 69120 + spacing * spacing) // (2 * spacing * spacing) - 16
    return min(max(value, 0), TRIM_MAX)

@dataclass
class Line:
    loss_db: float
    bw_ghz: float = 45.0
    amplitude: float = 24.0
    snr_db: float = 30.0
    taps: int = 12
    pre_taps: int = 3
    a: float = 0.4


@dataclass
class Loop:
    kp: int = 2
    ki: int = 7
    lead: int = 2
    trim: int | None = None  # the sequencer's rule when None
    density_floor: int = 16
    lock_error: int | None = None  # a quarter of the level spacing when None
    phase_window: int = 8
    phase_threshold: int = 1024
    integral: bool = True


@dataclass
class Rule:
    """Kick half a UI when a window of 2^phase_window words that passes the
    phase-lock test, after a window that passed as well, fails more than one
    slot in 2^bound_shift."""
    enabled: bool = True
    bound_shift: int = 3
    kick_edges: int = 32


@dataclass
class Result:
    offset: np.ndarray  # mean eye offset of the last words, UI
    kicks: np.ndarray
    first_kick: np.ndarray  # word of the first kick, -1 for none
    fail_rate: np.ndarray  # slicer failures a slot over the last words
    freq: np.ndarray
    extra: dict = field(default_factory=dict)


def equalized_table(line):
    """Equalized pulse g(n) at PHASES sampling phases per UI, with the taps,
    levels and target designed at the eye centre."""
    params = {"loss_db": line.loss_db, "bw_ghz": line.bw_ghz if line.loss_db or line.bw_ghz else None,
              "bw_order": 2, "skin_fraction": 0.4, "reflections": []}
    pulse, cursor = channel.pulse_response(params)
    points = channel.POINTS_PER_UI
    sigma = line.amplitude * math.sqrt(5 / 10 ** (line.snr_db / 10))
    samples = channel.cursor_taps(pulse, cursor, pre=line.pre_taps + 2, post=line.taps + 8)
    design = float_model.design_taps(samples, line.pre_taps + 2, line.taps, line.pre_taps,
                                     line.amplitude, max(sigma, 0.5), a=line.a)
    taps = np.asarray(design.taps_q, dtype=float) / float_model.COEF_ONE
    fine = np.arange(pulse.size) / points
    tau = np.arange(PHASES) / PHASES - 0.5
    offsets = np.arange(-SPAN, SPAN + 1)
    table = np.zeros((PHASES, offsets.size))
    for t, c in enumerate(taps):
        u = cursor / points + offsets[None, :] + line.pre_taps - t + tau[:, None]
        table += c * np.interp(u, fine, pulse, left=0.0, right=0.0)
    return line.amplitude * table, design, sigma


def simulate(line, loop, rule, starts, ppms, words, seed=1, jitter=None, tail=256, rule_on=None):
    """Run one column per (start, ppm) pair and return the results in that order.

    The equalized line is formed in floating point at the sampling phase of
    each word, quantized to the y width, decided by the 1+aD slicer and fed
    to the Mueller-Muller sum and the loop terms in the integer arithmetic of
    the clock recovery. The code reaches the sampling phase 13 words after the
    word that moved it.
    rule_on selects the columns that apply the rule, every column by default.
    jitter is (UI pp, frequency), each a number or one value a column."""
    table, design, sigma = equalized_table(line)
    tables = level_tables(design.levels_q, design.target_q)
    spacing = int(tables.level[2] - tables.level[1])
    trim = loop.trim if loop.trim is not None else trim_of_spacing(spacing)
    lock_error = loop.lock_error if loop.lock_error is not None else spacing // 4

    runs = len(starts)
    start = np.asarray(starts, dtype=float)
    if jitter is not None:
        jitter = tuple(np.broadcast_to(np.asarray(value, dtype=float), (runs,)) for value in jitter)
    drift = np.asarray(ppms, dtype=float) * 1e-6 * PAR  # UI a word
    rng = np.random.default_rng(seed)
    symbols = rng.integers(0, 4, words * PAR + 2 * SPAN + 1)
    values = float_model.SYMBOL_VALUES[symbols]
    column = np.arange(runs)
    enabled = np.ones(runs, dtype=bool) if rule_on is None else np.asarray(rule_on, dtype=bool)

    # the loop starts at the line's frequency, with the codes in flight
    # following the line, so every start offset holds until the first
    # corrected word
    freq = np.round(drift * STEPS_PER_UI * (1 << FRAC)).astype(np.int64)
    freq = np.clip(freq, -FREQ_MAX, FREQ_MAX)
    codes = np.round(np.arange(LOOP_DELAY)[:, None] * drift[None, :] * STEPS_PER_UI).astype(np.int64)
    unwrapped = codes[-1].copy()  # code in steps without the modulo
    theta = (unwrapped << FRAC) % PHASE_SPAN
    held = np.zeros(runs, dtype=np.int64)
    last_y = np.zeros(runs, dtype=np.int64)
    last_d = np.zeros(runs, dtype=np.int64)
    last_q = np.zeros(runs, dtype=np.int64)
    last_valid = False
    kick_left = np.zeros(runs, dtype=np.int64)
    window_count = np.zeros(runs, dtype=np.int64)
    fail_before = np.full(runs, PAR)
    window_prop = np.zeros(runs, dtype=np.int64)
    window_fail = np.zeros(runs, dtype=np.int64)
    locked = np.zeros(runs, dtype=bool)
    kicks = np.zeros(runs, dtype=np.int64)
    first_kick = np.full(runs, -1)
    offsets = []
    fails_tail = np.zeros(runs, dtype=np.int64)
    scale = 16 + trim
    shift = loop.kp + 4

    for word in range(words):
        # sampling phase of the word, late positive
        sampled = codes[0]
        offset = start - drift * word + sampled / STEPS_PER_UI
        if jitter is not None:
            ui_pp, freq_hz = jitter
            t = word * PAR / channel.BAUD
            offset = offset + 0.5 * ui_pp * np.sin(2 * np.pi * freq_hz * t)
        wrapped = np.mod(offset + 0.5, 1.0) - 0.5
        offsets.append(wrapped)
        index = np.clip(np.round((wrapped + 0.5) * PHASES).astype(int), 0, PHASES - 1)
        window = np.lib.stride_tricks.sliding_window_view(
            values[word * PAR:word * PAR + PAR + 2 * SPAN], 2 * SPAN + 1)[:, ::-1]
        y = window @ table[index].T  # [slot, run]
        y = y + rng.normal(0.0, sigma, y.shape)
        y = np.clip(np.round(y), -128, 127).astype(np.int64)

        # 1+aD slicer
        # slot k maps the previous decision to its own, and the prefix
        # composition of the maps gives every decision from the last one
        maps = np.zeros(y.shape, dtype=np.int64)
        for h in range(4):
            maps |= np.searchsorted(tables.spec_threshold[h], y, side="left") << (2 * h)
        span = 1
        while span < PAR:
            maps[span:] = COMPOSE_FLAT.take(maps[:-span] << 8 | maps[span:])
            span *= 2
        decisions = (maps >> (2 * last_d[None, :])) & 3
        before = np.vstack([last_d[None, :], decisions[:-1]])
        reference = tables.reference[before, decisions]
        failures = (np.abs(y - reference) > lock_error).sum(axis=0)

        # Mueller-Muller sum with slot 0 against the previous word
        q = reference * scale
        y_before = np.vstack([last_y[None, :], y[:-1]])
        q_before = np.vstack([last_q[None, :], q[:-1]])
        e = y * q_before - y_before * q
        if not last_valid:
            e[0] = 0
        detector = e.sum(axis=0)
        moves = (decisions != before).sum(axis=0) - (0 if last_valid else (decisions[0] != before[0]))
        detector = np.where(moves < loop.density_floor, 0, detector)
        last_y, last_d, last_q, last_valid = y[-1], decisions[-1], q[-1], True

        prop = np.clip(detector >> shift, -TERM_MAX - 1, TERM_MAX)
        direct = (np.clip(detector >> (shift - loop.lead), -TERM_MAX - 1, TERM_MAX)
                  if loop.lead else np.zeros(runs, dtype=np.int64))
        integ = ((detector + (1 << (loop.ki + 3))) >> (loop.ki + 4)
                 if loop.integral else np.zeros(runs, dtype=np.int64))

        # accumulators: a kick edge adds one step and the frequency, moves the
        # held direct term into the phase and holds the frequency
        kicking = kick_left > 0
        step_a = np.where(kicking, (KICK_STEP << FRAC) + held, prop)
        held_next = np.where(kicking, 0, direct)
        total = theta + step_a + freq
        new_code = ((total + held_next) % PHASE_SPAN) >> FRAC
        old_code = ((theta + held) % PHASE_SPAN) >> FRAC
        moved = (new_code - old_code + 32) % 64 - 32
        assert np.all(np.abs(moved) <= 4)
        unwrapped = unwrapped + moved
        theta = total % PHASE_SPAN
        held = held_next
        freq = np.where(kicking, freq, np.clip(freq + integ, -FREQ_MAX, FREQ_MAX))
        kick_left = np.maximum(kick_left - 1, 0)
        codes = np.vstack([codes[1:], unwrapped[None, :]])

        # phase-lock window, with the failures of the word before; a kick
        # clears it and it starts again after the kick
        running = ~kicking
        window_prop = np.where(running, window_prop + prop, 0)
        window_fail = np.where(running, window_fail + fail_before, 0)
        window_count = np.where(running, window_count + 1, 0)
        locked = locked & running
        ended = window_count == 1 << loop.phase_window
        passed = ended & (np.abs(window_prop) < loop.phase_threshold << loop.phase_window)
        if rule.enabled:
            bound = (PAR << loop.phase_window) >> rule.bound_shift
            kick = passed & locked & (window_fail > bound) & enabled
            kick_left = np.where(kick, rule.kick_edges, kick_left)
            kicks += kick
            first_kick = np.where(kick & (first_kick < 0), word, first_kick)
            passed &= ~kick
        locked = np.where(ended, passed, locked)
        window_prop = np.where(ended, 0, window_prop)
        window_fail = np.where(ended, 0, window_fail)
        window_count = np.where(ended, 0, window_count)
        fail_before = failures
        if word >= words - tail:
            fails_tail += failures

    recent = np.asarray(offsets[-tail:])
    return Result(offset=recent.mean(axis=0), kicks=kicks, first_kick=first_kick,
                  fail_rate=fails_tail / (tail * PAR), freq=freq,
                  extra={"trim": trim, "lock_error": lock_error, "spacing": spacing,
                         "column": column})


def matrix(rule, words=2048, lines=None, ppms=(0, 200, -200, 300, -300), jitter=None):
    """Every start offset and frequency on each line, with and without the
    rule: results of the rule first, then of the plain loop."""
    lines = lines or LINES
    starts = np.round(np.arange(-0.5, 0.51, 0.1), 2)
    grid = [(s, p) for p in ppms for s in starts]
    out = {}
    for name, line in lines.items():
        rule_on = [True] * len(grid) + [False] * len(grid)
        result = simulate(line, Loop(), rule, [s for s, _ in grid] * 2, [p for _, p in grid] * 2,
                          words, jitter=jitter, rule_on=rule_on)
        out[name] = (grid, result)
    return out


LINES = {"flat": Line(0.0), "12 dB": Line(12.0), "22 dB": Line(22.0, taps=24)}


if __name__ == "__main__":
    for name, (grid, result) in matrix(Rule()).items():
        print(name, result.extra)
        for i, (s, p) in enumerate(grid):
            j = i + len(grid)
            print(f"  start {s:+.1f} ppm {p:+4d}: rule offset {result.offset[i]:+.3f}"
                  f" kicks {result.kicks[i]} first {result.first_kick[i]}"
                  f" fails {result.fail_rate[i]:.4f}, plain offset {result.offset[j]:+.3f}"
                  f" fails {result.fail_rate[j]:.4f}")
