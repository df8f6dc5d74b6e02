from dataclasses import dataclass
from functools import lru_cache

import numpy as np

VGA_W = 6
CTLE_W = 4
VGA_MAX = (1 << VGA_W) - 1
CTLE_TABLE = 8
AGC_DELAY = 9          # edges from the input copy (edge 1) to the window stage (edge 10)
ASUM_W = 30
CSUM_W = 23
COUNT_W = 16
HIGH_RUN_MAX = (1 << 16) - 1
LOW_RUN_MAX = (1 << 17) - 1
LOSS_FLOOR = 2048      # loss of signal needs a low run longer than this
STAT_W = 16
CLEAN_RELEASE = 8      # clean decided windows in a row that release the clip hold
ALARM_LIMITS = 4       # clip limits in one window that raise the data-mode clip alarm


@dataclass(frozen=True)
class AgcCtrl:
    enable: int = 0
    vga_manual: int = 1
    ctle_manual: int = 1
    vga_code: int = 0
    ctle_code: int = 0
    window: int = 6
    ctle_table: tuple = (0,) * CTLE_TABLE
    target: int = 28
    clip_limit: int = 16
    detect_level: int = 16
    loss_level: int = 8
    detect_time: int = 256
    loss_time: int = 4096

    @classmethod
    @lru_cache(maxsize=64)
    def of_words(cls, ctrl, gain, detect, time, table):
        """Fields of agc.CTRL, GAIN, DETECT, TIME and CTLE_TABLE."""
        return cls(enable=ctrl & 1, vga_manual=ctrl >> 1 & 1, ctle_manual=ctrl >> 2 & 1,
                   vga_code=ctrl >> 8 & VGA_MAX, ctle_code=ctrl >> 16 & 0xF,
                   window=ctrl >> 24 & 0xF,
                   ctle_table=tuple(table >> (4 * k) & 0xF for k in range(CTLE_TABLE)),
                   target=gain & 0xFF, clip_limit=gain >> 8 & 0xFF,
                   detect_level=detect & 0xFF, loss_level=detect >> 8 & 0xFF,
                   detect_time=time & 0xFFFF, loss_time=time >> 16 & 0xFFFF)

    @property
    def vga_manual_eff(self):
        return not self.enable or self.vga_manual

    @property
    def ctle_manual_eff(self):
        return not self.enable or self.ctle_manual


# magnitude in the low 16 bits and a clip flag above, for every sample value
_SAMPLE_TABLE = np.abs(np.arange(-128, 128)) + (np.isin(np.arange(-128, 128), (-128, 127)) << 16)


def word_sums(samples):
    """Magnitude sum A and clip count C of one raw ADC word."""
    total = int(_SAMPLE_TABLE.take(np.asarray(samples, dtype=np.int64) + 128).sum())
    return total & 0xFFFF, total >> 16


def window_status(asum, csum, window, log2_par):
    """Amplitude and clip count of one window result."""
    amplitude = min((asum << 8) >> (window + log2_par), (1 << STAT_W) - 1)
    clips = min(csum, (1 << STAT_W) - 1)
    return amplitude, clips


def clip_sum(excess, clips, clip_limit):
    """The clip excess after a decided window that does not step."""
    return max(0, excess + clips - clip_limit)


def window_step(amplitude, clips, target, clip_limit, clip_hold=0, excess=0, data_mode=0,
                band_down=None):
    """Down and up requests of the registered window status.

    Outside the data-mode rule clipping steps down only once the excess summed
    over the windows passes twice the limit. Under the data-mode rule (from
    the preset step on) the code steps only down, on the clip alarm (a window
    with more than four times the limit), and in the lane's data mode
    (band_down, which defaults to the rule itself) also above the band.
    """
    band = target * 8
    high = amplitude > target * 256 + band
    low = amplitude < target * 256 - band
    if band_down is None:
        band_down = data_mode
    if data_mode:
        return clips > ALARM_LIMITS * clip_limit or (bool(band_down) and high), False
    over = clips > clip_limit
    down = high or (over and clip_sum(excess, clips, clip_limit) > 2 * clip_limit)
    up = low and not over and not clip_hold
    return down, up


class Agc:
    """nrx_agc: window statistics, VGA step, CTLE table and signal detect."""

    def __init__(self, cfg):
        self.cfg = cfg
        self.log2_par = cfg.par.bit_length() - 1
        self.port_reset()

    def port_reset(self):
        self.vga_q = 0
        self.datapath_reset()

    def datapath_reset(self):
        self.line = [None] * AGC_DELAY  # (A, C) of the words at edges 2 to 10, None when not valid
        self.asum = 0
        self.csum = 0
        self.count = 0
        self.result = None              # window result registered at edge 10
        self.decide = 0                 # window status registered at edge 11
        self.skip = 0
        self.clip_hold = 0
        self.clean = 0                  # decided windows without a clipped sample in a row
        self.excess = 0                 # clipped samples above the limit since the last step
        self.high_run = 0
        self.low_run = 0
        self.signal_detect = 0
        self.settled_q = 0
        self.amplitude = 0
        self.clips = 0

    # PORTS
    @staticmethod
    def vga_code(ctrl, vga_q):
        return ctrl.vga_code if ctrl.vga_manual_eff else vga_q

    def codes(self, ctrl):
        vga = self.vga_code(ctrl, self.vga_q)
        ctle = ctrl.ctle_code if ctrl.ctle_manual_eff else ctrl.ctle_table[vga >> 3]
        return vga, ctle

    def settled(self, ctrl):
        return 1 if ctrl.vga_manual_eff else self.settled_q

    # CLOCK EDGE
    def edge(self, dp_active, word, ctrl, run, hold, data_mode=0, band_down=None):
        """One edge. word is the raw ADC word at the lane input or None when not valid."""
        if not dp_active:
            if ctrl.vga_manual_eff:
                self.vga_q = ctrl.vga_code
            self.datapath_reset()
            return

        # edge 12: step and clip hold from the registered window status
        vga_next = self.vga_q
        runs = bool(ctrl.enable and not ctrl.vga_manual and run)
        clip_hold, clean, excess = self.clip_hold, self.clean, self.excess
        if self.decide:
            down, up = window_step(self.amplitude, self.clips, ctrl.target, ctrl.clip_limit,
                                   self.clip_hold, self.excess, data_mode, band_down)
            if self.skip:
                self.skip = 0
            else:
                # a code held at an end of its range counts as settled
                self.settled_q = int(not (down and self.vga_q > 0) and not (up and self.vga_q < VGA_MAX))
                excess = 0 if down or up else clip_sum(self.excess, self.clips, ctrl.clip_limit)
                if self.clips > ctrl.clip_limit:
                    clip_hold, clean = 1, 0
                elif self.clips:
                    clean = 0
                elif clean == CLEAN_RELEASE - 1:
                    clip_hold, clean = 0, 0
                else:
                    clean += 1
                if runs:
                    step = -1 if down else 1 if up else 0
                    vga_next = min(max(self.vga_q + step, 0), VGA_MAX)
                    if vga_next != self.vga_q:
                        self.skip = 1
        self.clip_hold, self.clean, self.excess = (clip_hold, clean, excess) if runs else (0, 0, 0)
        if not runs:
            self.settled_q = 0
        if data_mode:
            self.excess = 0
        self.vga_q = ctrl.vga_code if ctrl.vga_manual_eff else vga_next

        # edge 11: window status
        self.decide = int(self.result is not None)
        if self.result is not None:
            self.amplitude, self.clips = window_status(*self.result, self.log2_par)

        # edge 10: window accumulators and signal detect
        self.result = None
        entry = self.line[-1]
        if entry is not None:
            a_word, c_word = entry
            if not hold:
                self.asum += a_word
                self.csum += c_word
                self.count = min(self.count + 1, (1 << COUNT_W) - 1)
                if self.count >= 1 << ctrl.window:
                    self.result = (self.asum, self.csum, ctrl.window)
                    self.asum = self.csum = self.count = 0
            par = self.cfg.par
            high_word = a_word >= ctrl.detect_level * par
            low_word = a_word < ctrl.loss_level * par
            # a word between the levels keeps the high run
            if high_word:
                self.high_run = min(self.high_run + 1, HIGH_RUN_MAX)
            elif low_word:
                self.high_run = 0
            self.low_run = min(self.low_run + 1, LOW_RUN_MAX) if low_word else 0
            loss = low_word and self.low_run > max(ctrl.loss_time, LOSS_FLOOR)
            detect = high_word and self.high_run >= ctrl.detect_time
            if loss:
                self.signal_detect = 0
            elif detect:
                self.signal_detect = 1

        # edges 1 to 9
        self.line = [word_sums(word) if word is not None else None] + self.line[:-1]
