import sys
from dataclasses import replace
from pathlib import Path
from types import SimpleNamespace

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import check_trace  # noqa: E402
import nrx_model as m  # noqa: E402
from cdr_model import wrap_hold  # noqa: E402

LEVELS = [-96, -32, 32, 96]


def freq_limit(par):
    """The frequency clamp, 300 ppm of a word of par symbols in code steps with 16 fraction bits."""
    return int(par * 300e-6 * 64 * 65536)


FREQ_LIMIT = freq_limit(128)
PHASE_SPAN = 1 << 22


# BENCH
class Bench:
    """Drives a lane one edge at a time and keeps what it showed after each edge."""

    def __init__(self, cfg):
        self.cfg = m.CONFIGS[cfg] if isinstance(cfg, str) else cfg
        self.lane = m.Lane(self.cfg)
        self.after = []
        self.loop = []  # phase and frequency after each edge
        self.status = []  # clock-recovery status after each edge
        self.adc_steps = []  # step index of every ADC word registered, with its data and valid bit
        self.idle_word = np.zeros(self.cfg.par, np.int64)
        self.edge(m.Inputs(0, 0, self.idle_word))
        for _ in range(4):
            self.edge()

    def edge(self, inputs=None, word=None, valid=0):
        if inputs is None:
            data = self.idle_word if word is None else word
            inputs = m.Inputs(1, valid, data)
        self.after.append(self.lane.step(inputs))
        self.loop.append((self.lane.cdr.theta, self.lane.cdr.freq))
        self.status.append(self.lane.cdr.status)
        self.adc_steps.append((len(self.after) - 1, inputs.adc_valid, inputs.adc_data))
        return len(self.after) - 1

    def write(self, addr, data, strb=0xF):
        self.edge(m.Inputs(1, 0, self.idle_word, m.Apb(1, 0, 1, addr, data, strb)))
        apb = m.Apb(1, 1, 1, addr, data, strb)
        error = self.lane.outputs(apb).pslverr
        return self.edge(m.Inputs(1, 0, self.idle_word, apb)), error

    def read(self, addr):
        self.edge(m.Inputs(1, 0, self.idle_word, m.Apb(1, 0, 0, addr, 0, 0)))
        apb = m.Apb(1, 1, 0, addr, 0, 0)
        seen = self.lane.outputs(apb)
        self.edge(m.Inputs(1, 0, self.idle_word, apb))
        return seen.prdata, seen.pslverr


# SERIAL REFERENCE OF THE LOOP
def grid_points(step, par=128):
    """The search order: 0, the positive points upward, the negative points downward.
    A first point beyond the clamp is held at the clamp."""
    limit = freq_limit(par)
    side = ([min(step, limit)] + list(range(2 * step, limit + 1, step))) if step else []
    return [0] + side + [-value for value in side]


def word_terms(y, d, ref, before, carried, lock_error, trim=0):
    """Per-slot loop: detector sum, transitions and slicer errors of one word.

    before is (y, d, q) of the previous word's last slot, with q its reference
    scaled by the trim, or None when that word was not valid; carried is the
    last decision of the last valid word.
    """
    total = 0
    moves = 0
    errors = 0
    scale = 16 + trim
    for k in range(len(y)):
        if k == 0:
            d_prev = before[1] if before else carried
        else:
            d_prev = int(d[k - 1])
        r_k = int(ref[d_prev][int(d[k])])
        if k == 0:
            if before:
                total += int(y[0]) * before[2] - before[0] * r_k * scale
                moves += int(d[0]) != before[1]
        else:
            r_prev = int(ref[int(d[k - 2]) if k >= 2 else (before[1] if before else carried)][int(d[k - 1])])
            total += (int(y[k]) * r_prev - int(y[k - 1]) * r_k) * scale
            moves += int(d[k]) != int(d[k - 1])
        errors += abs(int(y[k]) - r_k) > lock_error
    last = int(d[-1])
    r_last = int(ref[int(d[-2]) if len(d) > 1 else d_prev][last])
    return total, moves, errors, (int(y[-1]), last, r_last * scale)


def floor_div(value, power):
    return value // 2 ** power


class SerialLoop:
    """Code, wraps and frequency edge by edge, from the word terms two edges back."""

    def __init__(self, par):
        self.par = par
        self.theta = 0
        self.freq = 0
        self.held = 0  # direct term in the code
        self.code = 0
        self.pending = [None, None]  # terms of the words at edges 8 and 9
        self.search_on = False
        self.locked = False
        self.point = 0
        self.age = 0
        self.fails = 0
        self.counts = []  # failure counts of the points ended in this survey
        self.approach = None  # index of the best point while walking back to it
        self.retry = False  # the dwell on the best point failed once in this approach
        self.fail_reg = par  # failures of the word before, as the search sees them
        self.grid_reg = None  # search frequency of the edge before
        self.best = 0  # lowest count of the survey
        self.bound = 0  # approach lock bound, from the best count of one edge earlier
        self.window = []  # proportional terms of the phase-lock window, None for a word not live
        self.phase_locked = False
        self.ended = None  # the terms of a window that ended on the edge before
        self.window_fails = []  # failure counts reaching the search in the window
        self.ended_fails = None
        self.track_kick = 0  # tracking-kick edges still to come
        self.kick_edges = 0
        self.sweep_edges = 0
        self.sweep_held = 0  # sweep edges that moved a held direct term into the phase
        self.trust_skips = 0  # nonzero integral terms the trust gate dropped
        self.trust_takes = 0  # nonzero integral terms taken with the gate on

    def clock(self, word, ctrl, load=None):
        """word: None or (S, T, errors) registered at edge 8 on this edge."""
        oldest = self.pending[0]
        prop = direct = integ = 0
        fails = self.par
        live = False
        if oldest is not None:
            total, moves, errors, gate = oldest
            live = not (moves < gate["floor"] or gate["freeze"] or gate["manual"] or gate["sweep"])
            signal = total if live else 0
            prop = max(-32768, min(32767, floor_div(signal, gate["kp"] + 4)))
            if gate["direct"]:
                direct = max(-32768, min(32767, floor_div(signal, gate["kp"] + 4 - gate["direct"])))
            if gate["integral"] and not gate["search"]:
                integ = floor_div(2 * signal + 2 ** (gate["ki"] + 4), gate["ki"] + 5)
            fails = errors
        # the gains and the gating take the fields of the word's edge 9
        entering = self.pending[1]
        self.pending = [None if entering is None else entering[:3] + (dict(ctrl),),
                        None if word is None else word + (dict(ctrl),)]

        # the repeated dwell on the best point starts with 32 steps of one and
        # the frequency
        kick = (ctrl["search"] and self.search_on and self.approach is not None and self.retry
                and not self.locked and self.age < 32)
        if ctrl["manual"]:
            diff = (ctrl["manual_code"] - self.code) % 64
            move = diff if diff < 32 else diff - 64
            move = max(-4, min(4, move))
            new = self.theta + move * 65536 + self.held
            direct = 0
        elif ctrl["sweep"]:
            new = self.theta + 3 * 65536 + self.held
            direct = 0
            self.sweep_edges += 1
            self.sweep_held += self.held != 0
        elif kick:
            new = self.theta + 65536 + self.held + self.freq
            direct = 0
        elif self.track_kick:
            new = self.theta + 65536 + self.held + self.freq
            direct = 0
            self.kick_edges += 1
        else:
            new = self.theta + prop + self.freq
            # a resting code beside the wrap stays on its side until the loop's
            # code is a whole step over it, and every code moves by 4 at most
            loop_code = (new + direct) % PHASE_SPAN // 65536
            aim = loop_code
            rest = int(self.par * 10e-6 * 64 * 65536)
            resting = -rest < self.freq < rest
            if resting and self.code <= 3 and loop_code == 63:
                aim = 0
            elif resting and self.code >= 60 and loop_code == 0:
                aim = 63
            move = (aim - self.code) % 64
            move = max(-4, min(4, move if move < 32 else move - 64))
            offset = ((self.code + move - loop_code) % 64 + 32) % 64 - 32
            direct += offset * 65536
        code = (new + direct) % PHASE_SPAN // 65536
        wrap = None
        if self.code >= 60 and code <= 3 and (code - self.code) % 64 <= 4:
            wrap = 1
        elif self.code <= 3 and code >= 60 and (self.code - code) % 64 <= 4:
            wrap = 0
        self.theta = new % PHASE_SPAN
        self.held = direct
        self.code = code

        new_freq = None
        grid = grid_points(ctrl["step"], self.par)
        trusted = not ctrl["trust"] or fails <= ctrl["trust_limit"]
        fails, self.fail_reg = self.fail_reg, fails
        bound, self.bound = self.bound, self.best + self.best // 2 + ctrl["dwell"] // 2
        if ctrl["search"]:
            if not self.search_on:
                self.search_on, self.locked, self.point, self.age, self.fails = True, False, 0, 0, 0
                self.counts, self.approach, self.retry = [], None, False
                new_freq = 0
            elif not self.locked:
                dwell = ctrl["dwell"] or 1
                if self.age >= ctrl["dwell"] // 2:
                    self.fails = min(self.fails + fails, 2 ** 24 - 1)
                if self.age == dwell - 1:
                    count, self.age, self.fails = self.fails, 0, 0
                    if self.approach is None:
                        self.counts.append(count)
                        self.best = min(self.counts)
                        if self.point < len(grid) - 1:
                            self.point += 1
                            new_freq = grid[self.point]
                        else:
                            best = min(range(len(self.counts)), key=lambda k: (self.counts[k], k))
                            if self.counts[best] <= ctrl["limit"]:
                                self.approach = best
                            self.counts, self.retry = [], False
                            self.point = 0
                            new_freq = 0
                    elif self.point == self.approach and count <= bound:
                        self.locked = True
                    elif self.point == self.approach and not self.retry:
                        self.retry = True
                    elif self.point == self.approach or self.point == len(grid) - 1:
                        self.approach, self.retry = None, False
                        self.point = 0
                        new_freq = 0
                    else:
                        self.point += 1
                        new_freq = grid[self.point]
                else:
                    self.age += 1
        else:
            self.search_on = self.locked = self.retry = False
            self.best = 0

        # phase lock over windows of 2^phase_window words, each tested on the
        # edge after its last word; a window that passes while locked but
        # fails more than one slot in 8 kicks for 32 edges, which clear it
        kicking = self.track_kick > 0
        held = ctrl["search"] or ctrl["manual"] or ctrl["freeze"] or ctrl["sweep"]
        if held or kicking:
            self.window, self.ended, self.window_fails = [], None, []
            self.phase_locked = False
            self.track_kick = 0 if not kicking or held else self.track_kick - 1
        else:
            if self.ended is not None:
                passed = (None not in self.ended and abs(sum(term or 0 for term in self.ended))
                          < ctrl["phase_threshold"] * 2 ** ctrl["phase_window"])
                start = (passed and self.phase_locked
                         and sum(self.ended_fails) > self.par * 2 ** ctrl["phase_window"] / 8)
                self.phase_locked = passed and not start
                if start:
                    self.track_kick = 32
            self.window.append(prop if live else None)
            self.window_fails.append(fails)
            self.ended = None
            if len(self.window) == 2 ** ctrl["phase_window"]:
                self.ended, self.window = self.window, []
                self.ended_fails, self.window_fails = self.window_fails, []

        # the search's frequency loads one edge after the point ends
        grid_load, self.grid_reg = self.grid_reg, new_freq
        if load is not None:
            value = load - (1 << 24) if load >= 1 << 23 else load
            self.freq = max(-freq_limit(self.par), min(freq_limit(self.par), value))
        elif ctrl["search"] and grid_load is not None:
            self.freq = grid_load
        elif not ctrl["search"] and not ctrl["sweep"] and not kicking and trusted:
            self.freq = max(-freq_limit(self.par), min(freq_limit(self.par), self.freq + integ))
            self.trust_takes += bool(ctrl["trust"] and integ)
        elif not ctrl["search"] and not ctrl["sweep"] and not kicking:
            self.trust_skips += bool(integ)
        return wrap


def default_ctrl(**changes):
    ctrl = dict(kp=2, ki=7, direct=2, trim=1, floor=16, freeze=0, manual=0, manual_code=0, integral=0,
                search=0, step=26843, dwell=384, limit=1536, lock_error=24, phase_window=8,
                phase_threshold=1024, sweep=0, trust=0, trust_limit=8)
    ctrl.update(changes)
    return ctrl


def ctrl_word(ctrl):
    value = (ctrl["manual"] | ctrl["freeze"] << 1 | 1 << 2 | ctrl["integral"] << 3
             | ctrl["search"] << 4 | ctrl["sweep"] << 5 | ctrl["trust"] << 6 | ctrl["manual_code"] << 8
             | ctrl["kp"] << 16 | ctrl["ki"] << 20
             | 2 << 24 | 7 << 28)
    return value


def density_word(ctrl):
    return (ctrl["floor"] | ctrl["lock_error"] << 8 | ctrl["trim"] << 16 | ctrl["direct"] << 20 | 2 << 22
            | ctrl["trust_limit"] << 24)


def equalized_words(cfg, words, valid, target):
    """y and decisions of every word, from the FFE and serial DFE with an identity bank."""
    zeros = np.zeros(cfg.par, np.int64)
    x = [np.asarray(w, np.int64) if v else zeros for w, v in zip(words, valid)]
    table = m.level_tables(LEVELS, target)
    coef = np.zeros(cfg.taps, np.int64)
    coef[cfg.pre_taps] = 256
    out = []
    last = 0
    for n in range(len(words)):
        if not valid[n]:
            out.append(None)
            continue
        before = x[n - 1] if n else zeros
        after = x[n + 1] if n + 1 < len(x) else zeros
        y = m.ffe(before, x[n], after, coef, cfg.pre_taps)
        d, _ = m.dfe_serial(y, table.spec_threshold, 0, last)
        last = int(d[-1])
        out.append((y, d))
    return out, table.reference


def channel_words(cfg, count, target, seed, quiet=(), lead=0.0):
    """PAM4 on 1+aD with noise; lead adds a share of the next symbol, as an early sample does."""
    rng = np.random.default_rng(seed)
    symbols = rng.integers(0, 4, count * cfg.par + 2)
    for n in quiet:
        symbols[n * cfg.par + 1:(n + 1) * cfg.par + 1] = 2
    lvl = np.array(LEVELS)
    ahead = np.round(lead * lvl[symbols[2:]]).astype(int)
    ahead[:ahead.size // 2] *= -1
    line = lvl[symbols[1:-1]] + (target * lvl[symbols[:-2]] + 64 >> 7) + ahead
    line = np.clip(line + np.round(rng.normal(0, 9, line.size)).astype(int), -128, 127)
    return list(line.reshape(count, cfg.par))


# CLOCK RECOVERY
def phase_lock_word(ctrl):
    return ctrl["phase_window"] | ctrl["phase_threshold"] << 16


def ctrl_of(ctrl):
    fields = SimpleNamespace(cdr_ctrl=ctrl_word(ctrl), cdr_density=density_word(ctrl),
                             cdr_search=ctrl["step"] | ctrl["dwell"] << 16, cdr_lock=ctrl["limit"],
                             cdr_phase_lock=phase_lock_word(ctrl))
    return m.CdrCtrl.of(fields)


class CdrBench:
    """The clock-recovery unit alone, fed with y and decisions at the edges the lane gives them.

    It keeps the lane's record of outputs and loop state after every edge.
    """

    def __init__(self, cfg):
        self.cfg = cfg
        self.lane = SimpleNamespace(cdr=m.Cdr(cfg, m.Timing()))
        self.after = []
        self.loop = []
        self.status = []

    def run(self, eq, reference, ctrl_at, load_at, load, extra):
        cdr = self.lane.cdr
        first = 1
        for step in range(first + len(eq) + extra):
            unit_ctrl = ctrl_of(ctrl_at(step))
            n_y, n_d = step - first - 5, step - first - 7
            y_word = m.Word(True, eq[n_y][0]) if 0 <= n_y < len(eq) and eq[n_y] else m.INVALID
            d_word = m.Word(True, (eq[n_d][1], None)) if 0 <= n_d < len(eq) and eq[n_d] else m.INVALID
            cdr.edge(y_word, d_word, reference, unit_ctrl, load if step == load_at else None)
            slip, repeat = cdr.slip
            self.after.append(SimpleNamespace(interp_code=cdr.code, pcs_slip=slip, pcs_slip_repeat=repeat))
            self.loop.append((cdr.theta, cdr.freq))
            self.status.append(cdr.status)
        return first


def run_loop_case(cfg_name, ctrl, load, count, seed, invalid=(), quiet=(), target=40, lead=0.0, lane=False,
                  switches=()):
    """The loop of a run against the serial loop.

    With lane set the words run through a whole lane with its registers, which
    hold every field only with the gain trim and the direct term at 0. Each of
    switches is (step, changes): the fields change from that edge of the unit
    run on.
    """
    def ctrl_at(step):
        fields = dict(ctrl)
        for at, changes in switches:
            if step >= at:
                fields.update(changes)
        return fields

    cfg = m.CONFIGS[cfg_name]
    words = channel_words(cfg, count, target, seed, quiet, lead)
    valid = [n not in invalid for n in range(count)]
    eq, reference = equalized_words(cfg, words, valid, target)
    if lane:
        assert ctrl["trim"] == 0 and ctrl["direct"] == 0 and not switches
        bench = Bench(cfg_name)
        # the serial reference equalizes with unity gain, and the reset bank
        # is preset 0 with a main cursor of 128
        bench.write(0x320 + 4 * m.CONFIGS[cfg_name].pre_taps, 256)
        bench.write(0x300, 1)
        bench.write(0x510, target)
        for index, value in enumerate(LEVELS):
            bench.write(0x500 + 4 * index, value & 0xFF)
        bench.write(0x900, 2)
        bench.write(0x804, density_word(ctrl))
        bench.write(0x808, ctrl["step"] | ctrl["dwell"] << 16)
        bench.write(0x80C, ctrl["limit"])
        bench.write(0x800, ctrl_word(ctrl))
        start = len(bench.after)
        load_step, _ = bench.write(0x810, load & 0xFFFFFF)
        load_at = load_step + 1
        first = len(bench.after)
        for word, flag in zip(words, valid):
            bench.edge(word=word, valid=int(flag))
        for _ in range(cfg.slip_delay + 12):
            bench.edge()
    else:
        bench = CdrBench(cfg)
        start = load_at = 0
        first = bench.run(eq, reference, ctrl_at, load_at, load & 0xFFFFFF, cfg.slip_delay + 12)

    # serial reference from the step where the loop settings took effect
    loop = SerialLoop(cfg.par)
    # no valid word reached the loop before start, so no direct term is held
    if start:
        loop.theta = bench.loop[start - 1][0]
        loop.code = bench.after[start - 1].interp_code
    before, carried = None, 0
    wraps = {}
    for step in range(start, len(bench.after)):
        word_index = step - 7 - first
        word = None
        if 0 <= word_index < count and eq[word_index] is not None:
            y, d = eq[word_index]
            total, moves, errors, tail = word_terms(y, d, reference, before, carried, ctrl["lock_error"],
                                                    ctrl["trim"])
            word = (total, moves, errors)
            before, carried = tail, tail[1]
        else:
            before = None
        wrap = loop.clock(word, ctrl_at(step), load if step == load_at else None)
        if wrap is not None:
            wraps[step] = wrap
        assert bench.after[step].interp_code == loop.code, (cfg_name, step, step - first)
        assert bench.loop[step][1] == loop.freq, (cfg_name, step, step - first)
        assert bench.status[step] >> 9 & 1 == loop.locked, (cfg_name, step, step - first)
        assert bench.status[step] >> 10 & 1 == loop.phase_locked, (cfg_name, step, step - first)
        assert bench.status[step] >> 16 & 0xFF == loop.fail_reg, (cfg_name, step, step - first)
        assert bench.lane.cdr.theta == loop.theta or step != len(bench.after) - 1
    slips = {step for step in range(len(bench.after)) if bench.after[step].pcs_slip}
    assert slips == {step + cfg.slip_delay for step in wraps if step + cfg.slip_delay < len(bench.after)}
    for step, direction in wraps.items():
        if step + cfg.slip_delay < len(bench.after):
            assert bench.after[step + cfg.slip_delay].pcs_slip_repeat == direction
    for step in range(len(bench.after)):
        if not bench.after[step].pcs_slip:
            assert bench.after[step].pcs_slip_repeat == 0
    bench.serial = loop
    bench.kick_edges = loop.kick_edges
    return wraps, bench


def test_cdr_loop_against_serial_reference():
    total_wraps = 0
    cases = [
        ("NRX_CFG_LR", default_ctrl(integral=1, phase_window=3, phase_threshold=3000), 70000, 1),
        ("NRX_CFG_LL", default_ctrl(integral=1, ki=6, trim=14, phase_window=2, phase_threshold=20000),
         -120000, 2),
        ("NRX_CFG_LR", default_ctrl(kp=0, integral=1, ki=0, direct=3, trim=15, phase_window=4), 0, 3),
        ("NRX_CFG_LL", default_ctrl(kp=5, floor=60, direct=0, phase_window=0, phase_threshold=65535),
         150000, 4),
        ("NRX_CFG_LR_P8", default_ctrl(floor=3, kp=0, integral=1, ki=2, direct=1, trim=7, phase_window=1,
                                       phase_threshold=9000), 30000, 5),
        ("NRX_CFG_LL_P4", default_ctrl(floor=1, kp=0, integral=1, ki=1, direct=3, trim=0), -(1 << 23), 6),
    ]
    for name, ctrl, load, seed in cases:
        wraps, _ = run_loop_case(name, ctrl, load, 120, seed, invalid=(5, 6, 20), quiet=(30, 31))
        total_wraps += len(wraps)
    # through the lane and its registers
    wraps, _ = run_loop_case("NRX_CFG_LL", default_ctrl(integral=1, ki=5, trim=0, direct=0), 140000, 60, 8,
                             invalid=(5,), lane=True)
    total_wraps += len(wraps)
    assert total_wraps > 12


def test_tracking_kick_against_serial_reference():
    # Noisy words against a small lock error fail most slots while the
    # detector averages out, so with a loose threshold every window passes
    # and the second one kicks. A large lock error leaves the loop alone.
    cases = [
        ("NRX_CFG_LL_P8", default_ctrl(integral=1, floor=1, lock_error=3, phase_window=3, phase_threshold=65535),
         20000, 300, 11, True),
        ("NRX_CFG_LR", default_ctrl(integral=1, lock_error=3, phase_window=2, phase_threshold=65535),
         -90000, 160, 12, True),
        ("NRX_CFG_LL_P4", default_ctrl(integral=1, floor=1, lock_error=2, phase_window=0,
                                       phase_threshold=65535), 160000, 200, 13, True),
        ("NRX_CFG_LL_P8", default_ctrl(integral=1, floor=1, lock_error=200, phase_window=3, phase_threshold=65535),
         20000, 300, 14, False),
    ]
    for name, ctrl, load, count, seed, kicks in cases:
        _, bench = run_loop_case(name, ctrl, load, count, seed, invalid=(40,))
        assert (bench.kick_edges > 0) == kicks, (name, bench.kick_edges)
        if kicks:
            assert bench.kick_edges % 32 == 0 and bench.kick_edges >= 64, (name, bench.kick_edges)


def test_sweep_turns_the_code():
    # The sweep takes over from a loop that holds a direct term and a
    # frequency, turns the code by exactly 3 a word and keeps the frequency.
    start, end = 90, 150
    ctrl = default_ctrl(integral=1, floor=1, kp=0, ki=3, direct=2, phase_window=2, phase_threshold=65535)
    wraps, bench = run_loop_case("NRX_CFG_LL_P8", ctrl, 40000, 200, 21, invalid=(120,),
                                 switches=((start, dict(sweep=1)), (end, dict(sweep=0))))
    codes = [out.interp_code for out in bench.after]
    assert all((codes[s] - codes[s - 1]) % 64 == 3 for s in range(start, end))
    assert len({bench.loop[s][1] for s in range(start - 1, end)}) == 1
    assert not any(bench.status[s] >> 10 & 1 for s in range(start, end))
    assert bench.serial.sweep_edges == end - start
    assert sum(1 for s in wraps if start <= s < end) >= 2
    assert bench.serial.sweep_held == 1


def test_trust_gate_skips_failed_words():
    # A lock error of 12 against noise of 9 LSB fails about one slot in five,
    # so a limit of 1 skips some words' integral terms and takes others.
    ctrl = default_ctrl(integral=1, floor=1, kp=1, ki=2, lock_error=12, trust=1, trust_limit=1,
                        phase_window=3, phase_threshold=65535)
    _, bench = run_loop_case("NRX_CFG_LR_P8", ctrl, -30000, 240, 22, invalid=(50, 51))
    assert bench.serial.trust_skips >= 20 and bench.serial.trust_takes >= 20, (
        bench.serial.trust_skips, bench.serial.trust_takes)
    failures = [status >> 16 & 0xFF for status in bench.status]
    assert max(failures) == 8 and min(failures) == 0
    _, plain = run_loop_case("NRX_CFG_LR_P8", dict(ctrl, trust=0), -30000, 240, 22, invalid=(50, 51))
    assert plain.serial.trust_skips == 0 and plain.loop[-1][1] != bench.loop[-1][1]
    # the gate is read on the edge that takes the term
    _, late = run_loop_case("NRX_CFG_LR_P8", dict(ctrl, trust=0), -30000, 240, 22, invalid=(50, 51),
                            switches=((120, dict(trust=1)),))
    assert 0 < late.serial.trust_skips < bench.serial.trust_skips


def test_detector_terms_against_slot_loop():
    rng = np.random.default_rng(20)
    for trial in range(400):
        par = int(rng.choice([4, 8, 128]))
        table = m.level_tables(np.sort(rng.integers(-128, 128, 4)), int(rng.integers(-128, 128)))
        y = rng.integers(-128, 128, par)
        d = rng.integers(0, 4, par) if trial % 4 else np.full(par, int(rng.integers(0, 4)))
        lock_error = int(rng.integers(0, 256)) if trial % 3 else int(abs(y[1] - table.reference[d[0], d[1]]))
        valid = bool(trial % 5)
        trim = int(rng.integers(0, 16))
        tail = (int(rng.integers(-128, 128)), int(rng.integers(0, 4)), int(rng.integers(-384, 385)) * 31)
        before = tail if valid else None
        scaled = table.reference * (16 + trim)
        got = m.cdr_detector(y, d, table.reference, scaled, (valid,) + tail, lock_error)
        want = word_terms(y, d, table.reference, before, tail[1], lock_error, trim)
        assert got[:3] == want[:3], trial
        assert got[3][1:] == want[3], trial


def test_cdr_clamps_hit():
    # With kp and ki of 0 the word sums must reach both clamps, so the serial
    # reference sees them too.
    _, bench = run_loop_case("NRX_CFG_LR", default_ctrl(kp=0, integral=1, ki=0), 0, 40, 7, lead=0.3)
    freqs = [freq for _, freq in bench.loop]
    assert m.CDR_FREQ_MAX in freqs and -m.CDR_FREQ_MAX in freqs
    props = set()
    for (theta, freq), (new_theta, _) in zip(bench.loop, bench.loop[1:]):
        step = (new_theta - theta - freq + PHASE_SPAN // 2) % PHASE_SPAN - PHASE_SPAN // 2
        props.add(step)
    # The early half of this stimulus drives the proportional path to its
    # negative clamp; the positive one is reached by the placed sums below.
    assert -m.CDR_PROP_MAX - 1 in props

    # word sums placed straight into the edge-8 register of the unit
    cfg = m.CONFIGS["NRX_CFG_LR"]
    ctrl = placed_ctrl(cfg)
    for total, moves, prop, direct in ((10 ** 8, 128, 32767, 32767), (-10 ** 8, 128, -32768, -32768),
                                       (-16003, 16, -251, -1001), (-10 ** 7, 15, 0, 0)):
        cdr = m.Cdr(cfg, m.Timing())
        cdr.theta, cdr.code = 1 << 21, 32
        cdr.detect = m.Word(True, (total, moves, 0))
        idle = m.Word(False)
        cdr.edge(idle, idle, None, ctrl, None)
        cdr.edge(idle, idle, None, ctrl, None)
        assert cdr.theta - (1 << 21) == prop, (total, moves)
        assert cdr.direct == direct and cdr.code == ((1 << 21) + prop + direct) >> 16, (total, moves)


def placed_ctrl(cfg, **changes):
    ctrl = default_ctrl(trim=0)
    fields = SimpleNamespace(cdr_ctrl=ctrl_word(ctrl), cdr_density=density_word(ctrl),
                             cdr_search=ctrl["step"] | ctrl["dwell"] << 16, cdr_lock=ctrl["limit"])
    return replace(m.CdrCtrl.of(fields), **changes)


def test_integral_term_rounds_half_up():
    cfg = m.CONFIGS["NRX_CFG_LL_P8"]
    ctrl = placed_ctrl(cfg, integral_en=1, ki=7)  # (S + 2^10) >>> 11
    for total, step in ((3071, 1), (3072, 2), (-3072, -1), (-3073, -2), (1023, 0), (1024, 1)):
        cdr = m.Cdr(cfg, m.Timing())
        cdr.detect = m.Word(True, (total, 64, 0))
        idle = m.Word(False)
        cdr.edge(idle, idle, None, ctrl, None)
        cdr.edge(idle, idle, None, ctrl, None)
        assert cdr.freq == step, (total, cdr.freq)


def test_wrap_from_the_code_with_the_direct_term():
    # the direct term alone takes the loop's code over 63, and the code holds at 63
    cfg = m.CONFIGS["NRX_CFG_LL_P8"]
    ctrl = placed_ctrl(cfg)
    cdr = m.Cdr(cfg, m.Timing())
    start = (1 << 22) - 1000
    cdr.theta, cdr.code = start, 63
    cdr.terms = m.Word(True, (0, 20000, 0, 0, True))
    idle = m.Word(False)
    cdr.edge(idle, idle, None, ctrl, None)
    assert cdr.theta == start and cdr.code == 63 and cdr.wrap == (0, 0)
    assert cdr.direct == 20000 - 65536
    # a loop a whole step over the wrap carries, and a return of one step holds at 0
    cdr.theta = 69000
    cdr.edge(idle, idle, None, ctrl, None)
    assert cdr.code == 1 and cdr.wrap == (1, 1) and cdr.direct == 0
    cdr.theta = start
    cdr.edge(idle, idle, None, ctrl, None)
    assert cdr.code == 0 and cdr.wrap == (0, 0) and cdr.direct == 65536
    cdr.theta = (1 << 22) - 71000
    cdr.edge(idle, idle, None, ctrl, None)
    assert cdr.code == 62 and cdr.wrap == (1, 0) and cdr.direct == 0
    # a code that moves with the frequency does not hold
    cdr.theta, cdr.code, cdr.direct, cdr.freq = 1000, 0, 0, -2000
    cdr.edge(idle, idle, None, ctrl, None)
    assert cdr.code == 63 and cdr.wrap == (1, 0) and cdr.direct == 0
    # manual mode moves the held term into the phase, so the code steps by exactly the step
    cdr.freq = 0
    cdr.theta, cdr.code, cdr.direct = start, 63, 0
    cdr.terms = m.Word(True, (0, 20000, 0, 0, True))
    cdr.edge(idle, idle, None, ctrl, None)
    manual = replace(ctrl, manual=1, manual_code=3)
    cdr.edge(idle, idle, None, manual, None)
    assert cdr.code == 3 and cdr.direct == 0
    assert cdr.theta == (start + 20000 - 65536 + 4 * 65536) % (1 << 22)
    assert cdr.wrap == (1, 1)


def test_wrap_hold_release_moves_four_steps():
    # a held code whose loop code falls far below the wrap moves 4 steps, and
    # the rest of the move stays in the held term until the code reaches it
    cfg = m.CONFIGS["NRX_CFG_LL_P8"]
    ctrl = placed_ctrl(cfg)
    cdr = m.Cdr(cfg, m.Timing())
    idle = m.Word(False)
    cdr.theta, cdr.code, cdr.direct = (1 << 22) - 30000, 0, 65536
    cdr.freq = -3 * 65536 - 40000
    cdr.edge(idle, idle, None, ctrl, None)
    assert cdr.code == 60 and cdr.wrap == (1, 0)
    assert (cdr.theta + cdr.direct) % (1 << 22) >> 16 == 60
    cdr.freq = 0
    cdr.edge(idle, idle, None, ctrl, None)
    assert cdr.code == 59 and cdr.direct == 0 and cdr.wrap == (0, 0)
    for raw in range(64):
        for code in range(64):
            offset = wrap_hold(code, raw)
            step = ((raw + offset - code) % 64 + 32) % 64 - 32
            assert abs(step) <= 4, (code, raw)
            distance = ((raw - code) % 64 + 32) % 64 - 32
            held = code <= 3 and raw == 63 or code >= 60 and raw == 0
            if not held and abs(distance) <= 4:
                assert offset == 0, (code, raw)


def test_gain_trim_scales_the_table_at_edge_7():
    # a word sees the trim held before its edge 7 and the shifts held before its edge 9
    cfg = m.CONFIGS["NRX_CFG_LL_P8"]
    table = m.level_tables(LEVELS, 0)
    y = np.array([90, -30, 40, -100, 20, 95, -35, 30])
    d = np.array([3, 1, 2, 0, 2, 3, 1, 2])
    plain, moves, _, _ = m.cdr_detector(y, d, table.reference, table.reference, (False, 0, 0, 0), 24)
    for trim_at_7, trim_later in ((5, 0), (0, 9)):
        cdr = m.Cdr(cfg, m.Timing())
        cdr.edge(m.Word(True, y), m.Word(False), table.reference, placed_ctrl(cfg, gain_trim=trim_later), None)
        cdr.edge(m.Word(False), m.Word(False), None, placed_ctrl(cfg, gain_trim=trim_at_7), None)
        cdr.edge(m.Word(False), m.Word(True, (d, None)), None, placed_ctrl(cfg, gain_trim=trim_later), None)
        assert cdr.detect.data[:2] == ((16 + trim_at_7) * plain, moves)


def test_cdr_manual_slew():
    bench = Bench("NRX_CFG_LL")
    bench.write(0x810, 45000)
    for _ in range(37):
        bench.edge()
    for target in (61, 3, 35, 3):
        begin = len(bench.after)
        bench.write(0x800, ctrl_word(default_ctrl(manual=1, manual_code=target)))
        for _ in range(20):
            bench.edge()
        codes = [out.interp_code for out in bench.after[begin - 1:]]
        for old, new in zip(codes, codes[1:]):
            assert new == old or (new - old) % 64 in (1, 2, 3, 4, 60, 61, 62, 63)
        assert codes[-1] == target
    # the frequency holds because the integral path is gated
    assert bench.lane.cdr.freq == 45000
    # a distance of exactly 32 goes down
    bench.write(0x800, ctrl_word(default_ctrl(manual=1, manual_code=35)))
    step = bench.edge()
    assert (bench.after[step - 1].interp_code - bench.after[step].interp_code) % 64 == 4


def test_cdr_search_grid_and_lock():
    # invalid words fail every slot, so with a limit of 0 no survey passes and
    # the grid repeats, each survey starting again from 0. The reset step of
    # P = 8 gives 13 points, and the step of P = 128 only the clamps.
    for step, dwell in ((1677, 6), (3750, 5), (1677, 1), (26843, 4)):
        bench = Bench("NRX_CFG_LL_P8")
        bench.write(0x808, step | dwell << 16)
        bench.write(0x80C, 0)
        bench.write(0x800, ctrl_word(default_ctrl(search=1)))
        bench.edge()  # the field reaches the clock recovery through the sequencer's drive register
        freqs = []
        for _ in range(dwell * 30):
            bench.edge()
            freqs.append(bench.lane.cdr.freq)
        grid = grid_points(step, 8)
        # each point's frequency loads on the edge after the one that starts its dwell
        expected = [grid[((k - 1) // dwell) % len(grid)] if k else 0 for k in range(len(freqs))]
        assert freqs == expected, (step, dwell)
        assert not bench.lane.cdr.search.locked

    # with invalid words every edge of the second half adds P failures; every
    # point ties, so a survey that passes keeps the first point, 0, and the
    # approach locks at the end of its first dwell
    cfg = m.CONFIGS["NRX_CFG_LL_P8"]
    dwell = 10
    failures = cfg.par * (dwell - dwell // 2)
    points = len(grid_points(3750, cfg.par))
    for limit, locks in ((failures, True), (failures - 1, False)):
        bench = Bench(cfg)
        bench.write(0x808, 3750 | dwell << 16)
        bench.write(0x80C, limit)
        start, _ = bench.write(0x800, ctrl_word(default_ctrl(search=1)))
        # the field reaches the clock recovery one edge after it takes effect,
        # so the search starts at W+2 and the approach's first point ends at
        # W + 2 + (points + 1) x dwell
        start += 1
        while len(bench.after) <= start + (points + 1) * dwell:
            bench.edge()
            assert not bench.lane.cdr.search.locked
            assert bench.lane.cdr.search.approach == (locks and len(bench.after) - 1 > start + points * dwell)
        bench.edge()
        assert bench.lane.cdr.search.locked == locks
        # a failed survey starts again at once, so its first point has just
        # ended and the next point's frequency loads on the next edge
        assert bench.lane.cdr.freq == 0
        bench.edge()
        assert bench.lane.cdr.freq == (0 if locks else 3750)
        assert bench.lane.cdr.search.best == failures
        status, _ = bench.read(0x814)
        assert bool(status >> 9 & 1) == locks
        best, _ = bench.read(0x828)
        assert best == failures

    # clearing search clears the lock and keeps the frequency
    bench = Bench(cfg)
    bench.write(0x808, 3750 | 2 << 16)
    bench.write(0x80C, 10 ** 4)
    bench.write(0x800, ctrl_word(default_ctrl(search=1)))
    for _ in range(14):
        bench.edge()
    assert bench.lane.cdr.search.locked
    bench.write(0x810, 5000)
    bench.edge()
    # the write lands after the lock and holds, as the frequency holds after a lock
    assert bench.lane.cdr.search.locked and bench.lane.cdr.freq == 5000
    bench.write(0x800, ctrl_word(default_ctrl()))
    bench.edge()
    assert bench.lane.cdr.search.locked  # the field is one edge late through the drive register
    bench.edge()
    assert not bench.lane.cdr.search.locked and bench.lane.cdr.freq == 5000


def test_cdr_search_takes_the_best_point():
    # failure counts placed per edge: the survey keeps the point with the
    # lowest count, the earlier point on a tie, and the approach walks back and
    # locks on it when its dwell is within the limit again
    cfg = m.CONFIGS["NRX_CFG_LL_P8"]
    step = 3750
    grid = grid_points(step, cfg.par)
    dwell = 4
    idle = m.Word(False)

    # the frequency of each dwell, which loads on its first edge
    def run(ctrl, cdr, counts):
        freqs = []
        for count in counts:
            for index in range(dwell):
                cdr.fail_count = count
                cdr.edge(idle, idle, None, ctrl, None)
                if index == 0:
                    freqs.append(cdr.freq)
        return freqs

    for survey, limit, want in (([9, 7, 3, 5, 3], 100, 2), ([2, 2, 2, 2, 2], 100, 0),
                                ([9, 8, 7, 6, 5], 100, 4), ([9, 8, 7, 6, 5], 10, 4),
                                ([9, 8, 7, 6, 5], 9, None), ([9, 8, 7, 6, 5], 0, None)):
        ctrl = placed_ctrl(cfg, search=1, search_step=step, search_dwell=dwell, lock_limit=limit)
        cdr = m.Cdr(cfg, m.Timing())
        cdr.edge(idle, idle, None, ctrl, None)
        assert cdr.freq == 0 and cdr.search.active
        freqs = run(ctrl, cdr, survey)
        # every point counts its failures over the second half of its dwell
        assert cdr.search.best == 2 * min(survey) and freqs == grid
        assert cdr.search.approach == (want is not None) and not cdr.search.locked
        if want is None:
            continue
        freqs = run(ctrl, cdr, [0] * (want + 1))
        assert cdr.search.locked and cdr.freq == grid[want], (survey, limit)
        assert freqs == grid[:want + 1]
    # the approach's dwell on the best point locks when its count is within
    # b + b/2 + dwell/2 of the survey's best count b: b = 2 x 4 = 8 gives a
    # bound of 8 + 4 + 2 = 14. A first failure repeats the dwell on the same
    # point after a kick of one step and the frequency a word, a second one
    # starts a new survey.
    for first, second, locks in ((7, None, True), (8, 7, True), (8, 8, False)):
        ctrl = placed_ctrl(cfg, search=1, search_step=step, search_dwell=dwell, lock_limit=10)
        cdr = m.Cdr(cfg, m.Timing())
        cdr.edge(idle, idle, None, ctrl, None)
        run(ctrl, cdr, [9, 8, 4, 6, 5])
        assert cdr.search.best == 8 and cdr.search.approach
        freqs = run(ctrl, cdr, [0, 0, first])
        assert freqs == grid[:3]
        if second is None:
            assert cdr.search.locked
            continue
        assert not cdr.search.locked and cdr.search.approach and cdr.search.retry
        # idle words: the phase moves by exactly one step and the point's
        # frequency on each kick edge, the whole dwell being shorter than a kick
        for _ in range(dwell):
            before = cdr.theta
            cdr.fail_count = second
            cdr.edge(idle, idle, None, ctrl, None)
            assert (cdr.theta - before) % PHASE_SPAN == (65536 + grid[2]) % PHASE_SPAN
        assert cdr.search.locked == locks and cdr.search.approach == locks
        cdr.edge(idle, idle, None, ctrl, None)
        assert cdr.freq == (grid[2] if locks else 0)
        assert cdr.search.retry == locks  # a new survey clears it


def test_cdr_search_with_live_words():
    # live words at P = 128: failures come from the slicer errors of real words
    cfg = "NRX_CFG_LR"
    for limit in (0, 40, 200, 100000):
        ctrl = default_ctrl(search=1, dwell=8, step=50000, limit=limit, lock_error=10)
        run_loop_case(cfg, ctrl, 0, 90, 11, invalid=(9,), quiet=(40,))


def test_frequency_write_precedence_and_clamp():
    bench = Bench("NRX_CFG_LL_P8")
    limit = freq_limit(8)
    for value, expected in ((0x7FFFFF, limit), (0x800000, -limit), (-5 & 0xFFFFFF, -5)):
        step, error = bench.write(0x810, value)
        assert not error
        assert bench.lane.cdr.freq != expected or value == 0  # not yet at W
        bench.edge()
        assert bench.lane.cdr.freq == expected
    # no field lane strobed, no load
    bench.write(0x810, 1234, strb=0x8)
    bench.edge()
    assert bench.lane.cdr.freq == -5
    assert bench.read(0x810) == ((-5 & 0xFFFFFF), 0)
    # a write during a dwell stays until the next grid point loads
    bench.write(0x808, 1000 | 50 << 16)
    bench.write(0x80C, 0)  # invalid words fail every slot, so no grid point passes
    start, _ = bench.write(0x800, ctrl_word(default_ctrl(search=1)))
    start += 2  # the first dwell starts here with 0, the field one edge late through the drive register
    bench.write(0x810, 777)
    while len(bench.after) < start + 50:
        bench.edge()
        assert bench.lane.cdr.freq == 777
    bench.edge()  # the last edge of the dwell (index 49 before it) ends the point
    assert bench.lane.cdr.freq == 777 and bench.lane.cdr.search.index == 0
    bench.edge()  # and the next grid point loads one edge later
    assert bench.lane.cdr.freq == 1000 and bench.lane.cdr.search.index == 1


def test_cdr_datapath_reset_holds_loop():
    # The reset register samples the field one edge after the write, so the
    # loop still adds at W+1, holds from W+2 and adds again from W'+2.
    bench = Bench("NRX_CFG_LL_P4")
    bench.write(0x810, 200000)
    for _ in range(30):
        bench.edge()
    freq = bench.lane.cdr.freq
    step, _ = bench.write(0x010, 1)
    theta = [theta for theta, _ in bench.loop]
    assert theta[step] == (theta[step - 1] + freq) % PHASE_SPAN
    bench.edge()
    assert bench.loop[-1][0] == (theta[step] + freq) % PHASE_SPAN
    held = bench.loop[-1][0]
    code = bench.after[-1].interp_code
    assert bench.read(0x810) == (0, 1)
    assert bench.write(0x810, 5)[1] == 1
    for _ in range(40):
        bench.edge()
        assert bench.after[-1].interp_code == code and not bench.after[-1].pcs_slip
        assert bench.loop[-1] == (held, freq)
    bench.write(0x010, 0)
    bench.edge()
    assert bench.loop[-1][0] == held
    bench.edge()
    assert bench.loop[-1][0] == (held + freq) % PHASE_SPAN


def test_low_density_clears_in_the_datapath_reset():
    # floor 16 at P = 8, so every valid word is a low-density word
    bench = Bench("NRX_CFG_LL_P8")
    bench.write(0x804, 0x00A11810)
    word = np.array([96, -96] * 4)
    for _ in range(12):
        bench.edge(word=word, valid=1)
    assert bench.lane.cdr.low_density == 1
    step, _ = bench.write(0x010, 1)  # the reset register falls after W+1
    assert bench.lane.cdr.low_density == 1
    bench.edge()
    # reset asynchronously, so the edge after the fall already reads 0
    assert bench.lane.cdr.low_density == 0 and bench.lane.dp_rst_n == 0
    bench.write(0x010, 0)
    for _ in range(8):
        bench.edge(word=word, valid=1)
        assert bench.lane.cdr.low_density == 0  # no valid word at edge 9 yet
    for _ in range(4):
        bench.edge(word=word, valid=1)
    assert bench.lane.cdr.low_density == 1


def test_cdr_status_reads():
    # P = 128, where a frequency of one step a word is within the clamp, so the
    # code moves on every edge
    bench = Bench("NRX_CFG_LL")
    bench.write(0x810, 0x10001)
    for _ in range(5):
        bench.edge()
    # a read returns the state after the edge before the access edge
    for addr, state in ((0x818, lambda cdr: cdr.theta), (0x814, lambda cdr: cdr.status),
                        (0x81C, lambda cdr: cdr.freq)):
        bench.edge(m.Inputs(1, 0, bench.idle_word, m.Apb(1, 0, 0, addr, 0, 0)))
        expected = state(bench.lane.cdr)
        apb = m.Apb(1, 1, 0, addr, 0, 0)
        assert bench.lane.outputs(apb).prdata == expected
        bench.edge(m.Inputs(1, 0, bench.idle_word, apb))
        assert state(bench.lane.cdr) != expected or addr == 0x81C
    for addr in (0x814, 0x818, 0x81C, 0x820):
        assert bench.write(addr, 0)[1] == 1
    bench.write(0x810, -3 & 0xFFFFFF)
    bench.edge()
    assert bench.read(0x81C) == ((-3) & 0xFFFFFF, 0)


# EVENTS
def code_wraps(codes):
    """Steps at which the code passed between 63 and 0, from the code alone."""
    steps = []
    for step in range(1, len(codes)):
        forward = (codes[step] - codes[step - 1]) % 64
        if forward and forward <= 4 and codes[step] < codes[step - 1]:
            steps.append(step)
        elif forward >= 60 and codes[step] > codes[step - 1]:
            steps.append(step)
    return steps


def test_event_counts_of_a_run():
    cfg = m.CONFIGS["NRX_CFG_LR"]
    _, bench = run_loop_case("NRX_CFG_LR", default_ctrl(integral=1, trim=0, direct=0), 150000, 50, 12,
                             invalid=(7,), lane=True)
    bench.write(0x700, 12)  # flag every slot within 12 of a threshold
    bench.write(0x018, 0x1F)
    for word in channel_words(cfg, 20, 40, 13):
        bench.edge(word=word, valid=1)
    for _ in range(cfg.latency + 3):
        bench.edge()
    flags = sum(int(np.count_nonzero(out.pcs_flag)) for out in bench.after if out.pcs_valid)
    slips = sum(1 for out in bench.after if out.pcs_valid and out.pcs_slip)
    assert flags > 0 and slips > 0
    assert bench.read(0x030) == (flags, 0)
    assert bench.read(0x02C) == (slips, 0)
    count, _ = bench.read(0x028)
    last = len(bench.after) - 1
    wraps = code_wraps([out.interp_code for out in bench.after[:last - 1]])
    assert count == len(wraps) > 0
    assert bench.after[-1].irq == 1


def test_corr_write_refused_while_loop_runs():
    bench = Bench("NRX_CFG_LL_P8")
    bench.write(0x100, 0x000AAA06)  # offset loop running
    assert bench.write(0x184, 0x5, strb=0x1)[1] == 1
    assert bench.write(0x184, 0x3000000, strb=0xC)[1] == 0
    bench.write(0x010, 1)  # loops do not run in the datapath reset
    assert bench.write(0x184, 0x5, strb=0x1)[1] == 0


# TRACE CHECKER
def test_trace_checker_compares_clock_recovery(tmp_path=None):
    folder = Path(tmp_path or "/tmp")
    cfg = m.CONFIGS["NRX_CFG_LL"]
    inputs = [m.Inputs(0, 0, np.zeros(cfg.par, np.int64))] + [m.Inputs(1, 0, np.zeros(cfg.par, np.int64))] * 4
    for addr, data in ((0x900, 2), (0x810, 150000), (0x800, ctrl_word(default_ctrl(integral=1))),
                       (0x018, 0x1F)):
        for phase in (0, 1):
            inputs.append(m.Inputs(1, 0, np.zeros(cfg.par, np.int64), m.Apb(1, phase, 1, addr, data, 0xF)))
    for word in channel_words(cfg, 80, 0, 14):
        inputs.append(m.Inputs(1, 1, word))
    for addr in (0x814, 0x818, 0x81C, 0x028, 0x014):
        for phase in (0, 1):
            inputs.append(m.Inputs(1, 0, np.zeros(cfg.par, np.int64), m.Apb(1, phase, 0, addr, 0, 0)))

    def write(path, corrupt):
        lane = m.Lane(cfg)
        lines = [f"# nrx-trace v1 cfg={cfg.name} P={cfg.par}"]
        slips = 0
        for cycle, inp in enumerate(inputs):
            if not inp.rst_n:
                lane.port_reset()
            out = lane.outputs(inp.apb)
            code, slip = out.interp_code, out.pcs_slip
            slips += slip
            if corrupt == "code" and cycle == 60:
                code ^= 1
            if corrupt == "slip" and slip and slips == 2:
                slip = 0
            a = inp.apb
            lines.append(" ".join([
                str(cycle), f"{inp.rst_n:x}", f"{inp.adc_valid:x}",
                f"{m.pack_bits(np.asarray(inp.adc_data) & 0xFF, 8):0{2 * cfg.par}x}",
                f"{a.psel:x}", f"{a.penable:x}", f"{a.pwrite:x}", f"{a.paddr:03x}", f"{a.pwdata:08x}",
                f"{a.pstrb:x}", f"{out.pready:x}", f"{out.prdata:08x}", f"{out.pslverr:x}",
                f"{code:02x}", f"{out.vga_code:02x}", f"{out.ctle_code:x}",
                "0" * ((6 * cfg.sub_adcs + 3) // 4), f"{out.pcs_valid:x}",
                f"{m.pack_bits(out.pcs_data, 2):0{cfg.par // 2}x}",
                f"{m.pack_bits(out.pcs_flag, 1):0{cfg.par // 4}x}", f"{slip:x}",
                f"{out.pcs_slip_repeat:x}", f"{out.irq:x}"]))
            lane.step(inp)
        Path(path).write_text("\n".join(lines) + "\n")
        return slips

    good = folder / "nrx_cdr_good.trace"
    assert write(good, None) >= 2
    assert check_trace.main([str(good)]) == 0
    for corrupt in ("code", "slip"):
        bad = folder / f"nrx_cdr_bad_{corrupt}.trace"
        write(bad, corrupt)
        assert check_trace.main([str(bad)]) == 1
        group = "--no-interp" if corrupt == "code" else "--no-slip"
        assert check_trace.main([str(bad), group]) == 0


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
