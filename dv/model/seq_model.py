from dataclasses import dataclass

# STATES
IDLE, DETECT, AGC, PRESET, FREQ, PHASE, ADAPT, DATA, FAIL = range(9)
STATE_NAMES = ("IDLE", "DETECT", "AGC", "PRESET", "FREQ", "PHASE", "ADAPT", "DATA", "FAIL")
ACQUIRING = range(DETECT, ADAPT + 1)
STEPS = 6

FAIL_NONE, FAIL_STEP, FAIL_LIMIT = 0, 1, 2

STEP_TIMER_MAX = (1 << 16) - 1
ACQ_TIMER_MAX = (1 << 32) - 1
ADC_ALL = 0b111  # sub-ADC loops: bit 0 offset, 1 gain, 2 skew

# PRESET SCAN
PRESETS = 4
PRESET_WORDS = 64
PRESET_SKIP = 8
FAIL_MAX = (1 << 8) - 1  # score of a preset without a dense window, and the top of a sum
SCORE_SLOTS = 32  # slots of a scored window at least
LOAD_DELAY = 8  # cycles from a load command to the failure count of the first word it shapes
SCAN_WORDS = PRESETS * PRESET_WORDS
SCAN_LAST = SCAN_WORDS + LOAD_DELAY - 1

# PRESET SCALE
COEF_MAX = (1 << 9) - 1
SCALE_INDEX_MAX = (1 << 8) - 1  # mean magnitude in half LSB


SCALE_BAND_SHIFT = 3
SCALE_DELAY = 4  # edges from a sampled window amplitude to a load that carries it


def scaled_main(product, shift):
    """Main cursor of a registered product of a preset's scale and the reciprocal."""
    return min((product + (1 << (shift - 1))) >> shift, COEF_MAX)


def banded_main(value, main):
    """A scaled main cursor within main >> 3 of the table's main cursor, or 0 for a
    window mean below the floor, keeps the table's."""
    return main if value == 0 or abs(value - main) <= main >> SCALE_BAND_SHIFT else value


def scale_index(amplitude):
    """Reciprocal table entry of a window amplitude with 8 fraction bits."""
    return min(amplitude >> 7, SCALE_INDEX_MAX)


@dataclass(frozen=True)
class SeqCmd:
    """What the sequencer drives from its modes register while it is enabled."""
    data_mode: int
    agc_run: int
    agc_hold: int      # the gain loop keeps to its data-mode rule
    frozen: int        # every adaptation group frozen (1) or every group running (0)
    cdr_freeze: int
    cdr_fast: int
    cdr_integral: int
    cdr_search: int
    cdr_sweep: int
    cdr_trust: int
    adc_freeze: int    # bit 0 offset, 1 gain, 2 skew


# data mode, agc run, agc hold, frozen, CDR freeze, fast, integral, search, sweep, trust,
# sub-ADC freezes
_DRIVE = {
    IDLE: (0, 0, 0, 1, 1, 1, 0, 0, 0, 0, 0b111),
    DETECT: (0, 0, 0, 1, 1, 1, 0, 0, 0, 0, 0b111),
    FAIL: (0, 0, 0, 1, 1, 1, 0, 0, 0, 0, 0b111),
    AGC: (0, 1, 0, 1, 1, 1, 0, 0, 0, 0, 0b100),
    PRESET: (0, 1, 1, 1, 1, 1, 0, 0, 1, 0, 0b100),
    FREQ: (0, 1, 1, 1, 0, 1, 0, 1, 0, 0, 0b100),
    PHASE: (0, 1, 1, 1, 0, 1, 1, 0, 0, 0, 0b100),
    ADAPT: (0, 1, 1, 0, 0, 0, 1, 0, 0, 1, 0b000),
    DATA: (1, 1, 1, 0, 0, 0, 1, 0, 0, 1, 0b000),
}
DRIVE = {state: SeqCmd(*row) for state, row in _DRIVE.items()}


@dataclass
class SeqInputs:
    """Everything the sequencer samples at an edge."""
    enable: int = 0
    restart: int = 0
    signal_detect: int = 0
    agc_settled: int = 0
    search_locked: int = 0
    phase_locked: int = 0
    adapt_settled: int = 0    # bit g for group g
    software_freeze: int = 0  # bit g for group g
    timeout: tuple = (16384, 8192, 1024, 19968, 4096, 24576)
    acq_limit: int = 40000
    preset_force: int = 0
    preset: int = 0
    word_failures: int = 0    # slots of the clock recovery's last word that failed the lock test
    low_density: int = 0      # the clock recovery's density flag, one word ahead of word_failures
    amplitude: int = 0        # the gain loop's last window amplitude, 8 fraction bits


class Seq:
    """nrx_seq: start-up, preset scan, relock and failure."""

    def __init__(self, groups=3, par=128, scales=None):
        """scales is (preset scales, reciprocal table, shift, table main cursors) of the preset package,
        None for a sequencer whose loads are checked by index alone (main cursor 0)."""
        self.groups = groups
        self.scales = scales
        self.score_words = max(1, SCORE_SLOTS // par)
        self.all_frozen = (1 << groups) - 1
        self.port_reset()

    def port_reset(self):
        self.preset_stat = 0
        self.datapath_reset()

    def datapath_reset(self):
        self.state = IDLE
        self.step_timer = 0
        self.acq_timer = 0
        self.rearm = 0
        self.fail_state = IDLE
        self.fail_cause = FAIL_NONE
        self.fail_event = 0
        self.relock = 0
        self.data_event = 0
        self.low = 0
        self.low_word = 0  # density flag of the word of the failure count
        self.run = 0  # dense words of the preset in a row, up to score_words
        self.history = [0] * (self.score_words - 1)  # counts of the words before, newest first
        self.best_score = 0
        self.best = 0
        self.load = None  # preset index of the load command, None for none
        self.load_main = 0  # main cursor of the load command
        self.reciprocal = 0
        self.products = [0] * PRESETS  # scale times reciprocal of every preset
        self.scaled = [0] * PRESETS  # scaled main cursor of every preset
        self.mains = [0] * PRESETS  # the same, or the table's within the band
        self.mean_age = 0  # edges in a row that sampled a window mean, up to SCALE_DELAY
        self.scale_ready = False  # the main cursors hold a window mean at this edge

    @property
    def failed(self):
        return int(self.state == FAIL)

    def command(self, enable):
        return DRIVE[self.state] if enable else None  # the register fields drive the lane

    def preset_load(self, enable):
        """Preset index loaded at the next edge, or None."""
        return self.load if enable else None

    def preset_main(self, enable):
        """Main cursor of the load at the next edge, or None."""
        return self.load_main if enable and self.load is not None else None

    def scale_edge(self, amplitude):
        """The reciprocal and main cursor registers, which follow the gain loop's window."""
        mains = self.mains
        if self.scales is not None:
            scales, reciprocals, shift, tables = self.scales
            self.mains = [banded_main(value, main) for value, main in zip(self.scaled, tables)]
            self.scaled = [scaled_main(product, shift) for product in self.products]
            self.products = [scale * self.reciprocal for scale in scales]
            self.reciprocal = reciprocals[scale_index(amplitude)]
        return mains

    def disabled_freeze(self, adapt_manual):
        """The adaptation freezes of a disabled sequencer: all set unless
        adapt_manual leaves them to the software bits."""
        return 0 if adapt_manual else self.all_frozen

    def adapt_freeze(self, enable, adapt_manual):
        cmd = self.command(enable)
        if cmd is None:
            return self.disabled_freeze(adapt_manual)
        return self.all_frozen if cmd.frozen else 0

    def agc_run(self, enable, adapt_manual):
        """The gain loop's run command: held by a disabled sequencer unless
        adapt_manual hands the loop to its own fields."""
        cmd = self.command(enable)
        return cmd.agc_run if cmd else int(bool(adapt_manual))

    def adc_freeze(self, enable, adc_manual, software_freeze):
        """The sub-ADC loop freezes in use: the sequencer's while it is
        enabled and adc_manual is 0, else the software bits."""
        cmd = self.command(enable)
        if cmd is None or adc_manual:
            return software_freeze
        return cmd.adc_freeze

    def agc_hold(self, enable, manual_data_mode):
        """The gain loop's data-mode rule: from PRESET on while enabled, else
        the software data mode."""
        cmd = self.command(enable)
        return cmd.agc_hold if cmd else int(bool(manual_data_mode))

    def update_hold(self, enable, low_density):
        return int(bool(enable) and self.state == DATA and bool(low_density))

    def step_condition(self, state, inputs):
        if state == DETECT:
            return inputs.signal_detect
        if state == AGC:
            return bool(inputs.agc_settled) and self.scale_ready
        if state == PRESET:
            return inputs.preset_force or self.step_timer == SCAN_LAST
        if state == FREQ:
            return inputs.search_locked
        if state == PHASE:
            return inputs.phase_locked
        done = (inputs.adapt_settled | inputs.software_freeze) & self.all_frozen
        return done == self.all_frozen

    def next_state(self, inputs):
        """(next state, clear both timers, relock, failure cause)."""
        state = self.state
        sd = inputs.signal_detect
        if not inputs.enable:
            return IDLE, False, False, FAIL_NONE
        if inputs.restart:
            return DETECT, True, False, FAIL_NONE
        if state == IDLE:
            return DETECT, True, False, FAIL_NONE
        if state == FAIL:
            if sd and self.rearm:
                return DETECT, True, False, FAIL_NONE
            return FAIL, False, False, FAIL_NONE
        if state == DATA:
            return (DETECT, False, True, FAIL_NONE) if not sd else (DATA, False, False, FAIL_NONE)
        if self.acq_timer >= inputs.acq_limit:
            return FAIL, False, False, FAIL_LIMIT
        if state != DETECT and not sd:
            return DETECT, False, True, FAIL_NONE
        if self.step_condition(state, inputs):
            return state + 1, False, False, FAIL_NONE
        timeout = inputs.timeout[state - DETECT]
        if timeout and self.step_timer >= timeout:
            if state == AGC:
                return PRESET, False, False, FAIL_NONE
            if state == PHASE:
                return FREQ, False, False, FAIL_NONE
            return FAIL, False, False, FAIL_STEP
        return state, False, False, FAIL_NONE

    def score(self, failures, low_word):
        """The scan's low and best registers at an edge, from the state before it.
        A window scores the failures of its score_words words, and a window
        with a word below the density floor is not scored."""
        time = self.step_timer - LOAD_DELAY
        word, preset = time % PRESET_WORDS, time // PRESET_WORDS
        if (self.state != PRESET or not LOAD_DELAY <= self.step_timer <= SCAN_LAST
                or word < PRESET_SKIP):
            self.run = 0
            return
        if low_word:
            self.run = 0
        elif word == PRESET_SKIP:
            self.run = 1
        else:
            self.run = min(self.run + 1, self.score_words)
        window = self.run == self.score_words
        total = min(failures + sum(self.history), FAIL_MAX)
        self.history = ([failures] + self.history)[:self.score_words - 1]
        if word == PRESET_SKIP:
            self.low = total if window else FAIL_MAX
        elif window and total < self.low:
            self.low = total
        if word == PRESET_WORDS - 1 and (preset == 0 or self.low < self.best_score):
            self.best_score, self.best = self.low, preset

    def edge(self, dp_active, inputs):
        """One edge."""
        if not dp_active:
            self.datapath_reset()
            return
        low_word, self.low_word = self.low_word, int(bool(inputs.low_density))
        mains = self.scale_edge(inputs.amplitude)
        self.scale_ready = self.mean_age == SCALE_DELAY
        self.mean_age = min(self.mean_age + 1, SCALE_DELAY) if inputs.amplitude else 0
        if not inputs.enable and self.state == IDLE:
            # the first rule holds the state, so only the timers and rearm move
            self.step_timer = 0
            self.acq_timer = 0
            self.rearm = int(not inputs.signal_detect)
            self.fail_event = self.relock = self.data_event = 0
            self.load = None
            self.load_main = 0
            return
        state = self.state
        nxt, clear, relock, cause = self.next_state(inputs)
        entered = nxt != state or relock or clear
        self.score(inputs.word_failures, low_word)

        if clear or nxt in (IDLE, DATA) or (state == FAIL and nxt != FAIL):
            self.acq_timer = 0
        elif state in ACQUIRING:
            self.acq_timer = min(self.acq_timer + 1, ACQ_TIMER_MAX)
        self.step_timer = 0 if entered or nxt == IDLE else min(self.step_timer + 1, STEP_TIMER_MAX)

        self.rearm = int(not inputs.signal_detect or (self.rearm and nxt == FAIL))
        self.fail_event = int(cause != FAIL_NONE)
        if cause != FAIL_NONE:
            self.fail_state = state
            self.fail_cause = cause
        self.relock = int(relock)
        self.data_event = int(nxt == DATA and state != DATA)

        self.load = None
        if inputs.enable:
            if state == PRESET and nxt == FREQ:
                self.load = inputs.preset if inputs.preset_force else self.best
            elif (nxt == PRESET and not inputs.preset_force and self.step_timer < SCAN_WORDS
                  and self.step_timer % PRESET_WORDS == 0):
                self.load = self.step_timer // PRESET_WORDS
        self.load_main = 0
        if self.load is not None:
            self.preset_stat = self.load
            self.load_main = mains[self.load]
        self.state = nxt
