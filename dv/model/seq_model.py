from dataclasses import dataclass
from functools import lru_cache

# STATES
IDLE, DETECT, AGC, FREQ, PHASE, FFE, LEVELS, TARGET, DATA, FAIL = range(10)
STATE_NAMES = ("IDLE", "DETECT", "AGC", "FREQ", "PHASE", "FFE", "LEVELS", "TARGET", "DATA", "FAIL")
ACQUIRING = range(DETECT, TARGET + 1)
STEPS = 7

FAIL_NONE, FAIL_STEP, FAIL_LIMIT = 0, 1, 2

GROUP_FFE, GROUP_TARGET, GROUP_LEVELS = 0, 1, 2
GROUP_OF_STEP = {FFE: GROUP_FFE, LEVELS: GROUP_LEVELS, TARGET: GROUP_TARGET}

STEP_TIMER_MAX = (1 << 16) - 1
ACQ_TIMER_MAX = (1 << 32) - 1
RESET_LOCK_ERROR = 24
RESET_TRIM = 1
RESET_SPACING = 64  # spacing of the reset levels -96, -32, 32 and 96
ALL_FROZEN = 0b111
ADC_GAIN = 0b010  # sub-ADC loops: bit 0 offset, 1 gain, 2 skew
TRIM_MAX = 15
LOCK_LIMIT = 65535  # search lock limit when the aid will follow, so the survey goes on to its best point


@dataclass(frozen=True)
class SeqCmd:
    """What the sequencer drives, from its state register and the enable field."""
    data_mode: int
    agc_run: int
    adapt_freeze: int   # bit g for group g (FFE 0, target 1, levels 2)
    cdr_freeze: int
    cdr_fast: int
    cdr_integral: int
    cdr_search: int
    adc_freeze: int     # bit 0 offset and 2 skew; the gain loop's bit stays with software
    adapt_blind: int = 0


# data mode, agc run, freezes (bits FFE, TARGET, LEVELS), CDR freeze, fast, integral, search,
# sub-ADC freezes (bits offset and skew)
_DRIVE = {
    IDLE: (0, 0, 0b111, 1, 1, 0, 0, 0b101),
    DETECT: (0, 0, 0b111, 1, 1, 0, 0, 0b101),
    FAIL: (0, 0, 0b111, 1, 1, 0, 0, 0b101),
    AGC: (0, 1, 0b111, 1, 1, 0, 0, 0b100),
    FREQ: (0, 1, 0b111, 0, 1, 0, 1, 0b100),
    PHASE: (0, 1, 0b111, 0, 1, 1, 0, 0b100),
    FFE: (0, 1, 0b000, 0, 0, 1, 0, 0b000),
    LEVELS: (0, 1, 0b000, 0, 0, 1, 0, 0b000),
    TARGET: (0, 1, 0b000, 0, 0, 1, 0, 0b000),
    DATA: (1, 1, 0b000, 0, 0, 1, 0, 0b000),
}
DRIVE = {state: SeqCmd(*row) for state, row in _DRIVE.items()}
# FFE while the start-up aid runs, every group released; the engine's start-up
# rules move the levels as one scale and hold the target
DRIVE_AID = SeqCmd(0, 1, 0b000, 0, 0, 1, 0, 0b000, 1)


def spacing_of(levels):
    """Smallest neighbour spacing of the learned levels, 0 when they cross."""
    return max(0, min(int(levels[1]) - int(levels[0]), int(levels[2]) - int(levels[1]),
                      int(levels[3]) - int(levels[2]))) & 0x1FF


def lock_error_of_spacing(spacing):
    return (3 * spacing) >> 3 & 0xFF


@lru_cache(maxsize=256)
def lock_error_of(levels):
    """Lock error of the frequency search from the learned levels."""
    return lock_error_of_spacing(spacing_of(levels))


def trim_of_spacing(spacing):
    """Gain trim for a proportional shift of 2: (16 + trim) / 4 = 7.5 (48 / s)^2,
    rounded half up and clamped to 0..15. Exact in integers: 4 x 7.5 x 48^2 = 69120."""
    if spacing == 0:
        return TRIM_MAX
    # round(69120 / s^2 - 16) = floor((2 x 69120 + s^2) / (2 s^2)) - 16
    value = (2 * 69120 + spacing * spacing) // (2 * spacing * spacing) - 16
    return min(max(value, 0), TRIM_MAX)


@lru_cache(maxsize=256)
def trim_of(levels):
    """Gain trim that the sequencer derives from the learned levels."""
    return trim_of_spacing(spacing_of(levels))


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
    timeout: tuple = (16384, 4096, 32768, 8192, 32768, 8192, 8192)
    acq_limit: int = 200000
    blind_words: int = 8192
    search_best: int = (1 << 24) - 1  # failure count of the clock recovery's best grid point
    lock_limit: int = 1536    # the register's lock limit, not the driven one


class Seq:
    """nrx_seq: startup, relock and failure."""

    def __init__(self):
        self.port_reset()

    def port_reset(self):
        self.spacing = RESET_SPACING
        self.lock_error = RESET_LOCK_ERROR
        self.trim = RESET_TRIM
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
        self.aid = 0
        self.second_pass = 0

    @property
    def failed(self):
        return int(self.state == FAIL)

    def command(self, enable):
        if enable:
            return DRIVE_AID if self.aid else DRIVE[self.state]
        return None  # the register fields drive the lane

    @staticmethod
    def disabled_freeze(adapt_manual):
        """The adaptation freezes of a disabled sequencer: all set unless
        adapt_manual leaves them to the software bits."""
        return 0 if adapt_manual else ALL_FROZEN

    def adapt_freeze(self, enable, adapt_manual):
        cmd = self.command(enable)
        return cmd.adapt_freeze if cmd else self.disabled_freeze(adapt_manual)

    def agc_run(self, enable, adapt_manual):
        """The gain loop's run command: held by a disabled sequencer unless
        adapt_manual hands the loop to its own fields."""
        cmd = self.command(enable)
        return cmd.agc_run if cmd else int(bool(adapt_manual))

    def adc_freeze(self, enable, adc_manual, software_freeze):
        """The sub-ADC loop freezes in use: the sequencer's offset and skew
        freezes while it is enabled and adc_manual is 0, else the software
        bits. The gain loop's freeze is always the software bit."""
        cmd = self.command(enable)
        if cmd is None or adc_manual:
            return software_freeze
        return cmd.adc_freeze | software_freeze & ADC_GAIN

    def gain_trim(self, enable, trim_manual, register_trim):
        """Gain trim that goes to the clock recovery."""
        return self.trim if enable and not trim_manual else register_trim

    def update_hold(self, enable, low_density):
        return int(bool(enable) and self.state == DATA and bool(low_density))

    def step_condition(self, state, inputs):
        if state == DETECT:
            return inputs.signal_detect
        if state == AGC:
            return inputs.agc_settled
        if state == FREQ:
            return inputs.search_locked
        if state == PHASE:
            return inputs.phase_locked
        group = GROUP_OF_STEP[state]
        settled = inputs.adapt_settled >> group & 1
        if state == FFE and self.aid:
            settled = 0
        return settled or (inputs.software_freeze >> group & 1)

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
        if (state == FFE and not self.aid and not self.second_pass and inputs.blind_words
                and not inputs.software_freeze >> GROUP_FFE & 1):
            return FREQ, False, False, FAIL_NONE
        if self.step_condition(state, inputs):
            return state + 1, False, False, FAIL_NONE
        timeout = inputs.timeout[state - 1]
        if timeout and self.step_timer >= timeout:
            if state == PHASE:
                return FREQ, False, False, FAIL_NONE
            return FAIL, False, False, FAIL_STEP
        return state, False, False, FAIL_NONE

    def edge(self, dp_active, inputs, levels):
        """One edge. levels are the learned levels (a tuple) of the table held before it."""
        # the lock error and the trim follow the spacing register, which
        # loads from the table before this edge
        self.lock_error = lock_error_of_spacing(self.spacing)
        self.trim = trim_of_spacing(self.spacing)
        self.spacing = spacing_of(levels)
        if not dp_active:
            self.datapath_reset()
            return
        if not inputs.enable and self.state == IDLE:
            # the first rule holds the state, so only the timers and rearm move
            self.step_timer = 0
            self.acq_timer = 0
            self.rearm = int(not inputs.signal_detect)
            self.fail_event = self.relock = self.data_event = 0
            self.aid = self.second_pass = 0
            return
        state = self.state
        nxt, clear, relock, cause = self.next_state(inputs)
        entered = nxt != state or relock or clear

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
        self.aid = int(nxt == FFE and not self.second_pass and self.step_timer < inputs.blind_words)
        if nxt in (IDLE, DETECT, FAIL):
            self.second_pass = 0
        elif state == FFE and nxt == FREQ:
            self.second_pass = 1
        elif state == FREQ and nxt == PHASE and inputs.search_best <= inputs.lock_limit:
            # the first search found an open eye: no aid and no second search
            self.second_pass = 1
        self.state = nxt
