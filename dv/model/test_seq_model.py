import random
import sys
from dataclasses import replace
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import seq_model as s  # noqa: E402

T = (9, 9, 300, 9, 9, 9)  # step timeouts that none of the walks below reach


class Bench:
    def __init__(self, groups=3, par=128, **fields):
        self.seq = s.Seq(groups, par)
        fields.setdefault("amplitude", 28 * 256)
        self.inputs = s.SeqInputs(enable=1, **fields)
        self.states = []
        # the gain loop's windows are in before the enable, as in a lane out of reset
        for _ in range(s.SCALE_DELAY):
            self.seq.edge(True, replace(self.inputs, enable=0))

    def edge(self, dp_active=True, **changes):
        inputs = replace(self.inputs, **changes)
        self.seq.edge(dp_active, inputs)
        self.states.append(self.seq.state)
        return self.seq


def test_disabled_stays_idle_and_drives_nothing():
    bench = Bench()
    bench.inputs.enable = 0
    for _ in range(5):
        bench.edge(signal_detect=1)
    assert bench.states == [s.IDLE] * 5 and bench.seq.step_timer == 0
    assert bench.seq.command(0) is None and bench.seq.preset_load(0) is None
    assert bench.seq.update_hold(0, 1) == 0


def test_walk_to_data_mode_with_a_forced_preset():
    # every condition holds from the start, so each step lasts one edge, and a
    # forced preset ends PRESET at once with a load of that preset
    bench = Bench(signal_detect=1, agc_settled=1, search_locked=1, phase_locked=1,
                  adapt_settled=0b111, timeout=T, preset_force=1, preset=2)
    loads = []
    for _ in range(8):
        bench.edge()
        loads.append(bench.seq.preset_load(1))
    assert bench.states == [s.DETECT, s.AGC, s.PRESET, s.FREQ, s.PHASE, s.ADAPT, s.DATA, s.DATA]
    assert loads == [None, None, None, 2, None, None, None, None]
    assert bench.seq.preset_stat == 2
    assert bench.seq.acq_timer == 0 and bench.seq.data_event == 0
    assert bench.seq.command(1).data_mode == 1


def test_loaded_main_cursor_follows_the_window_amplitude():
    # The package's scale over twice the mean in half LSB, against the quotient
    # taken in floating point, with the window four edges ahead of the load.
    from gen_presets import read_package, read_scales
    scales, reciprocals = read_scales()
    table = scales[(24, 3)]
    tables = [row[3] for row in read_package()[(24, 3)][0]]
    for mean in (8.0, 20.0, 27.4, 33.0, 55.6, 64.0, 100.0):
        bench = Bench(signal_detect=1, agc_settled=1, timeout=T, amplitude=int(mean * 256))
        bench.seq.scales = (table, reciprocals, 16, tables)
        for _ in range(4):
            bench.edge(enable=0)  # the registers follow the window while disabled
        mains = []
        while bench.seq.state != s.FREQ:
            bench.edge()
            main = bench.seq.preset_main(1)
            if main is not None:
                mains.append((bench.seq.preset_load(1), main))
        assert [index for index, _ in mains] == [0, 1, 2, 3, 0], mains
        for index, main in mains:
            exact = min(table[index] / (2 * max(mean, 8)), 511)
            band = tables[index] / 8
            if abs(exact - tables[index]) < band - 3:
                assert main == tables[index], (mean, index, main, exact)
            elif abs(exact - tables[index]) > band + 3:
                # the mean is cut to half LSB, which raises the main cursor by one step of the cut
                assert exact - 1 <= main <= 1 + exact * (1 + 1 / (2 * max(mean, 8) - 1)), (mean, index, main, exact)


def test_first_window_after_a_datapath_reset_scales_preset_0():
    # After a datapath reset the gain loop's mean is 0 until its first window.
    # A flat line at code 0 settles on that window, whose amplitude comes one
    # edge before the settled flag, so the gain step waits until the mean is
    # in the main cursors, and preset 0 is loaded with the main cursor of that
    # mean, not with the table's.
    from gen_presets import read_package, read_scales
    scales, reciprocals = read_scales()
    table = scales[(12, 3)]
    tables = [row[3] for row in read_package()[(12, 3)][0]]
    mean = 38.0
    bench = Bench(par=8, signal_detect=1, timeout=T, amplitude=0)
    bench.seq.scales = (table, reciprocals, 16, tables)
    bench.edge(dp_active=False)
    bench.edge()
    bench.edge()
    assert bench.seq.state == s.AGC
    for _ in range(5):
        bench.edge()
    bench.inputs.amplitude = int(mean * 256)
    bench.edge()
    settled_edges = 0
    while bench.seq.state == s.AGC:
        bench.edge(agc_settled=1)
        settled_edges += 1
    assert settled_edges == s.SCALE_DELAY
    assert bench.seq.preset_load(1) == 0
    exact = table[0] / (2 * mean)
    main = bench.seq.preset_main(1)
    assert main != tables[0] and abs(main - exact) <= 1, (main, exact, tables[0])

    # with the mean in, the gain step ends on the first edge of the flag
    bench.edge(signal_detect=0)
    bench.edge()
    assert bench.seq.state == s.AGC
    bench.edge(agc_settled=1)
    assert bench.seq.state == s.PRESET


def scan_bench(failures_of, groups=3, low_of=lambda p, k: 0, par=128):
    """A bench walked into PRESET, and the failure count fed in each PRESET cycle.

    failures_of(p, k) is the count of the k-th word shaped by preset p. A load
    command seen in the cycle with step timer c reaches the FFE at the end of
    that cycle, that edge is the word's edge 3, and the count leaves the clock
    recovery at its edge 10, so word k of preset p is seen in the cycle with
    step timer 64p + 8 + k. Other cycles see 0, which would win if scored.
    low_of(p, k) is the word's density flag, which leaves the clock recovery
    at its edge 9, one cycle before its count.
    """
    bench = Bench(groups=groups, par=par, signal_detect=1, agc_settled=1, timeout=T)
    bench.edge()
    bench.edge()
    bench.edge()
    assert bench.seq.state == s.PRESET and bench.seq.step_timer == 0
    seen, low = {}, {}
    for p in range(4):
        for k in range(64):
            seen[64 * p + 8 + k] = failures_of(p, k)
            low[64 * p + 7 + k] = low_of(p, k)
    loads = []
    while bench.seq.state == s.PRESET:
        loads.append((bench.seq.step_timer, bench.seq.preset_load(1)))
        timer = bench.seq.step_timer
        bench.edge(word_failures=seen.get(timer, 0), low_density=low.get(timer, 0))
    return bench, loads


def reference_choice(failures_of, low_of=lambda p, k: 0):
    """Fewest failures of one dense word after the first 8, 255 without one, lowest wins,
    earlier on a tie."""
    scores = [min([failures_of(p, k) for k in range(8, 64) if not low_of(p, k)] or [255])
              for p in range(4)]
    return scores.index(min(scores))


def window_choice(failures_of, low_of, words):
    """Fewest failures of a window of the given dense words after the first 8,
    the sum held at 255, 255 without one, lowest wins, earlier on a tie."""
    scores = []
    for p in range(4):
        sums = [min(sum(failures_of(p, j) for j in range(k - words + 1, k + 1)), 255)
                for k in range(8 + words - 1, 64)
                if not any(low_of(p, j) for j in range(k - words + 1, k + 1))]
        scores.append(min(sums or [255]))
    return scores.index(min(scores))


def test_scan_loads_every_preset_and_then_the_best():
    bench, loads = scan_bench(lambda p, k: 50)
    issued = [(timer, index) for timer, index in loads if index is not None]
    assert issued == [(0, 0), (64, 1), (128, 2), (192, 3)]
    assert len(loads) == 4 * 64 + 8  # the last word of preset 3 is seen at step timer 263
    assert bench.seq.state == s.FREQ and bench.seq.preset_load(1) == 0  # all tie, so preset 0


def test_scan_chooses_by_the_note_rule():
    rng = random.Random(3)
    cases = [
        lambda p, k: 40 - 10 * p,                                   # 3 clearly best
        lambda p, k: 0 if k < 8 else 30 + (p == 2) * -25,           # low counts in the skipped words
        lambda p, k: 20 if (p, k) != (1, 63) else 2,                # the last word of a preset counts
        lambda p, k: 20 if (p, k) != (2, 8) else 3,                 # the first scored word counts
        lambda p, k: 12 if p in (1, 3) else 13,                     # a tie goes to the earlier
    ]
    for _ in range(20):
        table = [[rng.randint(0, 128) for _ in range(64)] for _ in range(4)]
        cases.append(lambda p, k, table=table: table[p][k])
    for index, failures_of in enumerate(cases):
        bench, _ = scan_bench(failures_of)
        expected = reference_choice(failures_of)
        assert bench.seq.preset_load(1) == expected, (index, expected)
        assert bench.seq.preset_stat == expected
        assert bench.seq.command(1).frozen == 1


def test_scan_skips_low_density_words():
    rng = random.Random(5)
    cases = [
        # the best count of preset 3 is on a low-density word, so preset 1 wins
        (lambda p, k: 2 if (p, k) == (3, 30) else 10 - 2 * (p == 1), lambda p, k: (p, k) == (3, 30)),
        # the first scored word is low density, and the later ones still count
        (lambda p, k: 1 if (p, k) == (2, 8) else 9 - (p == 2), lambda p, k: (p, k) == (2, 8)),
        # preset 0 has no dense word and scores 255, so preset 1 wins on 200
        (lambda p, k: 0 if p == 0 else 200, lambda p, k: p == 0),
        # every word is low density, so all score 255 and preset 0 wins
        (lambda p, k: 7, lambda p, k: 1),
    ]
    for _ in range(20):
        table = [[rng.randint(0, 128) for _ in range(64)] for _ in range(4)]
        flags = [[int(rng.random() < 0.3) for _ in range(64)] for _ in range(4)]
        cases.append((lambda p, k, table=table: table[p][k], lambda p, k, flags=flags: flags[p][k]))
    for index, (failures_of, low_of) in enumerate(cases):
        bench, _ = scan_bench(failures_of, low_of=low_of)
        expected = reference_choice(failures_of, low_of)
        assert bench.seq.preset_load(1) == expected, (index, expected)


def test_scan_sums_windows_of_32_slots_at_small_p():
    # a lone clean word of preset 0 ties with the clean run of preset 1 at
    # P = 128, and loses to it at P = 8
    def lone_and_run(p, k):
        if p == 0:
            return 0 if k == 22 else 3
        if p == 1:
            return 0 if 35 <= k <= 39 else 4
        return 5
    assert scan_bench(lone_and_run)[0].seq.preset_load(1) == 0
    assert scan_bench(lone_and_run, par=8)[0].seq.preset_load(1) == 1

    rng = random.Random(7)
    cases = [
        # a clean window broken by a low-density word is not scored
        (lambda p, k: 0 if p == 2 and 20 <= k <= 23 else 2, lambda p, k: (p, k) == (2, 21)),
        # the first and the last scored windows count
        (lambda p, k: 1 if p == 3 and 8 <= k <= 11 else 3, lambda p, k: 0),
        (lambda p, k: 1 if p == 1 and k >= 60 else 3, lambda p, k: 0),
        # sums are held at 255
        (lambda p, k: 100 - p, lambda p, k: 0),
    ]
    for _ in range(20):
        table = [[rng.randint(0, 8) for _ in range(64)] for _ in range(4)]
        flags = [[int(rng.random() < 0.1) for _ in range(64)] for _ in range(4)]
        cases.append((lambda p, k, table=table: table[p][k], lambda p, k, flags=flags: flags[p][k]))
    for par, words in ((8, 4), (4, 8), (16, 2), (32, 1)):
        for index, (failures_of, low_of) in enumerate(cases):
            bench, _ = scan_bench(failures_of, low_of=low_of, par=par)
            expected = window_choice(failures_of, low_of, words)
            assert bench.seq.preset_load(1) == expected, (par, index, expected)


def test_scan_is_left_on_relock_and_restarted_from_preset_0():
    bench = Bench(signal_detect=1, agc_settled=1, timeout=T)
    for _ in range(3 + 100):
        bench.edge(word_failures=7)
    assert bench.seq.state == s.PRESET and bench.seq.preset_stat == 1
    bench.edge(signal_detect=0)
    assert bench.seq.state == s.DETECT and bench.seq.preset_load(1) is None
    bench.edge()
    bench.edge()
    assert bench.seq.state == s.PRESET and bench.seq.preset_load(1) == 0


def test_agc_timeout_goes_on_to_the_presets():
    # AGC entered at E with timeout 4 and never settled goes to PRESET at E+5
    bench = Bench(signal_detect=1, timeout=(9, 4, 300, 9, 9, 9))
    bench.edge()
    bench.edge()  # E: AGC entered
    for _ in range(4):
        bench.edge()
        assert bench.seq.state == s.AGC
    bench.edge()
    assert bench.seq.state == s.PRESET and bench.seq.fail_event == 0
    assert bench.seq.preset_load(1) == 0


def test_preset_timeout_fails_the_scan():
    bench = Bench(signal_detect=1, agc_settled=1, timeout=(9, 9, 100, 9, 9, 9))
    for _ in range(3 + 101):
        bench.edge()
    assert bench.seq.state == s.FAIL and bench.seq.fail_state == s.PRESET
    assert bench.seq.fail_cause == s.FAIL_STEP


def test_phase_ends_on_the_lock_and_its_timeout_returns_to_freq():
    # PHASE entered at E with timeout 4 returns to FREQ at E+5, no failure, and
    # the acquisition timer keeps counting; the lock on the same edge as the
    # timeout wins
    bench = Bench(signal_detect=1, agc_settled=1, search_locked=1, timeout=(9, 9, 9, 9, 4, 9),
                  preset_force=1)
    for _ in range(5):
        bench.edge()
    assert bench.states[-1] == s.PHASE
    timer = bench.seq.acq_timer
    for _ in range(4):
        bench.edge()
        assert bench.seq.state == s.PHASE
    bench.edge()
    assert bench.seq.state == s.FREQ and bench.seq.fail_event == 0 and bench.seq.step_timer == 0
    assert bench.seq.fail_cause == s.FAIL_NONE and bench.seq.acq_timer == timer + 5
    assert bench.seq.command(1).cdr_search == 1
    bench.edge()
    assert bench.seq.state == s.PHASE
    for _ in range(3):
        bench.edge()
    bench.edge(phase_locked=1)
    assert bench.seq.state == s.ADAPT


def test_adapt_ends_when_every_group_settled_or_frozen():
    for groups in (3, 4):
        every = (1 << groups) - 1
        bench = Bench(groups=groups, signal_detect=1, agc_settled=1, search_locked=1,
                      phase_locked=1, timeout=(9, 9, 300, 9, 9, 0), preset_force=1)
        for _ in range(6):
            bench.edge()
        assert bench.seq.state == s.ADAPT
        for settled in range(every):
            bench.edge(adapt_settled=settled)
            assert bench.seq.state == s.ADAPT, (groups, settled)
        bench.edge(adapt_settled=0b0101, software_freeze=every & 0b1010)
        assert bench.seq.state == s.DATA
    # with every group frozen by software the step takes one edge
    bench = Bench(signal_detect=1, agc_settled=1, search_locked=1, phase_locked=1, timeout=T,
                  preset_force=1, software_freeze=0b111)
    for _ in range(7):
        bench.edge()
    assert bench.states[-2:] == [s.ADAPT, s.DATA]


def test_adapt_timeout_fails():
    bench = Bench(signal_detect=1, agc_settled=1, search_locked=1, phase_locked=1,
                  timeout=(9, 9, 9, 9, 9, 6), preset_force=1)
    for _ in range(6):
        bench.edge()
    assert bench.seq.state == s.ADAPT
    for _ in range(6):
        bench.edge()
    bench.edge()
    assert bench.seq.state == s.FAIL and bench.seq.fail_state == s.ADAPT


def test_drive_table():
    # data mode, gain loop, gain loop on its data-mode rule, every group frozen,
    # clock-recovery freeze, fast, integral, search, sweep, trust, and sub-ADC
    # freezes (offset, gain, skew)
    rows = {
        s.DETECT: (0, 0, 0, 1, 1, 1, 0, 0, 0, 0, 0b111),
        s.AGC: (0, 1, 0, 1, 1, 1, 0, 0, 0, 0, 0b100),
        s.PRESET: (0, 1, 1, 1, 1, 1, 0, 0, 1, 0, 0b100),
        s.FREQ: (0, 1, 1, 1, 0, 1, 0, 1, 0, 0, 0b100),
        s.PHASE: (0, 1, 1, 1, 0, 1, 1, 0, 0, 0, 0b100),
        s.ADAPT: (0, 1, 1, 0, 0, 0, 1, 0, 0, 1, 0b000),
        s.DATA: (1, 1, 1, 0, 0, 0, 1, 0, 0, 1, 0b000),
        s.FAIL: (0, 0, 0, 1, 1, 1, 0, 0, 0, 0, 0b111),
    }
    seq = s.Seq()
    for state, row in rows.items():
        seq.state = state
        cmd = seq.command(1)
        assert (cmd.data_mode, cmd.agc_run, cmd.agc_hold, cmd.frozen, cmd.cdr_freeze, cmd.cdr_fast,
                cmd.cdr_integral, cmd.cdr_search, cmd.cdr_sweep, cmd.cdr_trust,
                seq.adc_freeze(1, 0, 0b010)) == row, state
        assert seq.adapt_freeze(1, 0) == (0b111 if row[3] else 0)
        assert seq.adc_freeze(1, 1, 0b010) == 0b010
        assert seq.agc_hold(1, 0) == row[2] and seq.agc_hold(1, 1) == row[2]
    seq.state = s.DATA
    assert seq.update_hold(1, 1) == 1 and seq.update_hold(1, 0) == 0
    seq.state = s.ADAPT
    assert seq.update_hold(1, 1) == 0


def test_disabled_agc_hold_follows_software_data_mode():
    # a disabled sequencer hands the rule to the data-mode field, in any state
    seq = s.Seq()
    for state in (s.IDLE, s.AGC, s.FREQ, s.DATA):
        seq.state = state
        assert seq.agc_hold(0, 0) == 0 and seq.agc_hold(0, 1) == 1


def walk_to_freq(**fields):
    """A bench whose FREQ step is entered at its fourth edge, with the search never locked."""
    bench = Bench(signal_detect=1, agc_settled=1, preset_force=1, **fields)
    for _ in range(4):
        bench.edge()
    assert bench.seq.state == s.FREQ and bench.seq.step_timer == 0
    return bench


def test_step_timeout_edge():
    # FREQ entered at edge E with timeout 4 and never locked fails at E+5
    bench = walk_to_freq(timeout=(9, 9, 9, 4, 9, 9))
    for _ in range(4):
        bench.edge()
        assert bench.seq.state == s.FREQ
    bench.edge()
    assert bench.seq.state == s.FAIL and bench.seq.fail_cause == s.FAIL_STEP
    assert bench.seq.fail_state == s.FREQ and bench.seq.fail_event == 1
    bench.edge()
    assert bench.seq.fail_event == 0 and bench.seq.state == s.FAIL


def test_step_end_beats_its_timeout():
    bench = walk_to_freq(timeout=(9, 9, 9, 2, 9, 9))
    bench.edge()
    bench.edge()
    assert bench.seq.step_timer == 2
    bench.edge(search_locked=1)
    assert bench.seq.state == s.PHASE


def test_timeout_zero_turns_the_step_timeout_off():
    bench = Bench(signal_detect=1, timeout=(9, 0, 300, 0, 0, 9), acq_limit=800)
    bench.edge()
    bench.edge()
    for _ in range(300):
        bench.edge()
    assert bench.seq.state == s.AGC
    bench.edge(agc_settled=1)
    bench.edge(preset_force=1)
    for _ in range(300):
        bench.edge()
    assert bench.seq.state == s.FREQ
    bench.edge(search_locked=1)
    for _ in range(100):
        bench.edge()
    assert bench.seq.state == s.PHASE  # PHASE with timeout 0 waits for the lock


def test_loss_of_signal_relocks_and_keeps_the_acquisition_timer():
    bench = Bench(signal_detect=1, acq_limit=1000)
    bench.edge()
    bench.edge()  # AGC
    for _ in range(5):
        bench.edge()
    timer = bench.seq.acq_timer
    assert timer == 6
    bench.edge(signal_detect=0)
    assert bench.seq.state == s.DETECT and bench.seq.relock == 1
    assert bench.seq.acq_timer == timer + 1 and bench.seq.step_timer == 0
    bench.edge(signal_detect=0)
    assert bench.seq.state == s.DETECT and bench.seq.relock == 0  # no relock in DETECT
    assert bench.seq.acq_timer == timer + 2


def test_loss_of_signal_beats_a_step_timeout():
    bench = walk_to_freq(timeout=(9, 9, 9, 2, 9, 9))
    bench.edge()
    bench.edge()
    bench.edge(signal_detect=0)
    assert bench.seq.state == s.DETECT and bench.seq.fail_event == 0 and bench.seq.relock == 1


def test_expiry_beats_loss_of_signal():
    bench = Bench(signal_detect=1, acq_limit=5)
    bench.edge()
    for _ in range(5):
        bench.edge()
    assert bench.seq.acq_timer == 5 and bench.seq.state == s.AGC
    bench.edge(signal_detect=0)
    assert bench.seq.state == s.FAIL and bench.seq.fail_cause == s.FAIL_LIMIT
    assert bench.seq.relock == 0 and bench.seq.fail_event == 1
    assert bench.seq.acq_timer == 6  # counts the edge into FAIL, then holds
    bench.edge(signal_detect=0)
    assert bench.seq.acq_timer == 6


def test_restart_beats_expiry():
    bench = Bench(signal_detect=1, acq_limit=3)
    for _ in range(4):
        bench.edge()
    bench.edge(restart=1)
    assert bench.seq.state == s.DETECT and bench.seq.fail_event == 0
    assert bench.seq.acq_timer == 0 and bench.seq.step_timer == 0


def test_failure_is_held_and_left_by_a_new_signal_detect():
    # the signal is present through the failure, so it must drop and return
    bench = walk_to_freq(timeout=(9, 9, 9, 1, 9, 9))
    bench.edge()
    bench.edge()
    assert bench.seq.state == s.FAIL
    for _ in range(3):
        bench.edge()
    assert bench.seq.state == s.FAIL and bench.seq.acq_timer == 5
    bench.edge(signal_detect=0)
    bench.edge(signal_detect=0)
    assert bench.seq.state == s.FAIL
    bench.edge()
    assert bench.seq.state == s.DETECT and bench.seq.acq_timer == 0
    assert bench.seq.fail_cause == s.FAIL_STEP  # kept until the next failure


def test_signal_returning_on_the_failing_edge_leaves_fail():
    # sd low before the failing edge and high on it: rearm is set, so the first
    # edge in FAIL with sd high leaves
    bench = Bench(acq_limit=3)
    bench.edge()
    for _ in range(3):
        bench.edge(signal_detect=0)
    bench.edge(signal_detect=1)
    assert bench.seq.state == s.FAIL and bench.seq.rearm == 1
    bench.edge(signal_detect=1)
    assert bench.seq.state == s.DETECT


def test_loss_of_signal_alone_never_leaves_fail():
    bench = Bench(acq_limit=2)
    for _ in range(4):
        bench.edge()
    assert bench.seq.state == s.FAIL
    for _ in range(20):
        bench.edge(signal_detect=0)
    assert bench.seq.state == s.FAIL


def test_data_mode_relock_gets_the_whole_limit():
    bench = Bench(signal_detect=1, agc_settled=1, search_locked=1, phase_locked=1,
                  adapt_settled=0b111, timeout=T, acq_limit=9, preset_force=1)
    for _ in range(9):
        bench.edge()
    assert bench.seq.state == s.DATA and bench.seq.acq_timer == 0
    bench.edge(signal_detect=0)
    assert bench.seq.state == s.DETECT and bench.seq.relock == 1 and bench.seq.acq_timer == 0


def test_datapath_reset_returns_to_idle():
    bench = walk_to_freq(timeout=(9, 9, 9, 1, 9, 9))
    bench.edge()
    bench.edge()
    assert bench.seq.state == s.FAIL and bench.seq.preset_stat == 0
    bench.edge(dp_active=False)
    assert (bench.seq.state, bench.seq.fail_cause, bench.seq.acq_timer, bench.seq.rearm) == (
        s.IDLE, s.FAIL_NONE, 0, 0)


def test_disabled_freezes_every_group_unless_adapt_manual():
    for groups in (3, 4):
        seq = s.Seq(groups)
        every = (1 << groups) - 1
        assert seq.adapt_freeze(0, 0) == every and seq.agc_run(0, 0) == 0
        assert seq.adapt_freeze(0, 1) == 0 and seq.agc_run(0, 1) == 1
        assert seq.agc_run(1, 0) == 0  # IDLE holds the gain loop
        # while enabled the field has no effect
        seq.state = s.ADAPT
        assert seq.adapt_freeze(1, 0) == seq.adapt_freeze(1, 1) == 0
        seq.state = s.FREQ
        assert seq.adapt_freeze(1, 0) == seq.adapt_freeze(1, 1) == every


def test_bounded_progress_under_random_inputs():
    # With acquisition entered at E0 with the timer cleared, DATA or FAIL is
    # reached by E0 + acq_limit + 1, whatever the inputs do, if there is no
    # restart, disable or reset.
    rng = random.Random(5)
    for trial in range(300):
        limit = rng.randint(1, 40)
        timeout = tuple(rng.randint(0, 12) for _ in range(6))
        seq = s.Seq()
        start = None
        bias = rng.random()
        for edge in range(1, 400):
            inputs = s.SeqInputs(enable=1, signal_detect=int(rng.random() < bias),
                                 agc_settled=rng.getrandbits(1), search_locked=rng.getrandbits(1),
                                 phase_locked=rng.getrandbits(1),
                                 adapt_settled=rng.getrandbits(3), software_freeze=rng.getrandbits(3),
                                 timeout=timeout, acq_limit=limit,
                                 preset_force=rng.getrandbits(1), preset=rng.getrandbits(2),
                                 word_failures=rng.randint(0, 128),
                                 amplitude=rng.choice((0, rng.randint(1, 65535))))
            before = seq.state
            seq.edge(True, inputs)
            if seq.state in s.ACQUIRING and before not in s.ACQUIRING:
                start = edge
            if seq.state in (s.DATA, s.FAIL):
                if start is not None:
                    assert edge <= start + limit + 1, (trial, start, edge)
                start = None
            elif start is not None:
                assert edge < start + limit + 1, (trial, start, edge)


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
