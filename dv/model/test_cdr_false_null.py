import sys
import time
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import cdr_false_null as study  # noqa: E402

WORDS = 1536
TAIL = 256
STARTS = np.round(np.arange(-0.5, 0.51, 0.1), 2)
PPMS = (0, 200, -200, 300, -300)
GOOD_EYE = 1 / 64  # slicer failures a slot of a loop on the eye
FALSE_NULL = 1 / 8  # the rule's bound
CENTRE_UI = 0.1
JITTER = ((0.5, 1e6), (0.1, 20e6))  # UI pp, Hz


def run_line(line):
    """The start and frequency matrix with the rule and without it, and the
    jitter runs from the eye centre with the rule, in one batch."""
    grid = [(s, p) for p in PPMS for s in STARTS]
    jittered = [(0.0, p, pp, hz) for pp, hz in JITTER for p in (0, 200, -200)]
    starts = [s for s, _ in grid] * 2 + [run[0] for run in jittered]
    ppms = [p for _, p in grid] * 2 + [run[1] for run in jittered]
    rule_on = [True] * len(grid) + [False] * len(grid) + [True] * len(jittered)
    pp = [0.0] * (2 * len(grid)) + [run[2] for run in jittered]
    hz = [0.0] * (2 * len(grid)) + [run[3] for run in jittered]
    result = study.simulate(line, study.Loop(), study.Rule(), starts, ppms, WORDS, tail=TAIL,
                            rule_on=rule_on, jitter=(pp, hz))
    count = len(grid)
    ruled = slice(0, count)
    plain = slice(count, 2 * count)
    shaken = slice(2 * count, None)
    return grid, jittered, result, ruled, plain, shaken


def check_line(name, line, centred):
    grid, jittered, result, ruled, plain, shaken = run_line(line)

    # without the rule some starts rest at a false null, so the matrix
    # exercises it
    resting = result.fail_rate[plain] > FALSE_NULL
    assert resting.sum() >= 4, (name, int(resting.sum()))

    # with it every start ends on the eye, and on a lossy line at its centre
    for i, (start, ppm) in enumerate(grid):
        rate = result.fail_rate[ruled][i]
        offset = result.offset[ruled][i]
        assert rate <= GOOD_EYE, (name, start, ppm, rate, offset)
        if centred:
            assert abs(offset) < CENTRE_UI, (name, start, ppm, rate, offset)

    # a loop that starts on the eye centre, or that tracks jitter there,
    # is never kicked
    for i, (start, ppm) in enumerate(grid):
        if abs(start) <= 0.1:
            assert result.kicks[ruled][i] == 0, (name, start, ppm, result.kicks[ruled][i])
    for i, run in enumerate(jittered):
        assert result.kicks[shaken][i] == 0, (name, run, result.kicks[shaken][i])

    kicked = result.kicks[ruled]
    print(f"  {name}: {int(resting.sum())} of {len(grid)} plain starts rest at a false null,"
          f" {int((kicked > 0).sum())} starts kicked, at most {int(kicked.max())} kicks,"
          f" worst end offset {np.abs(result.offset[ruled]).max():.3f} UI, worst failure rate"
          f" {result.fail_rate[ruled].max():.4f}, jitter runs {result.fail_rate[shaken].max():.4f}")


def test_flat_line():
    check_line("flat", study.LINES["flat"], centred=False)


def test_12db_line():
    check_line("12 dB", study.LINES["12 dB"], centred=True)


def test_22db_line():
    check_line("22 dB", study.LINES["22 dB"], centred=True)


def test_noisy_eye_stays_put():
    # a 12 dB line with noise that leaves a few failures on the eye centre
    line = study.Line(12.0, snr_db=20.0)
    starts = [0.0] * 5
    result = study.simulate(line, study.Loop(), study.Rule(), starts, list(PPMS), WORDS, tail=TAIL)
    assert np.all(result.kicks == 0), result.kicks
    assert np.all(np.abs(result.offset) < CENTRE_UI), result.offset
    print(f"  12 dB at 20 dB SNR: failure rate {result.fail_rate.max():.4f} on the centre, no kick")


if __name__ == "__main__":
    failed = 0
    for name, test in sorted(globals().items()):
        if name.startswith("test_") and callable(test):
            began = time.time()
            try:
                test()
                print(f"ok   {name} ({time.time() - began:.1f} s)")
            except Exception as error:  # report every failure, then exit non-zero
                failed += 1
                print(f"FAIL {name}: {error!r}")
    sys.exit(1 if failed else 0)
