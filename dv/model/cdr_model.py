from dataclasses import dataclass

import numpy as np

from pipeline import INVALID, Word

# FIXED WIDTHS
CDR_FRAC = 16
CDR_PHASE_W = 22
CDR_REG_W = 24
CDR_RANGE_PPM = 300  # frequency clamp
CDR_GRID_PPM = 50  # reset spacing of the search grid
CDR_TERM_W = 16  # proportional and direct terms, half a step either way
CDR_PROP_MAX = (1 << (CDR_TERM_W - 1)) - 1
CDR_TRIM_BASE = 16
CDR_SHIFT_BASE = 4  # every shift counts the trim base
CDR_MAX_STEP = 4
CDR_WRAP_HOLD = 1  # steps past the wrap before the code wraps back
CDR_REST_PPM = 10  # below this frequency a code at the wrap holds there
CDR_SWEEP_STEP = 3
CDR_FAIL_MAX = (1 << 24) - 1
KICK_EDGES = 32  # edges of the retry kick, one step and the frequency each
TRACK_KICK_EDGES = 32  # edges of the tracking kick, one step and the frequency each
TRACK_KICK_SHIFT = 3  # a window fails more than one slot in 8 to kick
PHASE_WINDOW_RESET = 8
PHASE_THRESHOLD_RESET = 1024
PHASE_COUNT_SPAN = 1 << 15


def cdr_ppm(par, ppm):
    """A line offset in ppm as a frequency in code steps a word, floored."""
    return par * ppm * 64 * (1 << CDR_FRAC) // 1_000_000


CDR_FREQ_MAX = cdr_ppm(128, CDR_RANGE_PPM)  # 161061, the clamp at P = 128


def clamp(value, limit):
    return max(-limit, min(limit, value))


def saturate(value, width):
    return max(-(1 << (width - 1)), min((1 << (width - 1)) - 1, value))


@dataclass(frozen=True)
class CdrCtrl:
    manual: int
    freeze: int
    integral_en: int
    search: int
    manual_code: int
    kp: int
    ki: int
    lead: int
    gain_trim: int
    density_floor: int
    lock_error: int
    search_step: int
    search_dwell: int
    lock_limit: int
    phase_window: int = PHASE_WINDOW_RESET
    phase_threshold: int = PHASE_THRESHOLD_RESET
    sweep: int = 0
    trust: int = 0
    trust_limit: int = 0

    @classmethod
    def of(cls, fields):
        ctrl = fields.cdr_ctrl
        fast = ctrl >> 2 & 1
        shifts = ctrl >> 16 if fast else ctrl >> 24
        density = fields.cdr_density
        phase_lock = getattr(fields, "cdr_phase_lock", None)
        if phase_lock is None:
            phase_lock = PHASE_WINDOW_RESET | PHASE_THRESHOLD_RESET << 16
        return cls(manual=ctrl & 1, freeze=ctrl >> 1 & 1, integral_en=ctrl >> 3 & 1,
                   search=ctrl >> 4 & 1, sweep=ctrl >> 5 & 1, trust=ctrl >> 6 & 1,
                   manual_code=ctrl >> 8 & 0x3F,
                   kp=shifts & 0xF, ki=shifts >> 4 & 0xF,
                   lead=density >> 20 & 3 if fast else density >> 22 & 3,
                   gain_trim=density >> 16 & 0xF,
                   density_floor=density & 0xFF,
                   trust_limit=density >> 24 & 0xFF,
                   lock_error=fields.cdr_density >> 8 & 0xFF,
                   search_step=fields.cdr_search & 0xFFFF,
                   search_dwell=fields.cdr_search >> 16 & 0xFFFF,
                   lock_limit=fields.cdr_lock & 0xFFFF,
                   phase_window=phase_lock & 0xF,
                   phase_threshold=phase_lock >> 16 & 0xFFFF)


def cdr_detector(y, dec, reference, scaled, last, lock_error):
    """Detector sum S, transition count T and slicer-error count of one word.

    reference is the word's table and scaled the same table times the gain
    trim. last is (valid, y, decision, scaled reference) of slot P-1 of the
    previous word.
    """
    prev_valid, prev_y, prev_dec, prev_q = last
    y = np.asarray(y, dtype=np.int64)
    dec = np.asarray(dec, dtype=np.int64)
    dec_before = np.concatenate([[prev_dec], dec[:-1]])
    ref = reference[dec_before, dec]
    q = scaled[dec_before, dec]
    y_before = np.concatenate([[prev_y], y[:-1]])
    q_before = np.concatenate([[prev_q], q[:-1]])
    term = y * q_before - y_before * q
    moved = dec_before != dec
    if not prev_valid:
        term[0] = 0
        moved[0] = False
    errors = int(np.count_nonzero(np.abs(y - ref) > lock_error))
    return int(term.sum()), int(np.count_nonzero(moved)), errors, (True, int(y[-1]), int(dec[-1]),
                                                                    int(q[-1]))


def prop_lift(par):
    """Proportional shift taken down at small P, half of log2(128 / P)."""
    return (128 // par).bit_length() - 1 >> 1


def loop_terms(detector, ctrl, par=128):
    """Proportional, direct and integral terms of a gated detector sum."""
    shift = ctrl.kp + CDR_SHIFT_BASE - prop_lift(par)
    prop = saturate(detector >> shift, CDR_TERM_W)
    direct = saturate(detector >> (ctrl.kp + CDR_SHIFT_BASE - ctrl.lead), CDR_TERM_W) if ctrl.lead else 0
    integ = 0
    if ctrl.integral_en and not ctrl.search:
        shift = ctrl.ki + CDR_SHIFT_BASE
        integ = detector + (1 << (shift - 1)) >> shift
    return prop, direct, integ


def wrap_hold(code, raw, resting=True):
    """Offset from the loop's code raw to the next code. A resting code beside
    the wrap holds there while raw is less than CDR_WRAP_HOLD steps over it,
    and the code moves by at most CDR_MAX_STEP."""
    if resting and code <= CDR_MAX_STEP - 1 and raw >= 64 - CDR_WRAP_HOLD:
        target = -code
    elif resting and code >= 64 - CDR_MAX_STEP and raw <= CDR_WRAP_HOLD - 1:
        target = 63 - code
    else:
        target = ((raw - code + 32) & 63) - 32
    step = clamp(target, CDR_MAX_STEP)
    return ((step - (raw - code) + 32) & 63) - 32


@dataclass
class Search:
    """The frequency search: a survey of the grid that keeps the point with the
    fewest failures, then an approach that walks the grid again and locks at
    the end of a clean dwell on that point, or of a second dwell on it that
    starts with a kick of half a UI."""
    active: bool = False
    approach: bool = False
    retry: bool = False
    locked: bool = False
    index: int = 0
    failures: int = 0
    magnitude: int = 0
    negative: bool = False
    best: int = 0
    best_point: tuple = (0, False)
    freq_max: int = CDR_FREQ_MAX

    @property
    def value(self):
        value = -self.magnitude if self.negative else self.magnitude
        return clamp(value, self.freq_max)

    def is_last(self, step):
        if step == 0:
            return True
        return self.negative and self.magnitude <= step

    def next_point(self, step):
        """0, +s, +2s, ... up to +ns, then -ns, ... up to -s."""
        if not self.magnitude:
            self.magnitude = step
        elif not self.negative and self.magnitude + step > self.freq_max:
            self.negative = True
        elif self.negative:
            self.magnitude -= step
        else:
            self.magnitude += step

    def restart(self):
        self.magnitude = 0
        self.negative = False
        self.retry = False
        return 0

    @property
    def kick(self):
        """The code steps by one and the frequency on this edge 10: the first
        edges of the dwell that repeats the best point after a failed approach
        dwell."""
        return (self.active and self.approach and self.retry and not self.locked
                and self.index < KICK_EDGES)

    def edge(self, failures, ctrl, bound):
        """One edge 10 of an active, unlocked search. failures is the registered
        count of the word before and bound the approach's lock bound. Returns
        the frequency to load, or None."""
        dwell = max(ctrl.search_dwell, 1)
        unsaturated = self.failures + (failures if self.index >= ctrl.search_dwell >> 1 else 0)
        total = min(unsaturated, CDR_FAIL_MAX)
        if self.index < dwell - 1:
            self.index += 1
            self.failures = total
            return None
        self.index = 0
        self.failures = 0
        point = (self.magnitude, self.negative)
        last = self.is_last(ctrl.search_step)
        if not self.approach:
            if self.magnitude == 0 or total < self.best:
                self.best = total
                self.best_point = point
            if not last:
                self.next_point(ctrl.search_step)
                return self.value
            self.approach = self.best <= ctrl.lock_limit
            return self.restart()
        if point == self.best_point and unsaturated <= bound:
            self.locked = True
            return None
        if point == self.best_point and not self.retry:
            self.retry = True
            return None
        if point == self.best_point or last:
            self.approach = False
            return self.restart()
        self.next_point(ctrl.search_step)
        return self.value


@dataclass
class PhaseLock:
    """Net proportional movement and slicer failures over windows of
    2^phase_window words, each window tested on the edge after its last word.
    A window that passes while the loop is phase-locked, but fails more than
    one slot in 8, starts a tracking kick of half a UI."""
    count: int = 0
    total: int = 0
    failures: int = 0
    live: bool = True
    window_total: int = 0
    window_failures: int = 0
    window_live: bool = True
    test: bool = False
    locked: bool = False
    held: bool = True  # the trust gate was over its limit on every edge so far
    window_held: bool = True
    stuck: bool = False  # the last window leaned with the gate over its limit on every edge
    stuck_down: bool = False
    lean: bool = False  # two stuck windows in a row leaned the same way
    kick: int = 0  # tracking-kick edges still to come

    def edge(self, prop, live, failures, ctrl, par, held):
        """failures is the count that reaches the search on this edge, held
        the trust gate's over-limit test of this edge."""
        if self.kick:
            self.kick -= 1
            self.count, self.total, self.failures, self.live, self.held = 0, 0, 0, True, True
            self.test = self.locked = self.lean = self.stuck = self.stuck_down = False
            return
        if self.test:
            still = abs(self.window_total) < ctrl.phase_threshold << ctrl.phase_window
            passed = self.window_live and still
            stuck = self.window_held and not still
            down = self.window_total < 0
            self.lean = stuck and self.stuck and down == self.stuck_down
            self.stuck, self.stuck_down = stuck, down
            bound = (par << ctrl.phase_window) >> TRACK_KICK_SHIFT
            start = passed and self.locked and self.window_failures > bound
            self.locked = passed and not start
            if start:
                self.kick = TRACK_KICK_EDGES
        total = self.total + prop
        failures = self.failures + failures
        live = self.live and live
        held = self.held and held
        if self.count == (1 << ctrl.phase_window) - 1:
            self.window_total, self.window_failures, self.window_live = total, failures, live
            self.window_held = held
            self.test = True
            self.count, self.total, self.failures, self.live, self.held = 0, 0, 0, True, True
        else:
            self.count = (self.count + 1) % PHASE_COUNT_SPAN
            self.total, self.failures, self.live, self.test = total, failures, live, False
            self.held = held

    def clear(self):
        self.count, self.total, self.failures, self.live, self.held = 0, 0, 0, True, True
        self.test, self.locked, self.lean, self.kick = False, False, False, 0
        self.stuck = self.stuck_down = False


class Cdr:
    """nrx_cdr with the slip delay line of nrx_demap."""

    def __init__(self, cfg, timing):
        self.cfg = cfg
        self.timing = timing
        self.freq_max = cdr_ppm(cfg.par, CDR_RANGE_PPM)
        self.freq_rest = cdr_ppm(cfg.par, CDR_REST_PPM)
        self.port_reset()

    def port_reset(self):
        self.theta = 0
        self.freq = 0
        self.direct = 0  # h, the direct term held in the code
        self.code = 0
        self.wrap = (0, 0)  # (event, repeat) registered with the code
        self.search = Search(freq_max=self.freq_max)
        self.search_bound = 0  # lock bound of the approach, from the survey's best count
        self.grid_load = None  # frequency of the search, loaded on the next edge
        self.phase_lock = PhaseLock()
        self.datapath_reset()

    def datapath_reset(self):
        """The state that the datapath reset clears at once, from the edge after which it falls."""
        self.stage = [INVALID, INVALID]  # y and tables at edges 6 and 7
        self.detect = INVALID            # edge 8
        self.terms = INVALID             # edge 9
        self.last = (False, 0, 0, 0)
        self.low_density = 0
        self.fail_count = self.cfg.par  # failures of the word at edge 10, for the search
        self.slip_line = [(0, 0)] * (self.cfg.slip_delay - 1)
        self.slip = (0, 0)

    @property
    def status(self):
        return (self.code | self.low_density << 8 | int(self.search.locked) << 9
                | int(self.phase_lock.locked) << 10 | self.fail_count << 16)

    def hold(self, ctrl):
        """An edge with the datapath reset low before it."""
        self.wrap = (0, 0)
        best = self.search.best
        self.search_bound = best + (best >> 1) + (ctrl.search_dwell >> 1)
        self.search = Search(freq_max=self.freq_max)
        self.grid_load = None
        self.phase_lock.clear()
        self.fail_count = self.cfg.par

    def edge(self, y_word, dec_word, reference, ctrl, load):
        cfg = self.cfg

        # slip delay line into the PCS register
        self.slip = self.slip_line[-1]
        self.slip_line = [self.wrap] + self.slip_line[:-1]

        # edge 10: phase, code, wrap, search, phase lock and frequency
        prop, direct, integ, failures, live = (self.terms.data if self.terms.valid
                                               else (0, 0, 0, cfg.par, False))
        span = (1 << CDR_PHASE_W) - 1
        kick = ctrl.search and self.search.kick
        tracking_kick = self.phase_lock.kick > 0
        if ctrl.manual or ctrl.sweep:
            if ctrl.manual:
                step = clamp(((ctrl.manual_code - self.code + 32) & 63) - 32, CDR_MAX_STEP)
            else:
                step = CDR_SWEEP_STEP
            total = self.theta + (step << CDR_FRAC) + self.direct
            direct = 0
        elif kick or tracking_kick:
            # one step and the frequency, with the held direct term moved into the phase
            total = self.theta + (1 << CDR_FRAC) + self.direct + self.freq
            direct = 0
        else:
            total = self.theta + prop + self.freq
            raw = ((total + direct) & span) >> CDR_FRAC
            direct += wrap_hold(self.code, raw, abs(self.freq) < self.freq_rest) << CDR_FRAC
        code = ((total + direct) & span) >> CDR_FRAC
        moved = (code - self.code) & 63
        if 1 <= moved <= CDR_MAX_STEP and code < self.code:
            self.wrap = (1, 1)
        elif 64 - CDR_MAX_STEP <= moved <= 63 and code > self.code:
            self.wrap = (1, 0)
        else:
            self.wrap = (0, 0)
        self.theta = total & span
        self.direct = direct
        self.code = code

        grid_value = None
        failures_before = self.fail_count
        best = self.search.best
        if not ctrl.search:
            self.search = Search(freq_max=self.freq_max)
        elif not self.search.active:
            self.search = Search(active=True, freq_max=self.freq_max)
            grid_value = 0
        elif not self.search.locked:
            grid_value = self.search.edge(self.fail_count, ctrl, self.search_bound)
        self.fail_count = failures
        self.search_bound = best + (best >> 1) + (ctrl.search_dwell >> 1)

        leaning = self.phase_lock.lean
        over_limit = bool(ctrl.trust and failures > ctrl.trust_limit)
        if ctrl.search or ctrl.manual or ctrl.freeze or ctrl.sweep:
            self.phase_lock.clear()
        else:
            self.phase_lock.edge(prop, live, failures_before, ctrl, cfg.par, over_limit)

        # the search's frequency is registered and loads one edge after the
        # point ends
        if load is not None:
            load &= (1 << CDR_REG_W) - 1
            signed = load - (1 << CDR_REG_W) if load >> (CDR_REG_W - 1) else load
            self.freq = clamp(signed, self.freq_max)
        elif ctrl.search and self.grid_load is not None:
            self.freq = self.grid_load
        elif not (ctrl.search or ctrl.sweep or tracking_kick
                  or over_limit and not leaning):
            self.freq = clamp(self.freq + integ, self.freq_max)
        self.grid_load = grid_value

        # edge 9: gating and loop filter terms
        valid = self.detect.valid
        total, moves, errors = self.detect.data if valid else (0, 0, 0)
        low = moves < ctrl.density_floor
        gated = not valid or low or ctrl.freeze or ctrl.manual or ctrl.sweep
        terms = loop_terms(0 if gated else total, ctrl, cfg.par)
        self.terms = Word(valid, terms + (errors if valid else cfg.par, not gated))
        rule = self.timing.cdr_low_density
        if rule == "valid":
            self.low_density = int(valid and low)
        elif rule == "gated":
            self.low_density = int(gated)
        elif valid:
            self.low_density = int(low)

        # edge 8: detector terms
        word = self.stage[1]
        if word.valid:
            assert dec_word.valid, "decisions out of step with the delayed y"
            y, ref, scaled = word.data
            total, moves, errors, self.last = cdr_detector(y, dec_word.data[0], ref, scaled,
                                                           self.last, ctrl.lock_error)
            self.detect = Word(True, (total, moves, errors))
        else:
            self.detect = INVALID
            self.last = (False,) + self.last[1:]

        # edge 7: the table scaled by the gain trim
        word = self.stage[0]
        if word.valid:
            y, ref = word.data
            word = Word(True, (y, ref, ref * (CDR_TRIM_BASE + ctrl.gain_trim)))

        # edge 6
        entry = Word(True, (y_word.data, reference)) if y_word.valid else INVALID
        self.stage = [entry, word]
