from dataclasses import dataclass, field
from pathlib import Path

import numpy as np
import yaml

from adc_model import ADC_LOOPS, GAIN_W, OFF_W, SKEW_W, AdcLoops, adc_directions  # noqa: F401
from cdr_model import (CDR_FAIL_MAX, CDR_FRAC, CDR_FREQ_MAX, CDR_MAX_STEP,  # noqa: F401
                       CDR_PHASE_W, CDR_PROP_MAX, CDR_REG_W, Cdr, CdrCtrl, Search, cdr_detector,
                       clamp)
from pipeline import INVALID, Word  # noqa: F401
from adapt_model import GROUP_GAIN, GROUPS, IDLE_BANK, IDLE_LEVELS, Adapt, AdaptCtrl
from agc_model import Agc, AgcCtrl
from mon_model import (BIT_ERR, CLIP, COUNT_MAX, EYE, FLAG, SLIP, SWAP, SYM_ERR,  # noqa: F401
                       WORD_ERR, WRAP, Access, Mon, MonCtrl)
from gen_presets import read_package, read_scales
from seq_model import STEPS as SEQ_STEPS
from seq_model import Seq, SeqInputs

# FIXED WIDTHS
ADC_W = 8
X_W = 8
Y_W = 8
COEF_W = 10
COEF_FRAC = 8
LVL_W = 8
A_W = 9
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

RESET_LEVELS = (-36, -12, 12, 36)
PRESETS = read_package()  # (taps, pre_taps): (tap rows, targets x128) of every preset
PRESET_SCALES, RECIPROCALS = read_scales()
RECIPROCAL_SHIFT = 16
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
    def groups(self):
        return GROUPS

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


# FIXED-POINT HELPERS
def preset_bank(cfg, preset):
    return np.array(PRESETS[(cfg.taps, cfg.pre_taps)][0][preset], dtype=np.int64)


def preset_target(cfg, preset):
    return PRESETS[(cfg.taps, cfg.pre_taps)][1][preset]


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
class Fields:
    """Register fields held in the register block, and the values behind the strobes.

    words holds every RW register word by (block.NAME, index). The arrays are the
    values in use of the strobe registers.
    """

    def __init__(self, cfg, words):
        self.words = words
        self.offset = np.zeros(cfg.sub_adcs, dtype=np.int64)
        self.gain = np.full(cfg.sub_adcs, 512, dtype=np.int64)
        self.shadow = preset_bank(cfg, 0)
        self.active = preset_bank(cfg, 0)
        self.level = np.array(RESET_LEVELS, dtype=np.int64)
        self.target = preset_target(cfg, 0)

    @classmethod
    def reset(cls, cfg):
        registers = register_map(cfg).values()
        words = {(reg.key, reg.index): reg.reset for reg in registers
                 if reg.access == "RW" and reg.key not in READERS}
        return cls(cfg, words)

    def word(self, key, index=0):
        return self.words[(key, index)]

    # fields read by the units every edge
    dp_reset = property(lambda self: self.words[("lane.CTRL", 0)] & 1)
    irq_enable = property(lambda self: self.words[("lane.IRQ_ENABLE", 0)])
    adc_ctrl = property(lambda self: self.words[("adc_if.CTRL", 0)])
    dfe_margin = property(lambda self: self.words[("dfe.MARGIN", 0)])
    mlse_margin = property(lambda self: self.words.get(("mlse.MARGIN", 0), 0))
    precode_en = property(lambda self: self.words[("demap.CTRL", 0)] & 1)
    data_mode = property(lambda self: self.words[("demap.CTRL", 0)] >> 1 & 1)
    cdr_ctrl = property(lambda self: self.words[("cdr.CTRL", 0)])
    cdr_density = property(lambda self: self.words[("cdr.DENSITY", 0)])
    cdr_search = property(lambda self: self.words[("cdr.SEARCH", 0)])
    cdr_lock = property(lambda self: self.words[("cdr.LOCK", 0)])
    cdr_freq_load = property(lambda self: self.words[("cdr.FREQ_LOAD", 0)])
    cdr_phase_lock = property(lambda self: self.words[("cdr.PHASE_LOCK", 0)])
    seq_enable = property(lambda self: self.words[("seq.CTRL", 0)] & 1)
    seq_adapt_manual = property(lambda self: self.words[("seq.CTRL", 0)] >> 1 & 1)
    seq_adc_manual = property(lambda self: self.words[("seq.CTRL", 0)] >> 3 & 1)
    seq_preset_force = property(lambda self: self.words[("seq.CTRL", 0)] >> 4 & 1)
    seq_preset = property(lambda self: self.words[("seq.CTRL", 0)] >> 8 & 3)
    adapt_ctrl = property(lambda self: self.words[("adapt.CTRL", 0)])
    adapt_interval = property(lambda self: self.words[("adapt.INTERVAL", 0)])

    @property
    def agc(self):
        words = self.words
        return AgcCtrl.of_words(words[("agc.CTRL", 0)], words[("agc.GAIN", 0)],
                                words[("agc.DETECT", 0)], words[("agc.TIME", 0)],
                                words[("agc.CTLE_TABLE", 0)])

    @property
    def mon(self):
        words = self.words
        return MonCtrl.of_words(words[("mon.CTRL", 0)], words[("mon.PRBS_POLY", 0)],
                                words[("mon.PRBS_LOCK", 0)])

    @property
    def seq_timeouts(self):
        return tuple(self.words[("seq.TIMEOUT", i)] for i in range(SEQ_STEPS))

@dataclass(frozen=True)
class CdrFields:
    """The clock-recovery words as the unit sees them, after the sequencer."""
    cdr_ctrl: int
    cdr_density: int
    cdr_search: int
    cdr_lock: int
    cdr_phase_lock: int


# REGISTER MAP
# The decode, access types, resets, owners and datapath-reset rule come from
# the register source. The readers and writers below give what each register
# shows and does.
REGISTER_SOURCE = Path(__file__).resolve().parents[2] / "sw" / "nrx_regs.yaml"
BLOCK_HIST = 0xC00


@dataclass(frozen=True)
class RegField:
    name: str
    low: int
    width: int
    owner: object = None

    @property
    def mask(self):
        return ((1 << self.width) - 1) << self.low


@dataclass(frozen=True)
class Register:
    key: str      # block.NAME
    index: int
    addr: int
    access: str
    fields: tuple
    reset: int
    strobe: bool
    dp: bool

    @property
    def mask(self):
        return sum(f.mask for f in self.fields)


def _evaluate(expr, cfg, index):
    if isinstance(expr, list):
        return int(expr[index])
    if isinstance(expr, int):
        return expr
    value = eval(str(expr), {"__builtins__": {}}, {"cfg": cfg, "i": index})  # noqa: S307
    return int(value[index]) if isinstance(value, list) else int(value)


_MAPS = {}


def register_map(cfg):
    """Every register instance of the build by address."""
    if cfg.name in _MAPS:
        return _MAPS[cfg.name]
    source = yaml.safe_load(REGISTER_SOURCE.read_text())
    build = "lr" if cfg.build == BUILD_LR else "ll"
    entries = {}
    for block in source["blocks"]:
        if block.get("reserved") or block.get("build", build) != build:
            continue
        for reg in block.get("registers", []):
            if reg.get("build", build) != build:
                continue
            count = _evaluate(reg.get("count", 1), cfg, 0)
            for index in range(count):
                fields = []
                reset = 0
                for spec in reg["fields"]:
                    bits = [int(part) for part in str(spec["bits"]).split(":")]
                    high, low = bits[0], bits[-1]
                    width = high - low + 1
                    fields.append(RegField(spec["name"], low, width, spec.get("owner")))
                    value = _evaluate(spec.get("reset", 0), cfg, index)
                    reset |= (value & ((1 << width) - 1)) << low
                addr = block["base"] + reg["offset"] + index * reg.get("stride", 4)
                key = f"{block['name']}.{reg['name']}"
                entries[addr] = Register(key, index, addr, reg["access"], tuple(fields), reset,
                                         bool(reg.get("strobe")), bool(reg.get("dp")))
    _MAPS[cfg.name] = entries
    return entries


def merge_strobe(old, data, strb):
    mask = lane_mask(strb)
    return (old & ~mask) | (data & mask)


def lane_mask(strb):
    return sum(0xFF << (8 * byte) for byte in range(4) if strb >> byte & 1)


def strobed(field_, strb):
    return bool(field_.mask & lane_mask(strb))


# counter of each RC and snapshot register, by nrx_count_e
COUNTER_OF = {"lane.CLIP": CLIP, "lane.SWAP": SWAP, "lane.WRAP": WRAP, "lane.SLIP": SLIP,
              "lane.FLAG": FLAG, "mon.BIT_ERR": BIT_ERR, "mon.SYM_ERR": SYM_ERR,
              "mon.WORD_ERR": WORD_ERR, "mon.EYE": EYE}


def _counter_readers():
    readers = {}
    for prefix, counter in COUNTER_OF.items():
        readers[prefix + "_COUNT"] = lambda lane, i, c=counter: lane.mon.counters.count[c]
        readers[prefix + "_SNAP"] = lambda lane, i, c=counter: lane.mon.counters.snap[c]
    return readers


def _skew_word(lane, index):
    codes = [int(lane.adc.skew[j]) & 0x3F if j < lane.cfg.sub_adcs else 0
             for j in range(4 * index, 4 * index + 4)]
    return codes[0] | codes[1] << 8 | codes[2] << 16 | codes[3] << 24


def _agc_status(lane, index):
    agc = lane.agc
    return (agc.signal_detect | agc.settled(lane.fields.agc) << 1 | agc.clip_hold << 2
            | agc.clips << 16)


def _agc_codes(lane, index):
    vga, ctle = lane.agc.codes(lane.fields.agc)
    return vga | ctle << 8


def _bits(flags):
    return sum(int(flag) << index for index, flag in enumerate(flags))


def _seq_status(lane, index):
    seq = lane.seq
    enable = lane.fields.seq_enable
    cmd = seq.command(enable)
    data_mode = cmd.data_mode if cmd else lane.fields.data_mode
    agc_run = seq.agc_run(enable, lane.fields.seq_adapt_manual)
    freeze = seq.adapt_freeze(enable, lane.fields.seq_adapt_manual)
    hold = seq.update_hold(enable, lane.cdr.low_density)
    return (seq.state | seq.failed << 4 | seq.fail_cause << 8 | seq.fail_state << 12
            | data_mode << 16 | agc_run << 17 | hold << 18 | freeze << 20
            | lane.adc_freeze() << 24 | seq.preset_stat << 28)


READERS = {
    "lane.ID": None,
    "lane.CONFIG0": None,
    "lane.CONFIG1": None,
    "lane.IRQ_STATUS": lambda lane, i: lane.irq.status,
    "adc_if.SKEW": _skew_word,
    "adc_if.CORR": lambda lane, i: (int(lane.fields.offset[i]) & 0xFF) | int(lane.fields.gain[i]) << 16,
    "agc.CODES": _agc_codes,
    "agc.STATUS": _agc_status,
    "agc.AMPLITUDE": lambda lane, i: lane.agc.amplitude,
    "ffe.SHADOW": lambda lane, i: int(lane.fields.shadow[i]),
    "ffe.ACTIVE": lambda lane, i: int(lane.fields.active[i]),
    "adapt.STATUS": lambda lane, i: _bits(lane.adapt.running) | _bits(lane.adapt.settled) << 8,
    "adapt.TAP": lambda lane, i: lane.adapt.tap[i],
    "adapt.LEVEL": lambda lane, i: lane.adapt.level[i],
    "adapt.TARGET": lambda lane, i: lane.adapt.target,
    "levels.LEVEL": lambda lane, i: int(lane.fields.level[i]),
    "levels.TARGET": lambda lane, i: lane.fields.target,
    "levels.THRESHOLD": lambda lane, i: int(lane.table.threshold[i]),
    "levels.SPEC_THRESHOLD": lambda lane, i: int(lane.table.spec_threshold[i // 3][i % 3]),
    "levels.REFERENCE": lambda lane, i: int(lane.table.reference[i // 4][i % 4]),
    "cdr.STATUS": lambda lane, i: lane.cdr.status,
    "cdr.PHASE": lambda lane, i: lane.cdr.theta,
    "cdr.FREQ": lambda lane, i: lane.cdr.freq,
    "cdr.SEARCH_BEST": lambda lane, i: lane.cdr.search.best,
    "cdr.EFFECTIVE": lambda lane, i: lane.cdr_fields().cdr_ctrl & 0x7F
    | (lane.cdr_fields().cdr_density & 0xFF00) | (lane.cdr_fields().cdr_lock & 0xFFFF) << 16,
    "mon.STATUS": lambda lane, i: lane.mon.status,
    "mon.SATURATED": lambda lane, i: lane.mon.counters.saturated,
    "mon.SIGNAL_LO": lambda lane, i: lane.mon.snr.signal & 0xFFFFFFFF,
    "mon.SIGNAL_HI": lambda lane, i: lane.mon.snr.signal >> 32,
    "mon.ERROR_LO": lambda lane, i: lane.mon.snr.error & 0xFFFFFFFF,
    "mon.ERROR_HI": lambda lane, i: lane.mon.snr.error >> 32,
    "seq.STATUS": _seq_status,
    "cdr.EFFECTIVE_TRIM": lambda lane, i: lane.cdr_fields().cdr_density >> 16 & 0xF,
    "seq.STEP_TIMER": lambda lane, i: lane.seq.step_timer,
    "seq.ACQ_TIMER": lambda lane, i: lane.seq.acq_timer,
    "hist.BIN": lambda lane, i: lane.mon.hist.data,
}
READERS.update(_counter_readers())


def _write_irq_status(lane, reg, data, strb):
    bits = data & lane_mask(strb) & reg.mask
    return [lambda: lane.irq.request(bits)]


def _write_snapshot(lane, reg, data, strb):
    bits = data & lane_mask(strb)
    return [lambda: lane.access_request(capture=bits & 1, clear=bits >> 1 & 1)]


def _write_corr(lane, reg, data, strb):
    index = reg.index
    off, gain = int(to_signed(data, OFF_W)), (data >> 16) & 0x3FF
    actions = []
    if strobed(reg.fields[0], strb):
        actions.append(lambda: lane.strobe(lambda fl: fl.offset.__setitem__(index, off)))
    if strobed(reg.fields[1], strb):
        actions.append(lambda: lane.strobe(lambda fl: fl.gain.__setitem__(index, gain)))
    return actions


def _write_swap(lane, reg, data, strb):
    if data & lane_mask(strb) & 1:
        return [lambda: lane.strobe(1, kind="swap")]
    return []


def _write_shadow(lane, reg, data, strb):
    tap, coef = reg.index, int(to_signed(data, COEF_W))
    if strobed(reg.fields[0], strb):
        return [lambda: lane.strobe((tap, coef), kind="shadow")]
    return []


def _write_level(lane, reg, data, strb):
    index, lvl = reg.index, int(to_signed(data, LVL_W))
    if strobed(reg.fields[0], strb):
        return [lambda: lane.strobe(lambda fl: fl.level.__setitem__(index, lvl))]
    return []


def _write_target(lane, reg, data, strb):
    tgt = int(to_signed(data, A_W))
    if strobed(reg.fields[0], strb):
        return [lambda: lane.strobe(lambda fl: setattr(fl, "target", tgt))]
    return []


def _write_freq_load(lane, reg, data, strb):
    actions = [_store(lane, reg, data)]
    if strobed(reg.fields[0], strb):
        actions.append(lambda: lane.strobe(data, kind="freq"))
    return actions


def _write_mon_cmd(lane, reg, data, strb):
    bits = data & lane_mask(strb) & reg.mask
    if bits:
        return [lambda: lane.strobe(bits, kind="mon_cmd")]
    return []


def _write_restart(lane, reg, data, strb):
    if data & lane_mask(strb) & 1:
        return [lambda: lane.strobe(1, kind="restart")]
    return []


def _store(lane, reg, data):
    return lambda: lane.fields.words.__setitem__((reg.key, reg.index), data)


WRITERS = {
    "lane.IRQ_STATUS": _write_irq_status,
    "lane.SNAPSHOT": _write_snapshot,
    "adc_if.CORR": _write_corr,
    "ffe.SWAP": _write_swap,
    "ffe.SHADOW": _write_shadow,
    "levels.LEVEL": _write_level,
    "levels.TARGET": _write_target,
    "cdr.FREQ_LOAD": _write_freq_load,
    "mon.CMD": _write_mon_cmd,
    "seq.RESTART": _write_restart,
}


class Registers:
    """APB decode of the register map. read() gives (value, error)."""

    def __init__(self, lane):
        self.lane = lane
        self.map = register_map(lane.cfg)
        for reg in self.map.values():
            if reg.access in ("RO", "RC", "W1C"):
                assert reg.key in READERS, f"no reader for {reg.key}"
            if reg.access in ("W1C", "W1P") or reg.strobe:
                assert reg.key in WRITERS, f"no writer for {reg.key}"

    def reset_words(self):
        return {(reg.key, reg.index): reg.reset for reg in self.map.values()
                if reg.access == "RW" and reg.key not in READERS}

    def lookup(self, addr):
        return None if addr & 3 else self.map.get(addr & 0xFFF)

    def read(self, addr):
        reg = self.lookup(addr)
        if reg is None or (reg.dp and not self.lane.dp_rst_n):
            return 0, 1
        reader = READERS.get(reg.key, "store")
        if reader is None:
            value = reg.reset
        elif reader == "store":
            value = self.lane.fields.words[(reg.key, reg.index)] if reg.access == "RW" else 0
        else:
            value = reader(self.lane, reg.index)
        return int(value) & reg.mask, 0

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
        value, error = self.read(addr)
        reg = self.lookup(addr)
        if error or reg.access in ("RO", "RC"):
            return 1, []
        if any(f.owner and strobed(f, strb) and lane.owner_running(f.owner) for f in reg.fields):
            return 1, []
        writer = WRITERS.get(reg.key)
        if writer is not None:
            return 0, writer(lane, reg, merge_strobe(value, data, strb) & reg.mask
                             if reg.access == "RW" else data, strb)
        return 0, [_store(lane, reg, merge_strobe(value, data, strb) & reg.mask)]


# INTERRUPTS
# manual 0, freeze 0, fast 1, integral 0, search 0; sweep 0, trust 0
CDR_DRIVE_RESET = (0b00100, 0, 0)

IRQ_BITS = ("clip", "swap", "wrap", "slip", "saturated", "seq_fail", "seq_data", "relock",
            "prbs_lost", "prbs_lock", "snr_done", "signal_detect", "signal_lost")
IRQ = {name: 1 << bit for bit, name in enumerate(IRQ_BITS)}
IRQ_SATURATED = IRQ["saturated"]


class Irq:
    """lane.IRQ_STATUS: set by events, strobes and level changes, cleared by W1C."""

    def __init__(self):
        self.status = 0
        self.levels = (0, 0, 0)  # copies of prbs lock, snr done and signal detect
        self.clear = 0

    def request(self, bits):
        self.clear |= bits

    def edge(self, events, saturate_event, strobes, levels, dp_active):
        """events are the clip, swap, wrap and slip amounts presented before the edge,
        strobes the seq fail, seq data, relock and prbs lost strobes, levels the prbs
        lock, snr done and signal detect levels."""
        bits = 0
        for name, amount in zip(("clip", "swap", "wrap", "slip"), events):
            bits |= IRQ[name] if amount else 0
        bits |= IRQ_SATURATED if saturate_event else 0
        if dp_active:
            for name, strobe in zip(("seq_fail", "seq_data", "relock", "prbs_lost"), strobes):
                bits |= IRQ[name] if strobe else 0
            old = self.levels
            for name, before, now in zip(("prbs_lock", "snr_done", "signal_detect"), old, levels):
                bits |= IRQ[name] if now and not before else 0
            bits |= IRQ["signal_lost"] if old[2] and not levels[2] else 0
        self.levels = levels
        self.status = (self.status & ~self.clear) | bits
        self.clear = 0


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
        self.agc = Agc(cfg)
        self.seq = Seq(GROUPS, cfg.par, (PRESET_SCALES[(cfg.taps, cfg.pre_taps)], RECIPROCALS,
                                         RECIPROCAL_SHIFT,
                                         [int(preset_bank(cfg, p)[cfg.pre_taps]) for p in range(4)]))
        self.mon = Mon(cfg)
        self.irq = Irq()
        self.adapt = Adapt(cfg)
        self.port_reset()

    # RESETS
    def port_reset(self):
        cfg = self.cfg
        self.fields = Fields(cfg, self.registers.reset_words())
        self.sync = [0] * self.timing.reset_sync_stages
        self.ready = 0
        self.dp_rst_n = 0
        self.pending = []
        self.access = Access()
        self.snapshot = (self.fields.level.copy(), self.fields.target)
        self.table = level_tables(*self.snapshot)
        self.cdr = Cdr(cfg, self.timing)
        self.adc = AdcLoops(cfg)
        self.agc.port_reset()
        self.seq.port_reset()
        self.cdr_drive = CDR_DRIVE_RESET
        self.mon.port_reset()
        self.irq.__init__()
        self.adapt.port_reset()
        self.owns_before = [0, 0, 0, 0]  # adaptation ownership one edge older than adapt.owns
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
        self.mon.datapath_reset()

    def strobe(self, action, first=False, kind="field"):
        entry = (self.timing.strobe_delay, kind, action)
        if first:
            self.pending.insert(0, entry)
        else:
            self.pending.append(entry)

    def access_request(self, **kwargs):
        for name, value in kwargs.items():
            setattr(self.access, name, value)

    def bank_edge(self, due, bank, owns, owns_before, preset, preset_main=None):
        """Shadow-bank writes and the swap at this edge, from APB and the engine,
        and the sequencer's preset load, which sets both banks over them with
        the main cursor of the load."""
        f = self.fields
        cfg = self.cfg
        owned = owns[0] or owns[GROUP_GAIN]
        owned_before = owns_before[0] or owns_before[GROUP_GAIN]
        if not owned_before:
            for kind, action in due:
                if kind == "shadow":
                    f.shadow[action[0]] = action[1]
        if bank.write and owned and owned_before and bank.tap < cfg.taps:
            f.shadow[bank.tap] = bank.value
        if preset is not None:
            f.shadow = preset_bank(cfg, preset)
            f.shadow[cfg.pre_taps] = preset_main
            f.active = f.shadow.copy()
            self.mon.present("swap", 1)
        elif bank.swap or any(kind == "swap" for kind, _ in due):
            f.active = f.shadow.copy()
            self.mon.present("swap", 1)

    def levels_edge(self, levels, preset):
        """Level and target writes of the engine, after those of APB on the same
        edge, and the preset's grid levels and target over both."""
        f = self.fields
        for m_ in range(LEVELS):
            if levels.level_write >> m_ & 1:
                f.level[m_] = levels.level_value[m_]
        if preset is not None:
            f.level[:] = RESET_LEVELS
            f.target = preset_target(self.cfg, preset)
        elif levels.target_write:
            f.target = levels.target_value

    @property
    def rst_sync_n(self):
        return self.sync[-1]

    # OWNERSHIP
    def adc_freeze(self):
        """The sub-ADC loop freezes in use, after the sequencer."""
        f = self.fields
        return self.seq.adc_freeze(f.seq_enable, f.seq_adc_manual, f.adc_ctrl & 7)

    def owner_running(self, owner):
        freeze = self.adc_freeze()
        if owner == "offset":
            return bool(self.dp_rst_n and not freeze & 1)
        if owner == "gain":
            return bool(self.dp_rst_n and not freeze & 2)
        if owner == "ffe":
            return bool(self.adapt.owns[0] or self.adapt.owns[GROUP_GAIN])
        group = {"target": 1, "levels": 2}[owner]
        return bool(self.adapt.owns[group])

    # SEQUENCER COMMANDS
    def cdr_drive_next(self, f):
        """The sequencer's drive register as it loads at an edge, from the fields
        sampled there and the sequencer's modes loaded there."""
        if f.seq_enable:
            cmd = self.seq.command(1)
            modes = (cmd.cdr_freeze << 1 | cmd.cdr_fast << 2 | cmd.cdr_integral << 3
                     | cmd.cdr_search << 4)
            return modes, cmd.cdr_sweep, cmd.cdr_trust
        return f.cdr_ctrl & 0x1F, f.cdr_ctrl >> 5 & 1, f.cdr_ctrl >> 6 & 1

    def cdr_fields(self):
        """The clock-recovery words in use: the drive register's mode fields
        and the register fields of the current cycle."""
        f = self.fields
        modes, sweep, trust = self.cdr_drive
        return CdrFields((f.cdr_ctrl & ~0x7F) | modes | sweep << 5 | trust << 6, f.cdr_density,
                         f.cdr_search, f.cdr_lock,
                         f.cdr_phase_lock)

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
        vga, ctle = self.agc.codes(f.agc)
        return Outputs(interp_code=self.cdr.code, vga_code=vga, ctle_code=ctle,
                       skew_code=skew, pcs_valid=int(self.pcs.valid), pcs_data=data, pcs_flag=flag,
                       pcs_slip=slip, pcs_slip_repeat=repeat, pready=ready, prdata=prdata,
                       pslverr=pslverr, irq=int(self.irq.status & f.irq_enable != 0))

    # CLOCK EDGE
    def step(self, inputs):
        self.cycle += 1
        if not inputs.rst_n:
            self.port_reset()
            return self.outputs()
        cfg = self.cfg
        f = self.fields
        dp_active = self.dp_rst_n == 1
        port_active = self.sync[-1] == 1
        apb = inputs.apb
        completes = bool(self.ready and apb.psel and apb.penable)

        # strobes registered at earlier edges
        due = [(kind, action) for left, kind, action in self.pending if left <= 1]
        self.pending = [(left - 1, kind, action) for left, kind, action in self.pending if left > 1]
        loads = [action for kind, action in due if kind == "freq"]
        self.freq_load = loads[-1] if loads else None
        restart = any(kind == "restart" for kind, _ in due)
        mon_cmd = 0
        for kind, action in due:
            mon_cmd |= action if kind == "mon_cmd" else 0

        # a write is judged on the state before the edge, and applied after the units
        write = self.registers.decode_write(apb.paddr, apb.pwdata, apb.pstrb)[1] \
            if completes and apb.pwrite else []

        # register-side accesses to the monitor
        access = self.access = Access()
        reg = self.registers.lookup(apb.paddr)
        if completes and not apb.pwrite and reg is not None and reg.access == "RC":
            access.read_clear = COUNTER_OF[reg.key.rsplit("_", 1)[0]]
        if apb.psel and (not apb.penable or not self.ready) and not apb.pwrite \
                and reg is not None and reg.key == "hist.BIN":
            access.hist_read = 64 * (f.word("mon.HIST_WINDOW") & 3) + reg.index

        # sequencer commands and unit inputs held before the edge
        enable = f.seq_enable
        cmd = self.seq.command(enable)
        self.data_mode = cmd.data_mode if cmd else f.data_mode
        hold = self.seq.update_hold(enable, self.cdr.low_density)
        preset = self.seq.preset_load(enable)
        preset_main = self.seq.preset_main(enable)
        agc_ctrl = f.agc
        mon_ctrl = f.mon
        if enable or self.seq.state:
            seq_inputs = SeqInputs(
                enable=enable, restart=int(restart), signal_detect=self.agc.signal_detect,
                agc_settled=self.agc.settled(agc_ctrl), search_locked=int(self.cdr.search.locked),
                phase_locked=int(self.cdr.phase_lock.locked),
                adapt_settled=_bits(self.adapt.settled),
                software_freeze=f.adapt_ctrl & (1 << GROUPS) - 1,
                timeout=f.seq_timeouts, acq_limit=f.word("seq.ACQ_LIMIT"),
                preset_force=f.seq_preset_force, preset=f.seq_preset,
                word_failures=self.cdr.fail_count, low_density=self.cdr.low_density,
                amplitude=self.agc.amplitude)
        else:
            seq_inputs = SeqInputs(signal_detect=self.agc.signal_detect, low_density=self.cdr.low_density,
                                   amplitude=self.agc.amplitude)
        mon_inputs = (self.y_line[1], self.table, self.dec_line[0], self.pcs, self.cdr.slip[0])
        self.irq_sources = (
            tuple(self.mon.presented[c] for c in (CLIP, SWAP, WRAP, SLIP)),
            self.mon.counters.saturate_event,
            (self.seq.fail_event, self.seq.data_event, self.seq.relock, self.mon.prbs.lost),
            (self.mon.prbs.locked, self.mon.snr.done, self.agc.signal_detect))

        # adaptation engine, on the values held before the edge
        bank, adapt_levels = self.adapt.bank, self.adapt.levels
        owns, owns_before = list(self.adapt.owns), self.owns_before
        self.owns_before = owns
        if port_active:
            adapt_ctrl = AdaptCtrl.of(f.adapt_ctrl, f.adapt_interval, f.word("adapt.START"),
                                      0, f.word("adapt.TARGET_LIMITS"), bool(cmd and cmd.data_mode))
            freeze = self.seq.adapt_freeze(enable, f.seq_adapt_manual)
            bank = self.adapt.bank_request(adapt_ctrl, freeze, self.dp_rst_n)
            self.adapt.edge(self.x_line[0], self.y_line[1], self.dec_line[0], self.table,
                            self.cdr.low_density, f.active, adapt_ctrl, freeze, self.dp_rst_n,
                            self.seq.preset_stat)
        else:
            self.adapt.port_reset()

        # datapath and metric registers
        y5 = self.y_line[1] if dp_active else INVALID
        if dp_active:
            self._datapath_edge(inputs, f, self.timing, cfg, hold)
        else:
            self.cdr.hold(CdrCtrl.of(self.cdr_fields()))
        if cfg.has_mlse:
            y_bm = y5.data if y5.valid else np.zeros(cfg.par, dtype=np.int64)
            self.mlse.add(y_bm, self.table.reference)
            self.bm_valid = [y5.valid] + self.bm_valid[:-1]

        # gain loop and sequencer
        if port_active:
            word = inputs.adc_data if inputs.adc_valid else None
            self.agc.edge(dp_active, word, agc_ctrl, self.seq.agc_run(enable, f.seq_adapt_manual), hold,
                          self.seq.agc_hold(enable, f.data_mode), self.data_mode)
            self.seq.edge(dp_active, seq_inputs)
            self.cdr_drive = self.cdr_drive_next(f)
        else:
            self.agc.port_reset()
            self.seq.port_reset()
            self.cdr_drive = CDR_DRIVE_RESET

        # level table pipeline
        self.table = level_tables(*self.snapshot)
        self.snapshot = (f.level.copy(), f.target)

        for kind, action in due:
            if kind == "field":
                action(f)
        self.bank_edge(due, bank, owns, owns_before, preset, preset_main)
        self.levels_edge(adapt_levels, preset)

        # register write of this edge, after the datapath reset register has
        # sampled the field (the reset is registered once more)
        dp_reset_field = f.dp_reset
        for action in write:
            action()

        # The datapath reset clears the clip, slip and flag registers as soon as it
        # asserts after this edge, so their events of this edge are never counted.
        # The wrap register clears only at the next edge, so its event still counts.
        if not (self.sync[-1] and not dp_reset_field):
            for counter in (CLIP, SLIP, FLAG):
                self.mon.next[counter] = 0

        # monitor and interrupts, with the accesses of this edge
        self.irq.edge(*self.irq_sources, dp_active)
        if port_active:
            self.mon.edge(dp_active, mon_ctrl, *mon_inputs, self.access,
                          mon_cmd & 1, mon_cmd >> 1 & 1)
        else:
            self.mon.port_reset()

        # reset synchronizer and datapath reset register
        sync_out = self.sync[-1]
        self.ready = sync_out
        self.sync = [1] + self.sync[:-1]
        new_dp = int(sync_out and not dp_reset_field)
        if not dp_active or not new_dp:
            self.datapath_reset()
        self.dp_rst_n = new_dp
        return self.outputs(apb)

    def _datapath_edge(self, inputs, f, t, cfg, hold):
        par = cfg.par
        zeros = np.zeros(par, dtype=np.int64)

        # edge 2: correction and clip count
        src = self.adc_word
        if src.valid:
            x_new = Word(True, correct(src.data, *self.adc.corrections, cfg.sub_adcs))
            clipped = (src.data == -128) | (src.data == 127)
            self.mon.present("clip", np.count_nonzero(clipped))
        else:
            x_new = INVALID

        # edges 3 to 5: calibration loops, after the correction of this edge
        self.adc.edge(self.x_line[0], self.x_line[1], f, self.adc_freeze(), hold=hold)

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
        self.cdr.edge(self.y_line[1], self.dec_line[0], self.table.reference,
                      CdrCtrl.of(self.cdr_fields()), self.freq_load)
        if self.cdr.wrap[0]:
            self.mon.present("wrap", 1)

        # edge N+1: demap and PCS output register
        final = self.mlse_line[-1] if cfg.has_mlse else self.dec_line[0]
        if final.valid:
            dec, flg = final.data
            data, flag = demap(dec, flg, f.precode_en, self.precode_symbol, self.precode_flag)
            self.precode_symbol = int(dec[-1])
            self.precode_flag = bool(flg[-1])
            self.pcs = Word(bool(self.data_mode), (data, flag))
        else:
            self.pcs = Word(False, self.pcs.data)
        if self.pcs.valid:
            self.mon.present("slip", self.cdr.slip[0])
            self.mon.present("flag", np.count_nonzero(self.pcs.data[1]))

        # edge 1: ADC input register, then shift
        self.adc_word = Word(bool(inputs.adc_valid), np.asarray(inputs.adc_data, dtype=np.int64).copy())
        self.x_line = [x_new] + self.x_line[:-1]
        self.y_line = [y_new] + self.y_line[:-1]
        self.spec_line = [spec_new]
        self.dec_line = [dec_new]
        if cfg.has_mlse:
            self.mlse_line = [mlse_new] + self.mlse_line[:-1]
