import numpy as np

from pipeline import INVALID, Word

# FIXED WIDTHS
SKEW_W = 6
OFF_W = 8
GAIN_W = 10
FRACTION_W = 16
RESET_GAIN = 512

# name, freeze bit, step field shift, accumulator low and high end
ADC_LOOPS = (
    ("offset", 0, 8, -(1 << (OFF_W + FRACTION_W - 1)), (1 << (OFF_W + FRACTION_W - 1)) - 1),
    ("gain", 1, 12, 0, (1 << (GAIN_W + FRACTION_W)) - 1),
    ("skew", 2, 16, -(1 << (SKEW_W + FRACTION_W - 1)), (1 << (SKEW_W + FRACTION_W - 1)) - 1),
)


def adc_sums(x, before, sub_adcs):
    """Level, magnitude and skew sums V(j), M(j) and E(j) of one corrected word.

    before is the word x held one edge earlier, which gives x(-1) when valid.
    """
    x = np.asarray(x, dtype=np.int64)
    columns = x.reshape(-1, sub_adcs)
    level = columns.sum(axis=0)
    magnitude = np.abs(columns).sum(axis=0)
    previous = np.concatenate([[before.data[-1] if before.valid else 0], x[:-1]])
    pair = previous * x
    second = pair.reshape(-1, sub_adcs).sum(axis=0)  # pairs whose later sample is from j
    skew = np.roll(second, -1) - second
    return level, magnitude, skew


def adc_requests(sums):
    """Offset, gain and skew requests of every sub-ADC, each -1, 0 or +1.

    Sub-ADC 0 is the reference of the gain and skew loops, so its requests are 0.
    """
    level, magnitude, skew = sums
    requests = np.stack([np.sign(level), np.sign(magnitude[0] - magnitude), np.sign(skew)])
    requests[2, 0] = 0
    return requests


def adc_directions(x, before, sub_adcs):
    """Requests of one corrected word, as the loops apply them two edges later."""
    return adc_requests(adc_sums(x, before, sub_adcs))


class AdcLoops:
    """Background offset, gain and skew loops of nrx_adc_if, and its correction copies."""

    def __init__(self, cfg):
        self.cfg = cfg
        self.skew = np.zeros(cfg.sub_adcs, dtype=np.int64)
        self.fraction = {name: np.zeros(cfg.sub_adcs, dtype=np.int64) for name, *_ in ADC_LOOPS}
        self.copy_offset = np.zeros(cfg.sub_adcs, dtype=np.int64)
        self.copy_gain = np.full(cfg.sub_adcs, RESET_GAIN, dtype=np.int64)
        self.datapath_reset()

    def datapath_reset(self):
        self.sums = INVALID      # edge 3
        self.requests = INVALID  # edge 4
        self.run = {name: False for name, *_ in ADC_LOOPS}

    @property
    def corrections(self):
        """Offsets and gains that the correction of this edge uses."""
        return self.copy_offset, self.copy_gain

    def edge(self, x_word, x_before, fields, freeze=None, hold=0):
        """One edge with the datapath out of reset.

        x_word is the word on x (registered at edge 2), x_before the word x held
        one edge earlier. fields gives adc_ctrl and the offset and gain values,
        which this edge updates in place. freeze gives the loop freezes in use
        (bit 0 offset, 1 gain, 2 skew), the freeze bits of adc_ctrl if None.
        """
        if freeze is None:
            freeze = fields.adc_ctrl & 7
        cfg = self.cfg
        copies = fields.offset.copy(), fields.gain.copy()

        # edge 5: accumulator updates. The sums and requests of a word are
        # worked out only when a loop uses them, which gives the same values.
        word = self.requests
        requests = None
        values = {"offset": fields.offset, "gain": fields.gain, "skew": self.skew}
        for index, (name, freeze_bit, step_shift, low, high) in enumerate(ADC_LOOPS):
            frozen = freeze >> freeze_bit & 1
            if not frozen and not self.run[name]:
                self.fraction[name][:] = 0
            elif not frozen and word.valid and not hold:
                if requests is None:
                    x, before = word.data
                    requests = adc_requests(adc_sums(x, before, cfg.sub_adcs))
                step = 1 << (fields.adc_ctrl >> step_shift & 0xF)
                total = (values[name] << FRACTION_W) + self.fraction[name] + requests[index] * step
                total = np.clip(total, low, high)
                values[name][:] = total >> FRACTION_W
                self.fraction[name] = total & ((1 << FRACTION_W) - 1)
            self.run[name] = not frozen

        # edge 4: requests
        self.requests = self.sums

        # edge 3: sums
        self.sums = Word(True, (x_word.data, x_before)) if x_word.valid else INVALID

        # correction copies of the values held before this edge
        self.copy_offset, self.copy_gain = copies
