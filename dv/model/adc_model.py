import numpy as np

from pipeline import INVALID, Word

# FIXED WIDTHS
SKEW_W = 6
OFF_W = 8
GAIN_W = 10

# name, freeze bit, step field shift, accumulator low and high end
ADC_LOOPS = (
    ("offset", 0, 8, -(1 << (OFF_W + 15)), (1 << (OFF_W + 15)) - 1),
    ("gain", 1, 12, 0, (1 << (GAIN_W + 16)) - 1),
    ("skew", 2, 16, -(1 << (SKEW_W + 15)), (1 << (SKEW_W + 15)) - 1),
)


def adc_directions(x, before, sub_adcs):
    """Offset, gain and skew directions of every sub-ADC for one corrected word.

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
    directions = np.stack([np.sign(sub_adcs * level - level.sum()),
                           np.sign(magnitude.sum() - sub_adcs * magnitude), np.sign(skew)])
    directions[:, 0] = 0  # sub-ADC 0 is the reference of every loop
    return directions


class AdcLoops:
    """Background offset, gain and skew loops of nrx_adc_if."""

    def __init__(self, cfg):
        self.cfg = cfg
        self.skew = np.zeros(cfg.sub_adcs, dtype=np.int64)
        self.accumulator = {name: np.zeros(cfg.sub_adcs, dtype=np.int64) for name, *_ in ADC_LOOPS}
        self.datapath_reset()

    def datapath_reset(self):
        self.line = [INVALID] * 3  # words at edges 3, 4 and 5, with x(-1)
        self.run = {name: False for name, *_ in ADC_LOOPS}

    def values(self, fields):
        return {"offset": fields.offset, "gain": fields.gain, "skew": self.skew}

    def edge(self, x_word, x_before, fields):
        # The directions of a word are worked out only when a loop uses them.
        word = self.line[-1]
        directions = None
        values = self.values(fields)
        for index, (name, freeze_bit, step_shift, low, high) in enumerate(ADC_LOOPS):
            frozen = fields.adc_ctrl >> freeze_bit & 1
            if not frozen and not self.run[name]:
                self.accumulator[name] = values[name] << 16
            elif not frozen and word.valid:
                if directions is None:
                    directions = adc_directions(*word.data, self.cfg.sub_adcs)
                step = 1 << (fields.adc_ctrl >> step_shift & 0xF)
                total = np.clip(self.accumulator[name] + directions[index] * step, low, high)
                self.accumulator[name] = total
                values[name][:] = total >> 16
            self.run[name] = not frozen

        entry = Word(True, (x_word.data, x_before)) if x_word.valid else INVALID
        self.line = [entry] + self.line[:-1]
