from dataclasses import dataclass, field, replace

import numpy as np

from gen_presets import read_package

# FIXED WIDTHS
ADAPT_FRAC = 15
GROUPS = 4
TURNS = 3  # the gain group takes the FFE group's turns
GROUP_FFE = 0
GROUP_TARGET = 1
GROUP_LEVELS = 2
GROUP_GAIN = 3
TAP_ACC_W = 25
TARGET_ACC_W = 24
LEVEL_ACC_W = 23
BANK_TIMER_MAX = (1 << 16) - 1
COUNT_MAX = (1 << 16) - 1
GEAR_MAX = 1 << 15
STREAK_MAX = 15
LOAD_WAIT = 4
SPACING = 24  # design level spacing, y LSB
RESET_ACC_LEVELS = (-3 * SPACING // 2, -SPACING // 2, SPACING // 2, 3 * SPACING // 2)
BLIND_LEVEL_WEIGHTS = (-3, -1, 1, 3)  # start-up moves of the four levels, in steps
TIE_SHIFT = 3  # the first pre-cursor steps 1/8 LSB an update
RESET_LIMITS = (-32 & 0x1FF) | 112 << 16  # adapt.TARGET_LIMITS: a held within -0.25 and 7/8

PRESETS = read_package()  # (taps, pre_taps): (tap rows, targets x128) of every preset


def preset_tap(cfg, preset, tap):
    return PRESETS[(cfg.taps, cfg.pre_taps)][0][preset][tap]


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


def shares_even(decisions, window):
    """Every level takes 15% to 35% of the decisions of a window of 2^window
    updates: 20 n within 3 W and 7 W."""
    size = 1 << window
    return all(3 * size <= 20 * n <= 7 * size for n in decisions)


def span_right(levels):
    """The outer span of the levels within D/8 of 3D."""
    return abs(int(levels[3]) - int(levels[0]) - 3 * SPACING) <= SPACING // 8


def window_good(still, ctrl, window_large, window_decisions, window_flips, levels, target, scaled):
    """Settle test of one closed window. With settle_errors 0 only the movement
    counts; otherwise the large errors, the level spread, the span while the
    gain group runs (scaled), the target's
    distance from its upper limit and the decisions must pass too. Decisions of
    random data are outer and change polarity on half of the updates and fall
    on every level a quarter of the time, and a wrong eye that the slicer error
    cannot show (decisions alternating on the inner levels at a near 1, or
    levels collapsed) misses these by far."""
    if ctrl.settle_errors == 0:
        return still
    allowed = ((1 << ctrl.settle_window) & COUNT_MAX) >> ctrl.settle_errors
    outer = window_decisions[0] + window_decisions[3]
    decisions = (within_quarters(outer, ctrl.settle_window)
                 and within_quarters(window_flips, ctrl.settle_window)
                 and shares_even(window_decisions, ctrl.settle_window))
    return (still and window_large <= allowed and even(levels) and (span_right(levels) or not scaled)
            and int(target) < ctrl.target_max and decisions)


def gain_taps(cfg, flat=False):
    """Taps of the gain group: the first pre-cursor and the main cursor, and
    the first post-cursor while preset 0's rules are in force (flat)."""
    return [cfg.pre_taps - 1, cfg.pre_taps] + ([cfg.pre_taps + 1] if flat else [])


def adapted_taps(cfg, flat=False):
    """Taps of the FFE group, all that the gain group does not hold."""
    return [t for t in range(cfg.taps) if t not in gain_taps(cfg, flat)]


def tap_group(cfg, t, flat=False):
    return GROUP_GAIN if t in gain_taps(cfg, flat) else GROUP_FFE


def signed9(value):
    value &= 0x1FF
    return value - 0x200 if value & 0x100 else value


def run_bits(ctrl, seq_freeze, dp_rst_n):
    """run(g) of every group from the inputs held before an edge."""
    return [int(dp_rst_n and not ctrl.freeze >> g & 1 and not seq_freeze >> g & 1)
            for g in range(GROUPS)]


@dataclass(frozen=True)
class AdaptCtrl:
    freeze: int = 0b1111
    step: tuple = (8, 8, 8, 8)
    bank_interval: int = 256
    settle_window: int = 10
    settle_limit: int = 1
    settle_count: int = 1
    settle_errors: int = 0
    blind: int = 0
    gear_step: int = 4
    gear_length: int = 0
    data_step: int = 6
    data: int = 0  # the sequencer's data mode, which gives the FFE group data_step
    target_min: int = -32
    target_max: int = 112

    @classmethod
    def of(cls, ctrl, interval, start=0x10040, seq_blind=0, limits=RESET_LIMITS, seq_data=0):
        """From the CTRL, INTERVAL, START and TARGET_LIMITS registers of the adapt block and the
        sequencer's start-up and data-mode bits.

        The default start word turns the gear off and takes one good window
        with no large-error test, the rule of the engine before START existed.
        """
        return cls(freeze=ctrl & 0xF,
                   step=(ctrl >> 8 & 0xF, ctrl >> 12 & 0xF, ctrl >> 16 & 0xF, ctrl >> 20 & 0xF),
                   bank_interval=interval & 0xFFFF, settle_window=ctrl >> 24 & 0xF,
                   settle_limit=ctrl >> 28 & 0xF, settle_count=start >> 16 & 0xF,
                   settle_errors=start >> 20 & 0xF, blind=int(bool(start & 1 or seq_blind)),
                   gear_step=start >> 4 & 0xF, gear_length=start >> 8 & 0xF,
                   data_step=start >> 12 & 0xF, data=int(bool(seq_data)),
                   target_min=signed9(limits), target_max=signed9(limits >> 16))


@dataclass(frozen=True)
class BankRequest:
    write: int = 0
    tap: int = 0
    value: int = 0
    swap: int = 0


@dataclass(frozen=True)
class LevelsRequest:
    level_write: int = 0  # one bit a level
    level_value: tuple = (0, 0, 0, 0)  # value of each written level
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
    steps: tuple = ()  # the step shift of every group, the gear applied, read before edge 9
    blind: int = 0
    couple: int = 0  # the gain group ran before edge 9
    sato: int = 0
    gain: int = 0
    large: int = 0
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
    decisions: list = field(default_factory=lambda: [0] * 4)  # decisions on each level, open window
    window_decisions: list = field(default_factory=lambda: [0] * 4)
    flips: int = 0            # polarity changes from the decision before, in the open window
    window_flips: int = 0
    streak: int = 0           # good windows in a row
    gear: int = 0             # applied updates since the load


class Adapt:
    """nrx_adapt: the sign-sign LMS engine for the FFE taps, the gain, the target and the levels."""

    def __init__(self, cfg):
        self.cfg = cfg
        self.flat = False  # preset 0 with the gain group running
        self.port_reset()

    @property
    def adapted(self):
        return adapted_taps(self.cfg, self.flat)

    @property
    def gain(self):
        return gain_taps(self.cfg, self.flat)

    def port_reset(self):
        cfg = self.cfg
        self.tap_acc = [0] * cfg.taps
        self.target_acc = 0
        self.level_acc = [v << ADAPT_FRAC for v in RESET_ACC_LEVELS]
        self.owns = [0] * GROUPS
        self.groups = [Group() for _ in range(GROUPS)]
        self.bounds = None  # settle_window and settle_errors, registered one edge ahead
        self.tie = (0, 0)  # signs of the first pre- and post-cursor ties, registered one edge ahead
        self.bank_timer = 0
        self.burst = None  # (copied bank, taps in order, groups copied, slot presented, every tap)
        self.restore = False  # a burst was cut since the last swap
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
        if group == GROUP_GAIN:
            return [self.tap_acc[t] >> ADAPT_FRAC for t in self.gain]
        if group == GROUP_TARGET:
            return [self.target_acc >> ADAPT_FRAC]
        return [acc >> ADAPT_FRAC for acc in self.level_acc]

    @property
    def tap(self):
        """Integer part of every tap accumulator."""
        return [acc >> ADAPT_FRAC for acc in self.tap_acc]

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

    def tie_sign(self, preset, tap):
        """Direction of a tied tap's step, p(t).c(0) - p(0).c(t)."""
        cfg = self.cfg
        main = cfg.pre_taps
        goal = (preset_tap(cfg, preset, tap) * (self.tap_acc[main] >> ADAPT_FRAC)
                - preset_tap(cfg, preset, main) * (self.tap_acc[tap] >> ADAPT_FRAC))
        return sign(goal)

    # CLOCK EDGE
    def edge(self, x_word, y_word, dec_word, table, low_density, active, ctrl, seq_freeze, dp_rst_n,
             preset=0):
        """One rising edge. Every argument is the value held before the edge.

        x_word, y_word and dec_word are the words on x_i, y_i and dec_i (Word,
        dec_word.data[0] the decisions), table the LevelTable on table_i,
        active the active bank, ctrl an AdaptCtrl, seq_freeze the sequencer's
        freeze bits and preset the chosen preset of the phase tie.
        """
        cfg = self.cfg
        run = run_bits(ctrl, seq_freeze, dp_rst_n)
        levels = IDLE_LEVELS
        # the window count and the settle test take settle_window and settle_errors as they were
        # before the last edge; no window closes on the first edge after a port reset
        held = self.bounds or (ctrl.settle_window, ctrl.settle_errors)
        self.bounds = (ctrl.settle_window, ctrl.settle_errors)
        settle_ctrl = replace(ctrl, settle_window=held[0], settle_errors=held[1])
        gear = self.groups[GROUP_FFE].gear
        self.flat = bool(run[GROUP_GAIN]) and preset == 0
        tie = self.tie
        self.tie = (self.tie_sign(preset, cfg.pre_taps - 1), self.tie_sign(0, cfg.pre_taps + 1))
        taps_before = self.tap
        live = [run[g] and self.groups[g].loaded for g in range(GROUPS)]
        load = [0] * GROUPS

        # edge 10: the word's turn updates its groups; a target turn in
        # start-up mode is lost, and so is a level turn while the gain group
        # owns the scale
        word = self.stages[9]
        updating = [False] * GROUPS
        if word is not None and word.valid and not low_density:
            for g in range(GROUPS):
                turn = GROUP_FFE if g == GROUP_GAIN else g
                if word.group == turn and run[g] and self.groups[g].loaded:
                    updating[g] = True
            updating[GROUP_TARGET] &= not word.blind
            updating[GROUP_LEVELS] &= not (word.blind and word.couple)

        for g in range(GROUPS):
            group = self.groups[g]
            if not run[g]:
                self.groups[g] = Group()
                continue
            if not group.loaded:
                if self.owns[g]:
                    group.wait += 1
                    if group.wait == LOAD_WAIT:
                        self._load(g, table, active)
                        load[g] = 1
                continue

            # settle test of a window closed at the last edge
            if group.closing:
                present = self.integers(g)
                still = all(abs(a - b) <= ctrl.settle_limit for a, b in zip(present, group.reference))
                good = window_good(still, settle_ctrl, group.window_large, group.window_decisions,
                                   group.window_flips, table.level, table.target, run[GROUP_GAIN])
                group.streak = min(group.streak + 1, STREAK_MAX) if good else 0
                group.settled = int(good and group.streak >= ctrl.settle_count)
                group.reference = present
                group.closing = False

            if updating[g]:
                written = self._apply(word, g, ctrl, tie)
                if g == GROUP_LEVELS or g == GROUP_TARGET:
                    levels = written
                if g == GROUP_FFE:
                    group.gear = min(group.gear + 1, GEAR_MAX)
                group.large += word.large
                group.flips += word.flip
                group.decisions[word.d1] += 1
                if group.count >= (1 << settle_ctrl.settle_window) - 1:
                    group.closing = True
                    group.count = 0
                    group.window_large, group.window_flips = group.large, group.flips
                    group.window_decisions = group.decisions
                    group.large = group.flips = 0
                    group.decisions = [0] * 4
                else:
                    group.count += 1

        self.bank = self._bank_edge(ctrl, run, live, load, taps_before, active)
        self.owns = run
        self.levels = levels
        self._pipeline_edge(x_word, y_word, dec_word, table, ctrl, dp_rst_n, gear, run)

    def _load(self, g, table, active):
        group = self.groups[g]
        group.loaded = True
        if g == GROUP_FFE or g == GROUP_GAIN:
            for t in (self.adapted if g == GROUP_FFE else self.gain):
                self.tap_acc[t] = int(active[t]) << ADAPT_FRAC
        elif g == GROUP_TARGET:
            self.target_acc = int(table.target) << ADAPT_FRAC
        else:
            self.level_acc = [int(v) << ADAPT_FRAC for v in table.level]
        group.reference = self.integers(g)

    def _bank_edge(self, ctrl, run, live, load, taps_before, active):
        """Bursts of the FFE and gain groups: the taps of the groups loaded at the start, in tap
        order, or every tap after a cut burst, those of the other groups with their active values."""
        cfg = self.cfg
        bank_run = run[GROUP_FFE] or run[GROUP_GAIN]
        groups = [g for g in (GROUP_FFE, GROUP_GAIN) if live[g]]
        # the longest burst of the live groups, whichever taps preset 0 gives the gain group
        longest = min(cfg.taps, sum(len(adapted_taps(cfg)) if g == GROUP_FFE else 3 for g in groups))
        if self.restore or (self.burst is not None and self.burst[4]):
            longest = cfg.taps
        interval = max(ctrl.bank_interval, longest)
        start = bool(groups) and self.bank_timer >= interval - 1
        cut = self.burst is not None and any(not run[g] for g in self.burst[2])
        ended = not bank_run or load[GROUP_FFE] or load[GROUP_GAIN] or cut
        # no burst starts at a cut, and the timer counts on through it
        if not bank_run or load[GROUP_FFE] or load[GROUP_GAIN] or (start and not ended):
            self.bank_timer = 0
        elif groups:
            self.bank_timer = min(self.bank_timer + 1, BANK_TIMER_MAX)
        full = self.restore
        if self.burst is not None:
            if ended:
                self.restore = True
            elif self.burst[3] == len(self.burst[1]) - 1:
                self.restore = False
        if ended:
            self.burst = None
        elif start:
            copied = [t for g in groups for t in (self.adapted if g == GROUP_FFE else self.gain)]
            copy = [taps_before[t] if t in copied else int(active[t]) for t in range(cfg.taps)]
            order = list(range(cfg.taps)) if full else sorted(copied)
            self.burst = (copy, order, groups, 0, full)
        elif self.burst is not None:
            copy, order, written, index, whole = self.burst
            self.burst = None if index == len(order) - 1 else (copy, order, written, index + 1, whole)
        if self.burst is None:
            return IDLE_BANK
        copy, order, _, index, _ = self.burst
        tap = order[index]
        return BankRequest(write=1, tap=tap, value=copy[tap], swap=int(index == len(order) - 1))

    def bank_request(self, ctrl, seq_freeze, dp_rst_n):
        """The bank request as the FFE takes it at the next edge, from the inputs held before
        that edge: the swap is dropped when the burst ends there."""
        if not self.bank.swap:
            return self.bank
        run = run_bits(ctrl, seq_freeze, dp_rst_n)
        load = [run[g] and not self.groups[g].loaded and self.owns[g]
                and self.groups[g].wait + 1 == LOAD_WAIT for g in (GROUP_FFE, GROUP_GAIN)]
        cut = any(not run[g] for g in self.burst[2])
        if not (run[GROUP_FFE] or run[GROUP_GAIN]) or any(load) or cut:
            return replace(self.bank, swap=0)
        return self.bank

    def _apply(self, word, g, ctrl, tie):
        step = 1 << (ADAPT_FRAC - word.steps[g])
        error = word.sato if word.blind else word.error_sign
        cfg = self.cfg
        if g == GROUP_FFE:
            for t in self.adapted:
                self.tap_acc[t] = saturate(self.tap_acc[t] - error * int(word.x_signs[t]) * step, TAP_ACC_W)
            return IDLE_LEVELS
        if g == GROUP_GAIN:
            main, first = cfg.pre_taps, cfg.pre_taps - 1
            self.tap_acc[main] = saturate(self.tap_acc[main] - error * int(word.x_signs[main]) * step,
                                          TAP_ACC_W)
            self.tap_acc[first] = saturate(self.tap_acc[first] + tie[0] * (1 << (ADAPT_FRAC - TIE_SHIFT)),
                                           TAP_ACC_W)
            if self.flat:
                post = cfg.pre_taps + 1
                self.tap_acc[post] = saturate(self.tap_acc[post] + tie[1] * (1 << (ADAPT_FRAC - TIE_SHIFT)),
                                              TAP_ACC_W)
            return IDLE_LEVELS
        if g == GROUP_TARGET and self.flat:
            # preset 0 holds the target, and the turn still counts for the settle windows
            return IDLE_LEVELS
        if g == GROUP_TARGET:
            value = self.target_acc + error * word.level_sign * step
            low, high = ctrl.target_min << ADAPT_FRAC, ctrl.target_max << ADAPT_FRAC
            self.target_acc = low if value < low else high if value > high else value
            return LevelsRequest(target_write=1, target_value=self.target_acc >> ADAPT_FRAC)
        if word.blind:
            for m, weight in enumerate(BLIND_LEVEL_WEIGHTS):
                self.level_acc[m] = saturate(self.level_acc[m] + weight * word.gain * step, LEVEL_ACC_W)
            written = [word.slot % 4]
        elif word.couple and word.d1 in (0, 3):
            # both outer levels move, or neither when one would saturate
            moved = [self.level_acc[m] + error * step for m in (0, 3)]
            if all(saturate(v, LEVEL_ACC_W) == v for v in moved):
                self.level_acc[0], self.level_acc[3] = moved
            written = [0, 3]
        else:
            self.level_acc[word.d1] = saturate(self.level_acc[word.d1] + error * step, LEVEL_ACC_W)
            written = [word.d1]
        value = [self.level_acc[m] >> ADAPT_FRAC if m in written else 0 for m in range(4)]
        return LevelsRequest(level_write=sum(1 << m for m in written), level_value=tuple(value))

    def _pipeline_edge(self, x_word, y_word, dec_word, table, ctrl, dp_rst_n, gear, run):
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
        # start-up signs, the large-error flag, the coupling and the step
        # shifts with the gear
        word = stages[8]
        if word is not None:
            error = word.y - int(table.reference[word.d0][word.d1])
            word.error_sign = sign(error)
            word.level_sign = sign(int(table.level[word.d0]))
            level = [int(v) for v in table.level]
            word.large = int(4 * abs(error) > level[2] - level[1])
            _, word.flip = decision_marks(word.d1, word.d0)
            word.blind = ctrl.blind
            word.couple = run[GROUP_GAIN]
            z = error + level[word.d1]
            outer = int(table.threshold[0] if z < 0 else table.threshold[2])
            word.sato = sign(z - outer)
            word.gain = word.error_sign if word.d1 >= 2 else -word.error_sign
            geared = ctrl.gear_length != 0 and gear < 1 << ctrl.gear_length
            steps = list(ctrl.step)
            if geared:
                steps[GROUP_FFE] = ctrl.gear_step
            elif ctrl.data:
                steps[GROUP_FFE] = ctrl.data_step
            word.steps = tuple(steps)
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
        self.turn = (self.turn + 1) % TURNS

        # edge 3: signs of x
        self.signs = [ahead, self.signs[0]]
        self.stages = new
