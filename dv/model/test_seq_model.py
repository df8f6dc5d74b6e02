import random
import sys
from dataclasses import replace
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import seq_model as s  # noqa: E402

RESET_LEVELS = (-96, -32, 32, 96)


class Bench:
    def __init__(self, **fields):
        self.seq = s.Seq()
        self.inputs = s.SeqInputs(enable=1, **fields)
        self.states = []

    def edge(self, dp_active=True, **changes):
        inputs = replace(self.inputs, **changes)
        self.seq.edge(dp_active, inputs, RESET_LEVELS)
        self.states.append(self.seq.state)
        return self.seq


def test_disabled_stays_idle_and_drives_nothing():
    bench = Bench()
    bench.inputs.enable = 0
    for _ in range(5):
        bench.edge(signal_detect=1)
    assert bench.states == [s.IDLE] * 5 and bench.seq.step_timer == 0
    assert bench.seq.command(0) is None
    assert bench.seq.update_hold(0, 1) == 0


def test_walk_to_data_mode():
    # every condition holds from the start, so each step lasts one edge,
    # except the first FFE visit, which runs the aid for blind_words = 3 words
    # and returns to FREQ once for the second pass
    bench = Bench(signal_detect=1, agc_settled=1, search_locked=1, phase_locked=1,
                  adapt_settled=0b111, timeout=(5, 5, 5, 3, 5, 5, 5), blind_words=3)
    aids = []
    passes = []
    for _ in range(15):
        bench.edge()
        aids.append(bench.seq.aid)
        passes.append(bench.seq.second_pass)
    assert bench.states == [s.DETECT, s.AGC, s.FREQ, s.PHASE, s.FFE, s.FFE, s.FFE, s.FFE,
                            s.FREQ, s.PHASE, s.FFE, s.LEVELS, s.TARGET, s.DATA, s.DATA]
    assert aids == [0, 0, 0, 0, 1, 1, 1, 0, 0, 0, 0, 0, 0, 0, 0]
    assert passes == [0] * 8 + [1] * 7
    assert bench.seq.acq_timer == 0 and bench.seq.data_event == 0
    assert bench.seq.command(1).data_mode == 1


def test_phase_ends_on_the_lock_and_its_timeout_returns_to_freq():
    # PHASE entered at E with timeout 4 returns to FREQ at E+5, no failure, and
    # the acquisition timer keeps counting; the lock on the same edge as the
    # timeout wins
    bench = Bench(signal_detect=1, agc_settled=1, search_locked=1, timeout=(9, 9, 9, 4, 9, 9, 9),
                  blind_words=0, software_freeze=0b111)
    for _ in range(4):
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
    for _ in range(4):
        bench.edge()
    bench.edge(phase_locked=1)
    assert bench.seq.state == s.FFE
    # with timeout 0 PHASE waits for the lock
    bench = Bench(signal_detect=1, agc_settled=1, search_locked=1, timeout=(9, 9, 9, 0, 9, 9, 9))
    for _ in range(200):
        bench.edge()
    assert bench.seq.state == s.PHASE


def test_aid_holds_off_the_ffe_settle():
    # the aid is on in the cycles in which the state is FFE and the step timer
    # is below blind_words; a settled flag during it does not end the step
    bench = Bench(signal_detect=1, agc_settled=1, search_locked=1, phase_locked=1,
                  adapt_settled=0b001, timeout=(9, 9, 9, 9, 0, 9, 9), blind_words=25)
    for _ in range(5):
        bench.edge()
    assert bench.seq.state == s.FFE and bench.seq.aid == 1
    cmd = bench.seq.command(1)
    assert cmd.adapt_blind == 1 and cmd.adapt_freeze == 0b000
    cycles = aid_cycles = 0
    while bench.seq.state == s.FFE:
        cycles += 1
        aid_cycles += bench.seq.aid
        bench.edge()
    assert (cycles, aid_cycles) == (26, 25) and bench.seq.state == s.FREQ
    # the second visit has no aid and ends on the settled flag
    bench.edge()
    bench.edge()
    assert bench.seq.state == s.FFE and bench.seq.aid == 0 and bench.seq.second_pass == 1
    bench.edge()
    assert bench.seq.state == s.LEVELS
    # a relock clears the second pass
    bench.edge(signal_detect=0)
    assert bench.seq.state == s.DETECT and bench.seq.second_pass == 0
    # a software-frozen FFE group skips the aid
    bench = Bench(signal_detect=1, agc_settled=1, search_locked=1, phase_locked=1,
                  software_freeze=0b001, blind_words=25)
    for _ in range(6):
        bench.edge()
    assert bench.states[-2:] == [s.FFE, s.LEVELS]
    # disabled, the command is that of software
    assert bench.seq.command(0) is None


def test_open_eye_skips_the_aid_and_the_second_search():
    # a best count within the register's lock limit on the edge from FREQ to
    # PHASE sets second_pass, so FFE runs decision-directed once
    for best, limit, aid in ((1536, 1536, 0), (1537, 1536, 1), (0, 0, 0)):
        bench = Bench(signal_detect=1, agc_settled=1, search_locked=1, phase_locked=1,
                      adapt_settled=0b111, blind_words=25, search_best=best, lock_limit=limit)
        for _ in range(4):
            bench.edge()
        assert bench.seq.state == s.PHASE and bench.seq.second_pass == 1 - aid
        bench.edge()
        assert bench.seq.state == s.FFE and bench.seq.aid == aid
        while bench.seq.state == s.FFE:
            bench.edge()
        assert bench.seq.state == (s.FREQ if aid else s.LEVELS)


def test_drive_table():
    rows = {(s.AGC, 0): (0, 1, 0b111, 1, 1, 0, 0, 0), (s.FREQ, 0): (0, 1, 0b111, 0, 1, 0, 1, 0),
            (s.FFE, 1): (0, 1, 0b000, 0, 0, 1, 0, 1), (s.FFE, 0): (0, 1, 0b000, 0, 0, 1, 0, 0),
            (s.LEVELS, 0): (0, 1, 0b000, 0, 0, 1, 0, 0)}
    seq = s.Seq()
    for (state, aid), row in rows.items():
        seq.state, seq.aid = state, aid
        cmd = seq.command(1)
        assert (cmd.data_mode, cmd.agc_run, cmd.adapt_freeze, cmd.cdr_freeze, cmd.cdr_fast,
                cmd.cdr_integral, cmd.cdr_search, cmd.adapt_blind) == row
    seq.state = s.DATA
    assert seq.update_hold(1, 1) == 1 and seq.update_hold(1, 0) == 0
    seq.state = s.TARGET
    assert seq.update_hold(1, 1) == 0


def test_step_timeout_edge():
    # AGC entered at edge E with timeout 4 and never settled fails at E+5
    bench = Bench(signal_detect=1, timeout=(9, 4, 9, 9, 9, 9, 9))
    bench.edge()
    bench.edge()  # E: AGC entered
    for _ in range(4):
        bench.edge()
        assert bench.seq.state == s.AGC
    bench.edge()
    assert bench.seq.state == s.FAIL and bench.seq.fail_cause == s.FAIL_STEP
    assert bench.seq.fail_state == s.AGC and bench.seq.fail_event == 1
    bench.edge()
    assert bench.seq.fail_event == 0 and bench.seq.state == s.FAIL


def test_step_end_beats_its_timeout():
    bench = Bench(signal_detect=1, timeout=(9, 2, 9, 9, 9, 9, 9))
    bench.edge()
    bench.edge()  # AGC entered
    bench.edge()
    bench.edge()
    assert bench.seq.step_timer == 2
    bench.edge(agc_settled=1)
    assert bench.seq.state == s.FREQ


def test_timeout_zero_turns_the_step_timeout_off():
    bench = Bench(signal_detect=1, timeout=(9, 0, 9, 0, 9, 9, 9), acq_limit=500)
    bench.edge()
    bench.edge()
    for _ in range(300):
        bench.edge()
    assert bench.seq.state == s.AGC
    bench.edge(agc_settled=1)
    bench.edge(search_locked=1)
    assert bench.seq.state == s.PHASE
    for _ in range(100):
        bench.edge()
    assert bench.seq.state == s.PHASE  # PHASE with timeout 0 waits for the lock


def test_software_frozen_step_ends_at_once():
    bench = Bench(signal_detect=1, agc_settled=1, search_locked=1, phase_locked=1,
                  software_freeze=0b101, timeout=(9, 9, 9, 0, 9, 9, 9))
    for _ in range(5):
        bench.edge()
    assert bench.states[-1] == s.FFE
    bench.edge()
    assert bench.seq.state == s.LEVELS  # FFE frozen by software
    bench.edge()
    assert bench.seq.state == s.TARGET  # levels frozen by software
    bench.edge(adapt_settled=0b001)
    assert bench.seq.state == s.TARGET  # the target group runs and has not settled
    bench.edge(adapt_settled=0b010)
    assert bench.seq.state == s.DATA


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
    bench = Bench(signal_detect=1, timeout=(9, 2, 9, 9, 9, 9, 9))
    bench.edge()
    bench.edge()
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
    bench = Bench(signal_detect=1, timeout=(9, 2, 9, 9, 9, 9, 9))
    for _ in range(5):
        bench.edge()
    assert bench.seq.state == s.FAIL
    for _ in range(3):
        bench.edge()
    assert bench.seq.state == s.FAIL and bench.seq.acq_timer == 4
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
                  adapt_settled=0b111, timeout=(5, 5, 5, 0, 5, 5, 5), acq_limit=9, blind_words=0)
    for _ in range(9):
        bench.edge()
    assert bench.seq.state == s.DATA and bench.seq.acq_timer == 0
    bench.edge(signal_detect=0)
    assert bench.seq.state == s.DETECT and bench.seq.relock == 1 and bench.seq.acq_timer == 0


def test_datapath_reset_returns_to_idle():
    bench = Bench(signal_detect=1, timeout=(9, 2, 9, 9, 9, 9, 9))
    for _ in range(5):
        bench.edge()
    assert bench.seq.state == s.FAIL
    bench.edge(dp_active=False)
    assert (bench.seq.state, bench.seq.fail_cause, bench.seq.acq_timer, bench.seq.rearm) == (
        s.IDLE, s.FAIL_NONE, 0, 0)


def test_lock_error_from_levels():
    assert s.lock_error_of(RESET_LEVELS) == 24
    assert s.lock_error_of((-60, -20, 20, 60)) == 15        # spacing 40
    assert s.lock_error_of((-90, -20, 25, 100)) == 16       # spacing 45
    assert s.lock_error_of((10, -20, 20, 60)) == 0          # crossed levels
    assert s.lock_error_of((-128, 127, 127, 127)) == 0
    # the spacing register loads from the table, and the lock error follows
    # it, two edges after the table
    seq = s.Seq()
    seq.edge(False, s.SeqInputs(), (-60, -20, 20, 60))
    assert seq.spacing == 40 and seq.lock_error == 24
    seq.edge(False, s.SeqInputs(), (-60, -20, 20, 60))
    assert seq.lock_error == 15  # registered in the datapath reset too
    seq.port_reset()
    assert seq.lock_error == 24 and seq.spacing == 64


def test_disabled_freezes_every_group_unless_adapt_manual():
    seq = s.Seq()
    assert seq.adapt_freeze(0, 0) == 0b111 and seq.agc_run(0, 0) == 0
    assert seq.adapt_freeze(0, 1) == 0 and seq.agc_run(0, 1) == 1
    assert seq.agc_run(1, 0) == 0  # IDLE holds the gain loop
    # while enabled the field has no effect
    seq.state = s.TARGET
    assert seq.adapt_freeze(1, 0) == seq.adapt_freeze(1, 1) == 0
    seq.state = s.FREQ
    assert seq.adapt_freeze(1, 0) == seq.adapt_freeze(1, 1) == 0b111


# Trim for each spacing, from the table of the sequencer notes (Gain trim)
TRIM_TABLE = [((0, 47), 15), ((48, 48), 14), ((49, 49), 13), ((50, 50), 12), ((51, 51), 11),
              ((52, 52), 10), ((53, 53), 9), ((54, 54), 8), ((55, 55), 7), ((56, 56), 6),
              ((57, 58), 5), ((59, 59), 4), ((60, 61), 3), ((62, 62), 2), ((63, 64), 1),
              ((65, 255), 0)]


def test_gain_trim_table():
    for (low, high), trim in TRIM_TABLE:
        for spacing in range(low, high + 1):
            assert s.trim_of_spacing(spacing) == trim, (spacing, trim)
    # worked by hand: 69120 / 64^2 - 16 = 0.875, 69120 / 48^2 - 16 = 14,
    # 69120 / 58^2 - 16 = 4.547
    assert s.trim_of_spacing(64) == 1 and s.trim_of_spacing(48) == 14
    assert s.trim_of_spacing(58) == 5
    assert s.trim_of(RESET_LEVELS) == 1
    assert s.trim_of((-90, -20, 25, 100)) == 15             # spacing 45
    assert s.trim_of((10, -20, 20, 60)) == 15               # crossed levels, spacing 0
    assert s.trim_of((-120, -40, 40, 120)) == 0             # spacing 80


def test_gain_trim_register_and_source():
    seq = s.Seq()
    assert seq.trim == 1
    seq.edge(False, s.SeqInputs(), (-75, -25, 25, 75))      # spacing 50
    assert seq.trim == 1
    seq.edge(False, s.SeqInputs(), (-66, -22, 22, 66))      # spacing 44
    assert seq.trim == 12  # two edges after its table, in the datapath reset too
    assert seq.gain_trim(1, 0, 7) == 12
    assert seq.gain_trim(1, 1, 7) == 7
    assert seq.gain_trim(0, 0, 7) == 7
    seq.edge(True, s.SeqInputs(), (-66, -22, 22, 66))
    assert seq.trim == 15
    seq.port_reset()
    assert seq.trim == 1


def test_bounded_progress_under_random_inputs():
    # With acquisition entered at E0 with the timer cleared, DATA or FAIL is
    # reached by E0 + acq_limit + 1, whatever the inputs do, if there is no
    # restart, disable or reset.
    rng = random.Random(5)
    for trial in range(300):
        limit = rng.randint(1, 40)
        timeout = tuple(rng.randint(0, 12) for _ in range(7))
        seq = s.Seq()
        start = None
        bias = rng.random()
        for edge in range(1, 400):
            inputs = s.SeqInputs(enable=1, signal_detect=int(rng.random() < bias),
                                 agc_settled=rng.getrandbits(1), search_locked=rng.getrandbits(1),
                                 phase_locked=rng.getrandbits(1),
                                 adapt_settled=rng.getrandbits(3), software_freeze=rng.getrandbits(3),
                                 timeout=timeout, acq_limit=limit, blind_words=rng.randint(0, 6))
            before = seq.state
            seq.edge(True, inputs, RESET_LEVELS)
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
