from dataclasses import dataclass, field

import numpy as np

# FIXED WIDTHS
ADAPT_FRAC = 15
GROUPS = 3
GROUP_FFE = 0
GROUP_TARGET = 1
GROUP_LEVELS = 2
TAP_ACC_W = 25
TARGET_ACC_W = 24
LEVEL_ACC_W = 23
BANK_TIMER_MAX = (1 << 16) - 1
COUNT_MAX = (1 << 16) - 1
GEAR_MAX = 1 << 15
STREAK_MAX = 15
LOAD_WAIT = 4
RESET_ACC_LEVELS = (-96, -32, 32, 96)
BLIND_LEVEL_WEIGHTS = (-3, -1, 1, 3)  # start-up moves of the four levels, in steps


def saturate(value, width):
    return max(-(1 << (width - 1)), min((1 << (width - 1)) - 1, value))


def sign(value):
    return (value > 0) - (value < 0)


def even(levels):
    """Every level spacing above 0 and none more than twice another."""
    spacing = [int(levels[m + 1]) - int(levels[m]) for m in range(3)]
    return min(spacing) > 0 and 2 * min(spacing) >= max(spacing)


def decision_marks(d1, d0):
    """Outer decision and polarity change of one update, for the decision test."""
    return int(d1 in (0, 3)), int((d1 >= 2) != (d0 >= 2))


def within_quarters(count, window):
    """A count of a window of 2^window updates from a quarter to three quarters of it."""
    size = 1 << window
    quarter = size >> 2
    return quarter <= count <= size - quarter


def window_good(still, ctrl, window_large, window_outer, window_flips, levels):
    """Settle test of one closed window. With settle_errors 0 only the movement
    counts; otherwise the large errors, the level spread and the decisions must
    pass too. Decisions of random data are outer and change polarity on half of
    the updates, and a wrong eye that the slicer error cannot show (decisions
    alternating on the inner levels at a near 1, or levels collapsed) misses one
    of the two by far."""
    if ctrl.settle_errors == 0:
        return still
    allowed = ((1 << ctrl.settle_window) & COUNT_MAX) >> ctrl.settle_errors
    decisions = (within_quarters(window_outer, ctrl.settle_window)
                 and within_quarters(window_flips, ctrl.settle_window))
    return still and window_large <= allowed and even(levels) and decisions


def adapted_taps(cfg):
    return [t for t in range(cfg.taps) if t not in (cfg.pre_taps, cfg.pre_taps - 1)]


@dataclass(frozen=True)
class AdaptCtrl:
    freeze: int = 0b111
    step: tuple = (8, 8, 8)
    bank_interval: int = 256
    settle_window: int = 10
    settle_limit: int = 1
    settle_count: int = 1
    settle_errors: int = 0
    blind: int = 0
    gear_step: int = 4
    gear_length: int = 0

    @classmethod
    def of(cls, ctrl, interval, start=0x10040, seq_blind=0):
        """From the CTRL, INTERVAL and START registers of the adapt block and the sequencer's start-up bit.

        The default start word turns the gear off and takes one good window
        with no large-error test, the rule of the engine before START existed.
        """
        return cls(freeze=ctrl & 7, step=(ctrl >> 8 & 0xF, ctrl >> 12 & 0xF, ctrl >> 16 & 0xF),
                   bank_interval=interval & 0xFFFF, settle_window=ctrl >> 24 & 0xF,
                   settle_limit=ctrl >> 28 & 0xF, settle_count=start >> 16 & 0xF,
                   settle_errors=start >> 20 & 0xF, blind=int(bool(start & 1 or seq_blind)),
                   gear_step=start >> 4 & 0xF, gear_length=start >> 8 & 0xF)


@dataclass(frozen=True)
class BankRequest:
    write: int = 0
    tap: int = 0
    value: int = 0
    swap: int = 0


@dataclass(frozen=True)
class LevelsRequest:
    level_write: int = 0  # one bit a level
    level_value: int = 0
    target_write: int = 0
    target_value: int = 0


IDLE_BANK = BankRequest()
IDLE_LEVELS = LevelsRequest()


@dataclass
class Slot:
    """One word in flight through the engine, from edge 4 on."""
    slot: int
    group: int
    x_signs: np.ndarray
    y: int = 0
    valid: bool = False
    d1: int = 0
    d0: int = 0
    error_sign: int = 0
    level_sign: int = 0
    step: int = 0  # the step shift of the group, from the gear, read before edge 9
    blind: int = 0
    sato: int = 0
    gain: int = 0
    large: int = 0
    outer: int = 0
    flip: int = 0


@dataclass
class Group:
    loaded: bool = False
    wait: int = 0
    count: int = 0            # applied updates in the settle window
    closing: bool = False     # the window closed at the last edge
    settled: int = 0
    reference: list = field(default_factory=list)
    large: int = 0            # large errors in the open window
    window_large: int = 0     # large errors of the window that closed
    outer: int = 0            # outer decisions in the open window
    window_outer: int = 0
    flips: int = 0            # polarity changes from the decision before, in the open window
    window_flips: int = 0
    streak: int = 0           # good windows in a row
    gear: int = 0             # applied updates since the load


class Adapt:
    """nrx_adapt: the sign-sign LMS engine for the FFE taps, the target and the levels."""

    def __init__(self, cfg):
        self.cfg = cfg
        self.adapted = adapted_taps(cfg)
        self.port_reset()

    def port_reset(self):
        cfg = self.cfg
        self.tap_acc = {t: 0 for t in self.adapted}
        self.target_acc = 0
        self.level_acc = [v << ADAPT_FRAC for v in RESET_ACC_LEVELS]
        self.owns = [0] * GROUPS
        self.groups = [Group() for _ in range(GROUPS)]
        self.bank_timer = 0
        self.burst = None  # (copied integer parts, index of the next write)
        self.bank = IDLE_BANK
        self.levels = IDLE_LEVELS
        self.slot = 0
        self.turn = 0
        self.signs = [np.zeros(cfg.par, dtype=np.int64)] * 2  # words n and n-1 at edge 3
        self.stages = {edge: None for edge in (4, 5, 6, 7, 8, 9)}
        self.seed = 0

    # VALUES
    def integers(self, group):
        if group == GROUP_FFE:
            return [self.tap_acc[t] >> ADAPT_FRAC for t in self.adapted]
        if group == GROUP_TARGET:
            return [self.target_acc >> ADAPT_FRAC]
        return [acc >> ADAPT_FRAC for acc in self.level_acc]

    @property
    def tap(self):
        """Integer part of every tap accumulator, 0 for the held taps."""
        return [self.tap_acc[t] >> ADAPT_FRAC if t in self.tap_acc else 0 for t in range(self.cfg.taps)]

    @property
    def target(self):
        return self.target_acc >> ADAPT_FRAC

    @property
    def level(self):
        return [acc >> ADAPT_FRAC for acc in self.level_acc]

    @property
    def running(self):
        return list(self.owns)

    @property
    def settled(self):
        return [group.settled for group in self.groups]

    # CLOCK EDGE
    def edge(self, x_word, y_word, dec_word, table, low_density, active, ctrl, seq_freeze, dp_rst_n):
        """One rising edge. Every argument is the value held before the edge.

        x_word, y_word and dec_word are the words on x_i, y_i and dec_i (Word,
        dec_word.data[0] the decisions), table the LevelTable on table_i,
        active the active bank, ctrl an AdaptCtrl and seq_freeze the
        sequencer's freeze bits.
        """
        cfg = self.cfg
        run = [int(dp_rst_n and not ctrl.freeze >> g & 1 and not seq_freeze >> g & 1)
               for g in range(GROUPS)]
        bank = IDLE_BANK
        levels = IDLE_LEVELS
        gears = [group.gear for group in self.groups]

        # edge 10: update of the word's group; a target turn in start-up mode is lost
        word = self.stages[9]
        update = None
        if word is not None and word.valid and not low_density:
            g = word.group
            if run[g] and self.groups[g].loaded and not (word.blind and g == GROUP_TARGET):
                update = word

        for g in range(GROUPS):
            group = self.groups[g]
            if not run[g]:
                self.groups[g] = Group()
                if g == GROUP_FFE:
                    self.bank_timer = 0
                    self.burst = None
                continue
            if not group.loaded:
                if self.owns[g]:
                    group.wait += 1
                    if group.wait == LOAD_WAIT:
                        self._load(g, table, active)
                continue

            # settle test of a window closed at the last edge
            if group.closing:
                present = self.integers(g)
                still = all(abs(a - b) <= ctrl.settle_limit for a, b in zip(present, group.reference))
                good = window_good(still, ctrl, group.window_large, group.window_outer,
                                   group.window_flips, table.level)
                group.streak = min(group.streak + 1, STREAK_MAX) if good else 0
                group.settled = int(good and group.streak >= ctrl.settle_count)
                group.reference = present
                group.closing = False

            if g == GROUP_FFE:
                bank = self._bank_edge(ctrl)

            if update is not None and update.group == g:
                levels = self._apply(update)
                group.gear = min(group.gear + 1, GEAR_MAX)
                group.large = min(group.large + update.large, COUNT_MAX)
                group.outer = min(group.outer + update.outer, COUNT_MAX)
                group.flips = min(group.flips + update.flip, COUNT_MAX)
                if group.count >= (1 << ctrl.settle_window) - 1:
                    group.closing = True
                    group.count = 0
                    group.window_large, group.window_outer = group.large, group.outer
                    group.window_flips = group.flips
                    group.large = group.outer = group.flips = 0
                else:
                    group.count += 1

        self.owns = run
        self.bank = bank
        self.levels = levels
        self._pipeline_edge(x_word, y_word, dec_word, table, ctrl, dp_rst_n, gears)

    def _load(self, g, table, active):
        group = self.groups[g]
        group.loaded = True
        if g == GROUP_FFE:
            for t in self.adapted:
                self.tap_acc[t] = int(active[t]) << ADAPT_FRAC
            self.bank_timer = 0
            self.burst = None
        elif g == GROUP_TARGET:
            self.target_acc = int(table.target) << ADAPT_FRAC
        else:
            self.level_acc = [int(v) << ADAPT_FRAC for v in table.level]
        group.reference = self.integers(g)

    def _bank_edge(self, ctrl):
        adapted = self.adapted
        interval = max(ctrl.bank_interval, len(adapted))
        if self.bank_timer >= interval - 1:
            self.burst = ([self.tap_acc[t] >> ADAPT_FRAC for t in adapted], 0)
            self.bank_timer = 0
        else:
            self.bank_timer = min(self.bank_timer + 1, BANK_TIMER_MAX)
        if self.burst is None:
            return IDLE_BANK
        copy, index = self.burst
        last = index == len(adapted) - 1
        self.burst = None if last else (copy, index + 1)
        return BankRequest(write=1, tap=adapted[index], value=copy[index], swap=int(last))

    def _apply(self, word):
        step = 1 << (ADAPT_FRAC - word.step)
        error = word.sato if word.blind else word.error_sign
        if word.group == GROUP_FFE:
            for t in self.adapted:
                self.tap_acc[t] = saturate(self.tap_acc[t] - error * int(word.x_signs[t]) * step, TAP_ACC_W)
            return IDLE_LEVELS
        if word.group == GROUP_TARGET:
            self.target_acc = saturate(self.target_acc + error * word.level_sign * step, TARGET_ACC_W)
            return LevelsRequest(target_write=1, target_value=self.target_acc >> ADAPT_FRAC)
        if word.blind:
            for m, weight in enumerate(BLIND_LEVEL_WEIGHTS):
                self.level_acc[m] = saturate(self.level_acc[m] + weight * word.gain * step, LEVEL_ACC_W)
            m = word.slot % 4
            return LevelsRequest(level_write=1 << m, level_value=self.level_acc[m] >> ADAPT_FRAC)
        acc = saturate(self.level_acc[word.d1] + error * step, LEVEL_ACC_W)
        self.level_acc[word.d1] = acc
        return LevelsRequest(level_write=1 << word.d1, level_value=acc >> ADAPT_FRAC)

    def _pipeline_edge(self, x_word, y_word, dec_word, table, ctrl, dp_rst_n, gears):
        cfg = self.cfg
        par = cfg.par
        if not dp_rst_n:
            self.slot = 0
            self.turn = 0
            self.signs = [np.zeros(par, dtype=np.int64)] * 2
            self.stages = {edge: None for edge in self.stages}
            self.seed = 0
            return
        stages = self.stages
        new = {}

        # edge 9: error and level signs from the table of this cycle, the
        # start-up signs, the large-error flag and the step shift of the gear
        word = stages[8]
        if word is not None:
            error = word.y - int(table.reference[word.d0][word.d1])
            word.error_sign = sign(error)
            word.level_sign = sign(int(table.level[word.d0]))
            level = [int(v) for v in table.level]
            word.large = int(4 * abs(error) > level[2] - level[1])
            word.outer, word.flip = decision_marks(word.d1, word.d0)
            word.blind = ctrl.blind
            z = error + level[word.d1]
            outer = int(table.threshold[0] if z < 0 else table.threshold[2])
            word.sato = sign(z - outer)
            word.gain = word.error_sign if word.d1 >= 2 else -word.error_sign
            geared = ctrl.gear_length != 0 and gears[word.group] < 1 << ctrl.gear_length
            word.step = ctrl.gear_step if geared else ctrl.step[word.group]
        new[9] = word

        # edge 8: decisions, valid and seed
        word = stages[7]
        if word is not None:
            word.valid = bool(dec_word.valid)
            if dec_word.valid:
                decisions = dec_word.data[0]
                k = word.slot
                word.d1 = int(decisions[k])
                word.d0 = int(decisions[k - 1]) if k else self.seed
        if dec_word.valid:
            self.seed = int(dec_word.data[0][-1])
        new[8] = word

        new[7] = stages[6]

        # edge 6: the slot's y
        word = stages[5]
        if word is not None and y_word.valid:
            word.y = int(y_word.data[word.slot])
        new[6] = word

        new[5] = stages[4]

        # edge 4: slot, turn and the x signs of the slot, word n+1 from x_i
        ahead = np.sign(np.asarray(x_word.data, dtype=np.int64)) if x_word.valid else np.zeros(par, np.int64)
        stream = np.concatenate([self.signs[1], self.signs[0], ahead])
        k = self.slot
        index = par + k + cfg.pre_taps - np.arange(cfg.taps)
        new[4] = Slot(slot=k, group=self.turn, x_signs=stream[index])
        self.slot = (self.slot + 1) % par
        self.turn = (self.turn + 1) % GROUPS

        # edge 3: signs of x
        self.signs = [ahead, self.signs[0]]
        self.stages = new
