from dataclasses import dataclass

import numpy as np

from pipeline import INVALID, Word

# FIXED WIDTHS
CDR_FRAC = 16
CDR_PHASE_W = 22
CDR_REG_W = 24
CDR_FREQ_MAX = 161061  # floor(2.4576 * 2^16), 300 ppm in code steps a word
CDR_PROP_MAX = 4 * (1 << CDR_FRAC) - CDR_FREQ_MAX
CDR_MAX_STEP = 4
CDR_FAIL_MAX = (1 << 24) - 1


def clamp(value, limit):
    return max(-limit, min(limit, value))


@dataclass(frozen=True)
class CdrCtrl:
    manual: int
    freeze: int
    integral_en: int
    search: int
    manual_code: int
    kp: int
    ki: int
    density_floor: int
    lock_error: int
    search_step: int
    search_dwell: int
    lock_limit: int

    @classmethod
    def of(cls, fields):
        ctrl = fields.cdr_ctrl
        shifts = ctrl >> 16 if ctrl >> 2 & 1 else ctrl >> 24
        return cls(manual=ctrl & 1, freeze=ctrl >> 1 & 1, integral_en=ctrl >> 3 & 1,
                   search=ctrl >> 4 & 1, manual_code=ctrl >> 8 & 0x3F,
                   kp=shifts & 0xF, ki=shifts >> 4 & 0xF,
                   density_floor=fields.cdr_density & 0xFF,
                   lock_error=fields.cdr_density >> 8 & 0xFF,
                   search_step=fields.cdr_search & 0xFFFF,
                   search_dwell=fields.cdr_search >> 16 & 0xFFFF,
                   lock_limit=fields.cdr_lock & 0xFFFF)


def cdr_detector(y, dec, reference, last, lock_error):
    """Detector sum S, transition count T and slicer-error count of one word.

    last is (valid, y, decision, reference) of slot P-1 of the previous word.
    """
    prev_valid, prev_y, prev_dec, prev_ref = last
    y = np.asarray(y, dtype=np.int64)
    dec = np.asarray(dec, dtype=np.int64)
    dec_before = np.concatenate([[prev_dec], dec[:-1]])
    ref = reference[dec_before, dec]
    y_before = np.concatenate([[prev_y], y[:-1]])
    ref_before = np.concatenate([[prev_ref], ref[:-1]])
    term = y * ref_before - y_before * ref
    moved = dec_before != dec
    if not prev_valid:
        term[0] = 0
        moved[0] = False
    errors = int(np.count_nonzero(np.abs(y - ref) > lock_error))
    return int(term.sum()), int(np.count_nonzero(moved)), errors, (True, int(y[-1]), int(dec[-1]),
                                                                    int(ref[-1]))


@dataclass
class Search:
    active: bool = False
    locked: bool = False
    index: int = 0
    failures: int = 0
    magnitude: int = 0
    negative: bool = False

    @property
    def value(self):
        return -self.magnitude if self.negative else self.magnitude

    def next_point(self, step):
        if self.magnitude and not self.negative:
            self.negative = True
            return
        magnitude = self.magnitude + step
        self.magnitude = magnitude if magnitude <= CDR_FREQ_MAX else 0
        self.negative = False


class Cdr:
    """nrx_cdr with the slip delay line of nrx_demap."""

    def __init__(self, cfg, timing):
        self.cfg = cfg
        self.timing = timing
        self.port_reset()

    def port_reset(self):
        self.theta = 0
        self.freq = 0
        self.wrap = (0, 0)  # (event, repeat) registered with the code
        self.low_density = 0
        self.last = (False, 0, 0, 0)
        self.datapath_reset()

    def datapath_reset(self):
        self.stage = [INVALID, INVALID]  # y and reference at edges 6 and 7
        self.detect = INVALID            # edge 8
        self.terms = INVALID             # edge 9
        self.last = (False,) + self.last[1:]
        self.search = Search()
        self.slip_line = [(0, 0)] * (self.cfg.slip_delay - 1)
        self.slip = (0, 0)

    @property
    def code(self):
        return self.theta >> CDR_FRAC

    @property
    def status(self):
        return self.code | self.low_density << 8 | int(self.search.locked) << 9

    def hold(self):
        self.wrap = (0, 0)

    def edge(self, y_word, dec_word, reference, ctrl, load):
        cfg = self.cfg

        # slip delay line into the PCS register
        self.slip = self.slip_line[-1]
        self.slip_line = [self.wrap] + self.slip_line[:-1]

        # edge 10: phase, wrap, search and frequency
        prop, integ, failures = self.terms.data if self.terms.valid else (0, 0, cfg.par)
        if ctrl.manual:
            step = clamp(((ctrl.manual_code - self.code + 32) & 63) - 32, CDR_MAX_STEP)
            total = self.theta + (step << CDR_FRAC)
        else:
            total = self.theta + prop + self.freq
        if total >= 1 << CDR_PHASE_W:
            self.wrap = (1, 1)
        elif total < 0:
            self.wrap = (1, 0)
        else:
            self.wrap = (0, 0)
        self.theta = total & ((1 << CDR_PHASE_W) - 1)

        search = self.search
        if not ctrl.search:
            self.search = Search()
        elif not search.active:
            self.search = Search(active=True)
        elif not search.locked:
            dwell = max(ctrl.search_dwell, 1)
            last = search.index >= dwell - 1
            before = search.failures
            if search.index >= dwell >> 1:
                search.failures = min(search.failures + failures, CDR_FAIL_MAX)
            tested = search.failures if self.timing.search_counts_last_edge else before
            if not last:
                search.index += 1
            elif tested <= ctrl.lock_limit:
                search.locked = True
            else:
                search.next_point(ctrl.search_step)
                search.index = 0
                search.failures = 0

        if load is not None:
            load &= (1 << CDR_REG_W) - 1
            signed = load - (1 << CDR_REG_W) if load >> (CDR_REG_W - 1) else load
            self.freq = clamp(signed, CDR_FREQ_MAX)
        elif ctrl.search:
            self.freq = self.search.value
        else:
            self.freq = clamp(self.freq + integ, CDR_FREQ_MAX)

        # edge 9: gating and loop filter terms
        valid = self.detect.valid
        total, moves, errors = self.detect.data if valid else (0, 0, 0)
        low = moves < ctrl.density_floor
        gated = not valid or low or ctrl.freeze or ctrl.manual
        detector = 0 if gated else total
        prop = clamp(detector >> ctrl.kp, CDR_PROP_MAX)
        # the integral term rounds half up so that the frequency settles unbiased
        half = 1 << ctrl.ki >> 1
        integ = detector + half >> ctrl.ki if ctrl.integral_en and not ctrl.search else 0
        self.terms = Word(valid, (prop, integ, errors if valid else cfg.par))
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
            y, ref = word.data
            total, moves, errors, self.last = cdr_detector(y, dec_word.data[0], ref, self.last,
                                                           ctrl.lock_error)
            self.detect = Word(True, (total, moves, errors))
        else:
            self.detect = INVALID
            self.last = (False,) + self.last[1:]

        # edges 6 and 7
        entry = Word(True, (y_word.data, reference)) if y_word.valid else INVALID
        self.stage = [entry, self.stage[0]]
