import json
import math
import os
import pickle
import sys
from dataclasses import dataclass, field, replace
from functools import lru_cache
from pathlib import Path

import numpy as np
from scipy import signal

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "tests"))

import channel  # noqa: E402
import float_model
from adc_model import adc_sums
from agc_model import VGA_MAX, Agc, AgcCtrl
from cdr_model import CDR_FREQ_MAX, Search
from pipeline import INVALID, Word

# LANE SHAPE
PAR = 128
SUB_ADCS = 32
TAPS = 24
PRE_TAPS = 3
MAIN = PRE_TAPS
FIRST_PRE = PRE_TAPS - 1
FIRST_POST = PRE_TAPS + 1
POINTS = channel.POINTS_PER_UI
CODES_PER_WORD_PPM = PAR * POINTS * 1e-6  # frequency in code steps a word for 1 ppm
LOOP_WORDS = 13                           # a word's correction first moves the sampling of word n + 13
MAX_STEP = 4
TAP_MIN, TAP_MAX = -512, 511

# SCALE
FFE_SHIFT = 8                  # y = c . x / 2^8, so a main cursor of 256 is unity gain
COEF_UNIT = 1 << FFE_SHIFT
SPACING = 24.0                 # design level spacing in y LSB
GRID = np.array([-1.5, -0.5, 0.5, 1.5]) * SPACING
LOCK_ERROR = SPACING / 4

# GAIN LOOP
AGC_TARGET = 28                # mean raw magnitude the gain loop settles at
AGC_CLIP_LIMIT = 16
AGC_WINDOW = 6
AGC_ALARM = 4 * AGC_CLIP_LIMIT  # clipped samples in a window that let the VGA step down after the gain step
AGC_SETTLED_WINDOWS = 4

# PRESET SCALE
RECIPROCAL_SHIFT = 16
RECIPROCAL_INDEX_W = 8         # mean magnitude in half LSB, held at 255
RECIPROCAL_FLOOR = 16          # half LSB, the reciprocal is 0 below it
RECIPROCAL_W = 13
SCALE_W = 16
SCALE_BAND_SHIFT = 3           # a scaled main cursor within main >> 3 of the table's keeps it

# FREQUENCY, PHASE AND LOOP FILTER
SEARCH_STEP = 26844            # 50 ppm in 2^-16 code steps a word
SEARCH_DWELL = 384
SEARCH_LIMIT = 1536
PRESET_ROTATION = 3            # code steps a word while the presets are compared
PRESET_WORDS = 64
PRESET_SKIP = 4
DETECTOR_GAIN = 2.61e-5        # code steps a word per unit detector sum, proportional path
LEAD = 4                       # direct term against the proportional term
INTEGRAL_SHIFT = 5             # integral gain is the proportional gain / 2^5
TERM_LIMIT = 0.5               # proportional and direct terms, code steps a word
PHASE_WINDOW = 256
PHASE_THRESHOLD = 4.0          # net proportional movement in a window, code steps
TRUST_FAILURES = PAR // 16     # the integral path skips a word with more slicer failures
FALSE_NULL_FAILURES = PAR // 8  # mean failures a word in a locked window that kick half a UI
ESCAPE_WORDS = 8               # the escape steps the code by +4 a word for these words
KICK_WORDS = 32                # the RTL's tracking kick, one step plus the frequency a word

# ADAPTATION
TAP_STEP = 1 / 16
TAP_STEP_GEAR = 1 / 4
DATA_TAP_STEP = 1 / 64
GEAR_WORDS = 2048
MAIN_STEP = 1 / 32
TIE_STEP = 1 / 8
LEVEL_STEP = 1 / 32
TARGET_STEP = 1 / 2048
TARGET_MAX = 0.875
SETTLE_WINDOW = 1024
SETTLE_FAILURES = PAR // 64    # mean slicer failures a word
SETTLE_SHARE = (0.15, 0.35)    # share of decisions on every level
SETTLE_SPACING = SPACING / 8   # mean learned spacing within this of the design
SETTLE_MAIN = 2.0              # main cursor movement over the window, LSB
DETECT_LEVEL = 16              # LSB of mean raw magnitude a word
LOSS_LEVEL = 8
DETECT_WORDS = 256
DETECT_TIMEOUT = 16384
AGC_TIMEOUT = 8192
FREQ_TIMEOUT = 52 * SEARCH_DWELL  # two surveys and their approaches, ended at a dwell's end
PHASE_TIMEOUT = 4096
ADAPT_TIMEOUT = 24576
DATA_BOUND = 40000             # words from the enable to data mode
MLSE_WORDS = 256
PHASE_STEP_DELAY = 1024
MLSE_BLOCK = 16

# SUB-ADC LOOPS
OFFSET_STEP = 1 / 256          # LSB a word
GAIN_STEP = 1 / 8192           # relative gain a word
SKEW_STEP = 1 / 64             # skew code steps a word
SKEW_LSB = 1 / 256             # UI a skew code step

STATES = ("DETECT", "GAIN", "PRESET", "FREQ", "PHASE", "ADAPT", "DATA", "FAIL")
DETECT, GAIN, PRESET, FREQ, PHASE, ADAPT, DATA, FAIL = range(len(STATES))


# CHANNELS
ROOT = Path(__file__).resolve().parents[2]
CASES = {
    "flat": "seq_enable_only_flat",
    "flat_bw45": "seq_acquire_flat_bw45",
    "loss12": "seq_enable_only_loss12",
    "loss22": "seq_enable_only_loss22",
    "loss30": "seq_enable_only_loss30",
}


@dataclass(frozen=True)
class Line:
    name: str
    loss_db: float
    bw_ghz: object
    amplitude: float
    snr_db: float
    vga_code: int   # code at which the testbench line is made to settle


@lru_cache(maxsize=None)
def case_line(name):
    """The line of a testbench case, with the amplitude that cdr_prep gives it."""
    import cdr_prep
    case = json.loads((ROOT / "dv" / "tests" / "cases" / (CASES[name] + ".json")).read_text())
    params = cdr_prep.channel_params(case["channel"], PAR, 1000)
    amplitude, code = params["amplitude_lsb"], 0
    agc = case.get("agc")
    if agc:
        amplitude, _ = cdr_prep.gain_loop_amplitude(params, agc["code"], agc["clips"],
                                                    agc.get("window", AGC_WINDOW), PAR)
        code = agc["code"]
    return Line(name, params["loss_db"], params["bw_ghz"], amplitude, params["snr_db"], code)


# Flat lines of a lower amplitude, by their unit symbol in LSB at VGA code 0
SCALED = {
    "flat_bw45_19lsb": ("flat_bw45", 19.0),
    "flat_bw45_12lsb": ("flat_bw45", 12.0),
}


class _Lines(dict):
    def __missing__(self, name):
        if name in SCALED:
            base, amplitude = SCALED[name]
            return replace(case_line(base), name=name, amplitude=amplitude)
        return case_line(name)


LINES = _Lines()


def line_pulse(line):
    params = {"loss_db": line.loss_db, "bw_ghz": line.bw_ghz, "skin_fraction": 0.4,
              "bw_order": 2, "reflections": []}
    return channel.pulse_response(params)


def vga_gain(code):
    return 10.0 ** (0.25 * code / 20.0)


def symbol_response(pulse, cursor, phase_points=0):
    """Pulse at whole-UI offsets through the pulse, from the first to the last."""
    first = (cursor + phase_points) % POINTS
    return pulse[first::POINTS], (cursor + phase_points - first) // POINTS


def line_amplitude(line, pulse, cursor):
    return line.amplitude


class Sampler:
    """Line waveform at any receiver instant, from the oversampled pulse.

    Offsets up to HEAD UI after the cursor are interpolated between the 64
    points of a UI. The tail beyond them is smooth, so it is interpolated
    between whole UI from two symbol-rate convolutions.
    """

    HEAD = 24

    def __init__(self, pulse, cursor, amplitude, symbols, tail=1e-5):
        keep = np.flatnonzero(np.abs(pulse) > tail * np.abs(pulse).max())
        low = -((cursor - keep[0]) // POINTS) - 1
        high = (keep[-1] - cursor) // POINTS + 1
        self.offsets = np.arange(low, min(high, self.HEAD) + 1)
        index = cursor + self.offsets[:, None] * POINTS + np.arange(POINTS + 1)[None, :]
        inside = (index >= 0) & (index < pulse.size)
        self.table = np.where(inside, pulse[np.clip(index, 0, pulse.size - 1)], 0.0)
        self.levels = amplitude * (2.0 * symbols - 3.0)
        self.lead = int(high) + 2
        self.tail = None
        if high > self.HEAD:
            far = cursor + np.arange(self.HEAD + 1, high + 2) * POINTS
            values = np.where(far < pulse.size, pulse[np.clip(far, 0, pulse.size - 1)], 0.0)
            first = np.concatenate([np.zeros(self.HEAD + 1), values[:-1]])
            slope = np.concatenate([np.zeros(self.HEAD + 1), np.diff(values)])
            self.tail = (signal.fftconvolve(self.levels, first)[:self.levels.size],
                         signal.fftconvolve(self.levels, slope)[:self.levels.size])

    def at(self, u):
        """Noiseless waveform at line instants u (UI), the symbol j centred at u = j."""
        whole = np.floor(u)
        point = (u - whole) * POINTS
        index = point.astype(np.int64)
        frac = point - index
        weights = self.table[:, index] * (1.0 - frac) + self.table[:, index + 1] * frac
        symbol = whole.astype(np.int64)
        value = np.einsum("ij,ij->j", weights, self.levels[symbol[None, :] - self.offsets[:, None]])
        if self.tail is not None:
            value += self.tail[0][symbol] + (point / POINTS) * self.tail[1][symbol]
        return value


@lru_cache(maxsize=None)
def mean_magnitude(line, samples=200000):
    """Mean ADC magnitude of the line at VGA code 0, noise included."""
    pulse, cursor = line_pulse(line)
    rng = np.random.default_rng(17)
    symbols = rng.integers(0, 4, samples + 4096)
    sampler = Sampler(pulse, cursor, line.amplitude, symbols)
    u = sampler.lead + 64 + np.arange(samples) + rng.uniform(0.0, 1.0, samples)
    sigma = math.sqrt(5.0 * line.amplitude ** 2 / 10 ** (line.snr_db / 10))
    return float(np.abs(sampler.at(u) + rng.normal(0.0, sigma, samples)).mean())


def settled_code(line):
    """VGA code where the gain loop stops stepping up from code 0 on the line."""
    low = AGC_TARGET * (1 - 1 / 32)
    code = 0
    while code < VGA_MAX and mean_magnitude(line) * vga_gain(code) < low:
        code += 1
    return code


# PRESETS
def preset_design(line, sigma_share=None, taps=TAPS, pre_taps=PRE_TAPS):
    """Free MMSE taps to the 1+aD target at the best whole-point phase, main cursor 1.0."""
    pulse, cursor = line_pulse(line)
    amplitude = line_amplitude(line, pulse, cursor) * vga_gain(settled_code(line))
    sigma = math.sqrt(5.0 * amplitude ** 2 / 10 ** (line.snr_db / 10))
    best = None
    for phase in range(-48, 17, 2):
        response, peak = symbol_response(pulse, cursor, phase)
        if not 0 <= peak < response.size:
            continue
        with np.errstate(divide="ignore", invalid="ignore"):
            design = float_model.design_taps(response, peak, taps, pre_taps, amplitude, sigma)
            spacing = design.levels[2] - design.levels[1]
            snr = spacing ** 2 / design.mse
        if not snr > 0:
            continue
        if best is None or snr > best[0]:
            best = (snr, phase, design, spacing)
    return best


@lru_cache(maxsize=None)
def build_presets(names=("flat_bw45", "loss12", "loss22", "loss30"), taps=TAPS, pre_taps=PRE_TAPS):
    """Register taps of each preset: unity main scaled so its own line gives the design spacing."""
    rows, targets = [], []
    for name in names:
        _, _, design, spacing = preset_design(LINES[name], taps=taps, pre_taps=pre_taps)
        main = COEF_UNIT * SPACING / spacing
        row = np.clip(np.floor(design.taps * main + 0.5), TAP_MIN, TAP_MAX).astype(int)
        rows.append(row)
        targets.append(float(np.floor(design.a * 128 + 0.5)) / 128)
    return np.array(rows), np.array(targets)


@lru_cache(maxsize=None)
def preset_amplitudes(names=("flat_bw45", "loss12", "loss22", "loss30")):
    """Mean ADC magnitude that each preset's own line leaves after the gain step."""
    return np.array([mean_magnitude(LINES[name]) * vga_gain(settled_code(LINES[name]))
                     for name in names])


def preset_scales(mains, names=("flat_bw45", "loss12", "loss22", "loss30")):
    """Each preset's main cursor times its design amplitude in half LSB."""
    return [int(np.floor(main * 2 * design + 0.5)) for main, design in zip(mains, preset_amplitudes(names))]


def reciprocal_table():
    """2^RECIPROCAL_SHIFT over a mean magnitude in half LSB, rounded, and 0 below the floor."""
    return [((1 << RECIPROCAL_SHIFT) + m // 2) // m if m >= RECIPROCAL_FLOOR else 0
            for m in range(1 << RECIPROCAL_INDEX_W)]


RECIPROCALS = None


def scaled_main(scale, amplitude, main):
    """Main cursor of a preset loaded after a window of the given amplitude.

    The main cursor is the lane's digital gain, so it follows the preset's
    design amplitude over the mean magnitude the gain loop last measured
    (8 fraction bits), which puts the eye on the grid levels whatever
    amplitude the gain step ended at. The mean is taken in half LSB. A result
    within an eighth of the table's main cursor keeps the table's, because
    that error leaves the outer levels inside the lock error and the window
    mean is noisy at small P. A mean below the floor, as before the first
    window, gives 0 and keeps the table's as well.
    """
    global RECIPROCALS
    if RECIPROCALS is None:
        RECIPROCALS = reciprocal_table()
    index = min(int(amplitude) >> 7, (1 << RECIPROCAL_INDEX_W) - 1)
    value = (scale * RECIPROCALS[index] + (1 << (RECIPROCAL_SHIFT - 1))) >> RECIPROCAL_SHIFT
    value = min(value, TAP_MAX)
    return main if value == 0 or abs(value - main) <= main >> SCALE_BAND_SHIFT else value


def _targets():
    return build_presets()[1]


# SIGNAL DETECT
def detect_run(run, mean, rule="hold"):
    """High run after a word of the given mean raw magnitude, and whether it detects.

    A word at or above the detect level extends the run. Under the hold rule a
    word between the levels leaves it as it is and only a word below the loss
    level restarts it, because with the sampling phase still turning a weak
    flat line gives a few words between the levels in every UI it slides
    through. The break rule restarts the run on every word below the detect
    level.
    """
    high = mean >= DETECT_LEVEL
    if high:
        run += 1
    elif rule == "break" or mean < LOSS_LEVEL:
        run = 0
    return run, high and run >= DETECT_WORDS


# DETECTION
# A map of the previous decision to the next is held as four base-4 digits
_DIGITS = (np.arange(256)[:, None] >> (2 * np.arange(4))[None, :]) & 3
_COMPOSE = (_DIGITS[:, None, :].repeat(256, axis=1)[np.arange(256)[:, None, None],
                                                   np.arange(256)[None, :, None] * 0,
                                                   _DIGITS[None, :, :].repeat(256, axis=0)]
            << (2 * np.arange(4))).sum(axis=2)
_POWERS = 4 ** np.arange(4)


def lookahead(y, levels, a, last):
    """1+aD look-ahead decisions of one word, resolved by a prefix tree of 4-state maps."""
    thresholds = 0.5 * (levels[:-1] + levels[1:])
    shifted = y[:, None] - a * levels[None, :]
    maps = (shifted[:, :, None] > thresholds[None, None, :]).sum(axis=2) @ _POWERS
    span = 1
    while span < len(y):
        maps[span:] = _COMPOSE[maps[span:], maps[:-span]]
        span <<= 1
    return _DIGITS[maps, last]


def detector(y, decisions, levels, a, last):
    """Mueller-Muller sum, slicer failures and references of one word."""
    y_last, d_last = last
    before = np.concatenate([[d_last], decisions[:-1]])
    reference = levels[decisions] + a * levels[before]
    y_before = np.concatenate([[y_last], y[:-1]])
    q_before = np.concatenate([[levels[d_last] + a * levels[d_last]], reference[:-1]])
    total = float((y * q_before - y_before * reference).sum())
    failures = int(np.count_nonzero(np.abs(y - reference) > LOCK_ERROR))
    return total, failures, reference


# MISMATCH
@dataclass
class Mismatch:
    offset: np.ndarray = field(default_factory=lambda: np.zeros(SUB_ADCS))
    gain: np.ndarray = field(default_factory=lambda: np.ones(SUB_ADCS))
    skew: np.ndarray = field(default_factory=lambda: np.zeros(SUB_ADCS))

    @classmethod
    def drawn(cls, seed, offset=2.0, gain=0.02, skew=0.02):
        rng = np.random.default_rng(seed)
        return cls(rng.uniform(-offset, offset, SUB_ADCS), 1 + rng.uniform(-gain, gain, SUB_ADCS),
                   rng.uniform(-skew, skew, SUB_ADCS))


@dataclass
class Lean:
    """The unit's trust-gate release, judged on each phase-lock window."""
    stuck: bool = False  # the last window failed the movement test with every word over the limit
    down: bool = False
    released: bool = False

    def judge(self, still, held, total):
        stuck = held and not still
        down = total < 0
        self.released = stuck and self.stuck and down == self.down
        self.stuck, self.down = stuck, down
        return self.released

    def clear(self):
        self.stuck = self.down = self.released = False


@dataclass
class Options:
    """Options of one lane.

    lock_rule sets the phase lock and the way out of the detector's false null:

    - rtl follows the clock recovery unit. A window that passes the movement
      test sets the lock flag, and one that passes again while locked with
      more than 16 failures a word kicks the code by one step plus the
      frequency a word for 32 words, with the frequency held.
    - model is the start-up scheme's escape. From the phase step on, any
      window over that failure bound steps the code by +4 a word for 8 words.

    trust_rule sets how the integral path leaves the trust gate under the rtl
    lock rule. In ADAPT and DATA the gate skips every word with more than 8
    slicer failures.

    - steady is the unit's release. A window is stuck when it fails the
      movement test with every word over the limit, and two stuck windows in
      a row leaning the same way let the integral path take every word until
      the next test. A kick clears it.
    - window moves the mean proportional term of a stuck window into the
      frequency once.
    - present never leaves the gate.
    """

    ppm: float = 0.0
    start_phase: float = 0.0   # UI
    seed: int = 1
    mismatch: Mismatch = None
    words: int = 60000
    data_words: int = 0        # stop this many words after data mode, 0 to run to words
    presets: tuple = ("flat_bw45", "loss12", "loss22", "loss30")
    phase_reference: str = "ratio"  # ratio (tied to the main cursor), free, or held
    flat_tie: bool = True      # preset 0 ties the first post-cursor and holds the target
    preset_scale: bool = True  # a loaded preset's main cursor follows the measured amplitude
    trust_gate: bool = True
    lock_rule: str = "rtl"     # rtl or model
    trust_rule: str = "steady"  # steady, window or present
    inject_state: str = ""     # ADAPT or DATA: disturb the lane this many words into that state
    inject_words: int = 0
    inject_ppm: float = 0.0    # added to the loop's frequency, ppm
    inject_ui: float = 0.0     # line phase step, UI
    inject_horizon: int = 0    # stop this many words after the disturbance, 0 to run on
    branch: object = None      # called on the first word in branch_state, returns the options to go on with
    branch_state: str = ""
    detect_rule: str = "hold"  # hold (a word between the levels keeps the high run) or break
    phase_step: float = 0.0    # line phase step (UI) PHASE_STEP_DELAY words after data mode
    record: bool = False


@dataclass
class Result:
    state: str
    data_word: int
    lock_word: int
    preset: int
    words: int
    errors: int = 0
    counted: int = 0
    slips: int = 0
    clipped: int = 0
    freq_ppm_mean: float = float("nan")
    c_first_drift: float = float("nan")
    main_tap: int = -1
    main_value: float = float("nan")
    spacing: float = float("nan")
    a: float = float("nan")
    vga: int = 0
    taps: np.ndarray = None
    levels: np.ndarray = None
    trace: dict = None
    detector_gain: float = float("nan")
    kicks: int = 0
    mlse_errors: int = 0
    mlse_counted: int = 0
    sampling_phase: float = float("nan")
    code_ppm: float = float("nan")
    detect_word: int = -1
    inject_word: int = -1
    after: dict = None
    diverge: dict = None


class StartupModel:
    """Floating-point lane from the enable to data mode, one word at a time."""

    def __init__(self, line, options, presets=None):
        self.line = line
        self.options = options
        pulse, cursor = line_pulse(line)
        self.pulse, self.cursor = pulse, cursor
        self.amplitude = line_amplitude(line, pulse, cursor)
        self.sigma = math.sqrt(5.0 * self.amplitude ** 2 / 10 ** (line.snr_db / 10))
        rng = np.random.default_rng(options.seed)
        span = int(options.words * PAR * (1 + abs(options.ppm) * 1e-6)) + 4096
        self.symbols = rng.integers(0, 4, span)
        self.sampler = Sampler(pulse, cursor, self.amplitude, self.symbols)
        self.noise = np.random.default_rng(options.seed + 7919)
        self.mismatch = options.mismatch or Mismatch()
        self.presets, self.targets = build_presets(options.presets) if presets is None else presets
        self.scales = (preset_scales(self.presets[:, MAIN], options.presets)
                       if presets is None else None)
        self.rate = 1.0 + options.ppm * 1e-6
        self.origin = self.sampler.lead + 64 + options.start_phase
        self.step, self.step_word = options.phase_step, -1
        self.jump, self.jump_word = 0.0, -1

    # FRONT END
    def sample(self, word, code, vga, skew_code):
        slots = word * PAR + np.arange(PAR)
        skew = self.mismatch.skew - skew_code * SKEW_LSB
        t = slots + code / POINTS + np.tile(skew, PAR // SUB_ADCS)
        u = self.origin + t * self.rate + (self.step if word >= self.step_word >= 0 else 0.0)
        u = u + (self.jump if word >= self.jump_word >= 0 else 0.0)
        value = self.sampler.at(u) + self.noise.normal(0.0, self.sigma, PAR)
        gain = np.tile(self.mismatch.gain, PAR // SUB_ADCS)
        offset = np.tile(self.mismatch.offset, PAR // SUB_ADCS)
        raw = np.floor(value * vga_gain(vga) * gain + offset + 0.5)
        return np.clip(raw, -128, 127), u

    def run(self):
        opt = self.options
        agc = Agc(type("Cfg", (), {"par": PAR})())
        agc_ctrl = AgcCtrl(enable=1, vga_manual=0, ctle_manual=1, window=AGC_WINDOW,
                           target=AGC_TARGET, clip_limit=AGC_CLIP_LIMIT)
        off_est = np.zeros(SUB_ADCS)
        gain_est = np.ones(SUB_ADCS)
        skew_code = np.zeros(SUB_ADCS)
        x_before = INVALID

        taps = self.presets[0].astype(float).copy()
        levels = GRID.copy()
        a = 0.0
        ratio = self.presets[0][[FIRST_PRE, MAIN, FIRST_POST]]

        theta = 0.0                   # phase accumulator, code steps
        freq = 0.0                    # code steps a word
        direct = 0.0
        codes = [0] * LOOP_WORDS      # code applied to the words still in the loop
        kick = 0
        retry_kick = False
        search = None
        search_bound = 0
        last_failures = PAR

        state, timer = DETECT, 0
        high_run, detected = 0, False
        detect_word = -1
        agc_quiet, agc_vga = 0, -1
        preset_index, preset_best, preset_score, preset_low = 0, 0, None, None
        phase_sum, phase_fail, phase_count = 0.0, 0, 0
        adapt_words = 0
        settle = None
        lock_word = -1
        data_word = -1
        kicks = 0
        rtl = opt.lock_rule == "rtl"
        locked = False
        window_held = 0                  # words of the window over the failure limit, released or not
        lean = Lean()
        diverge = {"window": -1, "steady": -1}
        inject_word = -1
        after = None

        history = np.zeros(PAR + TAPS)  # x of the words before, for the FFE
        pending = None                  # (x, u) of the word before
        last = (0.0, 0)
        freq_sum, freq_count = 0.0, 0
        first_start = None
        first_track = []
        errors = counted = 0
        clipped = 0
        slips = 0
        align = None
        chunk, offsets, code_moves = [], [], []
        mlse_errors = mlse_counted = 0
        trace = {"state": [], "freq": [], "code": [], "main": [], "first": [], "spacing": [],
                 "failures": [], "vga": [], "taps": [], "a": []} if opt.record else None
        detector_sum = []

        def load(index):
            loaded = self.presets[index].astype(float).copy()
            if opt.preset_scale:
                loaded[MAIN] = scaled_main(self.scales[index], agc.amplitude, int(loaded[MAIN]))
            return loaded

        for n in range(opt.words):
            if opt.branch and state == STATES.index(opt.branch_state):
                opt = opt.branch(opt)
                rtl = opt.lock_rule == "rtl"
            code = codes[0]
            vga = agc.codes(agc_ctrl)[0]
            raw, u = self.sample(n, code, vga, skew_code)

            # gain loop on the raw word
            data = state == DATA
            if data:
                clipped += int(np.count_nonzero((raw == -128) | (raw == 127)))
            agc_high = agc.amplitude > AGC_TARGET * 256 + AGC_TARGET * 8
            agc_run = state == GAIN or (state > GAIN and agc.clips > AGC_ALARM) or (data and agc_high)
            agc.edge(True, raw.astype(np.int64), agc_ctrl, agc_run, 0)
            # signal detect is registered, so the sequencer sees it a word later
            signal_detect = detected
            high_run, detect = detect_run(high_run, float(np.abs(raw).mean()), opt.detect_rule)
            detected = detected or detect

            # sub-ADC correction and loops
            x = (raw - np.tile(off_est, PAR // SUB_ADCS)) * np.tile(gain_est, PAR // SUB_ADCS)
            x_int = np.floor(x + 0.5).astype(np.int64)
            if state >= GAIN and state != FAIL:
                level, magnitude, skew = adc_sums(x_int, x_before, SUB_ADCS)
                off_est += OFFSET_STEP * np.sign(level)
                # sub-ADC 0 is the gain reference, as it is for skew, so the common gain has one owner
                gain_request = np.sign(magnitude[0] - magnitude)
                gain_est += GAIN_STEP * gain_request
                if state >= ADAPT:
                    skew[0] = 0
                    skew_code = np.clip(skew_code + SKEW_STEP * np.sign(skew), -32, 31)
            x_before = Word(True, x_int)

            # FFE of the word before, once its three later samples are in
            if pending is None:
                pending = (x, u)
                codes = codes[1:] + [code]
                continue
            x_word, u_word = pending
            pending = (x, u)
            stream = np.concatenate([history[-(TAPS - 1 - PRE_TAPS):], x_word, x[:PRE_TAPS]])
            history = np.concatenate([history[PAR:], x_word])
            windows = np.lib.stride_tricks.sliding_window_view(stream, TAPS)[:, ::-1]
            used = np.clip(np.floor(taps + 0.5), TAP_MIN, TAP_MAX)
            y = windows @ used / COEF_UNIT
            decisions = lookahead(y, levels, a, last[1])
            total, failures, reference = detector(y, decisions, levels, a, last)
            last = (y[-1], int(decisions[-1]))

            # clock recovery
            search_on = state == FREQ
            tracking = state in (FREQ, PHASE, ADAPT, DATA)
            prop = direct = 0.0
            integral_on, trusted = False, True
            if tracking:
                prop = float(np.clip(DETECTOR_GAIN * total, -TERM_LIMIT, TERM_LIMIT))
                direct = float(np.clip(LEAD * DETECTOR_GAIN * total, -TERM_LIMIT, TERM_LIMIT))
                integral_on = state in (PHASE, ADAPT, DATA) and not (rtl and kick)
                over_limit = opt.trust_gate and state in (ADAPT, DATA) and failures > TRUST_FAILURES
                trusted = not over_limit or (opt.trust_rule == "steady" and lean.released)
                window_held += int(over_limit)
                if integral_on and trusted:
                    freq = float(np.clip(freq + DETECTOR_GAIN * total / (1 << INTEGRAL_SHIFT),
                                         -CDR_FREQ_MAX / 65536, CDR_FREQ_MAX / 65536))
            kicking = kick > 0
            if state == PRESET:
                theta += PRESET_ROTATION
                step_code = math.floor(theta)
            elif kick and rtl:
                theta += 1 + freq
                kick -= 1
                step_code = math.floor(theta)
            elif kick:
                theta += MAX_STEP
                kick -= 1
                step_code = math.floor(theta)
            elif retry_kick:
                # one step and the frequency, half a UI against the line over the search's kick
                theta += 1 + freq
                step_code = math.floor(theta)
            else:
                theta += prop + freq
                step_code = math.floor(theta + direct)
            new_code = int(np.clip(step_code, codes[-1] - MAX_STEP, codes[-1] + MAX_STEP))
            codes = codes[1:] + [new_code]

            # frequency search
            if search_on:
                if search is None:
                    search = Search(active=True)
                    freq = 0.0
                elif not search.locked:
                    ctrl = type("Ctrl", (), {"search_dwell": SEARCH_DWELL, "search_step": SEARCH_STEP,
                                             "lock_limit": SEARCH_LIMIT})
                    value = search.edge(last_failures, ctrl, search_bound)
                    if value is not None:
                        freq = value / 65536.0
                search_bound = search.best + (search.best >> 1) + (SEARCH_DWELL >> 1)
            retry_kick = search_on and search is not None and search.kick
            last_failures = failures

            # adaptation
            if state in (ADAPT, DATA):
                adapt_words += 1
                k = (n * 37) % PAR
                before = decisions[k - 1] if k else decisions[0]
                error = y[k] - reference[k]
                sign = np.sign(error)
                step = DATA_TAP_STEP if data else TAP_STEP
                if adapt_words < GEAR_WORDS:
                    step = TAP_STEP_GEAR
                signs = np.sign(windows[k])
                free = np.ones(TAPS, dtype=bool)
                free[MAIN] = False
                if opt.phase_reference != "free":
                    free[FIRST_PRE] = False
                flat = opt.flat_tie and preset_best == 0
                if flat:
                    free[FIRST_POST] = False
                taps[free] -= step * sign * signs[free]
                taps[MAIN] -= MAIN_STEP * sign * signs[MAIN]
                if opt.phase_reference == "ratio":
                    goal = ratio[0] * taps[MAIN] - ratio[1] * taps[FIRST_PRE]
                    taps[FIRST_PRE] += TIE_STEP * np.sign(goal)

                # On a nearly flat line the phase, the first post-cursor and the target can walk
                # together, so the flat preset ties that tap as well and holds the target.
                if flat:
                    goal = ratio[2] * taps[MAIN] - ratio[1] * taps[FIRST_POST]
                    taps[FIRST_POST] += TIE_STEP * np.sign(goal)
                taps = np.clip(taps, TAP_MIN, TAP_MAX)
                if not flat:
                    a += TARGET_STEP * sign * np.sign(levels[before])
                    a = float(np.clip(a, -0.25, TARGET_MAX))
                d = decisions[k]
                if d in (1, 2):
                    levels[d] += LEVEL_STEP * sign
                else:
                    levels[[0, 3]] += LEVEL_STEP * sign
                if first_start is None and adapt_words == GEAR_WORDS:
                    first_start = taps[FIRST_PRE] / taps[MAIN]
                if first_start is not None and data:
                    first_track.append(taps[FIRST_PRE] / taps[MAIN])

            # data mode accounting
            if data:
                freq_sum += freq
                freq_count += 1
                if n >= data_word + 2 * LOOP_WORDS:
                    if align is None:
                        centre = np.angle(np.exp(2j * np.pi * u_word).mean()) / (2 * np.pi)
                        best = None
                        for shift in (-2, -1, 0, 1, 2):
                            index = np.round(u_word - centre).astype(np.int64) + shift
                            count = int(np.count_nonzero(self.symbols[index] != decisions))
                            if best is None or count < best[0]:
                                best = (count, shift, centre)
                        align = best[1:]
                    index = np.round(u_word - align[1]).astype(np.int64) + align[0]
                    wrong = int(np.count_nonzero(self.symbols[index] != decisions))
                    if wrong > PAR // 4:
                        slips += 1
                        align = None
                        chunk = []
                    else:
                        errors += wrong
                        counted += PAR
                        offsets.append(float(np.mean(u_word - index)))
                        code_moves.append(new_code)
                        chunk.append((y, index))
                        if len(chunk) == MLSE_WORDS:
                            mlse_errors += self.mlse_errors(chunk, levels, a)
                            mlse_counted += (MLSE_WORDS * PAR - 2 * MLSE_BLOCK)
                            chunk = []

            # disturbance
            if (inject_word < 0 and opt.inject_state and state == STATES.index(opt.inject_state)
                    and timer == opt.inject_words):
                inject_word = n
                freq -= opt.inject_ppm * CODES_PER_WORD_PPM
                self.jump, self.jump_word = opt.inject_ui, n + 1
                after = {"freq": [], "failures": [], "trusted": [], "state": [], "locked": []}
            if after is not None:
                after["freq"].append(freq)
                after["failures"].append(failures)
                after["trusted"].append(not integral_on or trusted)
                after["state"].append(state)
                after["locked"].append(locked)

            if opt.record:
                trace["state"].append(state)
                trace["freq"].append(freq)
                trace["code"].append(new_code)
                trace["main"].append(taps[MAIN])
                trace["first"].append(taps[FIRST_PRE])
                trace["taps"].append(taps.copy())
                trace["a"].append(a)
                trace["spacing"].append((levels[3] - levels[0]) / 3)
                trace["failures"].append(failures)
                trace["vga"].append(vga)
                detector_sum.append(total)

            # sequencer
            timer += 1
            if state == DETECT and signal_detect:
                state, timer = GAIN, 0
                detect_word = n
            elif state == DETECT and timer >= DETECT_TIMEOUT:
                state, timer = FAIL, 0
            elif state == GAIN:
                agc_quiet = agc_quiet + 1 if vga == agc_vga else 0
                agc_vga = vga
                if agc_quiet >= AGC_SETTLED_WINDOWS << AGC_WINDOW or timer >= AGC_TIMEOUT:
                    state, timer = PRESET, 0
                    preset_index, preset_score = 0, None
                    taps = load(0)
                    a = self.targets[0]
            elif state == PRESET:
                if timer > PRESET_SKIP:
                    preset_low = failures if preset_low is None else min(preset_low, failures)
                if timer >= PRESET_WORDS:
                    if preset_score is None or preset_low < preset_score:
                        preset_score, preset_best = preset_low, preset_index
                    preset_low = None
                    preset_index += 1
                    timer = 0
                    if preset_index == len(self.presets):
                        state = FREQ
                        taps = load(preset_best)
                        a = self.targets[preset_best]
                        ratio = self.presets[preset_best][[FIRST_PRE, MAIN, FIRST_POST]]
                        theta = float(new_code)
                        search = None
                    else:
                        taps = load(preset_index)
                        a = self.targets[preset_index]
            elif state == FREQ:
                if search is not None and search.locked:
                    state, timer = PHASE, 0
                    phase_sum, phase_fail, phase_count = 0.0, 0, 0
                elif timer > FREQ_TIMEOUT and not search.approach and search.index == 0:
                    state, timer = FAIL, 0
            elif state in (PHASE, ADAPT, DATA):
                if rtl:
                    # The unit's lock flag: a kick clears the window, and a kick needs a
                    # passed window while locked. A window's test uses its own words.
                    if kicking:
                        phase_sum, phase_fail, phase_count, window_held = 0.0, 0, 0, 0
                        locked = False
                        lean.clear()
                    else:
                        phase_sum += prop
                        phase_fail += failures
                        phase_count += 1
                    if phase_count == PHASE_WINDOW:
                        quiet = abs(phase_sum) < PHASE_THRESHOLD
                        wrong_eye = phase_fail > FALSE_NULL_FAILURES * PHASE_WINDOW
                        if quiet and locked and wrong_eye and state != PHASE:
                            kick = KICK_WORDS
                            kicks += 1
                            locked = False
                        else:
                            locked = quiet
                        if not quiet and state in (ADAPT, DATA) and window_held == PHASE_WINDOW:
                            if opt.trust_rule == "window":
                                freq = float(np.clip(freq + phase_sum / PHASE_WINDOW,
                                                     -CDR_FREQ_MAX / 65536, CDR_FREQ_MAX / 65536))
                            elif opt.trust_rule == "present" and diverge["window"] < 0:
                                diverge["window"] = n

                        # The unit releases the gate until the next test after two stuck windows
                        # leaning the same way. One stuck window is the phase settling after a kick.
                        released = lean.judge(quiet, window_held == PHASE_WINDOW, phase_sum)
                        if opt.trust_rule == "present" and released and diverge["steady"] < 0:
                            diverge["steady"] = n
                        if state == PHASE and quiet:
                            state, timer = ADAPT, 0
                            lock_word = n
                            adapt_words = 0
                            settle = None
                        phase_sum, phase_fail, phase_count, window_held = 0.0, 0, 0, 0
                else:
                    phase_sum += prop
                    phase_fail += failures
                    phase_count += 1
                    if phase_count == PHASE_WINDOW:
                        quiet = abs(phase_sum) < PHASE_THRESHOLD
                        wrong_eye = phase_fail > FALSE_NULL_FAILURES * PHASE_WINDOW
                        if wrong_eye and kick == 0:
                            kick = ESCAPE_WORDS
                            kicks += 1
                        elif state == PHASE and quiet:
                            state, timer = ADAPT, 0
                            lock_word = n
                            adapt_words = 0
                            settle = None
                        phase_sum, phase_fail, phase_count = 0.0, 0, 0
                if state == PHASE and timer >= PHASE_TIMEOUT:
                    state, timer, search = FREQ, 0, None
                    locked = False
                    lean.clear()
                if state == ADAPT:
                    settle = self.settle_step(settle, failures, decisions, levels, taps, a)
                    if settle["done"]:
                        state, timer = DATA, 0
                        data_word = n
                        if opt.phase_step:
                            self.step_word = n + PHASE_STEP_DELAY
                    elif timer >= ADAPT_TIMEOUT:
                        state, timer = FAIL, 0
            if data and opt.data_words and n >= data_word + opt.data_words:
                break
            if inject_word >= 0 and opt.inject_horizon and n >= inject_word + opt.inject_horizon:
                break
            if inject_word >= 0 and state == FAIL:
                break

        result = Result(state=STATES[state], data_word=data_word, lock_word=lock_word,
                        preset=preset_best, words=n + 1, errors=errors, counted=counted,
                        slips=slips, kicks=kicks, clipped=clipped, detect_word=detect_word)
        if freq_count:
            result.freq_ppm_mean = -freq_sum / freq_count / CODES_PER_WORD_PPM
        result.mlse_errors, result.mlse_counted = mlse_errors, mlse_counted
        result.inject_word = inject_word
        result.diverge = diverge if rtl and opt.trust_rule == "present" else None
        if after is not None:
            result.after = {key: np.array(value) for key, value in after.items()}
        if offsets:
            result.sampling_phase = float(np.mean(offsets))
        if len(code_moves) > 1:
            slope = np.polyfit(np.arange(len(code_moves)), code_moves, 1)[0]
            result.code_ppm = float(-slope / CODES_PER_WORD_PPM)
        if len(first_track) >= 8:
            track = np.array(first_track)
            result.c_first_drift = float(track[-len(track) // 4:].mean() - track[:len(track) // 4].mean())
        result.main_tap = int(np.argmax(np.abs(taps)))
        result.main_value = float(taps[MAIN])
        result.spacing = float((levels[3] - levels[0]) / 3)
        result.a = a
        result.vga = int(vga)
        result.taps, result.levels = taps, levels
        if opt.record:
            trace["detector"] = detector_sum
            result.trace = {key: np.array(value) for key, value in trace.items()}
        return result

    def mlse_errors(self, chunk, levels, a):
        """Errors of the 1+aD MLSE over a run of data-mode words, the edge sub-blocks left out."""
        y = np.concatenate([word for word, _ in chunk])
        index = np.concatenate([position for _, position in chunk])
        decided = float_model.mlse_blocks(y, levels, a, MLSE_BLOCK)
        wrong = decided != self.symbols[index]
        return int(np.count_nonzero(wrong[MLSE_BLOCK:-MLSE_BLOCK]))

    @staticmethod
    def settle_step(settle, failures, decisions, levels, taps, a):
        if settle is None or settle["count"] == SETTLE_WINDOW:
            if settle is not None and settle["count"] == SETTLE_WINDOW:
                share = settle["hist"] / settle["hist"].sum()
                spacing = (levels[3] - levels[0]) / 3
                ok = (settle["failures"] <= SETTLE_FAILURES * SETTLE_WINDOW
                      and share.min() >= SETTLE_SHARE[0] and share.max() <= SETTLE_SHARE[1]
                      and abs(spacing - SPACING) <= SETTLE_SPACING
                      and abs(taps[MAIN] - settle["main"]) <= SETTLE_MAIN
                      and a < TARGET_MAX)
                if ok:
                    return {"done": True}
            settle = {"count": 0, "failures": 0, "hist": np.zeros(4), "main": taps[MAIN],
                      "done": False}
        settle["count"] += 1
        settle["failures"] += failures
        settle["hist"] += np.bincount(decisions, minlength=4)
        return settle


class _Branched(Exception):
    pass


def run_branches(lane, state, variants, more=None):
    """Results of a lane run to its first word in a state and then on with each variant.

    Every variant goes on from the same lane, noise generator included, in a
    forked child, one child at a time, so the shared part is run once. A
    variant maps the options to those it goes on with. A lane that never
    reaches the state gives its one result for every variant. more, if given,
    is called with each result and returns further variants to run.
    """
    results, child = [], []
    queue = list(variants)

    def branch(opt):
        while len(results) < len(queue):
            variant = queue[len(results)]
            read, write = os.pipe()
            pid = os.fork()
            if pid == 0:
                os.close(read)
                child.append(write)
                return replace(variant(opt), branch=None)
            os.close(write)
            with os.fdopen(read, "rb") as handle:
                data = handle.read()
            os.waitpid(pid, 0)
            kind, value = pickle.loads(data) if data else ("error", "child ended without a result")
            if kind == "error":
                raise RuntimeError("branch failed: " + value)
            results.append(value)
            if more:
                queue.extend(more(value))
        raise _Branched

    lane.options = replace(lane.options, branch=branch, branch_state=state)
    try:
        result = lane.run()
        answer = ("result", result)
    except _Branched:
        return results
    except Exception as error:
        if not child:
            raise
        answer = ("error", repr(error))
    if child:
        with os.fdopen(child[0], "wb") as handle:
            pickle.dump(answer, handle)
        os._exit(0)
    if more:
        queue.extend(more(result))
    return [result] * len(queue)


def detector_curve(model, taps, levels, a, phases, words=64, first=100, vga=0):
    """Mean detector sum a word at fixed codes, with the loop open and the line at 0 ppm."""
    sums = []
    used = np.clip(np.floor(np.asarray(taps, dtype=float) + 0.5), TAP_MIN, TAP_MAX)
    for phase in phases:
        total = 0.0
        last = (0.0, 0)
        for n in range(first, first + words):
            raw, _ = model.sample(n, phase, vga, np.zeros(SUB_ADCS))
            raw2, _ = model.sample(n + 1, phase, vga, np.zeros(SUB_ADCS))
            previous, _ = model.sample(n - 1, phase, vga, np.zeros(SUB_ADCS))
            stream = np.concatenate([previous[-(TAPS - 1 - PRE_TAPS):], raw, raw2[:PRE_TAPS]])
            windows = np.lib.stride_tricks.sliding_window_view(stream, TAPS)[:, ::-1]
            y = windows @ used / COEF_UNIT
            decisions = lookahead(y, levels, a, last[1])
            value, _, _ = detector(y, decisions, levels, a, last)
            last = (y[-1], int(decisions[-1]))
            total += value
        sums.append(total / words)
    return np.array(sums)


def detector_gain(line, taps, levels, a, phase, vga, delta=4, words=96):
    """Slope of the detector at a sampling phase (UI after the cursor), sum a word per code step."""
    model = StartupModel(line, Options(words=words + 400, seed=11), presets=(None, None))
    centre = phase * POINTS
    sums = detector_curve(model, taps, levels, a, (centre - delta, centre + delta), words=words,
                          vga=vga)
    return float((sums[0] - sums[1]) / (2 * delta))


def snr_of(taps, pulse, cursor, phase_points, amplitude, sigma, a=None):
    """Level spacing squared over the residual error power of given taps (None: free MMSE)."""
    response, peak = symbol_response(pulse, cursor, phase_points)
    if taps is None:
        with np.errstate(divide="ignore", invalid="ignore"):
            design = float_model.design_taps(response, peak, TAPS, PRE_TAPS, amplitude, sigma)
            value = (design.levels[2] - design.levels[1]) ** 2 / design.mse
        return value if value > 0 else 0.0
    matrix, column = float_model._tap_matrix(np.asarray(response) * amplitude, TAPS, PRE_TAPS, peak)
    cov = 5.0 * matrix @ matrix.T + sigma ** 2 * np.eye(TAPS)
    h0 = 5.0 * matrix[:, column[0]]
    h1 = 5.0 * matrix[:, column[-1]]
    c = np.asarray(taps, dtype=float)
    level = float(c @ h0 / 5.0)
    if a is None:
        a = float(c @ h1 / 5.0 / level)
    mse = float(c @ cov @ c - 2.0 * level * c @ (h0 + a * h1) + 5.0 * level ** 2 * (1.0 + a * a))
    return (2.0 * level) ** 2 / mse


def held_taps(ratio, post=None):
    """Taps held against the main cursor, the first post-cursor only on preset 0."""
    held = {MAIN: 1.0, FIRST_PRE: ratio}
    if post is not None:
        held[FIRST_POST] = post
    return held


def phase_reference_cost(line, ratio, phase, vga, post=None, a=None):
    """dB against the free FFE at its best phase: the held-ratio MMSE at the lane's phase."""
    pulse, cursor = line_pulse(line)
    amplitude = line.amplitude * vga_gain(vga)
    sigma = math.sqrt(5.0 * line.amplitude ** 2 / 10 ** (line.snr_db / 10)) * vga_gain(vga)
    best = max(snr_of(None, pulse, cursor, point, amplitude, sigma)
               for point in range(-56, 25) if 0 <= symbol_response(pulse, cursor, point)[1])
    points = int(round(phase * POINTS))
    response, peak = symbol_response(pulse, cursor, points)
    held = float_model.design_held(response, peak, TAPS, PRE_TAPS, amplitude, sigma,
                                   held_taps(ratio, post), a)
    rule = (held.levels[2] - held.levels[1]) ** 2 / held.mse
    return 10 * math.log10(best / rule), best


def adapted_cost(line, taps, a, phase, vga, best):
    pulse, cursor = line_pulse(line)
    amplitude = line.amplitude * vga_gain(vga)
    sigma = math.sqrt(5.0 * line.amplitude ** 2 / 10 ** (line.snr_db / 10)) * vga_gain(vga)
    value = snr_of(np.floor(np.asarray(taps) + 0.5), pulse, cursor, int(round(phase * POINTS)),
                   amplitude, sigma, a)
    return 10 * math.log10(best / value)


def adapted_parts(line, ratio, taps, a, phase, vga, best, post=None, held_a=None):
    """The adapted lane's loss in dB split into its rounding and its adaptation.

    The rounding is that of the tied MMSE taps scaled to the lane's main
    cursor, and the adaptation is the rest, against those rounded taps.
    """
    pulse, cursor = line_pulse(line)
    amplitude = line.amplitude * vga_gain(vga)
    sigma = math.sqrt(5.0 * line.amplitude ** 2 / 10 ** (line.snr_db / 10)) * vga_gain(vga)
    points = int(round(phase * POINTS))
    response, peak = symbol_response(pulse, cursor, points)
    held = float_model.design_held(response, peak, TAPS, PRE_TAPS, amplitude, sigma,
                                   held_taps(ratio, post), held_a)
    exact = snr_of(held.taps, pulse, cursor, points, amplitude, sigma, held.a)
    rounded = snr_of(np.floor(held.taps * taps[MAIN] + 0.5), pulse, cursor, points, amplitude,
                     sigma, held.a)
    lane = snr_of(np.floor(np.asarray(taps) + 0.5), pulse, cursor, points, amplitude, sigma, a)
    return 10 * math.log10(exact / rounded), 10 * math.log10(rounded / lane)
