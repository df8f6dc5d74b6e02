from dataclasses import dataclass, field

import numpy as np

from adc_model import ADC_LOOPS, GAIN_W, OFF_W, SKEW_W, AdcLoops, adc_directions  # noqa: F401
from cdr_model import (CDR_FAIL_MAX, CDR_FRAC, CDR_FREQ_MAX, CDR_MAX_STEP,  # noqa: F401
                       CDR_PHASE_W, CDR_PROP_MAX, CDR_REG_W, Cdr, CdrCtrl, Search, cdr_detector,
                       clamp)
from pipeline import INVALID, Word  # noqa: F401

# FIXED WIDTHS
ADC_W = 8
X_W = 8
Y_W = 8
COEF_W = 10
COEF_FRAC = 8
LVL_W = 8
A_W = 8
A_FRAC = 7
THR_W = Y_W + 2
BM_W = 8
METRIC_W = 14
CODE_W = 6
VGA_W = 6
CTLE_W = 4
MARGIN_W = 10
MAX_TAPS = 24
MAX_SUB_ADCS = 32
LEVELS = 4
MAX_AFE_DELAY = 3
LATENCY_LR = 15
LATENCY_LL = 7

BUILD_LR = 0
BUILD_LL = 1

RESET_LEVELS = (-96, -32, 32, 96)
RESET_TARGET = 0
GRAY_BITS = np.array([0b00, 0b01, 0b11, 0b10], dtype=np.int64)


# CONFIGURATION
@dataclass(frozen=True)
class Cfg:
    name: str
    build: int
    par: int
    sub_adcs: int
    taps: int
    pre_taps: int
    sub_block: int
    afe_delay: int
    adc_w: int = ADC_W
    y_w: int = Y_W
    coef_w: int = COEF_W

    @property
    def latency(self):
        return LATENCY_LR if self.build == BUILD_LR else LATENCY_LL

    @property
    def post_taps(self):
        return self.taps - self.pre_taps - 1

    @property
    def slip_delay(self):
        return 1 + self.afe_delay + self.latency

    @property
    def has_mlse(self):
        return self.build == BUILD_LR

    def valid(self):
        p = self.par
        return (4 <= p <= 128 and p & (p - 1) == 0
                and 1 <= self.sub_adcs <= MAX_SUB_ADCS and p % self.sub_adcs == 0
                and self.sub_block >= 2 and p % self.sub_block == 0
                and self.sub_block & (self.sub_block - 1) == 0
                and self.adc_w == ADC_W and self.y_w == Y_W and self.coef_w == COEF_W
                and self.pre_taps + 2 <= self.taps <= MAX_TAPS
                and self.pre_taps >= 1 and self.post_taps <= p and self.pre_taps <= p
                and self.afe_delay <= MAX_AFE_DELAY)


CONFIGS = {
    "NRX_CFG_LR": Cfg("NRX_CFG_LR", BUILD_LR, 128, 32, 24, 3, 16, 3),
    "NRX_CFG_LL": Cfg("NRX_CFG_LL", BUILD_LL, 128, 32, 12, 3, 16, 3),
    "NRX_CFG_LR_P8": Cfg("NRX_CFG_LR_P8", BUILD_LR, 8, 4, 6, 1, 4, 1),
    "NRX_CFG_LL_P8": Cfg("NRX_CFG_LL_P8", BUILD_LL, 8, 4, 4, 1, 4, 0),
    "NRX_CFG_LL_P4": Cfg("NRX_CFG_LL_P4", BUILD_LL, 4, 2, 4, 1, 4, 2),
}


# MODEL ASSUMPTIONS
# Choices where the documents leave room, kept in one place so that each can be
# changed when the documents settle it.
@dataclass
class Timing:
    reset_sync_stages: int = 2       # port reset release synchronizer depth
    mlse_margin_edge: int = 15       # MLSE margin threshold read by the flags
    strobe_delay: int = 1            # strobe fields act one edge after the write
    mlse_pair_order: str = "pq"      # boundary pair ties: lower p first, then lower q
    # STATUS.LOW_DENSITY after edge 9: "valid" is T < floor on a valid word and 0
    # otherwise, "gated" is the detector gating, "hold" keeps it over invalid words
    cdr_low_density: str = "valid"
    search_counts_last_edge: bool = True  # the lock test includes the last edge's failures


# FIXED-POINT HELPERS
def sat(value, width):
    low = -(1 << (width - 1))
    return np.minimum(np.maximum(value, low), -low - 1)


def round_shift(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def to_signed(value, width):
    value = np.asarray(value, dtype=np.int64) & ((1 << width) - 1)
    return np.where(value >= 1 << (width - 1), value - (1 << width), value)


# CORRECTION
def correct(samples, offset, gain, sub_adcs):
    columns = np.asarray(samples, dtype=np.int64).reshape(-1, sub_adcs)
    value = (4 * columns - np.asarray(offset, dtype=np.int64)) * np.asarray(gain, dtype=np.int64)
    return sat(round_shift(value.reshape(-1), 11), X_W)


# FFE
def ffe(x_prev, x_cur, x_next, coef, pre_taps):
    coef = np.asarray(coef, dtype=np.int64)
    taps = coef.size
    post = taps - pre_taps - 1
    par = x_cur.size
    parts = [x_prev[par - post:] if post else x_prev[:0], x_cur, x_next[:pre_taps]]
    stream = np.concatenate(parts).astype(np.int64)
    acc = np.convolve(stream, coef, mode="valid")
    assert acc.size == par
    return sat(round_shift(acc, COEF_FRAC), Y_W)


# LEVEL TABLES
@dataclass
class LevelTable:
    level: np.ndarray
    target: int
    threshold: np.ndarray
    spec_threshold: np.ndarray  # [h, m]
    reference: np.ndarray       # [i, j] = L(j) + a.L(i)
    key: tuple = ()


_TABLES = {}


def level_tables(levels, target):
    key = (tuple(int(v) for v in levels), int(target))
    if key not in _TABLES:
        _TABLES[key] = _level_tables(*key)
        _TABLES[key].key = key
    return _TABLES[key]


def _level_tables(levels, target):
    lvl = np.asarray(levels, dtype=np.int64)
    a_lvl = (int(target) * lvl + 64) >> A_FRAC
    thr = (lvl[:-1] + lvl[1:]) >> 1
    spec = thr[None, :] + a_lvl[:, None]
    ref = lvl[None, :] + a_lvl[:, None]
    return LevelTable(lvl, int(target), thr, spec, ref)


# LOOK-AHEAD DFE
def dfe_speculate(y, spec_threshold, margin):
    diff = np.asarray(y, dtype=np.int64)[:, None, None] - spec_threshold[None, :, :]
    maps = (diff > 0).sum(axis=2)
    flags = (np.abs(diff) < margin).any(axis=2)
    return maps, flags  # [k, h]


# A 4-to-4 map is coded as four 2-bit entries, entry h in bits 2h+1:2h.
# COMPOSE[first, second] is the map that applies first and then second.
_MAP_ENTRIES = (np.arange(256)[:, None] >> (2 * np.arange(LEVELS))[None, :]) & 3
MAP_WEIGHTS = 1 << (2 * np.arange(LEVELS))
COMPOSE = (np.take_along_axis(_MAP_ENTRIES[None, :, :].repeat(256, axis=0),
                              _MAP_ENTRIES[:, None, :].repeat(256, axis=1), axis=2)
           << (2 * np.arange(LEVELS))).sum(axis=2)
COMPOSE_FLAT = COMPOSE.reshape(-1)
MAP_FLAG_WEIGHTS = 1 << np.arange(LEVELS)


def dfe_resolve(maps, flags, last):
    return dfe_resolve_codes(maps @ MAP_WEIGHTS, flags @ MAP_FLAG_WEIGHTS, last)


def dfe_resolve_codes(codes, flag_bits, last):
    # Hillis-Steele composition of the 4-to-4 maps, as the prefix tree does
    composed = codes.copy()
    span = 1
    while span < composed.shape[0]:
        composed[span:] = COMPOSE_FLAT.take(composed[:-span] << 8 | composed[span:])
        span *= 2
    decisions = (composed >> (2 * last)) & 3
    previous = np.concatenate([[last], decisions[:-1]])
    return decisions, (flag_bits >> previous & 1).astype(bool)


_DFE_LOOKUP = {}


def dfe_lookup(table, margin):
    """Map codes and flag bits of the speculative compare for every y value."""
    key = (table.key, int(margin))
    if key not in _DFE_LOOKUP:
        maps, flags = dfe_speculate(np.arange(-128, 128), table.spec_threshold, margin)
        _DFE_LOOKUP[key] = (maps @ MAP_WEIGHTS, flags @ MAP_FLAG_WEIGHTS)
    return _DFE_LOOKUP[key]


def dfe_serial(y, spec_threshold, margin, last):
    decisions = np.zeros(len(y), dtype=np.int64)
    flag = np.zeros(len(y), dtype=bool)
    for k, sample in enumerate(y):
        thresholds = spec_threshold[last]
        decisions[k] = sum(int(sample) > int(t) for t in thresholds)
        flag[k] = any(abs(int(sample) - int(t)) < margin for t in thresholds)
        last = decisions[k]
    return decisions, flag


# MLSE
def branch_metrics(y, reference):
    diff = np.asarray(y, dtype=np.int64)[:, None, None] - reference[None, :, :]
    return np.minimum(np.abs(diff), (1 << BM_W) - 1)  # [k, i, j]


def min_plus(left, right):
    # Lowest middle state first on ties, as argmin would give.
    best = left[..., :, 0, None] + right[..., None, 0, :]
    arg = np.zeros(best.shape, dtype=np.int8)
    for middle in range(1, LEVELS):
        total = left[..., :, middle, None] + right[..., None, middle, :]
        better = total < best
        np.minimum(best, total, out=best)
        np.putmask(arg, better, middle)
    return best, arg


def vector_times_matrix(vector, matrix):
    best = vector[..., 0, None] + matrix[..., 0, :]
    for state in range(1, LEVELS):
        np.minimum(best, vector[..., state, None] + matrix[..., state, :], out=best)
    return best


def matrix_times_vector(matrix, vector):
    best = matrix[..., :, 0] + vector[..., 0, None]
    for state in range(1, LEVELS):
        np.minimum(best, matrix[..., :, state] + vector[..., state, None], out=best)
    return best


@dataclass
class SegmentTrees:
    metric: np.ndarray  # [k, i, j] branch metrics of the word
    root: np.ndarray    # [segment, i, j]
    args: list          # per tree level, [segment, node, i, j]
    nodes: list         # per tree level from the slots up, [segment, node, i, j]


def segment_trees(metric, sub_block):
    segments = metric.shape[0] // sub_block
    nodes = metric.reshape(segments, sub_block, LEVELS, LEVELS)
    args = []
    levels = [nodes]
    while nodes.shape[1] > 1:
        nodes, arg = min_plus(nodes[:, 0::2], nodes[:, 1::2])
        args.append(arg)
        levels.append(nodes)
    return SegmentTrees(metric, nodes[:, 0], args, levels)


def mlse_word(prev, cur, nxt, sub_block, pair_order="pq"):
    segments = cur.root.shape[0]
    before = np.concatenate([prev.root[-1:], cur.root[:-1]])
    after = np.concatenate([cur.root[1:], nxt.root[:1]])
    alpha = before.min(axis=1)  # column minima, start state unknown
    beta = after.min(axis=2)    # row minima, end state free
    total = alpha[:, :, None] + cur.root + beta[:, None, :]
    if pair_order == "pq":
        flat = total.reshape(segments, -1)
    else:
        flat = total.transpose(0, 2, 1).reshape(segments, -1)
    pick = flat.argmin(axis=1)
    first, second = pick // LEVELS, pick % LEVELS
    p, q = (first, second) if pair_order == "pq" else (second, first)

    # tree descent, one tree level at a time over every node of the level
    states = np.zeros((segments, sub_block + 1), dtype=np.int64)
    states[:, 0] = p
    states[:, sub_block] = q
    rows = np.arange(segments)[:, None]
    for level in range(len(cur.args) - 1, -1, -1):
        span = 2 << level
        starts = np.arange(0, sub_block, span)
        nodes = np.arange(starts.size)[None, :]
        states[:, starts + span // 2] = cur.args[level][rows, nodes, states[:, starts],
                                                        states[:, starts + span]]
    decisions = states[:, 1:]

    # forward metric into every tree node and backward metric out of it, from
    # the root down: a left child starts where its parent starts and a right
    # child ends where its parent ends
    start = alpha[:, None, :]
    end = beta[:, None, :]
    for level in range(len(cur.nodes) - 2, -1, -1):
        nodes = cur.nodes[level]
        child_start = np.empty((segments, nodes.shape[1], LEVELS), dtype=np.int64)
        child_end = np.empty_like(child_start)
        child_start[:, 0::2] = start
        child_start[:, 1::2] = vector_times_matrix(start, nodes[:, 0::2])
        child_end[:, 1::2] = end
        child_end[:, 0::2] = matrix_times_vector(nodes[:, 1::2], end)
        start, end = child_start, child_end
    forward = vector_times_matrix(start, cur.nodes[0])
    window = forward + end
    best = window.min(axis=2)
    chosen = np.take_along_axis(window, decisions[:, :, None], axis=2)[:, :, 0]
    assert np.array_equal(chosen, best), "descended path is not optimal"
    others = np.where(np.arange(LEVELS)[None, None, :] == decisions[:, :, None],
                      1 << 62, window)
    margin = others.min(axis=2) - best
    assert best.max() < 1 << METRIC_W
    return decisions.reshape(-1), margin.reshape(-1)


class MlseBatch:
    """Branch metrics of every word, and MLSE windows worked out several words at a time.

    The windows are pure functions of the metrics, so the model runs one
    window over a run of consecutive words when the first of them is needed.
    """

    def __init__(self, cfg, pair_order, reference):
        self.cfg = cfg
        self.pair_order = pair_order
        self.words = {}    # index -> (y, reference)
        self.results = {}  # index -> (decisions, capped margins)
        zeros = np.zeros(cfg.par, dtype=np.int64)
        self.count = 0
        for _ in range(3):
            self.add(zeros, reference)

    def add(self, y, reference):
        self.words[self.count] = (y, reference)
        self.count += 1

    def result(self, index):
        if index not in self.results:
            self._window(index, self.count - 1)
        for old in [key for key in self.results if key < index]:
            del self.results[old]
        for old in [key for key in self.words if key < index - 1]:
            del self.words[old]
        return self.results[index]

    def _window(self, first, last):
        cfg = self.cfg
        span = range(first - 1, last + 1)
        y = np.stack([self.words[i][0] for i in span])
        reference = np.stack([self.words[i][1] for i in span])
        diff = y[:, :, None, None] - reference[:, None, :, :]
        metric = np.minimum(np.abs(diff), (1 << BM_W) - 1).reshape(-1, LEVELS, LEVELS)
        metric = metric.astype(np.int32)  # path metrics stay below 2^14

        # only the last segment of the word before and the first of the word after count
        edge = cfg.par - cfg.sub_block
        trees = segment_trees(metric[edge:metric.shape[0] - edge], cfg.sub_block)
        segments = len(trees.root)
        cur = trees_slice(trees, 1, segments - 1, cfg.sub_block)
        prev = trees_slice(trees, 0, 1, cfg.sub_block)
        nxt = trees_slice(trees, segments - 1, segments, cfg.sub_block)
        dec, margin = mlse_word(prev, cur, nxt, cfg.sub_block, self.pair_order)
        margin = np.minimum(margin, (1 << MARGIN_W) - 1)
        for offset, index in enumerate(range(first, last)):
            part = slice(offset * cfg.par, (offset + 1) * cfg.par)
            self.results[index] = (dec[part], margin[part])


def trees_slice(trees, first, last, sub_block):
    return SegmentTrees(trees.metric[first * sub_block:last * sub_block], trees.root[first:last],
                        [arg[first:last] for arg in trees.args],
                        [nodes[first:last] for nodes in trees.nodes])


# DEMAP
def demap(decisions, flags, precode, last_symbol, last_flag):
    if precode:
        prev_symbol = np.concatenate([[last_symbol], decisions[:-1]])
        prev_flag = np.concatenate([[last_flag], flags[:-1]])
        gray = (decisions + prev_symbol) & 3
        flag = flags | prev_flag
    else:
        gray = decisions
        flag = flags
    return GRAY_BITS[gray], flag


def pack_bits(values, width):
    out = 0
    for index in range(len(values) - 1, -1, -1):
        out = (out << width) | (int(values[index]) & ((1 << width) - 1))
    return out


def unpack_bits(value, width, count):
    mask = (1 << width) - 1
    return np.array([(value >> (width * index)) & mask for index in range(count)], dtype=np.int64)


# PORT BUNDLES
@dataclass
class Apb:
    psel: int = 0
    penable: int = 0
    pwrite: int = 0
    paddr: int = 0
    pwdata: int = 0
    pstrb: int = 0


@dataclass
class Inputs:
    rst_n: int
    adc_valid: int
    adc_data: np.ndarray  # P signed samples, slot 0 first
    apb: Apb = field(default_factory=Apb)


@dataclass
class Outputs:
    interp_code: int
    vga_code: int
    ctle_code: int
    skew_code: np.ndarray
    pcs_valid: int
    pcs_data: np.ndarray  # P Gray bit pairs, slot 0 first
    pcs_flag: np.ndarray
    pcs_slip: int
    pcs_slip_repeat: int
    pready: int
    prdata: int
    pslverr: int
    irq: int


# REGISTER FIELDS
@dataclass
class Fields:
    offset: np.ndarray
    gain: np.ndarray
    shadow: np.ndarray
    active: np.ndarray
    level: np.ndarray
    target: int = RESET_TARGET
    dfe_margin: int = 0
    mlse_margin: int = 8
    precode_en: int = 0
    data_mode: int = 0
    dp_reset: int = 0
    irq_enable: int = 0
    adc_ctrl: int = 0x000AAA07
    agc_ctrl: int = 0x00000000
    cdr_ctrl: int = 0xB2920004
    cdr_density: int = 0x1810
    cdr_search: int = 0x018068DB
    cdr_lock: int = 0x600
    cdr_freq_load: int = 0

    @classmethod
    def reset(cls, cfg):
        bank = np.zeros(cfg.taps, dtype=np.int64)
        bank[cfg.pre_taps] = 1 << COEF_FRAC
        return cls(offset=np.zeros(cfg.sub_adcs, dtype=np.int64),
                   gain=np.full(cfg.sub_adcs, 512, dtype=np.int64),
                   shadow=bank.copy(), active=bank.copy(),
                   level=np.array(RESET_LEVELS, dtype=np.int64))

    @property
    def vga_code(self):
        return (self.agc_ctrl >> 8) & 0x3F

    @property
    def ctle_code(self):
        return (self.agc_ctrl >> 16) & 0xF


# REGISTER MAP
# Block bases and offsets of the register map (Registers, Register map).
BLOCK_LANE = 0x000
BLOCK_ADC_IF = 0x100
BLOCK_AGC = 0x200
BLOCK_FFE = 0x300
BLOCK_LEVELS = 0x500
BLOCK_MLSE = 0x600
BLOCK_DFE = 0x700
BLOCK_CDR = 0x800
BLOCK_DEMAP = 0x900
RESERVED_BLOCKS = (0x400, 0xA00, 0xB00)
ID_VALUE = 0x4E520001


def merge_strobe(old, data, strb):
    mask = 0
    for byte in range(4):
        if strb >> byte & 1:
            mask |= 0xFF << (8 * byte)
    return (old & ~mask) | (data & mask)


class Registers:
    """Decode of the APB register map. read() gives (value or None, error)."""

    def __init__(self, lane):
        self.lane = lane

    def _cfg_words(self):
        cfg = self.lane.cfg
        config0 = (cfg.build | cfg.afe_delay << 4 | cfg.par << 8 | cfg.taps << 16
                   | cfg.pre_taps << 21 | cfg.sub_adcs << 24)
        config1 = cfg.sub_block | cfg.latency << 8
        return config0, config1

    def read(self, addr):
        lane = self.lane
        f = lane.fields
        cfg = lane.cfg
        block, offset = addr & 0xF00, addr & 0xFF
        if addr & 3 or block in RESERVED_BLOCKS:
            return 0, 1
        if block == BLOCK_LANE:
            config0, config1 = self._cfg_words()
            table = {0x000: ID_VALUE, 0x004: config0, 0x008: config1, 0x010: f.dp_reset,
                     0x018: f.irq_enable, 0x01C: 0}
            if offset in table:
                return table[offset], 0
            if offset == 0x014:
                return lane.events.status, 0
            if 0x020 <= offset <= 0x030 or 0x040 <= offset <= 0x050:
                return lane.events.read(offset), 0
            return 0, 1
        if block == BLOCK_ADC_IF:
            if offset == 0x000:
                return f.adc_ctrl, 0
            if 0x040 <= offset < 0x060:
                if (offset - 0x040) >> 2 >= (cfg.sub_adcs + 3) // 4:
                    return 0, 1
                first = (offset - 0x040) >> 2 << 2
                codes = [int(lane.adc.skew[j]) & 0x3F if j < cfg.sub_adcs else 0
                         for j in range(first, first + 4)]
                return codes[0] | codes[1] << 8 | codes[2] << 16 | codes[3] << 24, 0
            if 0x080 <= offset < 0x100:
                index = (offset - 0x080) >> 2
                if index >= cfg.sub_adcs:
                    return 0, 1
                return (int(f.offset[index]) & 0xFF) | int(f.gain[index]) << 16, 0
            return 0, 1
        if block == BLOCK_AGC:
            return (f.agc_ctrl, 0) if offset == 0 else (0, 1)
        if block == BLOCK_FFE:
            if offset == 0x000:
                return 0, 0
            if 0x020 <= offset < 0x020 + 4 * cfg.taps:
                return int(f.shadow[(offset - 0x020) >> 2]) & 0x3FF, 0
            if 0x080 <= offset < 0x080 + 4 * cfg.taps:
                return int(f.active[(offset - 0x080) >> 2]) & 0x3FF, 0
            return 0, 1
        if block == BLOCK_LEVELS:
            if offset < 0x010:
                return int(f.level[offset >> 2]) & 0xFF, 0
            if offset == 0x010:
                return f.target & 0xFF, 0
            if 0x020 <= offset < 0x02C:
                return int(lane.table.threshold[(offset - 0x020) >> 2]) & 0xFF, 0
            return 0, 1
        if block == BLOCK_MLSE:
            if cfg.has_mlse and offset == 0:
                return f.mlse_margin, 0
            return 0, 1
        if block == BLOCK_DFE:
            return (f.dfe_margin, 0) if offset == 0 else (0, 1)
        if block == BLOCK_CDR:
            cdr = lane.cdr
            table = {0x000: f.cdr_ctrl, 0x004: f.cdr_density, 0x008: f.cdr_search,
                     0x00C: f.cdr_lock, 0x014: cdr.status, 0x018: cdr.theta,
                     0x01C: cdr.freq & ((1 << CDR_REG_W) - 1)}
            if offset in table:
                return table[offset], 0
            if offset == 0x010:
                return (f.cdr_freq_load, 0) if lane.dp_rst_n else (0, 1)
            return 0, 1
        if block == BLOCK_DEMAP:
            return (f.precode_en | f.data_mode << 1, 0) if offset == 0 else (0, 1)
        return 0, 1

    def write(self, addr, data, strb):
        """Apply a write completing at this edge; returns the error bit."""
        error, actions = self.decode_write(addr, data, strb)
        for action in actions:
            action()
        return error

    def write_error(self, addr, data, strb):
        return self.decode_write(addr, data, strb)[0]

    def decode_write(self, addr, data, strb):
        """Error bit and the state changes of a write, without applying them."""
        lane = self.lane
        f = lane.fields
        cfg = lane.cfg
        value, error = self.read(addr)
        if error:
            return 1, []
        block, offset = addr & 0xF00, addr & 0xFF
        data = merge_strobe(value or 0, data, strb)

        def assign(name, new):
            return lambda: setattr(f, name, new)

        if block == BLOCK_LANE:
            if offset == 0x010:
                return 0, [assign("dp_reset", data & 1)]
            if offset == 0x018:
                return 0, [assign("irq_enable", data & 0x1F)]
            if offset == 0x014:
                bits = data & 0x1F if strb & 1 else 0
                return 0, [lambda: lane.events.request(w1c=bits)]
            if offset == 0x01C:
                bits = data & 0x3 if strb & 1 else 0
                return 0, [lambda: lane.events.request(capture=bits & 1, clear=bits >> 1 & 1)]
            return 1, []
        if block == BLOCK_ADC_IF:
            if offset == 0x000:
                return 0, [assign("adc_ctrl", data & 0x000FFF07)]
            if 0x080 <= offset < 0x100:
                index = (offset - 0x080) >> 2
                offset_running = lane.dp_rst_n and not f.adc_ctrl & 1
                gain_running = lane.dp_rst_n and not f.adc_ctrl & 2
                if (strb & 0x1 and offset_running) or (strb & 0xC and gain_running):
                    return 1, []
                off, gain = int(to_signed(data, OFF_W)), (data >> 16) & 0x3FF
                actions = []
                if strb & 0x1:
                    actions.append(lambda: lane.strobe(lambda fl: fl.offset.__setitem__(index, off)))
                if strb & 0xC:
                    actions.append(lambda: lane.strobe(lambda fl: fl.gain.__setitem__(index, gain)))
                return 0, actions
            return 1, []
        if block == BLOCK_AGC:
            return 0, [assign("agc_ctrl", data & 0x000F3F00)]
        if block == BLOCK_FFE:
            if offset == 0x000:
                if data & 1 and strb & 1:
                    return 0, [lambda: lane.strobe(lane.swap_banks)]
                return 0, []
            if 0x020 <= offset < 0x020 + 4 * cfg.taps:
                tap, coef = (offset - 0x020) >> 2, int(to_signed(data, COEF_W))
                if strb & 0x3:
                    return 0, [lambda: lane.strobe(lambda fl: fl.shadow.__setitem__(tap, coef),
                                                   first=True)]
                return 0, []
            return 1, []
        if block == BLOCK_LEVELS:
            if offset < 0x010:
                index, lvl = offset >> 2, int(to_signed(data, LVL_W))
                if strb & 0x1:
                    return 0, [lambda: lane.strobe(lambda fl: fl.level.__setitem__(index, lvl))]
                return 0, []
            if offset == 0x010:
                tgt = int(to_signed(data, A_W))
                if strb & 0x1:
                    return 0, [lambda: lane.strobe(lambda fl: setattr(fl, "target", tgt))]
                return 0, []
            return 1, []
        if block == BLOCK_MLSE:
            return 0, [assign("mlse_margin", data & 0x3FF)]
        if block == BLOCK_DFE:
            return 0, [assign("dfe_margin", data & 0x3FF)]
        if block == BLOCK_CDR:
            masks = {0x000: ("cdr_ctrl", 0xFFFF3F1F), 0x004: ("cdr_density", 0xFFFF),
                     0x008: ("cdr_search", 0xFFFFFFFF), 0x00C: ("cdr_lock", 0xFFFF)}
            if offset in masks:
                name, mask = masks[offset]
                return 0, [assign(name, data & mask)]
            if offset == 0x010:
                load = data & 0xFFFFFF
                actions = [assign("cdr_freq_load", load)]
                if strb & 0x7:
                    actions.append(lambda: lane.strobe(load, kind="freq"))
                return 0, actions
            return 1, []
        if block == BLOCK_DEMAP:
            return 0, [assign("precode_en", data & 1), assign("data_mode", data >> 1 & 1)]
        return 1, []


# EVENT COUNTERS
COUNT_MAX = (1 << 32) - 1
EVENT_NAMES = ("clip", "swap", "wrap", "slip", "flag")
IRQ_SATURATED = 1 << 4


class Events:
    """Saturating event counters, snapshots and IRQ_STATUS of the lane block."""

    def __init__(self):
        self.count = [0] * len(EVENT_NAMES)
        self.snap = [0] * len(EVENT_NAMES)
        self.status = 0
        self.presented = [0] * len(EVENT_NAMES)  # events registered at the last edge
        self.next = [0] * len(EVENT_NAMES)
        self.requests = {}

    def present(self, name, amount):
        self.next[EVENT_NAMES.index(name)] += int(amount)

    def request(self, **kwargs):
        self.requests.update(kwargs)

    def read(self, offset):
        if 0x020 <= offset <= 0x030:
            return self.count[(offset - 0x020) >> 2]
        return self.snap[(offset - 0x040) >> 2]

    def edge(self, read_index=None):
        requests = self.requests
        old = self.count
        if requests.get("capture"):
            self.snap = list(old)
        status = 0
        count = []
        for index, (value, added) in enumerate(zip(old, self.presented)):
            if requests.get("clear") or index == read_index:
                value = 0
            new = min(value + added, COUNT_MAX)
            if new == COUNT_MAX and value < COUNT_MAX:
                status |= IRQ_SATURATED
            if added:
                status |= 1 << index if index < 4 else 0
            count.append(new)
        self.count = count
        self.status = (self.status & ~requests.get("w1c", 0)) | status
        self.presented = self.next
        self.next = [0] * len(EVENT_NAMES)
        self.requests = {}


class Lane:
    """Cycle model of nrx_top: one call of step() is one rising clock edge.

    Outputs that the model cannot predict are None.
    """

    def __init__(self, cfg, timing=None):
        if isinstance(cfg, str):
            cfg = CONFIGS[cfg]
        assert cfg.valid(), cfg.name
        self.cfg = cfg
        self.timing = timing or Timing()
        self.registers = Registers(self)
        self.cycle = 0
        self.port_reset()

    # RESETS
    def port_reset(self):
        cfg = self.cfg
        self.fields = Fields.reset(cfg)
        self.sync = [0] * self.timing.reset_sync_stages
        self.ready = 0
        self.dp_rst_n = 0
        self.pending = []
        self.snapshot = (self.fields.level.copy(), self.fields.target)
        self.table = level_tables(*self.snapshot)
        self.cdr = Cdr(cfg, self.timing)
        self.adc = AdcLoops(cfg)
        self.events = Events()
        if cfg.has_mlse:
            self.mlse = MlseBatch(cfg, self.timing.mlse_pair_order, self.table.reference)
            self.bm_valid = [False] * 3
        self.datapath_reset()

    def datapath_reset(self):
        par = self.cfg.par
        self.adc_word = INVALID
        self.x_line = [INVALID] * 3
        self.y_line = [INVALID] * 2
        self.spec_line = [INVALID]
        self.dec_line = [INVALID]
        self.mlse_line = [INVALID] * 8
        self.dfe_last = 0
        self.precode_symbol = 0
        self.precode_flag = False
        self.pcs = Word(False, (np.zeros(par, dtype=np.int64), np.zeros(par, dtype=bool)))
        self.cdr.datapath_reset()
        self.adc.datapath_reset()

    def strobe(self, action, first=False, kind="field"):
        entry = (self.timing.strobe_delay, kind, action)
        if first:
            self.pending.insert(0, entry)
        else:
            self.pending.append(entry)

    def swap_banks(self, fields):
        fields.active = fields.shadow.copy()
        self.events.present("swap", 1)

    @property
    def rst_sync_n(self):
        return self.sync[-1]

    # OUTPUTS
    def outputs(self, apb=None):
        f = self.fields
        data, flag = self.pcs.data
        ready = int(self.ready)
        prdata, pslverr = 0, 0
        if apb is not None and apb.psel and apb.penable and ready:
            if apb.pwrite:
                pslverr = self.registers.write_error(apb.paddr, apb.pwdata, apb.pstrb)
            else:
                value, pslverr = self.registers.read(apb.paddr)
                prdata = value if not pslverr else 0
        skew = self.adc.skew & 0x3F
        slip, repeat = self.cdr.slip
        return Outputs(interp_code=self.cdr.code, vga_code=f.vga_code, ctle_code=f.ctle_code,
                       skew_code=skew, pcs_valid=int(self.pcs.valid), pcs_data=data, pcs_flag=flag,
                       pcs_slip=slip, pcs_slip_repeat=repeat, pready=ready, prdata=prdata,
                       pslverr=pslverr, irq=int(self.events.status & f.irq_enable != 0))

    # CLOCK EDGE
    def step(self, inputs):
        self.cycle += 1
        if not inputs.rst_n:
            self.port_reset()
            return self.outputs()
        cfg = self.cfg
        f = self.fields
        dp_active = self.dp_rst_n == 1
        apb = inputs.apb
        completes = bool(self.ready and apb.psel and apb.penable)

        # strobes registered at earlier edges
        due = [(kind, action) for left, kind, action in self.pending if left <= 1]
        self.pending = [(left - 1, kind, action) for left, kind, action in self.pending if left > 1]
        loads = [action for kind, action in due if kind == "freq"]
        self.freq_load = loads[-1] if loads else None
        rc_read = None
        if completes and not apb.pwrite and apb.paddr & 0xF00 == BLOCK_LANE:
            offset = apb.paddr & 0xFF
            if 0x020 <= offset <= 0x030 and not apb.paddr & 3:
                rc_read = (offset - 0x020) >> 2

        # datapath and metric registers
        y5 = self.y_line[1] if dp_active else INVALID
        if dp_active:
            self._datapath_edge(inputs, f, self.timing, cfg)
        else:
            self.cdr.hold()
        if cfg.has_mlse:
            y_bm = y5.data if y5.valid else np.zeros(cfg.par, dtype=np.int64)
            self.mlse.add(y_bm, self.table.reference)
            self.bm_valid = [y5.valid] + self.bm_valid[:-1]

        # level table pipeline
        self.table = level_tables(*self.snapshot)
        self.snapshot = (f.level.copy(), f.target)

        for kind, action in due:
            if kind == "field":
                action(f)

        # register write of this edge, after the datapath reset register has
        # sampled the field (the reset is registered once more)
        dp_reset_field = f.dp_reset
        if completes and apb.pwrite:
            self.registers.write(apb.paddr, apb.pwdata, apb.pstrb)

        # reset synchronizer and datapath reset register
        sync_out = self.sync[-1]
        self.ready = sync_out
        self.sync = [1] + self.sync[:-1]
        new_dp = int(sync_out and not dp_reset_field)
        if not dp_active or not new_dp:
            self.datapath_reset()
        self.dp_rst_n = new_dp
        self.events.edge(rc_read)
        return self.outputs(apb)

    def _datapath_edge(self, inputs, f, t, cfg):
        par = cfg.par
        zeros = np.zeros(par, dtype=np.int64)

        # edge 2: correction and clip count
        src = self.adc_word
        if src.valid:
            x_new = Word(True, correct(src.data, f.offset, f.gain, cfg.sub_adcs))
            clipped = (src.data == -128) | (src.data == 127)
            self.events.present("clip", np.count_nonzero(clipped))
        else:
            x_new = INVALID

        # edges 3 to 6: calibration loops, after the correction of this edge
        self.adc.edge(self.x_line[0], self.x_line[1], f)

        # edge 4: FFE products and sums with the active bank
        hist, look, nxt = self.x_line[2], self.x_line[1], self.x_line[0]
        if look.valid:
            y_data = ffe(hist.data if hist.valid else zeros, look.data,
                         nxt.data if nxt.valid else zeros, f.active, cfg.pre_taps)
            y_new = Word(True, y_data)
        else:
            y_new = INVALID

        # edge 6: speculative compare
        y5 = self.y_line[1]
        if y5.valid:
            codes, flag_bits = dfe_lookup(self.table, f.dfe_margin)
            index = y5.data + 128
            spec_new = Word(True, (codes.take(index), flag_bits.take(index)))
        else:
            spec_new = INVALID

        # edge 7: DFE resolution
        spec = self.spec_line[0]
        if spec.valid:
            codes, flag_bits = spec.data
            decisions, dflag = dfe_resolve_codes(codes, flag_bits, self.dfe_last)
            dec_new = Word(True, (decisions, dflag))
            self.dfe_last = int(decisions[-1])
        else:
            dec_new = INVALID

        # edge 8: MLSE window of the word whose successor reached edge 6
        if cfg.has_mlse:
            # the window of metric word count-2, between count-3 and count-1
            mlse_new = Word(True, self.mlse.count - 2) if self.bm_valid[1] else INVALID

            # edge 15: flags
            index = t.mlse_margin_edge - 9
            word = self.mlse_line[index]
            if word.valid:
                dec, margin = self.mlse.result(word.data)
                self.mlse_line[index] = Word(True, (dec, margin < f.mlse_margin))

        # edges 6 to 10: clock recovery, and the slip line into the PCS register
        self.cdr.edge(self.y_line[1], self.dec_line[0], self.table.reference, CdrCtrl.of(f),
                      self.freq_load)
        if self.cdr.wrap[0]:
            self.events.present("wrap", 1)

        # edge N+1: demap and PCS output register
        final = self.mlse_line[-1] if cfg.has_mlse else self.dec_line[0]
        if final.valid:
            dec, flg = final.data
            data, flag = demap(dec, flg, f.precode_en, self.precode_symbol, self.precode_flag)
            self.precode_symbol = int(dec[-1])
            self.precode_flag = bool(flg[-1])
            self.pcs = Word(bool(f.data_mode), (data, flag))
        else:
            self.pcs = Word(False, self.pcs.data)
        if self.pcs.valid:
            self.events.present("slip", self.cdr.slip[0])
            self.events.present("flag", np.count_nonzero(self.pcs.data[1]))

        # edge 1: ADC input register, then shift
        self.adc_word = Word(bool(inputs.adc_valid), np.asarray(inputs.adc_data, dtype=np.int64).copy())
        self.x_line = [x_new] + self.x_line[:-1]
        self.y_line = [y_new] + self.y_line[:-1]
        self.spec_line = [spec_new]
        self.dec_line = [dec_new]
        if cfg.has_mlse:
            self.mlse_line = [mlse_new] + self.mlse_line[:-1]
