import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import mon_model as mon  # noqa: E402
import nrx_model as m  # noqa: E402
from pipeline import INVALID, Word  # noqa: E402

PRBS7 = 0x60
PRBS31 = 0x48000000
LEVELS = [-96, -32, 32, 96]  # thresholds -64, 0 and 64
SEED = [int(bit) for bit in np.random.default_rng(30).integers(0, 2, 31)]
GRAY_OF_PAIR = {0b00: 0, 0b01: 1, 0b11: 2, 0b10: 3}


def recurrence(exponents, seed_bits, count):
    """The stream written out term by term: b(j) = XOR of b(j-e)."""
    stream = list(seed_bits)
    for _ in range(count):
        bit = 0
        for exponent in exponents:
            bit ^= stream[-exponent]
        stream.append(bit)
    return stream[len(seed_bits):]


# PRBS
def test_prbs7_against_recurrence_and_period():
    seed = [1] * 7
    want = recurrence((7, 6), seed, 300)
    seed_word = sum(bit << i for i, bit in enumerate(reversed(seed)))
    got, _ = mon.prbs_bits(PRBS7, seed_word, 300)
    assert list(got) == want
    assert want[:127] == want[127:254] and sum(want[:127]) == 64


def test_poly_codes_of_the_usual_patterns():
    for poly, exponents in ((0x00001803, (13, 12, 2, 1)), (PRBS31, (31, 28)), (0x00420000, (23, 18))):
        rng = np.random.default_rng(poly & 0xFF)
        seed = list(rng.integers(0, 2, 31))
        seed[0] = 1
        seed_word = sum(int(bit) << i for i, bit in enumerate(reversed(seed)))
        got, _ = mon.prbs_bits(poly, seed_word, 200)
        assert list(got) == recurrence(exponents, seed, 200), hex(poly)


def test_stream_bit_order():
    # slot 0 first, first bit data[2m+1] ahead of data[2m]
    assert list(mon.stream_bits([0b10, 0b01, 0b11])) == [1, 0, 0, 1, 1, 1]


def as_words(bits, par):
    pairs = np.array(bits).reshape(-1, par, 2)
    return list(pairs[..., 0] << 1 | pairs[..., 1])


def check_words(checker, ctrl, words, slips=()):
    out = []
    for index, word in enumerate(words):
        out.append((checker.edge(ctrl, word, index in slips), checker.locked, checker.lost))
    return out


def settled_checker(par, poly=PRBS31):
    checker = mon.PrbsChecker(par)
    ctrl = mon.MonCtrl(prbs_enable=1, prbs_poly=poly, lock_words=2, unlock_errors=3)
    for _ in range(2 * par + 1):
        checker.edge(ctrl, None, False)
    assert not checker.building
    return checker, ctrl


def test_checker_locks_after_seeding():
    # P = 8 gives 16 bits a word: the first word seeds half the 31-bit state, the
    # second fills it, the third is the first clean word, and lock_words = 2
    # locks at the fourth
    par = 8
    checker, ctrl = settled_checker(par)
    bits = recurrence((31, 28), SEED, 16 * 10)
    results = check_words(checker, ctrl, as_words(bits, par))
    assert [locked for _, locked, _ in results] == [0, 0, 0, 1, 1, 1, 1, 1, 1, 1]
    assert all(inc == (0, 0, 0) for inc, _, _ in results)


def test_checker_counts_a_single_error_once():
    par = 8
    checker, ctrl = settled_checker(par)
    bits = recurrence((31, 28), SEED, 16 * 12)
    words = as_words(bits, par)
    words[6] = words[6].copy()
    words[6][3] ^= 0b01  # bit j = 6 of the word, the second bit of slot 3
    results = check_words(checker, ctrl, words)
    assert [inc for inc, _, _ in results][6] == (1, 1, 1)
    assert all(inc == (0, 0, 0) for index, (inc, _, _) in enumerate(results) if index != 6)
    assert all(locked for _, locked, _ in results[3:])


def test_checker_symbol_count_and_loss_of_lock():
    # three bit errors in two slots reach unlock_errors = 3: the checker unlocks two
    # edges later, after counting the two words checked in between
    par = 8
    checker, ctrl = settled_checker(par)
    bits = recurrence((31, 28), SEED, 16 * 14)
    words = as_words(bits, par)
    words[6] = words[6].copy()
    words[6][2] ^= 0b11
    words[6][5] ^= 0b10
    words[7] = words[7].copy()
    words[7][0] ^= 0b01
    results = check_words(checker, ctrl, words)
    incs = [inc for inc, _, _ in results]
    assert incs[6] == (3, 2, 1) and incs[7] == (1, 1, 1) and incs[8] == (0, 0, 0)
    locked = [locked for _, locked, _ in results]
    assert locked[5:10] == [1, 1, 1, 0, 0]
    assert [lost for _, _, lost in results][8] == 1 and sum(lost for _, _, lost in results) == 1
    # the words after the loss seed again: words 9 and 10 are clean, lock at 10
    assert locked[10] == 1


def test_slip_word_unlocks_and_counts_nothing():
    par = 8
    checker, ctrl = settled_checker(par)
    bits = recurrence((31, 28), SEED, 16 * 12)
    dropped = bits[:16 * 6 + 5] + bits[16 * 6 + 6:] + [0]  # one bit lost in word 6
    results = check_words(checker, ctrl, as_words(dropped, par), slips={6})
    incs = [inc for inc, _, _ in results]
    locked = [locked for _, locked, _ in results]
    assert locked[6] == 0 and [lost for _, _, lost in results] == [0] * 6 + [1] + [0] * 5
    # word 9 is the first whose state lies wholly after the dropped bit, so lock
    # has returned by word 10 at the latest
    assert all(inc == (0, 0, 0) for inc in incs) and locked[10] == 1


def test_inverted_stream():
    par = 4
    checker, ctrl = settled_checker(par, PRBS7)
    ctrl = mon.MonCtrl(prbs_enable=1, prbs_invert=1, prbs_poly=PRBS7, lock_words=1)
    bits = [1 - bit for bit in recurrence((7, 6), [1] * 7, 8 * 12)]
    results = check_words(checker, ctrl, as_words(bits, par))
    # 8 bits a word fill the 7 bits the recurrence reads, so the second word is
    # clean and locks
    assert [locked for _, locked, _ in results] == [0] + [1] * 11


def test_poly_change_holds_the_checker_for_2p_edges():
    # a build started at K: building after K to K+2P-1, held at K to K+2P, and
    # the first word checked against the new masks is the one at K+2P+1
    par = 4
    checker, ctrl = settled_checker(par, PRBS7)
    words = as_words(recurrence((7, 6), [1] * 7, 8 * 30), par)
    for word in words[:6]:
        checker.edge(ctrl, word, False)
    assert checker.locked
    new = mon.MonCtrl(prbs_enable=1, prbs_poly=PRBS7 | 1, lock_words=1, unlock_errors=3)
    checker.edge(new, None, False)  # K
    assert not checker.locked and checker.lost == 1 and checker.building
    for _ in range(2 * par - 1):     # K+1 to K+2P-1
        checker.edge(new, None, False)
        assert checker.building and checker.lost == 0
    # the word at K+2P is held, its bits only load the state
    stream = recurrence((7, 6, 1), [1] * 7, 8 * 3)
    held = as_words(stream, par)
    checker.edge(new, held[0], False)
    assert not checker.building and not checker.locked and checker.run == 0
    checker.edge(new, held[1], False)  # K+2P+1: checked, clean, locks
    assert checker.locked


def test_enable_low_unlocks_without_a_word():
    par = 4
    checker, ctrl = settled_checker(par, PRBS7)
    for word in as_words(recurrence((7, 6), [1] * 7, 8 * 4), par):
        checker.edge(ctrl, word, False)
    assert checker.locked
    off = mon.MonCtrl(prbs_enable=0, prbs_poly=PRBS7)
    checker.edge(off, None, False)
    assert not checker.locked and checker.lost == 1
    checker.edge(off, None, False)
    assert checker.lost == 0


def test_small_par_state_keeps_expected_bits_after_a_locked_word():
    # At P = 4 a word carries 8 bits, so after an errored locked word the upper
    # state bits are expected bits, and an unlocked word is judged against them.
    par = 4
    checker, ctrl = settled_checker(par)
    bits = recurrence((31, 28), SEED, 8 * 12)
    words = as_words(bits, par)
    for word in words[:7]:
        checker.edge(ctrl, word, False)
    assert checker.locked
    state = checker.state
    bad = words[7].copy()
    bad[0] ^= 0b10
    checker.edge(ctrl, bad, True)  # a slip word loads its received bits
    assert checker.state == ((state << 8) | int("".join(str(b) for b in mon.stream_bits(bad)), 2)) \
        & mon.PRBS_MASK


# COUNTERS
def test_read_to_clear_keeps_the_increment_of_its_edge():
    counters = mon.Counters()
    counters.edge([5] * mon.COUNTERS)
    counters.edge([2] * mon.COUNTERS, read_clear=mon.FLAG)
    assert counters.count[mon.FLAG] == 2 and counters.count[mon.SLIP] == 7


def test_capture_and_clear():
    counters = mon.Counters()
    counters.edge([4] * mon.COUNTERS)
    counters.edge([3] * mon.COUNTERS, capture=1)
    assert counters.snap == [4] * mon.COUNTERS and counters.count == [7] * mon.COUNTERS
    counters.edge([1] * mon.COUNTERS, capture=1, clear=1)
    assert counters.snap == [7] * mon.COUNTERS and counters.count == [1] * mon.COUNTERS


def test_saturation_event_once():
    counters = mon.Counters()
    counters.count[mon.EYE] = mon.COUNT_MAX - 2
    counters.edge([0] * 8 + [1])
    assert counters.saturate_event == 0 and counters.saturated == 0
    counters.edge([0] * 8 + [9])
    assert counters.saturate_event == 1 and counters.saturated == 1 << mon.EYE
    counters.edge([0] * 8 + [9])
    assert counters.saturate_event == 0 and counters.count[mon.EYE] == mon.COUNT_MAX


# HISTOGRAM
def idle_hist(hist, count):
    for _ in range(count):
        hist.edge(None, None, False)


def test_histogram_reset_clear_and_read_zero():
    hist = mon.Histogram()
    hist.bins[:] = 77
    assert hist.busy
    hist.edge(None, 5, False)
    assert hist.data == 0 and hist.bins[0] == 0 and hist.bins[1] == 77
    idle_hist(hist, 254)
    assert hist.busy and hist.bins[255] == 77
    hist.edge(None, None, False)
    assert not hist.busy and not hist.bins.any()


def test_histogram_counts_consecutive_samples_and_skips_read_edge():
    hist = mon.Histogram()
    idle_hist(hist, 256)
    # samples registered at edges 1 to 5 (their edge 8), all to bin 9
    hist.edge(9, None, False)        # edge 1: sample of word a
    hist.edge(9, None, False)        # edge 2: a reads, sample b
    hist.edge(9, 100, False)         # edge 3: APB takes the read port, b is skipped
    assert hist.data == 0 and hist.bins[9] == 1  # a wrote at edge 3, not forwarded to bin 100
    hist.edge(9, 9, False)           # edge 4: APB reads bin 9, c is skipped
    assert hist.data == 1
    hist.edge(None, None, False)     # edge 5: d reads
    hist.edge(None, 9, False)        # edge 6: d writes, APB reads the written value
    assert hist.data == 2 and hist.bins[9] == 2


def test_histogram_clear_drops_samples():
    hist = mon.Histogram()
    idle_hist(hist, 256)
    hist.bins[3] = 10
    hist.edge(3, None, True)         # K: clear sampled, sample of word a
    hist.edge(None, None, False)     # K+1: bin 0 cleared, a reads
    hist.edge(None, None, False)     # K+2: a's write dropped, bin 1 cleared
    idle_hist(hist, 254)             # to K+256
    assert not hist.busy and not hist.bins.any()


def test_histogram_saturates():
    hist = mon.Histogram()
    idle_hist(hist, 256)
    hist.bins[200] = mon.HIST_MAX - 1
    for _ in range(4):
        hist.edge(200, None, False)
    idle_hist(hist, 2)
    assert hist.bins[200] == mon.HIST_MAX


def test_hist_address():
    assert mon.hist_address(-128, 0) == 0
    assert mon.hist_address(127, 3) == 255
    assert mon.hist_address(-1, 2) == 128 + 31 and mon.hist_address(0, 2) == 128 + 32


# SNR
def test_snr_window_counts_valid_words():
    snr = mon.Snr()
    snr.edge(None, True, 1)                        # K: window of 2 words
    snr.edge((10, 1), False, 1)
    snr.edge(None, False, 1)                       # invalid word
    assert snr.running and not snr.done
    snr.edge((20, 2), False, 1)
    assert (snr.signal, snr.error, snr.running, snr.done) == (30, 3, 0, 1)
    snr.edge((5, 5), False, 1)
    assert (snr.signal, snr.error) == (30, 3)      # held until the next start
    snr.edge((5, 5), True, 0)                      # start wins over an add on its edge
    assert (snr.signal, snr.error, snr.running, snr.done) == (0, 0, 1, 0)
    snr.signal = mon.SNR_MAX - 1
    snr.edge((5, 5), False, 0)
    assert snr.signal == mon.SNR_MAX and snr.done


def test_word_results_against_slot_loop():
    rng = np.random.default_rng(21)
    for trial in range(50):
        levels = np.sort(rng.integers(-120, 120, 4))
        table = m.level_tables(levels, int(rng.integers(-256, 256)))
        y = rng.integers(-128, 128, 16)
        dec = rng.integers(0, 4, 16)
        last = int(rng.integers(0, 4))
        offset = int(rng.integers(-128, 128))
        eye, (signal, error) = mon.word_results(y, dec, last, table, offset)
        want_eye = want_signal = want_error = 0
        prev = last
        for k in range(16):
            ref = sum(int(y[k]) > int(table.spec_threshold[prev][m_]) + offset for m_ in range(3))
            want_eye += ref != dec[k]
            e = int(y[k]) - int(table.reference[prev][dec[k]])
            e = max(-128, min(127, e))
            want_signal += int(y[k]) ** 2
            want_error += e * e
            prev = int(dec[k])
        assert (eye, signal, error) == (want_eye, want_signal, want_error)


def test_eye_zero_offset_agrees_with_dfe():
    # the reference slicer at offset 0 is the DFE's own slice, whatever the input
    rng = np.random.default_rng(22)
    for _ in range(30):
        table = m.level_tables(np.sort(rng.integers(-120, 120, 4)), int(rng.integers(-200, 200)))
        y = rng.integers(-128, 128, 64)
        dec, _ = m.dfe_serial(y, table.spec_threshold, 0, 1)
        assert mon.word_results(y, dec, 1, table, 0)[0] == 0


def test_eye_offset_counts_slots_near_a_threshold():
    table = m.level_tables(LEVELS, 0)  # thresholds -64, 0, 64
    y = np.array([70, 65, 64, 10, -5, -70])
    dec, _ = m.dfe_serial(y, table.spec_threshold, 0, 0)
    # decisions 3, 3, 2, 2, 1, 0. +6 moves the thresholds to -58, 6, 70, so 70
    # and 65 slice down and 10 stays above 6
    assert list(dec) == [3, 3, 2, 2, 1, 0]
    assert mon.word_results(y, dec, 0, table, 6)[0] == 2
    assert mon.word_results(y, dec, 0, table, 7)[0] == 2
    # -6 gives -70, -6, 58: 64 and -5 slice up, -70 is not above -70
    assert mon.word_results(y, dec, 0, table, -6)[0] == 2
    assert mon.word_results(y, dec, 0, table, -7)[0] == 3


# MONITOR ALIGNMENT
def test_monitor_pipeline_edges():
    cfg = m.CONFIGS["NRX_CFG_LL_P4"]
    unit = mon.Mon(cfg)
    table = m.level_tables(LEVELS, 0)
    ctrl = mon.MonCtrl(hist_enable=1, hist_slot=2, eye_offset=10)
    pcs = Word(False, (np.zeros(4, np.int64), np.zeros(4, bool)))
    for _ in range(256):
        unit.edge(True, ctrl, INVALID, table, INVALID, pcs, 0, mon.Access(), 0, 0)
    y = np.array([70, 30, -40, 100])
    dec, _ = m.dfe_serial(y, table.spec_threshold, 0, 0)
    # y enters its edge 6 at edge 1, the decisions arrive before edge 3 (its edge 8)
    inputs = [(Word(True, y), INVALID), (INVALID, INVALID), (INVALID, Word(True, (dec, None)))]
    inputs += [(INVALID, INVALID)] * 3
    eye = []
    for y5, dec7 in inputs:
        unit.edge(True, ctrl, y5, table, dec7, pcs, 0, mon.Access(), 0, 0)
        eye.append(unit.counters.count[mon.EYE])
    # offset 10: 70 falls under 74 (one disagreement), added at edge 10 = edge 5 here
    assert eye == [0, 0, 0, 0, 1, 1]
    assert list(dec) == [3, 2, 1, 3]
    assert unit.hist.bins[64 + 22] == 1 and unit.hist.bins.sum() == 1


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
