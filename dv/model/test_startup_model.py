#!/usr/bin/env python3
import sys
from dataclasses import replace
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
import float_model  # noqa: E402
import startup_model as model  # noqa: E402
import trust_trap  # noqa: E402


def test_lookahead_matches_serial_dfe():
    rng = np.random.default_rng(5)
    for a in (0.0, 0.37, 0.72):
        y = rng.normal(0.0, 45.0, model.PAR)
        levels = model.GRID + rng.normal(0.0, 2.0, 4)
        for last in range(4):
            serial = float_model.dfe(y, levels, a, last)
            assert np.array_equal(model.lookahead(y, levels, a, last), serial)


def test_sampler_matches_direct_sum():
    line = model.LINES["loss30"]
    pulse, cursor = model.line_pulse(line)
    rng = np.random.default_rng(2)
    symbols = rng.integers(0, 4, 4000)
    sampler = model.Sampler(pulse, cursor, 10.0, symbols)
    u = 3000 + rng.uniform(0.0, 1.0, 16)
    points = np.arange(pulse.size)
    direct = [sum(10.0 * (2 * symbols[j] - 3) * np.interp((t - j) * model.POINTS + cursor, points,
                                                         pulse, left=0.0, right=0.0)
                  for j in range(int(t) - 300, int(t) + 20)) for t in u]
    # the tail is interpolated between whole UI, well below one ADC LSB
    assert np.abs(sampler.at(u) - direct).max() < 0.05


def test_presets_fit_coefficient_range():
    presets, targets = model.build_presets()
    assert presets.shape == (4, model.TAPS)
    assert np.all(presets > model.TAP_MIN) and np.all(presets < model.TAP_MAX)
    assert np.all(np.argmax(np.abs(presets), axis=1) == model.MAIN)
    assert np.all((targets >= -0.25) & (targets < model.TARGET_MAX))


def test_gain_target_keeps_lossy_lines_inside_adc_range():
    # the gain loop settles by its target, not by the clip limit, on every lossy line
    for name in ("loss12", "loss22", "loss30"):
        line = model.LINES[name]
        code = model.settled_code(line)
        pulse, cursor = model.line_pulse(line)
        rng = np.random.default_rng(8)
        symbols = rng.integers(0, 4, 300000)
        sampler = model.Sampler(pulse, cursor, line.amplitude, symbols)
        u = sampler.lead + 64 + np.arange(290000) + rng.uniform(0.0, 1.0, 290000)
        sigma = np.sqrt(5.0 * line.amplitude ** 2 / 10 ** (line.snr_db / 10))
        value = (sampler.at(u) + rng.normal(0.0, sigma, u.size)) * model.vga_gain(code)
        assert np.abs(value).max() < 127.5, (name, code, np.abs(value).max())
        assert np.abs(value).mean() < model.AGC_TARGET * 33 / 32
    presets, _ = model.build_presets()
    # the 30 dB line's gain group needs room above its preset
    assert presets[:, model.MAIN].max() <= model.TAP_MAX - 32


def test_loop_gain_within_margin_of_design():
    # 0.051 code steps a word per code step of phase error is the loop's design gain
    presets, targets = model.build_presets()
    for index, name in enumerate(("loss12", "loss22", "loss30")):
        line = model.LINES[name]
        _, phase, _, _ = model.preset_design(line)
        slope = model.detector_gain(line, presets[index + 1], model.GRID, targets[index + 1],
                                    phase / model.POINTS, model.settled_code(line))
        gain = model.DETECTOR_GAIN * slope
        assert 0.051 / 2 < gain < 0.051 * 2, (name, slope, gain)


def test_flat_start_reaches_data_mode_error_free():
    ppm = 200.0
    options = model.Options(ppm=ppm, start_phase=0.5, data_words=1024,
                            words=model.DATA_BOUND + 1100)
    result = model.StartupModel(model.LINES["flat_bw45"], options).run()
    assert result.state == "DATA", result.state
    assert 0 < result.data_word <= model.DATA_BOUND
    assert result.slips == 0
    assert result.mlse_counted > 90000
    assert result.mlse_errors == 0 and result.errors == 0
    # the lane's code must follow the line's own frequency offset
    assert abs(result.code_ppm - ppm) < 1.0, result.code_ppm
    assert abs((result.levels[3] - result.levels[0]) / 3 - model.SPACING) < 0.5
    # the flat preset holds its target and ties its first post-cursor
    presets, targets = model.build_presets()
    assert result.preset == 0
    assert result.a == targets[0]
    assert abs(result.taps[model.FIRST_POST] - presets[0][model.FIRST_POST]) <= 0.5


def test_scaled_preset_puts_low_flat_lines_on_the_grid():
    # The inner level of the scaled preset 0, from the line's own eye at its
    # best phase, against the grid's 12, with the gain loop's mean as measured.
    presets, _ = model.build_presets()
    scale = model.preset_scales(presets[:, model.MAIN])[0]
    for name in ("flat_bw45", "flat_bw45_19lsb", "flat_bw45_12lsb"):
        line = model.LINES[name]
        code = model.settled_code(line)
        mean = model.mean_magnitude(line) * model.vga_gain(code)
        main = model.scaled_main(scale, int(mean * 256), int(presets[0][model.MAIN]))
        pulse, cursor = model.line_pulse(line)
        _, phase, _, _ = model.preset_design(model.LINES["flat_bw45"])
        response, peak = model.symbol_response(pulse, cursor, phase)
        inner = line.amplitude * model.vga_gain(code) * response[peak] * main / model.COEF_UNIT
        assert abs(inner - model.SPACING / 2) < model.LOCK_ERROR / 4, (name, code, mean, main, inner)


def test_scan_chooses_the_12_db_preset_on_a_strong_line():
    # The 12 dB line of the long-run case (unit symbol 24 LSB) leaves the gain
    # step at code 0 with a mean near 46 LSB, far above the design amplitude of
    # presets 1 to 3. Unscaled, preset 1 scores worse than preset 0, whose ties
    # then hold the lane early, so the scan relies on the scaled loads.
    line = replace(model.LINES["loss12"], name="loss12_24lsb", amplitude=24.0)
    assert 44.0 < model.mean_magnitude(line) < 49.0
    for phase in (0.0, 0.25, 0.5, 0.75):
        options = model.Options(ppm=200.0, start_phase=phase, seed=41, words=900)
        result = model.StartupModel(line, options).run()
        assert result.state == "FREQ" and result.vga == 0, (phase, result.state, result.vga)
        assert result.preset == 1, (phase, result.preset)


def test_low_flat_line_reaches_data_mode():
    options = model.Options(ppm=-200.0, start_phase=0.25, seed=2, data_words=512,
                            words=model.DATA_BOUND + 600)
    result = model.StartupModel(model.LINES["flat_bw45_19lsb"], options).run()
    assert result.state == "DATA" and 0 < result.data_word <= model.DATA_BOUND, result.state
    assert result.preset == 0 and result.vga == 0
    assert result.mlse_errors == 0 and result.errors == 0


def test_detect_run_holds_between_the_levels():
    means = [20.0, 12.0, 20.0, 7.0, 20.0, 12.0, 20.0]
    for rule, runs in (("hold", [1, 1, 2, 0, 1, 1, 2]), ("break", [1, 0, 1, 0, 1, 0, 1])):
        run, seen = 0, []
        for mean in means:
            run, _ = model.detect_run(run, mean, rule)
            seen.append(run)
        assert seen == runs, (rule, seen)


def test_weak_flat_line_detects_with_a_drifting_phase():
    # the 12 LSB line at +200 ppm before the clock recovery runs
    line = model.LINES["flat_bw45_12lsb"]
    words = {}
    for rule in ("hold", "break"):
        options = model.Options(ppm=200.0, start_phase=0.0, seed=1, words=800, detect_rule=rule)
        words[rule] = model.StartupModel(line, options).run().detect_word
    assert 256 <= words["hold"] < 400 and words["break"] == -1, words


def test_loss30_start_error_free_without_clipping():
    ppm = -200.0
    options = model.Options(ppm=ppm, start_phase=0.25, seed=3, data_words=2048,
                            words=model.DATA_BOUND + 2100, record=True)
    result = model.StartupModel(model.LINES["loss30"], options).run()
    assert result.state == "DATA", result.state
    assert result.preset == 3
    assert result.clipped == 0
    assert result.slips == 0 and result.mlse_counted > 200000
    assert result.mlse_errors == 0, result.mlse_errors
    assert abs(result.code_ppm - ppm) < 1.0, result.code_ppm
    # once the gear ends, the free taps take the small data-mode step
    data = np.flatnonzero(result.trace["state"] == model.DATA)
    data = data[data > result.lock_word + model.GEAR_WORDS]
    moves = np.abs(np.diff(result.trace["taps"][data][:, model.MAIN + 2]))
    assert np.all((moves == 0) | np.isclose(moves, model.DATA_TAP_STEP))
    assert np.count_nonzero(moves) > data.size // 2


def test_branches_go_on_from_the_shared_lane():
    # each branch must match a lane run whole with its own options, noise included
    line = model.LINES["loss12"]
    options = model.Options(ppm=200.0, start_phase=0.25, seed=41, words=900)
    whole = model.StartupModel(line, options).run()
    variants = [lambda opt: opt, lambda opt: replace(opt, inject_state="PRESET", inject_words=10,
                                                     inject_ui=0.5)]
    same, stepped = model.run_branches(model.StartupModel(line, options), "GAIN", variants)
    assert (same.state, same.preset, same.vga, same.words) == (whole.state, whole.preset,
                                                              whole.vga, whole.words)
    assert np.array_equal(same.taps, whole.taps)
    assert stepped.inject_word > 0
    assert stepped.after["freq"].size == stepped.words - stepped.inject_word


def test_lean_needs_two_stuck_windows_leaning_alike():
    lean = model.Lean()
    # (still, every word over the limit, window sum) -> released until the next test
    windows = [((False, True, 9.0), False),    # a single stuck window releases nothing
               ((False, True, 7.0), True),
               ((False, True, 5.0), True),     # stays released while windows stick alike
               ((True, True, 1.0), False),     # a still window is not stuck
               ((False, True, -6.0), False),
               ((False, True, 6.0), False),    # opposite leans
               ((False, False, 6.0), False),   # a word under the limit
               ((False, True, 6.0), False),
               ((False, True, 8.0), True)]
    for window, released in windows:
        assert lean.judge(*window) == released == lean.released, (window, released)
    lean.clear()
    assert not lean.judge(False, True, 8.0)


def test_steady_release_frees_a_trapped_lane():
    # 1 ppm and half a UI into data mode hold the present gate shut on the 12 dB line at -200 ppm
    ppm = -200.0
    options = model.Options(ppm=ppm, start_phase=trust_trap.START_PHASE, seed=trust_trap.SEED,
                            words=model.DATA_BOUND + 1024 + trust_trap.HORIZON)

    def variant(rule):
        return lambda opt: replace(opt, trust_rule=rule, inject_state="DATA", inject_words=1024,
                                   inject_ppm=1.0, inject_ui=0.5, inject_horizon=trust_trap.HORIZON)

    present, steady = model.run_branches(model.StartupModel(model.LINES["loss12"], options), "DATA",
                                         [variant("present"), variant("steady")])
    trapped = trust_trap.escape(present.after, ppm)
    assert not trapped["escaped"] and trapped["untrusted_share"] > 0.9, trapped
    assert abs(trapped["final_error_ppm"]) > 1.0, trapped
    freed = trust_trap.escape(steady.after, ppm)
    assert freed["escaped"] and abs(freed["final_error_ppm"]) < trust_trap.NEAR_PPM, freed


if __name__ == "__main__":
    for name, function in sorted(globals().items()):
        if name.startswith("test_") and callable(function):
            function()
            print(f"PASS {name}")
