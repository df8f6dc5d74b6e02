import sys
from fractions import Fraction
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import check_trace  # noqa: E402
import float_model  # noqa: E402
import mlse_serial  # noqa: E402
import nrx_model as m  # noqa: E402

LEVELS = np.array(m.RESET_LEVELS)


# ARITHMETIC
def test_correction_against_exact_rounding():
    rng = np.random.default_rng(1)
    samples = rng.integers(-128, 128, 64)
    offset = rng.integers(-128, 128, 4)
    gain = rng.integers(0, 1024, 4)
    got = m.correct(samples, offset, gain, 4)
    for k, s in enumerate(samples):
        value = Fraction((4 * int(s) - int(offset[k % 4])) * int(gain[k % 4]), 2048)
        rounded = int((value + Fraction(1, 2)).__floor__())
        assert got[k] == max(-128, min(127, rounded))


def test_ffe_against_convolution():
    rng = np.random.default_rng(2)
    for taps, pre in ((24, 3), (12, 3), (4, 1)):
        coef = rng.integers(-512, 512, taps)
        stream = rng.integers(-128, 128, 3 * 32)
        words = stream.reshape(3, 32)
        got = m.ffe(words[0], words[1], words[2], coef, pre)
        full = np.convolve(stream, coef)
        for k in range(32):
            acc = int(full[32 + k + pre])
            assert got[k] == max(-128, min(127, (acc + 128) >> 8))


def test_level_tables_reset_values():
    table = m.level_tables(m.RESET_LEVELS, 0)
    assert list(table.threshold) == [-32, 0, 32]
    assert np.array_equal(table.spec_threshold, np.tile(table.threshold, (4, 1)))
    assert np.array_equal(table.reference, np.tile(LEVELS, (4, 1)))


def test_dfe_prefix_against_serial():
    rng = np.random.default_rng(3)
    for trial in range(200):
        levels = np.sort(rng.integers(-128, 128, 4)) if trial % 3 else LEVELS
        table = m.level_tables(levels, int(rng.integers(-128, 128)))
        y = rng.integers(-128, 128, 128)
        margin = int(rng.integers(0, 40))
        last = int(rng.integers(0, 4))
        maps, flags = m.dfe_speculate(y, table.spec_threshold, margin)
        got = m.dfe_resolve(maps, flags, last)
        want = m.dfe_serial(y, table.spec_threshold, margin, last)
        assert np.array_equal(got[0], want[0]) and np.array_equal(got[1], want[1])


def test_dfe_lookup_against_serial():
    rng = np.random.default_rng(11)
    for trial in range(100):
        levels = np.sort(rng.integers(-128, 128, 4)) if trial % 2 else LEVELS
        table = m.level_tables(levels, int(rng.integers(-128, 128)))
        margin = int(rng.integers(0, 60))
        y = rng.integers(-128, 128, 64)
        last = int(rng.integers(0, 4))
        codes, flag_bits = m.dfe_lookup(table, margin)
        got = m.dfe_resolve_codes(codes[y + 128], flag_bits[y + 128], last)
        want = m.dfe_serial(y, table.spec_threshold, margin, last)
        assert np.array_equal(got[0], want[0]) and np.array_equal(got[1], want[1])


# MLSE
def random_window(rng, sub_block, coarse):
    target = int(rng.choice([0, 64, 32, -40, 90, 127]))
    table = m.level_tables(LEVELS, target)
    if coarse:
        y = rng.choice(np.arange(-128, 128, 32), 3 * sub_block)
    else:
        symbols = rng.integers(0, 4, 3 * sub_block + 1)
        y = LEVELS[symbols[1:]] + (target * LEVELS[symbols[:-1]] + 64 >> 7)
        y = np.clip(y + np.round(rng.normal(0, 20, y.size)).astype(int), -128, 127)
    return m.branch_metrics(y, table.reference)


def test_mlse_tree_against_serial_viterbi():
    rng = np.random.default_rng(4)
    ties = 0
    for sub_block in (4, 8, 16):
        for trial in range(150):
            metric = random_window(rng, sub_block, coarse=trial % 2 == 1)
            trees = [m.segment_trees(metric[i * sub_block:(i + 1) * sub_block], sub_block)
                     for i in range(3)]
            decisions, margins = m.mlse_word(*trees, sub_block)
            serial, _ = mlse_serial.viterbi_window(metric, sub_block)
            assert list(decisions) == list(serial), (sub_block, trial)
            assert list(margins) == mlse_serial.window_margins(metric, sub_block, serial)
            ties += int((margins == 0).any())
    assert ties > 50  # the coarse windows must exercise the tie order


def test_mlse_tie_order_matters():
    # A serial Viterbi that keeps the lower predecessor on ties must differ somewhere,
    # otherwise the test above would not see a wrong tie order.
    rng = np.random.default_rng(5)
    differs = 0
    for trial in range(200):
        metric = random_window(rng, 4, coarse=True)
        trees = [m.segment_trees(metric[i * 4:(i + 1) * 4], 4) for i in range(3)]
        decisions, _ = m.mlse_word(*trees, 4)
        path = np.zeros(4)
        back = []
        for t in range(12):
            total = path[:, None] + metric[t]
            back.append(total.argmin(axis=0))
            path = total.min(axis=0)
        state = int(path.argmin())
        seq = []
        for t in range(11, -1, -1):
            seq.append(state)
            state = int(back[t][state])
        seq.reverse()
        differs += list(seq[4:8]) != list(decisions)
    assert differs > 0


def test_mlse_key_for_four():
    assert mlse_serial.tree_priority(4) == [3, 7, 5, 4, 6]


# DEMAP
def test_precoding_round_trip():
    rng = np.random.default_rng(6)
    gray = rng.integers(0, 4, 256)
    line = float_model.precode(gray)
    first, flag = m.demap(line[:128], np.zeros(128, bool), 1, 0, False)
    second, _ = m.demap(line[128:], np.zeros(128, bool), 1, int(line[127]), False)
    assert np.array_equal(np.concatenate([first, second]), m.GRAY_BITS[gray])


def test_precoding_flag_spread():
    flags = np.zeros(8, bool)
    flags[3] = True
    _, out = m.demap(np.zeros(8, np.int64), flags, 1, 0, True)
    assert list(np.nonzero(out)[0]) == [0, 3, 4]


# LANE
def apb_write(addr, data):
    return [m.Apb(1, 0, 1, addr, data, 0xF), m.Apb(1, 1, 1, addr, data, 0xF)]


def run_lane(cfg, words, valid, setup=()):
    lane = m.Lane(cfg)
    outs = [lane.step(m.Inputs(0, 0, np.zeros(cfg.par)))]
    schedule = [m.Apb()] * 4 + [apb for addr, data in setup for apb in apb_write(addr, data)]
    for apb in schedule:
        outs.append(lane.step(m.Inputs(1, 0, np.zeros(cfg.par), apb)))
    start = len(outs)
    for word, flag in zip(words, valid):
        outs.append(lane.step(m.Inputs(1, int(flag), word)))
    return outs, start


def test_latency_marker():
    for name in m.CONFIGS:
        cfg = m.CONFIGS[name]
        rng = np.random.default_rng(7)
        symbols = rng.integers(0, 4, (40, cfg.par))
        words = LEVELS[symbols]
        valid = np.zeros(40, bool)
        valid[10:30] = True
        # unity main cursor over the reset bank of preset 0, so y equals the levels
        setup = [(0x320 + 4 * cfg.pre_taps, 256), (0x300, 1), (0x904, 0), (0x900, 2)]
        outs, start = run_lane(cfg, list(words) + [np.zeros(cfg.par)] * 20, list(valid) + [0] * 20,
                               setup=setup)
        for index in range(60):
            out = outs[start + index + cfg.latency] if start + index + cfg.latency < len(outs) else None
            if out is None:
                continue
            word_in = index < 40 and valid[index]
            assert out.pcs_valid == int(word_in), (name, index)
            if word_in:
                assert np.array_equal(out.pcs_data, m.GRAY_BITS[symbols[index]]), (name, index)


def test_invalid_word_is_zero_to_neighbours():
    cfg = m.CONFIGS["NRX_CFG_LL_P8"]
    rng = np.random.default_rng(8)
    coef = [40, 256, -60, 30]
    words = [rng.integers(-100, 100, 8) for _ in range(12)]
    valid = [1] * 12
    valid[5] = 0
    setup = [(0x320 + 4 * t, c & 0x3FF) for t, c in enumerate(coef)] + [(0x300, 1), (0x900, 2)]
    outs, start = run_lane(cfg, words + [np.zeros(8)] * 10, valid + [0] * 10, setup)
    zeros = np.zeros(8, np.int64)
    x = [w if v else zeros for w, v in zip(words, valid)]
    last = 0
    for n in range(1, 11):
        out = outs[start + n + cfg.latency]
        assert out.pcs_valid == valid[n]
        if not valid[n]:
            continue
        y = m.ffe(x[n - 1], x[n], x[n + 1], coef, cfg.pre_taps)
        table = m.level_tables(m.RESET_LEVELS, 0)
        d, _ = m.dfe_serial(y, table.spec_threshold, 4, last)
        last = d[-1]
        assert np.array_equal(out.pcs_data, m.GRAY_BITS[d]), n


def test_lane_mlse_against_word_windows():
    # Noisy words through an identity FFE, with invalid words, a target change
    # and a margin that flags some slots. Every PCS word must equal the window
    # of its own word between its neighbours, worked out one word at a time.
    cfg = m.CONFIGS["NRX_CFG_LR_P8"]
    rng = np.random.default_rng(12)
    count = 60
    words = [np.clip(LEVELS[rng.integers(0, 4, cfg.par)] + rng.integers(-30, 31, cfg.par), -128, 127)
             for _ in range(count)]
    valid = [int(n not in (7, 8, 30)) for n in range(count)]
    lane = m.Lane(cfg)
    lane.step(m.Inputs(0, 0, np.zeros(cfg.par)))
    for _ in range(4):
        lane.step(m.Inputs(1, 0, np.zeros(cfg.par)))
    for addr, data in ((0x900, 2), (0x600, 20)):
        for apb in apb_write(addr, data):
            lane.step(m.Inputs(1, 0, np.zeros(cfg.par), apb))
    outs = []
    change = 25
    for n in range(count + 20):
        word = words[n] if n < count else np.zeros(cfg.par)
        apb = m.Apb()
        if n in (change - 1, change):
            apb = apb_write(0x510, 48)[n - change + 1]
        outs.append(lane.step(m.Inputs(1, valid[n] if n < count else 0, word, apb)))

    zeros = np.zeros(cfg.par, np.int64)
    x = [w if v else zeros for w, v in zip(words, valid)] + [zeros]
    # words whose y reaches edge 6 after the level tables took the new target
    targets = [0 if n + 5 <= change + 3 else 48 for n in range(count + 1)]
    trees = []
    for n in range(count + 1):
        y = m.ffe(x[n - 1] if n else zeros, x[n], x[n + 1] if n + 1 < len(x) else zeros,
                  m.preset_bank(cfg, 0), cfg.pre_taps) if n < count and valid[n] else zeros
        reference = m.level_tables(m.RESET_LEVELS, targets[n]).reference
        trees.append(m.segment_trees(m.branch_metrics(y, reference), cfg.sub_block))
    flagged = 0
    for n in range(1, count):
        out = outs[n + cfg.latency]
        assert out.pcs_valid == valid[n], n
        if not valid[n]:
            continue
        dec, margin = m.mlse_word(trees[n - 1], trees[n], trees[n + 1], cfg.sub_block)
        assert np.array_equal(out.pcs_data, m.GRAY_BITS[dec]), n
        assert np.array_equal(out.pcs_flag, margin < 20), n
        flagged += int(out.pcs_flag.sum())
    assert flagged > 0


# REGISTERS
class Bench:
    """A lane after reset, driven one edge at a time, with APB transfers."""

    def __init__(self, cfg="NRX_CFG_LL_P4"):
        self.cfg = m.CONFIGS[cfg]
        self.lane = m.Lane(self.cfg)
        self.idle = np.zeros(self.cfg.par, np.int64)
        self.lane.step(m.Inputs(0, 0, self.idle))
        for _ in range(4):
            self.edge()

    def edge(self, apb=None, word=None, valid=0, before=None):
        """One edge; before(lane) runs just ahead of it, as a unit presenting an event."""
        if before:
            before(self.lane)
        data = self.idle if word is None else word
        return self.lane.step(m.Inputs(1, valid, data, apb or m.Apb()))

    def transfer(self, addr, data=0, write=0, strb=0xF, before=None):
        """A setup and an access cycle; returns (prdata, pslverr) of the access."""
        self.edge(m.Apb(1, 0, write, addr, data, strb), before=before)
        apb = m.Apb(1, 1, write, addr, data, strb)
        seen = self.lane.outputs(apb)
        self.edge(apb, before=before)
        return seen.prdata, seen.pslverr

    def read(self, addr, before=None):
        return self.transfer(addr, before=before)

    def write(self, addr, data, strb=0xF, before=None):
        return self.transfer(addr, data, 1, strb, before)[1]


def yaml_registers(build):
    import yaml
    source = yaml.safe_load((Path(__file__).resolve().parents[2] / "sw" / "nrx_regs.yaml").read_text())
    for block in source["blocks"]:
        if block.get("build", build) != build:
            continue
        for reg in block.get("registers", []):
            yield block, reg


def test_decode_follows_the_interface_rules():
    # every word address up to 0xFFC, and a misaligned one beside each, for both builds
    for name, build in (("NRX_CFG_LR_P8", "lr"), ("NRX_CFG_LL_P4", "ll")):
        cfg = m.CONFIGS[name]
        lane = Bench(name).lane
        mapped = set()
        for block, reg in yaml_registers(build):
            count = reg.get("count", 1)
            if isinstance(count, str):
                count = eval(count, {"__builtins__": {}}, {"cfg": cfg})
            for index in range(count):
                mapped.add(block["base"] + reg["offset"] + 4 * index)
        assert max(mapped) <= 0xCFF
        for addr in range(0, 0x1000, 4):
            assert lane.registers.read(addr)[1] == int(addr not in mapped), hex(addr)
            assert lane.registers.read(addr + 2)[1] == 1
        assert (0x600 in mapped) == (build == "lr")


def test_reads_after_reset_give_the_reset_values():
    for name in ("NRX_CFG_LR_P8", "NRX_CFG_LL_P4"):
        bench = Bench(name)
        # the mask build and the histogram clear started by the reset still run
        assert bench.read(0xA10) == (0x6, 0)
        # the commands of a disabled sequencer: with ADAPT_MANUAL at 0 the
        # gain loop is held and every group is frozen, and the sub-ADC loops
        # keep the freezes of adc_if.CTRL
        assert bench.read(0xB40) == (0x7F00000, 0)
        for reg in bench.lane.registers.map.values():
            if reg.key in ("mon.STATUS", "seq.STATUS"):
                continue
            value, error = bench.read(reg.addr)
            assert not error and value == reg.reset, (reg.key, reg.index, hex(value), hex(reg.reset))


def test_read_only_and_read_to_clear_refuse_writes():
    bench = Bench()
    for addr in (0x000, 0x020, 0x040, 0x220, 0xA10, 0xA40, 0xC00, 0x814):
        before = bench.lane.registers.read(addr)[0]
        assert bench.write(addr, 0xFFFFFFFF) == 1, hex(addr)
        assert bench.lane.registers.read(addr)[0] == before


def test_byte_strobes_merge_with_the_current_value():
    bench = Bench()
    bench.write(0x208, 0x1234, strb=0x2)  # agc.DETECT: only byte 1
    assert bench.read(0x208) == (0x1210, 0)
    assert bench.write(0xB30, 0xAABBCCDD, strb=0) == 0  # no lane strobed: no change
    assert bench.read(0xB30) == (40000, 0)


def test_counter_read_to_clear_on_an_increment_edge():
    bench = Bench()

    def flags(lane):
        lane.mon.presented[m.FLAG] += 3

    bench.edge(before=flags)
    bench.edge(before=flags)
    # events presented before the setup edge and before the access edge W: the read
    # returns the count before W and the count restarts from the increment of W
    assert bench.read(0x030, before=flags) == (9, 0)
    assert bench.lane.mon.counters.count[m.FLAG] == 3
    assert bench.read(0x030) == (3, 0)
    assert bench.read(0x030) == (0, 0)


def test_snapshot_capture_and_clear():
    bench = Bench()

    def swaps(lane):
        lane.mon.presented[m.SWAP] += 2

    bench.edge(before=swaps)
    bench.write(0x01C, 1, before=swaps)  # capture at W takes the count before W
    counters = bench.lane.mon.counters
    assert counters.snap[m.SWAP] == 4 and counters.count[m.SWAP] == 6
    bench.write(0x01C, 3, before=swaps)  # capture and clear
    assert counters.snap[m.SWAP] == 8 and counters.count[m.SWAP] == 2
    assert bench.read(0x044) == (8, 0)
    bench.write(0x01C, 3, strb=0x2)      # lane 0 not strobed: nothing
    assert counters.snap[m.SWAP] == 8


def test_events_of_the_edge_before_the_datapath_reset_are_dropped():
    # The datapath reset asserts after edge W+1 of its write and clears the
    # registers that present the clip, slip and flag events of W+1 at once; the
    # swap pulse is not a datapath register and the wrap register clears one
    # edge later, so both still count.
    bench = Bench()

    def events(lane):
        lane.mon.next[m.FLAG] += 5
        lane.mon.next[m.SWAP] += 1

    def more_events(lane):
        events(lane)
        lane.mon.next[m.WRAP] += 1
        lane.mon.next[m.CLIP] += 3

    bench.edge(before=events)
    bench.write(0x010, 1)
    bench.edge(before=more_events)  # W+1
    bench.edge()
    counters = bench.lane.mon.counters
    assert counters.count[m.FLAG] == 5 and counters.count[m.SWAP] == 2
    assert counters.count[m.WRAP] == 1 and counters.count[m.CLIP] == 0
    assert bench.lane.irq.status == m.IRQ["swap"] | m.IRQ["wrap"]


def test_saturated_interrupt_one_edge_after_the_counter():
    bench = Bench()
    bench.write(0x018, m.IRQ_SATURATED)
    bench.lane.mon.counters.count[m.FLAG] = m.COUNT_MAX - 1

    def flags(lane):
        lane.mon.presented[m.FLAG] += 5

    out = bench.edge(before=flags)
    assert bench.lane.mon.counters.count[m.FLAG] == m.COUNT_MAX and out.irq == 0
    out = bench.edge()
    assert out.irq == 1 and bench.lane.irq.status == m.IRQ_SATURATED
    assert bench.read(0xA14) == (1 << m.FLAG, 0)
    bench.write(0x014, m.IRQ_SATURATED)
    assert bench.lane.irq.status == 0  # a saturated counter does not raise it again


def test_status_clear_loses_to_its_event():
    bench = Bench()

    def wrap(lane):
        lane.mon.presented[m.WRAP] += 1

    bench.edge(before=wrap)
    assert bench.lane.irq.status == m.IRQ["wrap"]
    bench.write(0x014, m.IRQ["wrap"], before=wrap)
    assert bench.lane.irq.status == m.IRQ["wrap"]
    bench.write(0x014, m.IRQ["wrap"], strb=0x2)
    assert bench.lane.irq.status == m.IRQ["wrap"]
    bench.write(0x014, m.IRQ["wrap"], strb=0x1)
    assert bench.lane.irq.status == 0


def test_unit_strobes_set_interrupts_outside_the_datapath_reset():
    bench = Bench()
    bench.lane.seq.fail_event = 1
    bench.edge()
    assert bench.lane.irq.status == m.IRQ["seq_fail"]
    bench.write(0x010, 1)  # datapath reset asserts after W+1
    bench.edge()
    bench.lane.seq.relock = 1
    bench.lane.agc.signal_detect = 1
    bench.edge()
    assert bench.lane.irq.status == m.IRQ["seq_fail"]


def test_signal_detect_edges_set_their_bits():
    bench = Bench()
    bench.lane.agc.signal_detect = 1
    bench.edge()
    assert bench.lane.irq.status == m.IRQ["signal_detect"]
    bench.lane.agc.signal_detect = 0
    bench.edge()
    assert bench.lane.irq.status == m.IRQ["signal_detect"] | m.IRQ["signal_lost"]


def test_datapath_reset_registers_refuse_access():
    bench = Bench()
    dp = [reg.addr for reg in bench.lane.registers.map.values() if reg.dp]
    assert sorted(dp) == sorted([0x224, 0x228, 0x810, 0xB04, 0xB40, 0xB44, 0xB48])
    bench.write(0x010, 1)
    bench.edge()
    for addr in dp:
        assert bench.read(addr) == (0, 1), hex(addr)
    assert bench.read(0xA10)[1] == 0 and bench.read(0xC00)[1] == 0
    bench.write(0x010, 0)
    bench.edge()
    assert all(not bench.read(addr)[1] for addr in dp)


def test_owned_level_write_is_refused():
    bench = Bench()

    def own(lane):
        lane.adapt.owns = [0, 0, 1, 0]  # as the engine presents it before the access edge

    bench.edge(m.Apb(1, 0, 1, 0x504, 0x11, 0xF))
    apb = m.Apb(1, 1, 1, 0x504, 0x11, 0xF)
    own(bench.lane)
    assert bench.lane.outputs(apb).pslverr == 1
    bench.edge(apb)
    bench.edge()
    assert bench.read(0x504) == (0xF0, 0)
    assert bench.write(0x504, 0x11) == 0
    bench.edge()
    assert bench.read(0x504) == (0x11, 0)


def test_target_is_nine_bits():
    bench = Bench()
    assert bench.write(0x510, 0x1F0) == 0
    bench.edge()
    assert bench.lane.fields.target == -16 and bench.read(0x510) == (0x1F0, 0)
    for _ in range(3):
        bench.edge()
    # aL(h) = (-16 * L + 64) >> 7 for the reset levels: 6, 2, -2, -6
    assert bench.read(0x540) == (-26 & 0x3FF, 0)


def test_histogram_read_skips_the_sample_of_its_edge():
    # Six level words with the histogram on slot 1, where the reset main cursor
    # of 128 gives y = 32, which decides level 2 and falls in bin
    # 64 * 2 + (160 >> 2) = 168, bin 40 of the level-2 window.
    # The words reach edge 9 at edges first+8 to first+13. A bin read whose setup
    # edge S is one of them skips that word's sample and no other; a read with S
    # outside them skips none.
    word = np.array([96, 64, -64, -96])
    for offset, expected in ((0, 5), (-2, 5), (3, 5), (-3, 6), (4, 6)):
        bench = Bench("NRX_CFG_LL_P4")
        for _ in range(260):
            bench.edge()  # the clear started by the reset has ended
        bench.write(0x900, 2)
        bench.write(0xA00, 0x104)
        bench.write(0xA18, 2)
        first = bench.lane.cycle + 1  # edge 1 of the first word
        setup = first + 2 + 8 + offset
        for step in range(first, first + 20):
            apb = m.Apb()
            if step == setup:
                apb = m.Apb(1, 0, 0, 0xC00, 0, 0)
            elif step == setup + 1:
                apb = m.Apb(1, 1, 0, 0xC00, 0, 0)
            valid = first <= step < first + 6
            bench.edge(apb, word=word if valid else None, valid=int(valid))
        assert bench.read(0xC00 + 4 * 40) == (expected, 0), offset


# TRACE CHECKER
def write_trace(path, cfg, inputs, corrupt_at=None):
    lane = m.Lane(cfg)
    lines = [f"# nrx-trace v1 cfg={cfg.name} P={cfg.par}"]
    for cycle, inp in enumerate(inputs):
        if not inp.rst_n:
            lane.port_reset()
        out = lane.outputs(inp.apb)
        data = out.pcs_data.copy()
        if cycle == corrupt_at:
            data[3] ^= 1
        a = inp.apb
        fields = [str(cycle), f"{inp.rst_n:x}", f"{inp.adc_valid:x}",
                  f"{m.pack_bits(np.asarray(inp.adc_data) & 0xFF, 8):0{2 * cfg.par}x}",
                  f"{a.psel:x}", f"{a.penable:x}", f"{a.pwrite:x}", f"{a.paddr:03x}",
                  f"{a.pwdata:08x}", f"{a.pstrb:x}", f"{out.pready:x}", f"{out.prdata:08x}",
                  f"{out.pslverr:x}", f"{out.interp_code:02x}", f"{out.vga_code:02x}",
                  f"{out.ctle_code:x}",
                  "0" * ((6 * cfg.sub_adcs + 3) // 4), f"{out.pcs_valid:x}",
                  f"{m.pack_bits(data, 2):0{cfg.par // 2}x}",
                  f"{m.pack_bits(out.pcs_flag, 1):0{cfg.par // 4}x}", f"{out.pcs_slip:x}",
                  f"{out.pcs_slip_repeat:x}", f"{out.irq:x}"]
        lines.append(" ".join(fields))
        lane.step(inp)
    Path(path).write_text("\n".join(lines) + "\n")


def trace_inputs(cfg, count):
    rng = np.random.default_rng(10)
    inputs = [m.Inputs(0, 0, np.zeros(cfg.par, np.int64))] * 2
    inputs += [m.Inputs(1, 0, np.zeros(cfg.par, np.int64))] * 4
    for addr, data in ((0x900, 2), (0x700, 20)):
        inputs += [m.Inputs(1, 0, np.zeros(cfg.par, np.int64), a) for a in apb_write(addr, data)]
    inputs += [m.Inputs(1, 0, np.zeros(cfg.par, np.int64), m.Apb(1, 0, 0, 0x004, 0, 0)),
               m.Inputs(1, 0, np.zeros(cfg.par, np.int64), m.Apb(1, 1, 0, 0x004, 0, 0))]
    for _ in range(count):
        inputs.append(m.Inputs(1, int(rng.random() < 0.9), rng.integers(-128, 128, cfg.par)))
    return inputs


def test_check_trace_pass_and_fail(tmp_path=None):
    folder = Path(tmp_path or "/tmp")
    cfg = m.CONFIGS["NRX_CFG_LR_P8"]
    inputs = trace_inputs(cfg, 60)
    good = folder / "nrx_good.trace"
    write_trace(good, cfg, inputs)
    skip = ["--no-interp", "--no-slip"]
    assert check_trace.main([str(good)] + skip) == 0
    assert check_trace.main([str(good)]) == 0

    bad = folder / "nrx_bad.trace"
    write_trace(bad, cfg, inputs, corrupt_at=40)
    assert check_trace.main([str(bad)] + skip) == 1

    empty = folder / "nrx_empty.trace"
    empty.write_text("")
    assert check_trace.main([str(empty)] + skip) == 1
    garbled = folder / "nrx_garbled.trace"
    text = good.read_text().splitlines()
    text[20] = text[20].replace(" ", "  q", 1)
    garbled.write_text("\n".join(text))
    assert check_trace.main([str(garbled)] + skip) == 1
    nowords = folder / "nrx_nowords.trace"
    nowords.write_text("\n".join(good.read_text().splitlines()[:12]))
    assert check_trace.main([str(nowords)] + skip) == 1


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
