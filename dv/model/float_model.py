import math
from dataclasses import dataclass

import numpy as np

SYMBOL_VALUES = np.array([-3.0, -1.0, 1.0, 3.0])
SYMBOL_POWER = 5.0
COEF_ONE = 256
COEF_W = 10
A_ONE = 128
A_W = 9
LVL_W = 8


# PAM4 THEORY
def q_function(x):
    return 0.5 * math.erfc(x / math.sqrt(2.0))


def pam4_ser(spacing, sigma):
    """Symbol error rate of a PAM4 slicer on a flat AWGN channel.

    SER = 2 * (1 - 1/4) * Q(d / (2 sigma)) = 1.5 * Q(d / (2 sigma))

    The levels are d apart and the thresholds lie halfway between them, so a
    symbol is wrong when the noise carries it more than d/2 past a threshold.
    Each of the two inner levels has a threshold on both sides and errs with
    probability 2 Q(d/(2 sigma)). Each outer level has one threshold and errs
    with Q(d/(2 sigma)). With equiprobable symbols the average is
    (2*2 + 2*1)/4 * Q = 2 (1 - 1/M) Q for M = 4. The counted event is the
    symbol decision, so errors across two thresholds are not counted twice.
    """
    return 2.0 * (1.0 - 1.0 / 4.0) * q_function(spacing / (2.0 * sigma))


def sigma_for_ser(spacing, ser):
    low, high = 1e-6 * spacing, 10.0 * spacing
    for _ in range(200):
        mid = math.sqrt(low * high)
        if pam4_ser(spacing, mid) > ser:
            high = mid
        else:
            low = mid
    return math.sqrt(low * high)


# SLICER
def slicer(y, levels):
    levels = np.asarray(levels, dtype=float)
    thresholds = 0.5 * (levels[:-1] + levels[1:])
    return (np.asarray(y, dtype=float)[..., None] > thresholds).sum(axis=-1)


# FFE
def ffe(x, taps, pre_taps):
    """y(k) = sum over t of c(t) x(k + pre - t) on a sample stream, zeros outside it."""
    x = np.asarray(x, dtype=float)
    full = np.convolve(x, np.asarray(taps, dtype=float))
    return full[pre_taps:pre_taps + x.size]


# LOOK-AHEAD DFE FOR 1+aD
def dfe(y, levels, a, last=0):
    levels = np.asarray(levels, dtype=float)
    thresholds = 0.5 * (levels[:-1] + levels[1:])
    decisions = np.empty(len(y), dtype=np.int64)
    for k, sample in enumerate(np.asarray(y, dtype=float)):
        last = int((sample - a * levels[last] > thresholds).sum())
        decisions[k] = last
    return decisions


# MLSE FOR 1+aD
def _references(levels, a):
    levels = np.asarray(levels, dtype=float)
    return levels[None, :] + a * levels[:, None]  # [previous, current]


def _metric(y, reference, metric):
    diff = np.asarray(y, dtype=float)[..., None, None] - reference
    return np.abs(diff) if metric == "abs" else diff * diff


def viterbi(y, levels, a, metric="abs"):
    """Full-sequence Viterbi with every start state allowed."""
    reference = _references(levels, a)
    branch = _metric(y, reference, metric)
    path = np.zeros(4)
    back = np.empty((len(y), 4), dtype=np.int64)
    for k in range(len(y)):
        total = path[:, None] + branch[k]
        back[k] = total.argmin(axis=0)
        path = total.min(axis=0)
    decisions = np.empty(len(y), dtype=np.int64)
    state = int(path.argmin())
    for k in range(len(y) - 1, -1, -1):
        decisions[k] = state
        state = back[k, state]
    return decisions


def mlse_blocks(y, levels, a, sub_block, metric="abs"):
    """Sliding-block Viterbi: each sub-block decided over itself and one sub-block either side.

    The stream is padded with zero samples at both ends, as the lane does for
    invalid neighbour words.
    """
    y = np.asarray(y, dtype=float)
    count = y.size // sub_block
    assert count * sub_block == y.size
    padded = np.concatenate([np.zeros(sub_block), y, np.zeros(sub_block)])
    index = np.arange(count)[:, None] * sub_block + np.arange(3 * sub_block)[None, :]
    windows = padded[index]
    branch = _metric(windows, _references(levels, a), metric)  # [block, slot, i, j]
    path = np.zeros((count, 4))
    back = np.empty((count, 3 * sub_block, 4), dtype=np.int64)
    for k in range(3 * sub_block):
        total = path[:, :, None] + branch[:, k]
        back[:, k] = total.argmin(axis=1)
        path = total.min(axis=1)
    state = path.argmin(axis=1)
    rows = np.arange(count)
    decisions = np.empty((count, 3 * sub_block), dtype=np.int64)
    for k in range(3 * sub_block - 1, -1, -1):
        decisions[:, k] = state
        state = back[rows, k, state]
    return decisions[:, sub_block:2 * sub_block].reshape(-1)


def precode(gray, last=0):
    out = np.empty(len(gray), dtype=np.int64)
    for k, value in enumerate(gray):
        last = (int(value) - last) % 4
        out[k] = last
    return out


def unprecode(decisions, last=0):
    decisions = np.asarray(decisions, dtype=np.int64)
    return (decisions + np.concatenate([[last], decisions[:-1]])) % 4


# TAP DESIGN
TAP_MAX = (1 << (COEF_W - 1)) - 1
REFERENCE_MAX = 112  # outermost MLSE reference, y LSB, with room for noise above it


@dataclass
class TapDesign:
    taps: np.ndarray       # float, main cursor 1.0
    taps_q: np.ndarray     # 10-bit, 1.0 = 256
    a: float
    target_q: int          # register value A, a = A/128
    levels: np.ndarray     # float, y LSB
    levels_q: np.ndarray   # 8-bit, y LSB
    mse: float             # residual error power at the FFE output, y LSB squared
    mse_q: float = float("nan")  # the same for taps_q against levels_q and target_q


def _clip_round(value, width):
    low = -(1 << (width - 1))
    return np.clip(np.floor(np.asarray(value, dtype=float) + 0.5), low, -low - 1).astype(np.int64)


def _main_for_range(coef, a, pre_taps):
    """Largest main cursor at which no tap clips and the outermost reference fits in y."""
    ratio = np.abs(coef / coef[pre_taps]).max()
    by_taps = (TAP_MAX + 0.5) / ratio
    by_levels = REFERENCE_MAX * COEF_ONE * coef[pre_taps] / (3.0 * (1.0 + abs(a)))
    return int(min(by_taps, by_levels, TAP_MAX))


def _quantize_in_loop(cov, rhs, start):
    """Round the taps largest first, and solve the taps not yet rounded again after each."""
    values = np.array(start, dtype=float)
    done = np.zeros(values.size, dtype=bool)
    for t in np.argsort(-np.abs(values), kind="stable"):
        values[t] = _clip_round(values[t], COEF_W)
        done[t] = True
        free = ~done
        if free.any():
            values[free] = np.linalg.solve(cov[np.ix_(free, free)],
                                           rhs[free] - cov[np.ix_(free, done)] @ values[done])
    return values.astype(np.int64)


def design_taps(pulse, cursor, taps, pre_taps, scale, sigma, a=None, fixed_point=False):
    """MMSE FFE to the 1+aD target.

    pulse holds one sample a UI at the chosen phase, with the main cursor at
    index cursor, in units of the symbol value. The ADC sees scale*pulse per
    unit symbol (ADC LSB) plus white noise of sigma LSB. With a None the
    target coefficient is chosen jointly with the taps: both minimize
    E[(c'X(k) - s(k) - a s(k-1))^2]. The taps are then scaled so that the main
    cursor is 1.0, and the levels become the symbol values divided by the main
    cursor of the unscaled solution.

    With fixed_point set, the levels and the target are fitted to the taps,
    which removes the MMSE bias (the float taps keep main cursor 1.0). The
    register taps are scaled to the largest main cursor at which none clips
    and the outermost MLSE reference stays within REFERENCE_MAX, rounded
    largest first with the rest solved again after each, and the register
    levels and target are fitted to the rounded taps in the same way.
    """
    pulse = np.asarray(pulse, dtype=float) * scale
    span = len(pulse) + taps
    offsets = np.arange(-span, span + 1)  # symbol offset m against s(k)
    column = {m: i for i, m in enumerate(offsets)}
    matrix = np.zeros((taps, offsets.size))
    for t in range(taps):
        for j, value in enumerate(pulse):
            m = pre_taps - t + cursor - j
            matrix[t, column[m]] += value
    cov = SYMBOL_POWER * matrix @ matrix.T + sigma ** 2 * np.eye(taps)
    h0 = SYMBOL_POWER * matrix[:, column[0]]
    h1 = SYMBOL_POWER * matrix[:, column[-1]]

    fixed_a = a
    if a is None:
        system = np.zeros((taps + 1, taps + 1))
        system[:taps, :taps] = cov
        system[:taps, taps] = -h1
        system[taps, :taps] = -h1
        system[taps, taps] = SYMBOL_POWER
        rhs = np.concatenate([h0, [0.0]])
        solution = np.linalg.solve(system, rhs)
        coef, a = solution[:taps], float(solution[taps])
    else:
        coef = np.linalg.solve(cov, h0 + a * h1)

    # residual against the target, before normalization
    desired_power = SYMBOL_POWER * (1.0 + a * a)
    cross = coef @ (h0 + a * h1)
    mse = float(coef @ cov @ coef - 2.0 * cross + desired_power)

    main = coef[pre_taps]
    normalized = coef / main
    levels = SYMBOL_VALUES / main
    design = TapDesign(taps=normalized, taps_q=_clip_round(normalized * COEF_ONE, COEF_W),
                       a=a, target_q=int(_clip_round(a * A_ONE, A_W)),
                       levels=levels, levels_q=_clip_round(levels, LVL_W),
                       mse=mse / main ** 2)
    if not fixed_point:
        return design

    # Unbiased levels and target of the float taps
    level = coef @ h0 / SYMBOL_POWER
    a_fit = a if fixed_a is not None else float(coef @ h1 / SYMBOL_POWER / level)
    design.a = a_fit
    design.levels = level * SYMBOL_VALUES / main
    design.mse = float(coef @ cov @ coef - 2.0 * level * (coef @ (h0 + a_fit * h1))
                       + SYMBOL_POWER * level ** 2 * (1.0 + a_fit ** 2)) / main ** 2

    # Register scale: c_q X / COEF_ONE is y in LSB
    main_q = _main_for_range(coef, a, pre_taps)
    gain = main_q / main
    taps_q = _quantize_in_loop(cov, gain * (h0 + a * h1), gain * coef)

    # Levels and target fitted to the rounded taps
    level = taps_q @ h0 / (SYMBOL_POWER * COEF_ONE)
    a_q = a if fixed_a is not None else taps_q @ h1 / (SYMBOL_POWER * COEF_ONE) / level
    design.taps_q = taps_q
    design.target_q = int(_clip_round(a_q * A_ONE, A_W))
    design.levels_q = _clip_round(level * SYMBOL_VALUES, LVL_W)

    # residual of the register values, level and target rounding included
    step = (design.levels_q[3] - design.levels_q[0]) / 6.0
    a_step = np.floor((design.target_q * design.levels_q[3] + A_ONE // 2) / A_ONE) / 3.0
    taps_y = taps_q / COEF_ONE
    design.mse_q = float(taps_y @ cov @ taps_y - 2.0 * taps_y @ (step * h0 + a_step * h1)
                         + SYMBOL_POWER * (step ** 2 + a_step ** 2))
    return design


def _tap_matrix(pulse, taps, pre_taps, cursor):
    """Tap covariance parts in symbol offsets: row t holds the pulse that tap t sees."""
    span = len(pulse) + taps
    offsets = np.arange(-span, span + 1)
    column = {m: i for i, m in enumerate(offsets)}
    matrix = np.zeros((taps, offsets.size))
    for t in range(taps):
        for j, value in enumerate(pulse):
            matrix[t, column[pre_taps - t + cursor - j]] += value
    return matrix, column


def design_held(pulse, cursor, taps, pre_taps, scale, sigma, held, a=None):
    """MMSE FFE, level and target with some taps held in a given ratio to the main cursor.

    held maps a tap index to its value relative to the main cursor, which
    must be among them (the lane holds the main cursor and the first
    pre-cursor tap). As in design_taps, the target s(k) + a s(k-1) keeps its
    unit scale and the taps are scaled freely, here with the held taps tied
    together by one factor, so the design maximizes the SNR at the sampling
    phase of pulse. The taps are then scaled to a main cursor of 1.0, and the
    level and the target (unless a is given) are fitted to them without bias.
    """
    if pre_taps not in held:
        raise ValueError("the main cursor must be held")
    pulse = np.asarray(pulse, dtype=float) * scale
    matrix, column = _tap_matrix(pulse, taps, pre_taps, cursor)
    cov = SYMBOL_POWER * matrix @ matrix.T + sigma ** 2 * np.eye(taps)
    h0 = SYMBOL_POWER * matrix[:, column[0]]
    h1 = SYMBOL_POWER * matrix[:, column[-1]]

    # c = basis @ w: one column for the held taps together, one a free tap
    free = [t for t in range(taps) if t not in held]
    basis = np.zeros((taps, 1 + len(free)))
    for t, value in held.items():
        basis[t, 0] = value / held[pre_taps]
    for i, t in enumerate(free):
        basis[t, 1 + i] = 1.0
    inner = basis.T @ cov @ basis
    if a is None:
        size = basis.shape[1]
        system = np.zeros((size + 1, size + 1))
        system[:size, :size] = inner
        system[:size, size] = -basis.T @ h1
        system[size, :size] = -basis.T @ h1
        system[size, size] = SYMBOL_POWER
        solution = np.linalg.solve(system, np.concatenate([basis.T @ h0, [0.0]]))
        weights = solution[:size]
    else:
        weights = np.linalg.solve(inner, basis.T @ (h0 + a * h1))
    coef = basis @ weights
    coef = coef / coef[pre_taps]

    # unbiased level and target of the scaled taps
    level = float(coef @ h0 / SYMBOL_POWER)
    if a is None:
        a = float(coef @ h1 / SYMBOL_POWER / level)
    mse = float(coef @ cov @ coef - 2.0 * level * coef @ (h0 + a * h1)
                + SYMBOL_POWER * level ** 2 * (1.0 + a * a))
    levels = level * SYMBOL_VALUES
    return TapDesign(taps=coef, taps_q=_clip_round(coef * COEF_ONE, COEF_W), a=a,
                     target_q=int(_clip_round(a * A_ONE, A_W)), levels=levels,
                     levels_q=_clip_round(levels, LVL_W), mse=mse)


# SIGN-SIGN ADAPTATION
@dataclass
class Adapted:
    taps: np.ndarray    # 1.0 = main cursor
    levels: np.ndarray
    a: float


def adapt_sign_sign(x, start, pre_taps, par, steps, words, groups=(True, True, True)):
    """Floating-point form of the adaptation engine on a sample stream.

    Word n takes slot n mod par and group n mod 3 (FFE, target, levels), and
    its FFE, DFE and update use the values of the word before it, so the
    engine's pipeline and bank bursts are left out. steps are the moves of a
    tap (main cursor 1.0), of a and of a level per update. The main cursor and
    the first pre-cursor tap are held.
    """
    x = np.asarray(x, dtype=float)
    taps = np.array(start.taps, dtype=float)
    levels = np.array(start.levels, dtype=float)
    a = float(start.a)
    count = taps.size
    post = count - pre_taps - 1
    held = (pre_taps, pre_taps - 1)
    padded = np.concatenate([np.zeros(post), x, np.zeros(pre_taps)])
    last = 0
    for n in range(words):
        begin = n * par
        segment = padded[begin:begin + par + count - 1]
        y = np.convolve(segment, taps)[count - 1:count - 1 + par]
        decisions = dfe(y, levels, a, last)
        k = n % par
        group = n % 3
        d1 = int(decisions[k])
        d0 = int(decisions[k - 1]) if k else last
        last = int(decisions[-1])
        if not groups[group]:
            continue
        error = np.sign(y[k] - (levels[d1] + a * levels[d0]))
        if group == 0:
            signs = np.sign(segment[k + count - 1 - np.arange(count)])
            for tap in range(count):
                if tap not in held:
                    taps[tap] -= steps[0] * error * signs[tap]
        elif group == 1:
            a += steps[1] * error * np.sign(levels[d0])
        else:
            levels[d1] += steps[2] * error
    return Adapted(taps=taps, levels=levels, a=a)


# LANE
def equalize_and_detect(x, design, pre_taps, detector="mlse", sub_block=16, metric="abs"):
    """Float lane on a sample stream: FFE, then slicer, DFE or MLSE to the 1+aD target."""
    y = ffe(x, design.taps, pre_taps)
    if detector == "slicer":
        return y, slicer(y, design.levels)
    if detector == "dfe":
        return y, dfe(y, design.levels, design.a)
    return y, mlse_blocks(y, design.levels, design.a, sub_block, metric)
