"""Words per second of the bit-accurate model on random ADC words."""
import argparse
import time

import numpy as np

import nrx_model as m


def words_per_second(config, words=40, repeats=30):
    # The best of several short runs in process time, so that other jobs on
    # the machine count for less than they would over one long run.
    lane = m.Lane(config)
    par = lane.cfg.par
    rng = np.random.default_rng(9)
    stimulus = [rng.integers(-128, 128, par) for _ in range(words)]
    for _ in range(8):
        lane.step(m.Inputs(1, 0, np.zeros(par)))
    best = 0.0
    for _ in range(repeats):
        begin = time.process_time()
        for word in stimulus:
            lane.step(m.Inputs(1, 1, word))
        best = max(best, words / (time.process_time() - begin))
    return best


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("configs", nargs="*", default=["NRX_CFG_LR", "NRX_CFG_LL"])
    args = parser.parse_args()
    for config in args.configs:
        print(f"{config} model: {words_per_second(config):.0f} words/s")


if __name__ == "__main__":
    main()
