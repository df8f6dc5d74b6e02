#!/usr/bin/env python3
import json
import subprocess
import sys
import tempfile
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
import channel  # noqa: E402


def run_channel(out, *options):
    subprocess.run([sys.executable, str(HERE / "channel.py"), "--out", str(out), *options],
                   check=True)
    return json.loads(Path(str(out) + ".json").read_text())


def test_prbs13_period():
    bits = channel.prbs_bits("prbs13", 1, 3 * 8191)
    assert np.array_equal(bits[:8191], bits[8191:2 * 8191])
    assert not np.array_equal(bits[:4000], bits[1:4001])
    assert abs(int(bits[:8191].sum()) - 4096) == 0


def test_prbs31_recurrence():
    bits = channel.prbs_bits("prbs31", 12345, 20000).astype(int)
    n = np.arange(31, 20000)
    assert np.array_equal(bits[n], bits[n - 31] ^ bits[n - 28])


def test_precode_inverse():
    rng = np.random.default_rng(7)
    gray = rng.integers(0, 4, size=5000).astype(np.uint8)
    line = channel.precode(gray).astype(int)
    previous = np.concatenate([[0], line[:-1]])
    assert np.array_equal((line + previous) % 4, gray)


def test_flat_waveform_on_grid():
    with tempfile.TemporaryDirectory() as folder:
        out = Path(folder) / "flat"
        run_channel(out, "--par", "8", "--words", "50")
        wave = np.fromfile(str(out) + ".wave", "<i2")
        symbols = np.fromfile(str(out) + ".sym", "u1")
        levels = (2 * (symbols & 3).astype(int) - 3) * 32 * channel.SCALE
        assert np.array_equal(wave[::64][:symbols.size], levels)


def test_regenerate_from_json():
    with tempfile.TemporaryDirectory() as folder:
        first = Path(folder) / "first"
        run_channel(first, "--par", "8", "--words", "40", "--loss-db", "22", "--snr-db", "20",
                    "--ppm", "150", "--sj-ui-pp", "0.3", "--sj-freq", "20e6",
                    "--reflection", "12:0.05", "--source", "prbs13", "--precode")
        subprocess.run([sys.executable, str(HERE / "channel.py"), "--from-json",
                        str(first) + ".json", "--out", str(Path(folder) / "second"), "--check"],
                       check=True)


def test_loss_at_nyquist():
    n = 1 << 16
    freq = np.fft.rfftfreq(n, d=1.0 / (channel.BAUD * channel.POINTS_PER_UI))
    index = np.argmin(np.abs(freq - channel.NYQUIST))
    hold = np.abs(np.fft.rfft(np.ones(channel.POINTS_PER_UI), n))
    for loss in (12.0, 22.0, 30.0):
        params = {"loss_db": loss, "bw_ghz": None, "skin_fraction": 0.4, "bw_order": 2,
                  "reflections": []}
        pulse, _ = channel.pulse_response(params)
        response = np.abs(np.fft.rfft(pulse, n))
        # the one-UI hold is taken out of the pulse's response
        gain = (response[index] / response[0]) / (hold[index] / hold[0])
        measured = -20 * np.log10(gain)
        assert abs(measured - loss) < 0.2, (loss, measured)


def test_raised_cosine_echo():
    params = {"loss_db": 0.0, "bw_ghz": None, "pulse": "raised_cosine", "rolloff": 0.5,
              "reflections": [[1.0, 0.05]]}
    pulse, cursor = channel.pulse_response(params)
    taps = channel.cursor_taps(pulse, cursor, pre=3, post=8)
    assert np.allclose(taps, [0.0, 0.0, 0.0, 1.0, 0.05] + [0.0] * 7, atol=1e-9), taps

    # half a UI after the cursor, the pulse and its echo at half a UI before theirs
    def shape(t):
        return np.sinc(t) * np.cos(np.pi * 0.5 * t) / (1.0 - t * t)

    half = pulse[cursor + channel.POINTS_PER_UI // 2]
    assert abs(half - 1.05 * shape(0.5)) < 1e-9, half


def test_flat_ser_against_theory():
    with tempfile.TemporaryDirectory() as folder:
        out = Path(folder) / "noisy"
        params = run_channel(out, "--par", "128", "--words", "2000", "--ser", "1e-3")
        wave = np.fromfile(str(out) + ".wave", "<i2")[::64] / channel.SCALE
        symbols = np.fromfile(str(out) + ".sym", "u1") & 3
        sample = np.clip(np.floor(wave[:symbols.size] + 0.5), -128, 127)
        decision = (sample > -64).astype(int) + (sample > 0) + (sample > 64)
        ser = np.mean(decision != symbols)
        # 256,000 symbols give about 256 errors, a standard deviation of 6%
        assert abs(ser / params["ser_theory"] - 1) < 0.2, ser


if __name__ == "__main__":
    for name, function in sorted(globals().items()):
        if name.startswith("test_") and callable(function):
            function()
            print(f"PASS {name}")
