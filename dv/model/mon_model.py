from dataclasses import dataclass
from functools import lru_cache

import numpy as np

from pipeline import INVALID, Word

# COUNTERS
COUNT_MAX = (1 << 32) - 1
COUNTER_NAMES = ("bit_err", "sym_err", "word_err", "slip", "flag", "clip", "swap", "wrap", "eye")
COUNTERS = len(COUNTER_NAMES)
BIT_ERR, SYM_ERR, WORD_ERR, SLIP, FLAG, CLIP, SWAP, WRAP, EYE = range(COUNTERS)
EVENT_COUNTERS = {"slip": SLIP, "flag": FLAG, "clip": CLIP, "swap": SWAP, "wrap": WRAP}

# PRBS
PRBS_W = 31
PRBS_MASK = (1 << PRBS_W) - 1
RUN_MAX = (1 << 8) - 1

# HISTOGRAMS AND SNR
HIST_BINS = 256
HIST_MAX = (1 << 24) - 1
SNR_MAX = (1 << 48) - 1


@dataclass(frozen=True)
class MonCtrl:
    prbs_enable: int = 0
    prbs_invert: int = 0
    hist_enable: int = 0
    hist_slot: int = 0
    snr_window: int = 10
    eye_offset: int = 0
    prbs_poly: int = 0x48000000
    lock_words: int = 4
    unlock_errors: int = 32

    @classmethod
    @lru_cache(maxsize=64)
    def of_words(cls, ctrl, poly, lock):
        """Fields of mon.CTRL, PRBS_POLY and PRBS_LOCK."""
        offset = ctrl >> 24 & 0xFF
        return cls(prbs_enable=ctrl & 1, prbs_invert=ctrl >> 1 & 1, hist_enable=ctrl >> 2 & 1,
                   hist_slot=ctrl >> 8 & 0x7F, snr_window=ctrl >> 16 & 0x1F,
                   eye_offset=offset - 256 if offset & 0x80 else offset,
                   prbs_poly=poly & PRBS_MASK, lock_words=lock & 0xFF,
                   unlock_errors=lock >> 8 & 0xFF)


# PRBS REFERENCE
def prbs_bits(poly, seed, count):
    """count bits of the recurrence b(j) = XOR of b(j-e) over the exponents e of poly.

    seed holds the 31 bits before the first, b(-1-i) in bit i.
    """
    state = seed & PRBS_MASK
    out = np.zeros(count, dtype=np.int64)
    for j in range(count):
        bit = (state & poly).bit_count() & 1
        out[j] = bit
        state = (state << 1 | bit) & PRBS_MASK
    return out, state


def stream_bits(pcs_data):
    """Serial bits of a PCS word: slot 0 first, first bit data[2m+1] ahead of data[2m]."""
    pairs = np.asarray(pcs_data, dtype=np.int64)
    return np.stack([pairs >> 1 & 1, pairs & 1], axis=1).reshape(-1)


def shift_in(history, bits):
    for bit in bits:
        history = (history << 1 | int(bit)) & PRBS_MASK
    return history


class PrbsChecker:
    """Self-synchronizing PRBS checker with a free-running reference once locked."""

    def __init__(self, par):
        self.build_edges = 2 * par
        self.port_reset()

    def port_reset(self):
        self.built_poly = 0      # the port reset starts a build for a polynomial of 0
        self.build_left = self.build_edges
        self.datapath_reset()

    def datapath_reset(self):
        self.locked = 0
        self.run = 0
        self.state = 0
        self.pending = [None, None]  # bit errors of the locked words checked at C-1 and C-2
        self.lost = 0

    @property
    def building(self):
        return int(self.build_left > 0)

    def build_step(self, poly):
        """Mask build of one edge; true when the edge is held by it."""
        if poly != self.built_poly:
            self.built_poly = poly
            self.build_left = self.build_edges
            return True
        held = self.build_left > 0
        self.build_left -= int(held)
        return held

    def edge(self, ctrl, word, slip):
        """Step at the check edge C. word is the PCS Gray pairs of a valid word or None.

        Returns the (bit, symbol, word) error increments of the word, added at C+3.
        """
        was_locked = self.locked
        held = self.build_step(ctrl.prbs_poly) or not ctrl.prbs_enable
        if held:
            self.locked = 0
            self.run = 0

        increments = (0, 0, 0)
        checked = None
        if word is not None:
            received = stream_bits(word) ^ (ctrl.prbs_invert & 1)
            expected, advanced = prbs_bits(ctrl.prbs_poly, self.state, received.size)
            errors = received ^ expected
            loaded = shift_in(self.state, received)
            if held or slip:
                self.locked = 0
                self.run = 0
                self.state = loaded
            elif not self.locked:
                self.state = loaded
                if errors.any():
                    self.run = 0
                else:
                    self.run = min(self.run + 1, RUN_MAX)
                    if self.run >= max(ctrl.lock_words, 1):
                        self.locked = 1
                        self.run = 0
            else:
                self.state = advanced
                bits = int(errors.sum())
                symbols = int(np.count_nonzero(errors.reshape(-1, 2).any(axis=1)))
                increments = (bits, symbols, int(bits > 0))
                checked = bits

        # loss of lock from the word checked two edges before
        old = self.pending[-1]
        if old is not None and old >= max(ctrl.unlock_errors, 1):
            self.locked = 0
            self.run = 0
        self.pending = [checked] + self.pending[:-1]
        self.lost = int(was_locked and not self.locked)
        return increments


# COUNTERS
class Counters:
    """The nine saturating counters with read-to-clear, capture and clear."""

    def __init__(self):
        self.count = [0] * COUNTERS
        self.snap = [0] * COUNTERS
        self.saturate_event = 0

    @property
    def saturated(self):
        return sum(1 << c for c in range(COUNTERS) if self.count[c] == COUNT_MAX)

    def edge(self, increments, read_clear=None, capture=False, clear=False):
        event = 0
        if capture:
            self.snap = list(self.count)
        if clear or read_clear is not None:
            self.count = [0 if clear or c == read_clear else value
                          for c, value in enumerate(self.count)]
        count = self.count
        for c, added in enumerate(increments):
            if added:
                value = count[c]
                new = min(value + added, COUNT_MAX)
                event |= new == COUNT_MAX and value < COUNT_MAX
                count[c] = new
        self.saturate_event = int(event)


# HISTOGRAM
class Histogram:
    """256 saturating bins in a 1R1W RAM with read-modify-write, APB reads and clear."""

    def __init__(self):
        self.bins = np.zeros(HIST_BINS, dtype=np.int64)
        self.port_reset()

    def port_reset(self):
        # a clear as if sampled at the edge before the first edge after the reset
        self.clear_bin = 0
        self.data = 0
        self.datapath_reset()

    def datapath_reset(self):
        self.sample = None  # address registered at edge 8
        self.write = None   # address read at edge 9, written at edge 10

    @property
    def busy(self):
        return int(self.clear_bin is not None)

    def edge(self, sample, read_addr, clear):
        """sample is the bin of the word at its edge 8 or None, read_addr the bin of an APB read."""
        # edge 10: write of the sample read at the last edge, dropped while a clear runs
        clearing = self.clear_bin is not None
        if clearing:
            self.bins[self.clear_bin] = 0
            self.clear_bin = self.clear_bin + 1 if self.clear_bin + 1 < HIST_BINS else None
        elif self.write is not None:
            self.bins[self.write] = min(int(self.bins[self.write]) + 1, HIST_MAX)

        # edge 9: RAM read, which APB takes from the sample
        if read_addr is not None:
            self.data = 0 if clearing else int(self.bins[read_addr])
            self.write = None
        else:
            self.write = self.sample

        if clear:
            self.clear_bin = 0

        # edge 8: sample address
        self.sample = sample


# SNR SUMS
class Snr:
    """Signal and error power sums over a window of valid words."""

    def __init__(self):
        self.port_reset()

    def port_reset(self):
        self.signal = 0
        self.error = 0
        self.left = 0
        self.running = 0
        self.done = 0

    def edge(self, word, start, window):
        """word is the (y, decisions, carried decision, table) of the word at its edge 11,
        or its two sums, or None. The sums are formed only when a window takes them."""
        if self.running and word is not None:
            sums = word if len(word) == 2 else power_sums(*word)
            self.signal = min(self.signal + sums[0], SNR_MAX)
            self.error = min(self.error + sums[1], SNR_MAX)
            self.left -= 1
            if not self.left:
                self.running = 0
                self.done = 1
        if start:
            self.signal = 0
            self.error = 0
            self.left = 1 << window
            self.running = 1
            self.done = 0


# WORD RESULTS
def previous(dec, last):
    return np.concatenate([[last], dec[:-1]])


def eye_count(y, dec, last, table, offset):
    """Slots where the reference slicer at offset disagrees with the decisions."""
    if not offset:
        return 0  # the reference slicer is then the DFE's own slice
    prev = previous(dec, last)
    ref = (y[:, None] > table.spec_threshold[prev] + offset).sum(axis=1)
    return int(np.count_nonzero(ref != dec))


def power_sums(y, dec, last, table):
    """Signal power and saturated error power of one word."""
    prev = previous(dec, last)
    error = np.clip(y - table.reference[prev, dec], -128, 127)
    return int((y * y).sum()), int((error * error).sum())


def word_results(y, dec, last, table, offset):
    """Eye disagreements and (signal, error) power of one word at its sample edge."""
    y = np.asarray(y, dtype=np.int64)
    dec = np.asarray(dec, dtype=np.int64)
    return eye_count(y, dec, last, table, offset), power_sums(y, dec, last, table)


def hist_address(y, dec):
    return 64 * int(dec) + ((int(y) + 128) >> 2)


# MONITOR
@dataclass
class Access:
    """Register-side strobes of one edge."""
    read_clear: object = None  # counter index
    capture: int = 0
    clear: int = 0
    hist_read: object = None   # bin address


class Mon:
    """nrx_mon: PRBS checker, counters, histograms, SNR sums and the reference slicer."""

    def __init__(self, cfg):
        self.cfg = cfg
        self.counters = Counters()
        self.prbs = PrbsChecker(cfg.par)
        self.hist = Histogram()
        self.snr = Snr()
        self.port_reset()

    def port_reset(self):
        self.counters.__init__()
        self.prbs.port_reset()
        self.hist.port_reset()
        self.snr.port_reset()
        self.presented = [0] * COUNTERS
        self.next = [0] * COUNTERS
        self.datapath_reset()

    def datapath_reset(self):
        self.stage = [INVALID, INVALID]  # y and table at edges 6 and 7
        self.last = 0                    # carried decision
        self.prbs_line = [(0, 0, 0)] * 3
        self.eye_line = [0, 0]
        self.snr_line = [None, None, None]
        self.prbs.datapath_reset()
        self.hist.datapath_reset()

    def present(self, name, amount):
        self.next[EVENT_COUNTERS[name]] += int(amount)

    # STATUS
    @property
    def status(self):
        return (self.prbs.locked | self.prbs.building << 1 | self.hist.busy << 2
                | self.snr.running << 3 | self.snr.done << 4)

    # CLOCK EDGE
    def edge(self, dp_active, ctrl, y5, table, dec7, pcs, slip, access, hist_clear, snr_start):
        """One edge. y5 is y before its edge 6, dec7 the decisions before their edge 8 and
        pcs the PCS word before its check edge.

        The datapath reset clears the pipeline as soon as it asserts, so the lane calls
        datapath_reset() after the edge at which its register falls, and every edge with
        dp_active low only counts events.
        """
        increments = list(self.presented)
        if dp_active:
            increments[BIT_ERR:WORD_ERR + 1] = self.prbs_line[-1]
            increments[EYE] = self.eye_line[-1]
        self.counters.edge(increments, access.read_clear, access.capture, access.clear)
        self.presented = self.next
        self.next = [0] * COUNTERS

        if not dp_active:
            # the pipeline is held clear, and only the build, the clear and the window start move
            self.prbs.build_step(ctrl.prbs_poly)
            self.hist.edge(None, access.hist_read, hist_clear)
            self.snr.edge(None, snr_start, ctrl.snr_window)
            return

        # edge C: PRBS check of the PCS word
        word = pcs.data[0] if pcs.valid else None
        self.prbs_line = [self.prbs.edge(ctrl, word, slip)] + self.prbs_line[:-1]

        # edge 8: eye, SNR and histogram sample of the word with its decisions
        entry = self.stage[1]
        eye, sums, sample = 0, None, None
        if entry.valid:
            assert dec7.valid, "decisions out of step with the delayed y"
            y, table_word, offset = entry.data
            dec = dec7.data[0]
            eye = eye_count(y, dec, self.last, table_word, offset)
            sums = (y, dec, self.last, table_word)
            self.last = int(dec[-1])
            if ctrl.hist_enable:
                slot = ctrl.hist_slot % self.cfg.par
                sample = hist_address(y[slot], dec[slot])
        self.eye_line = [eye] + self.eye_line[:-1]
        self.hist.edge(sample, access.hist_read, hist_clear)
        self.snr.edge(self.snr_line[-1], snr_start, ctrl.snr_window)
        self.snr_line = [sums] + self.snr_line[:-1]

        # edges 6 and 7
        first = self.stage[0]
        moved = Word(True, first.data + (ctrl.eye_offset,)) if first.valid else INVALID
        self.stage = [Word(True, (y5.data, table)) if y5.valid else INVALID, moved]
