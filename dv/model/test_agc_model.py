import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import agc_model as a  # noqa: E402
import nrx_model as m  # noqa: E402

CFG = m.CONFIGS["NRX_CFG_LL_P8"]  # P = 8, so log2(P) = 3


def word(magnitude, clipped=0):
    samples = np.array([magnitude, -magnitude] * 4, dtype=np.int64)
    samples[:clipped] = 127
    return samples


class Bench:
    def __init__(self, **fields):
        self.agc = a.Agc(CFG)
        self.ctrl = a.AgcCtrl(**fields)
        self.run = 1
        self.hold = 0
        self.data_mode = 0
        self.trace = []

    def edge(self, samples=None, dp_active=True):
        self.agc.edge(dp_active, samples, self.ctrl, self.run, self.hold, self.data_mode)
        self.trace.append((self.agc.vga_q, self.agc.amplitude, self.agc.settled_q,
                           self.agc.signal_detect))

    def idle(self, count):
        for _ in range(count):
            self.edge()


def test_window_mean_and_timing():
    # 4-word windows of magnitude 64 at P = 8: A = 512 a word, Asum = 2048 and
    # amplitude = 2048 * 256 / 2^(2 + 3) = 16384, exactly the target of 64.
    bench = Bench(enable=1, vga_manual=0, window=2, target=64)
    for _ in range(4):
        bench.edge(word(64))
    bench.idle(12)
    # word 4 reaches edge 10 at its 10th edge and the result loads at edge 11
    amplitudes = [row[1] for row in bench.trace]
    assert amplitudes[12] == 0 and amplitudes[13] == 16384
    assert bench.agc.clips == 0 and bench.agc.settled_q == 1


def test_amplitude_rounds_down():
    # 64-word windows of 8 samples of 7 at P = 8: Asum = 3584 and amplitude =
    # Asum * 256 / 2^9 = Asum / 2, rounded down
    for extra, amplitude in ((0, 1792), (1, 1792), (2, 1793), (3, 1793)):
        bench = Bench(window=6, target=7)
        for index in range(64):
            samples = np.full(8, 7, dtype=np.int64)
            samples[0] = -8 if index == 0 and extra == 1 else 7
            if index == 0 and extra > 1:
                samples[1] += extra - 1
                samples[0] += 1
            bench.edge(samples)
        bench.idle(12)
        assert bench.agc.amplitude == amplitude, (extra, bench.agc.amplitude)


def test_band_edges():
    # target 16: band = 128, so the band is [3968, 4224] in amplitude units
    cases = ((3967, False, True), (3968, False, False), (4224, False, False), (4225, True, False))
    for amplitude, down, up in cases:
        assert a.window_step(amplitude, 0, 16, 16) == (down, up), amplitude
    # clips over the limit step down, even below the band, once the excess
    # summed with this window's passes twice the limit: 49 - 16 = 33 > 32
    assert a.window_step(3000, 17, 16, 16) == (False, False)
    assert a.window_step(3000, 48, 16, 16) == (False, False)
    assert a.window_step(3000, 49, 16, 16) == (True, False)
    assert a.window_step(3000, 17, 16, 16, 0, 31) == (False, False)
    assert a.window_step(3000, 17, 16, 16, 0, 32) == (True, False)
    # a window within the limit never steps down, whatever the excess
    assert a.window_step(3000, 16, 16, 16, 0, 500) == (False, True)
    assert a.window_step(3000, 16, 16, 16) == (False, True)
    # the clip hold blocks the step up only
    assert a.window_step(3000, 16, 16, 16, 1) == (False, False)
    assert a.window_step(3000, 49, 16, 16, 1) == (True, False)
    assert a.window_step(5000, 0, 16, 16, 1) == (True, False)
    assert a.clip_sum(5, 2, 16) == 0 and a.clip_sum(20, 2, 16) == 6
    # a window of one word at log2(P) = 8 gives amplitude = Asum; both saturate at 16 bits
    assert a.window_status(3967, 70000, 0, 8) == (3967, 65535)
    assert a.window_status(1 << 20, 0, 0, 8) == (65535, 0)
    assert a.window_step(65535, 0, 200, 16) == (True, False)
    assert a.window_step(65535, 0, 255, 16) == (False, False)
    # data mode: never up, down above the band or on a window with more than
    # four times the limit, whatever the excess
    assert a.window_step(4224, 0, 16, 16, data_mode=1) == (False, False)
    assert a.window_step(4225, 0, 16, 16, data_mode=1) == (True, False)
    assert a.window_step(3000, 0, 16, 16, data_mode=1) == (False, False)
    assert a.window_step(4000, 49, 16, 16, data_mode=1) == (False, False)
    assert a.window_step(3000, 64, 16, 16, 0, 500, data_mode=1) == (False, False)
    assert a.window_step(3000, 65, 16, 16, data_mode=1) == (True, False)
    assert a.window_step(5000, 65, 16, 16, 1, data_mode=1) == (True, False)
    assert a.window_step(3000, 1, 16, 0, data_mode=1) == (True, False)
    assert a.window_step(3000, 1020, 16, 255, data_mode=1) == (False, False)
    assert a.window_step(3000, 1021, 16, 255, data_mode=1) == (True, False)


def test_loop_steps_every_second_window():
    # Magnitude 32 against a target of 64 is low: the code rises at the end of
    # one window, the next window is skipped, and it rises again after the one after.
    bench = Bench(enable=1, vga_manual=0, window=1, target=64)
    for _ in range(12):
        bench.edge(word(32))
    bench.idle(12)
    codes = [row[0] for row in bench.trace]
    # windows end at edge 10 of words 2, 4, 6, ... (steps 11, 13, 15, ...), the
    # status registers one edge later and the step another edge later (13, 17, 21)
    changes = [index + 1 for index in range(1, len(codes)) if codes[index] != codes[index - 1]]
    assert changes == [13, 17, 21], changes
    assert codes[-1] == 3


def test_clipping_steps_down_below_target():
    # The mean is low but 5 clipped samples a word give 10 over a two-word
    # window, more than three times the clip limit of 3, so the code steps down
    # at once.
    bench = Bench(enable=1, vga_manual=0, window=1, target=100, clip_limit=3)
    bench.agc.vga_q = 10
    for _ in range(2):
        bench.edge(word(20, clipped=5))
    bench.idle(11)
    assert bench.agc.vga_q == 9 and bench.agc.clips == 10 and bench.agc.excess == 0


def test_clip_excess_builds_up_to_a_step():
    # Windows of 4 clipped samples against a limit of 3 add 1 each to the
    # excess and one of 2 takes 1 off; the step down comes on the window whose
    # sum passes 6 and clears the excess.
    bench = Bench(enable=1, vga_manual=0, window=1, target=100, clip_limit=3)
    bench.agc.vga_q = 10
    seen = []
    for clipped in (2, 2, 1, 2, 2, 2, 2, 2):
        for _ in range(2):
            bench.edge(word(20, clipped=clipped))
        bench.idle(11)
        seen.append((bench.agc.vga_q, bench.agc.excess, bench.agc.clip_hold))
    assert seen == [(10, 1, 1), (10, 2, 1), (10, 1, 1), (10, 2, 1), (10, 3, 1), (10, 4, 1),
                    (10, 5, 1), (10, 6, 1)], seen
    for _ in range(2):
        bench.edge(word(20, clipped=2))
    bench.idle(11)
    assert bench.agc.vga_q == 9 and bench.agc.excess == 0 and bench.agc.skip == 1
    # the skipped window leaves the excess alone, the loop stopping clears it
    for _ in range(2):
        bench.edge(word(20, clipped=2))
    bench.idle(11)
    assert bench.agc.excess == 0 and bench.agc.skip == 0
    for _ in range(2):
        bench.edge(word(20, clipped=2))
    bench.idle(11)
    assert bench.agc.excess == 1
    bench.run = 0
    bench.edge()
    assert bench.agc.excess == 0


def test_data_mode_steps_on_the_clip_alarm_alone():
    # Clip limit 3 and two-word windows: 12 clipped samples a window are four
    # times the limit and never step, however many windows in a row, and keep
    # no excess. 13 raise the alarm and step down at once.
    bench = Bench(enable=1, vga_manual=0, window=1, target=100, clip_limit=3)
    bench.agc.vga_q = 10
    bench.data_mode = 1
    for _ in range(6):
        for _ in range(2):
            bench.edge(word(20, clipped=6))
        bench.idle(11)
        assert bench.agc.vga_q == 10 and bench.agc.clips == 12 and bench.agc.excess == 0
        assert bench.agc.clip_hold == 1 and bench.agc.settled_q == 1
    bench.edge(word(20, clipped=6))
    bench.edge(word(20, clipped=7))
    bench.idle(11)
    assert bench.agc.vga_q == 9 and bench.agc.clips == 13 and bench.agc.settled_q == 0
    # a weak line below the band moves nothing in data mode
    for _ in range(3):
        for _ in range(2):
            bench.edge(word(5))
        bench.idle(11)
    assert bench.agc.vga_q == 9 and bench.agc.settled_q == 1
    # windows of 6 clipped samples, which data mode ignores, build the excess
    # out of it and step down on the third
    for _ in range(2):
        bench.edge(word(20, clipped=3))
    bench.idle(11)
    assert bench.agc.vga_q == 9 and bench.agc.excess == 0
    bench.data_mode = 0
    for excess in (3, 6, 0):
        for _ in range(2):
            bench.edge(word(20, clipped=3))
        bench.idle(11)
        assert bench.agc.excess == excess
    assert bench.agc.vga_q == 8


def test_clip_hold_stops_the_limit_cycle():
    # A window far over the clip limit steps the code down and sets the hold; the
    # next decided window has a low mean and clips within the limit, so the
    # code stays and the loop reads settled. A window with no clipped sample
    # releases the hold and the loop steps up again.
    bench = Bench(enable=1, vga_manual=0, window=1, target=100, clip_limit=3)
    bench.agc.vga_q = 10
    for _ in range(2):
        bench.edge(word(20, clipped=5))
    bench.idle(11)
    assert bench.agc.vga_q == 9 and bench.agc.clip_hold == 1 and bench.agc.skip == 1
    # the skipped window changes nothing
    for _ in range(2):
        bench.edge(word(20, clipped=1))
    bench.idle(11)
    assert bench.agc.vga_q == 9 and bench.agc.clip_hold == 1 and bench.agc.skip == 0
    # a decided window within the limit, low mean: no step, settled
    for _ in range(2):
        bench.edge(word(20, clipped=1))
    bench.idle(11)
    assert bench.agc.vga_q == 9 and bench.agc.clip_hold == 1 and bench.agc.settled_q == 1
    # seven windows without a clipped sample keep the hold, a clipped one
    # within the limit restarts the count
    for clipped in (0,) * 7 + (1,) + (0,) * 7:
        for _ in range(2):
            bench.edge(word(20, clipped=clipped))
        bench.idle(11)
        assert bench.agc.clip_hold == 1 and bench.agc.vga_q == 9 and bench.agc.settled_q == 1
    assert bench.agc.clean == 7
    # the eighth clean window in a row releases the hold; it is still decided
    # with the hold set, and the next window steps the code up
    for _ in range(2):
        bench.edge(word(20))
    bench.idle(11)
    assert bench.agc.clip_hold == 0 and bench.agc.clean == 0 and bench.agc.vga_q == 9
    for _ in range(2):
        bench.edge(word(20))
    bench.idle(11)
    assert bench.agc.vga_q == 10 and bench.agc.settled_q == 0


def test_clip_hold_clears_when_the_loop_stops():
    bench = Bench(enable=1, vga_manual=0, window=1, target=100, clip_limit=3)
    for _ in range(2):
        bench.edge(word(20, clipped=2))
    bench.idle(11)
    assert bench.agc.clip_hold == 1
    bench.run = 0
    bench.edge()
    assert bench.agc.clip_hold == 0
    bench.run = 1
    for _ in range(2):
        bench.edge(word(20, clipped=2))
    bench.idle(11)
    assert bench.agc.clip_hold == 1
    bench.edge(dp_active=False)
    assert bench.agc.clip_hold == 0


def test_run_low_holds_code_and_settled_flag():
    # A window on target decided with run low moves nothing and leaves the
    # flag low. The same window with run high sets it.
    bench = Bench(enable=1, vga_manual=0, window=0, target=64)
    bench.run = 0
    bench.agc.vga_q = 5
    bench.edge(word(64))
    bench.idle(11)
    assert bench.agc.vga_q == 5 and bench.agc.amplitude == 64 * 256 and bench.agc.settled_q == 0
    bench.run = 1
    bench.edge(word(64))
    bench.idle(11)
    assert bench.agc.vga_q == 5 and bench.agc.settled_q == 1
    bench.run = 0
    bench.edge()
    assert bench.agc.settled_q == 0


def test_data_mode_steps_down_above_the_band():
    # Magnitude 40 against a target of 32 is above the band without a clipped
    # sample: in data mode the code steps down every second window. Magnitude
    # 20 is below the band and moves nothing.
    bench = Bench(enable=1, vga_manual=0, window=1, target=32, clip_limit=16)
    bench.agc.vga_q = 10
    bench.data_mode = 1
    for code in (9, 9, 8, 8):
        for _ in range(2):
            bench.edge(word(40))
        bench.idle(11)
        assert bench.agc.vga_q == code
    for _ in range(4):
        for _ in range(2):
            bench.edge(word(20))
        bench.idle(11)
        assert bench.agc.vga_q == 8


def test_gain_step_ignores_windows_before_the_run():
    # Windows far below the target in a manual data mode, the loop enabled and
    # run low as before the sequencer's gain step: the data-mode rule would
    # call them settled, but the flag stays low. With run high and data mode
    # low the first decided window steps up and the flag stays low.
    bench = Bench(enable=1, vga_manual=0, window=1, target=28, clip_limit=16)
    bench.data_mode = 1
    bench.run = 0
    for _ in range(3):
        for _ in range(2):
            bench.edge(word(20))
        bench.idle(11)
        assert bench.agc.amplitude == 20 * 256 and bench.agc.settled_q == 0
    assert bench.agc.vga_q == 0
    bench.data_mode = 0
    bench.run = 1
    for _ in range(2):
        bench.edge(word(20))
    bench.idle(11)
    assert bench.agc.vga_q == 1 and bench.agc.settled_q == 0


def test_manual_codes_and_table():
    ctrl = a.AgcCtrl(enable=1, vga_manual=0, ctle_manual=0, vga_code=9,
                     ctle_table=(1, 2, 3, 4, 5, 6, 7, 8))
    agc = a.Agc(CFG)
    agc.vga_q = 45
    assert agc.codes(ctrl) == (45, 6)          # 45 >> 3 = 5
    assert agc.settled(ctrl) == 0
    manual = a.AgcCtrl(enable=0, vga_code=9, ctle_code=3, ctle_table=ctrl.ctle_table)
    assert agc.codes(manual) == (9, 3) and agc.settled(manual) == 1
    # while manual, the code register follows the field at every edge
    agc.edge(True, None, manual, 1, 0)
    assert agc.vga_q == 9
    assert agc.codes(a.AgcCtrl(enable=1, vga_manual=0, ctle_manual=1, ctle_code=7)) == (9, 7)


def test_fields_from_register_words():
    ctrl = a.AgcCtrl.of_words(0x06000006, 0x1040, 0x0810, 0x10000100, 0x87654321)
    assert ctrl == a.AgcCtrl(enable=0, vga_manual=1, ctle_manual=1, window=6, target=64,
                             clip_limit=16, detect_level=16, loss_level=8, detect_time=256,
                             loss_time=4096, ctle_table=(1, 2, 3, 4, 5, 6, 7, 8))


def test_signal_detect_run_lengths():
    # detect level 16 at P = 8 needs A >= 128, loss level 8 needs A < 64
    bench = Bench(detect_time=3, loss_time=10)
    for _ in range(3):
        bench.edge(word(16))
    bench.idle(9)
    assert [row[3] for row in bench.trace] == [0] * 11 + [1]
    # a word between the levels breaks the low run and keeps signal detect
    bench.edge(word(10))
    # loss needs a run longer than max(loss time, 2048) = 2048
    for _ in range(2048):
        bench.edge(word(4))
    bench.idle(9)
    assert bench.agc.signal_detect == 1 and bench.agc.low_run == 2048
    bench.edge(word(4))
    bench.idle(8)
    assert bench.agc.signal_detect == 1
    bench.edge()
    assert bench.agc.signal_detect == 0 and bench.agc.high_run == 0


def test_signal_detect_run_held_between_the_levels():
    # word(8) gives A = 64, neither high nor low, and leaves the high run as it is
    bench = Bench(detect_time=3)
    for samples in (word(16), word(8), word(8), word(16), word(8), word(16)):
        bench.edge(samples)
    bench.idle(9)
    detects = [row[3] for row in bench.trace]
    assert detects.index(1) == 5 + 9
    assert bench.agc.high_run == 3


def test_signal_detect_run_restarts_on_a_low_word():
    # word(7) gives A = 56 < 64
    bench = Bench(detect_time=3)
    for samples in (word(16), word(16), word(7), word(16), word(8), word(16), word(16)):
        bench.edge(samples)
    bench.idle(9)
    detects = [row[3] for row in bench.trace]
    assert detects.index(1) == 6 + 9


def test_signal_detect_between_words_alone_never_detect():
    bench = Bench(detect_time=1)
    for _ in range(300):
        bench.edge(word(12))
    bench.idle(9)
    assert bench.agc.signal_detect == 0 and bench.agc.high_run == 0 and bench.agc.low_run == 0


def test_signal_detect_rejects_noise_below_the_level():
    # Gaussian noise with a mean magnitude of 12 LSB, 4 below the detect level
    rng = np.random.default_rng(3)
    sigma = 12 / np.sqrt(2 / np.pi)
    for name, words in (("NRX_CFG_LL_P8", 100000), ("NRX_CFG_LR", 20000)):
        cfg = m.CONFIGS[name]
        agc = a.Agc(cfg)
        ctrl = a.AgcCtrl()
        noise = np.clip(np.floor(rng.normal(0, sigma, (words, cfg.par)) + 0.5), -128, 127)
        for samples in noise.astype(np.int64):
            agc.edge(True, samples, ctrl, 0, 0)
            assert agc.signal_detect == 0


def test_hold_leaves_words_out_of_the_window():
    bench = Bench(window=1, target=64)
    bench.edge(word(64))
    bench.edge(word(10))
    bench.edge(word(64))
    for step in range(12):
        # the second word reaches edge 10 at step index 10
        bench.hold = int(step == 7)
        bench.edge()
    assert bench.agc.amplitude == 16384


def test_datapath_reset_keeps_loop_code():
    bench = Bench(enable=1, vga_manual=0, window=0, target=64)
    bench.agc.vga_q = 20
    bench.edge(word(64))
    bench.edge(dp_active=False)
    assert bench.agc.vga_q == 20 and bench.agc.line == [None] * a.AGC_DELAY
    bench.idle(12)
    assert bench.agc.amplitude == 0 and bench.agc.vga_q == 20


if __name__ == "__main__":
    failed = 0
    for name, func in sorted(globals().items()):
        if name.startswith("test_") and callable(func):
            try:
                func()
                print(f"ok   {name}")
            except Exception as error:  # report every failure, then exit non-zero
                failed += 1
                print(f"FAIL {name}: {error!r}")
    sys.exit(1 if failed else 0)
