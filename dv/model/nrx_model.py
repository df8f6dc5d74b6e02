from dataclasses import dataclass, field

import numpy as np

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
SKEW_W = 6
OFF_W = 8
GAIN_W = 10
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


# FIXED-POINT HELPERS
def sat(value, width):
    low = -(1 << (width - 1))
    return np.clip(value, low, -low - 1)


def round_shift(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def to_signed(value, width):
    value = np.asarray(value, dtype=np.int64) & ((1 << width) - 1)
    return np.where(value >= 1 << (width - 1), value - (1 << width), value)


# CORRECTION
def correct(samples, offset, gain, sub_adcs):
    samples = np.asarray(samples, dtype=np.int64)
    index = np.arange(samples.size) % sub_adcs
    off = np.asarray(offset, dtype=np.int64)[index]
    gn = np.asarray(gain, dtype=np.int64)[index]
    return sat(round_shift((4 * samples - off) * gn, 11), X_W)


# FFE
def ffe(x_prev, x_cur, x_next, coef, pre_taps):
    coef = np.asarray(coef, dtype=np.int64)
    taps = coef.size
    post = taps - pre_taps - 1
    par = x_cur.size
    parts = [x_prev[par - post:] if post else x_prev[:0], x_cur, x_next[:pre_taps]]
    stream = np.concatenate(parts).astype(np.int64)
    acc = np.zeros(par, dtype=np.int64)
    base = post + pre_taps
    for tap in range(taps):
        start = base - tap
        acc += coef[tap] * stream[start:start + par]
    return sat(round_shift(acc, COEF_FRAC), Y_W)


# LEVEL TABLES
@dataclass
class LevelTable:
    level: np.ndarray
    target: int
    threshold: np.ndarray
    spec_threshold: np.ndarray  # [h, m]
    reference: np.ndarray       # [i, j] = L(j) + a.L(i)


def level_tables(levels, target):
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


def dfe_resolve(maps, flags, last):
    # Hillis-Steele composition of the 4-to-4 maps, as the prefix tree does
    composed = maps.copy()
    span = 1
    while span < composed.shape[0]:
        head = composed[:span]
        tail = np.take_along_axis(composed[span:], composed[:-span], axis=1)
        composed = np.concatenate([head, tail])
        span *= 2
    decisions = composed[:, last]
    previous = np.concatenate([[last], decisions[:-1]])
    flag = flags[np.arange(flags.shape[0]), previous]
    return decisions, flag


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
    total = left[..., :, :, None] + right[..., None, :, :]
    arg = total.argmin(axis=-2)
    return total.min(axis=-2), arg


@dataclass
class SegmentTrees:
    metric: np.ndarray  # [k, i, j] branch metrics of the word
    root: np.ndarray    # [segment, i, j]
    args: list          # per tree level, [segment, node, i, j]


def segment_trees(metric, sub_block):
    segments = metric.shape[0] // sub_block
    nodes = metric.reshape(segments, sub_block, LEVELS, LEVELS)
    args = []
    while nodes.shape[1] > 1:
        nodes, arg = min_plus(nodes[:, 0::2], nodes[:, 1::2])
        args.append(arg)
    return SegmentTrees(metric, nodes[:, 0], args)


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

    # tree descent
    states = np.zeros((segments, sub_block + 1), dtype=np.int64)
    states[:, 0] = p
    states[:, sub_block] = q
    rows = np.arange(segments)
    for level in range(len(cur.args) - 1, -1, -1):
        span = 2 << level
        starts = np.arange(0, sub_block, span)
        arg = cur.args[level]
        for node, start in enumerate(starts):
            states[:, start + span // 2] = arg[rows, node, states[:, start], states[:, start + span]]
    decisions = states[:, 1:]

    # forward and backward metrics
    metric = cur.metric.reshape(segments, sub_block, LEVELS, LEVELS)
    forward = np.zeros((segments, sub_block, LEVELS), dtype=np.int64)
    backward = np.zeros((segments, sub_block, LEVELS), dtype=np.int64)
    state = alpha
    for k in range(sub_block):
        state = (state[:, :, None] + metric[:, k]).min(axis=1)
        forward[:, k] = state
    state = beta
    for k in range(sub_block - 1, -1, -1):
        backward[:, k] = state
        state = (metric[:, k] + state[:, None, :]).min(axis=2)
    window = forward + backward
    best = window.min(axis=2)
    chosen = np.take_along_axis(window, decisions[:, :, None], axis=2)[:, :, 0]
    assert np.array_equal(chosen, best), "descended path is not optimal"
    others = np.where(np.arange(LEVELS)[None, None, :] == decisions[:, :, None],
                      np.iinfo(np.int64).max, window)
    margin = others.min(axis=2) - best
    assert best.max() < 1 << METRIC_W
    return decisions.reshape(-1), margin.reshape(-1)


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
    agc_ctrl: int = 0x00000001
    cdr_ctrl: int = 0xE6A4000C
    cdr_density: int = 0x08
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

    @property
    def adc_loops_frozen(self):
        return (self.adc_ctrl & 0x7) == 0x7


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


class NotModelled(Exception):
    pass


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
            if offset in (0x014,) or 0x020 <= offset <= 0x030 or 0x040 <= offset <= 0x050:
                return None, 0  # event status and counters
            return 0, 1
        if block == BLOCK_ADC_IF:
            if offset == 0x000:
                return f.adc_ctrl, 0
            if 0x040 <= offset < 0x060:
                return (0 if f.adc_loops_frozen and not lane.adc_loops_ran else None), 0
            if 0x080 <= offset < 0x100:
                index = (offset - 0x080) >> 2
                if index >= cfg.sub_adcs:
                    return 0, 1
                if lane.adc_loops_ran:
                    return None, 0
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
            if offset == 0x000:
                return f.cdr_ctrl, 0
            if offset == 0x004:
                return f.cdr_density, 0
            if offset == 0x008:
                return 0, 0
            if offset in (0x00C, 0x018):
                if not lane.dp_rst_n:
                    return 0, 1
                return (f.cdr_freq_load, 0) if offset == 0x00C else (None, 0)
            if offset in (0x010, 0x014):
                return None, 0  # clock recovery state
            return 0, 1
        if block == BLOCK_DEMAP:
            return (f.precode_en | f.data_mode << 1, 0) if offset == 0 else (0, 1)
        return 0, 1

    def write(self, addr, data, strb):
        """Apply a write completing at this edge; returns the error bit."""
        lane = self.lane
        f = lane.fields
        cfg = lane.cfg
        value, error = self.read(addr)
        if error:
            return 1
        block, offset = addr & 0xF00, addr & 0xFF
        data = merge_strobe(value or 0, data, strb)

        if block == BLOCK_LANE:
            if offset == 0x010:
                f.dp_reset = data & 1
            elif offset == 0x018:
                f.irq_enable = data & 0x1F
            elif offset in (0x014, 0x01C):
                lane.unmodelled("event status and counters")
            else:
                return 1
            return 0
        if block == BLOCK_ADC_IF:
            if offset == 0x000:
                f.adc_ctrl = data & 0x000FFF07
                if not f.adc_loops_frozen:
                    lane.adc_loops_ran = True
                return 0
            if 0x080 <= offset < 0x100:
                index = (offset - 0x080) >> 2
                off, gain = int(to_signed(data, OFF_W)), (data >> 16) & 0x3FF
                if strb & 0x1:
                    lane.strobe(lambda fl: fl.offset.__setitem__(index, off))
                if strb & 0xC:
                    lane.strobe(lambda fl: fl.gain.__setitem__(index, gain))
                return 0
            return 1
        if block == BLOCK_AGC:
            f.agc_ctrl = data & 0x000F3F01
            return 0
        if block == BLOCK_FFE:
            if offset == 0x000:
                if data & 1:
                    lane.strobe(lambda fl: setattr(fl, "active", fl.shadow.copy()))
                return 0
            if 0x020 <= offset < 0x020 + 4 * cfg.taps:
                tap, coef = (offset - 0x020) >> 2, int(to_signed(data, COEF_W))
                if strb & 0x3:
                    lane.strobe(lambda fl: fl.shadow.__setitem__(tap, coef), first=True)
                return 0
            return 1
        if block == BLOCK_LEVELS:
            if offset < 0x010 and strb & 0x1:
                index, lvl = offset >> 2, int(to_signed(data, LVL_W))
                lane.strobe(lambda fl: fl.level.__setitem__(index, lvl))
            if offset == 0x010 and strb & 0x1:
                tgt = int(to_signed(data, A_W))
                lane.strobe(lambda fl: setattr(fl, "target", tgt))
            if offset <= 0x010:
                return 0
            return 1
        if block == BLOCK_MLSE:
            f.mlse_margin = data & 0x3FF
            return 0
        if block == BLOCK_DFE:
            f.dfe_margin = data & 0x3FF
            return 0
        if block == BLOCK_CDR:
            if offset == 0x000:
                f.cdr_ctrl = data
            elif offset == 0x004:
                f.cdr_density = data & 0xFF
            elif offset == 0x008:
                lane.unmodelled("clock recovery")
            elif offset == 0x00C:
                f.cdr_freq_load = data & 0xFFFFFF
                lane.unmodelled("clock recovery")
            else:
                return 1
            return 0
        if block == BLOCK_DEMAP:
            f.precode_en, f.data_mode = data & 1, data >> 1 & 1
            return 0
        return 1


# WORD PIPELINE
@dataclass
class Word:
    valid: bool
    data: object = None


INVALID = Word(False)


class Lane:
    """Cycle model of nrx_top: one call of step() is one rising clock edge.

    Outputs that the model cannot predict yet are None. The clock recovery is
    not modelled, so interp_code, the slip bits and everything derived from
    wraps are None; the offset, gain and skew loops are modelled only while
    frozen.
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
        self.adc_loops_ran = False
        self.unmodelled_reason = None
        self.snapshot = (self.fields.level.copy(), self.fields.target)
        self.table = level_tables(*self.snapshot)
        zero = self._zero_metrics(self.table)
        self.bm_line = [Word(False, zero)] * 3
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

    def unmodelled(self, reason):
        self.unmodelled_reason = self.unmodelled_reason or reason

    def strobe(self, action, first=False):
        entry = (self.timing.strobe_delay, action)
        if first:
            self.pending.insert(0, entry)
        else:
            self.pending.append(entry)

    def _zero_metrics(self, table):
        if not self.cfg.has_mlse:
            return None
        zeros = np.zeros(self.cfg.par, dtype=np.int64)
        return segment_trees(branch_metrics(zeros, table.reference), self.cfg.sub_block)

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
            value, pslverr = self.registers.read(apb.paddr)
            prdata = value if not apb.pwrite and not pslverr else 0
        skew = np.zeros(self.cfg.sub_adcs, dtype=np.int64)
        unknown = self.unmodelled_reason is not None
        return Outputs(interp_code=None, vga_code=f.vga_code, ctle_code=f.ctle_code,
                       skew_code=None if self.adc_loops_ran else skew,
                       pcs_valid=None if unknown else int(self.pcs.valid),
                       pcs_data=data, pcs_flag=flag, pcs_slip=None, pcs_slip_repeat=None,
                       pready=ready, prdata=prdata, pslverr=pslverr,
                       irq=0 if f.irq_enable == 0 else None)

    # CLOCK EDGE
    def step(self, inputs):
        self.cycle += 1
        if not inputs.rst_n:
            self.port_reset()
            return self.outputs()
        if self.adc_loops_ran:
            self.unmodelled("sub-ADC calibration loops")

        cfg = self.cfg
        f = self.fields
        dp_active = self.dp_rst_n == 1
        apb = inputs.apb
        completes = bool(self.ready and apb.psel and apb.penable)

        # strobes registered at earlier edges
        due = [action for left, action in self.pending if left <= 1]
        self.pending = [(left - 1, action) for left, action in self.pending if left > 1]

        # datapath and metric registers
        y5 = self.y_line[1] if dp_active else INVALID
        if dp_active:
            self._datapath_edge(inputs, f, self.timing, cfg)
        if cfg.has_mlse:
            y_bm = y5.data if y5.valid else np.zeros(cfg.par, dtype=np.int64)
            bm_new = Word(y5.valid, segment_trees(branch_metrics(y_bm, self.table.reference),
                                                  cfg.sub_block))
            self.bm_line = [bm_new] + self.bm_line[:-1]

        # level table pipeline
        self.table = level_tables(*self.snapshot)
        self.snapshot = (f.level.copy(), f.target)

        for action in due:
            action(f)

        # register write of this edge
        if completes and apb.pwrite:
            self.registers.write(apb.paddr, apb.pwdata, apb.pstrb)

        # reset synchronizer and datapath reset register
        sync_out = self.sync[-1]
        self.ready = sync_out
        self.sync = [1] + self.sync[:-1]
        new_dp = int(sync_out and not f.dp_reset)
        if not dp_active or not new_dp:
            self.datapath_reset()
        self.dp_rst_n = new_dp
        return self.outputs(apb)

    def _datapath_edge(self, inputs, f, t, cfg):
        par = cfg.par
        zeros = np.zeros(par, dtype=np.int64)

        # edge 2: correction
        src = self.adc_word
        x_new = Word(True, correct(src.data, f.offset, f.gain, cfg.sub_adcs)) if src.valid else INVALID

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
            spec_new = Word(True, dfe_speculate(y5.data, self.table.spec_threshold, f.dfe_margin))
        else:
            spec_new = INVALID

        # edge 7: DFE resolution
        spec = self.spec_line[0]
        if spec.valid:
            maps, flags = spec.data
            decisions, dflag = dfe_resolve(maps, flags, self.dfe_last)
            dec_new = Word(True, (decisions, dflag))
            self.dfe_last = int(decisions[-1])
        else:
            dec_new = INVALID

        # edge 8: MLSE window of the word whose successor reached edge 6
        if cfg.has_mlse:
            nb, cb, pb = self.bm_line
            if cb.valid:
                dec, margin = mlse_word(pb.data, cb.data, nb.data, cfg.sub_block, t.mlse_pair_order)
                mlse_new = Word(True, (dec, np.minimum(margin, (1 << MARGIN_W) - 1)))
            else:
                mlse_new = INVALID

            # edge 15: flags
            index = t.mlse_margin_edge - 9
            word = self.mlse_line[index]
            if word.valid:
                dec, margin = word.data
                self.mlse_line[index] = Word(True, (dec, margin < f.mlse_margin))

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

        # edge 1: ADC input register, then shift
        self.adc_word = Word(bool(inputs.adc_valid), np.asarray(inputs.adc_data, dtype=np.int64).copy())
        self.x_line = [x_new] + self.x_line[:-1]
        self.y_line = [y_new] + self.y_line[:-1]
        self.spec_line = [spec_new]
        self.dec_line = [dec_new]
        if cfg.has_mlse:
            self.mlse_line = [mlse_new] + self.mlse_line[:-1]
