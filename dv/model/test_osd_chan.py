# ==============================================================================
# test_osd_chan.py : channel model and stimulus format checks
# ==============================================================================
import math

import numpy as np
import pytest

import osd_chan
import osd_theory
from osd_frame import HDR_X, HDR_Y, PILOT_X


# ------------------------------------------------------------------------------
# Frame format
# ------------------------------------------------------------------------------
def test_gray_map_matches_interface_table():
    # {b1 b0}: 00 +3, 01 +1, 11 -1, 10 -3 per dimension, bits sent i1 q1 i0 q0
    expect = {0b00: 3, 0b01: 1, 0b11: -1, 0b10: -3}
    for code in range(16):
        i_bits = ((code >> 3) & 1) << 1 | ((code >> 1) & 1)
        q_bits = ((code >> 2) & 1) << 1 | (code & 1)
        point = osd_chan.qam16_point(code)
        assert point.real == expect[i_bits]
        assert point.imag == expect[q_bits]
    assert osd_chan.qpsk_point(0) == 3 + 3j
    assert osd_chan.qpsk_point(1) == 3 - 3j
    assert osd_chan.qpsk_point(2) == -3 + 3j
    assert osd_chan.qpsk_point(3) == -3 - 3j


def test_frame_header_and_pilots():
    cfg = osd_chan.ChanCfg(seed=3, mods=("16qam",), n_symbols=2 * 8192, start_symbol=100)
    frame = osd_chan.make_frame(cfg, np.random.default_rng(1))
    head = np.nonzero(frame["pos"] == 0)[0][0]
    assert list(frame["codes"][0, head:head + 64]) == HDR_X
    assert list(frame["codes"][1, head:head + 64]) == HDR_Y
    assert frame["codes"][0, head + 64] == PILOT_X[0]
    assert frame["codes"][0, head + 96] == PILOT_X[1]
    assert np.sum(frame["kind"][head:head + 8192] == osd_chan.KIND_PILOT) == 254
    pilots = frame["points"][:, frame["kind"] != osd_chan.KIND_PAYLOAD]
    assert np.all(np.abs(pilots.real) == 3) and np.all(np.abs(pilots.imag) == 3)


# ------------------------------------------------------------------------------
# Channel
# ------------------------------------------------------------------------------
@pytest.mark.parametrize("mod,snr_db", [("qpsk", 14.0), ("16qam", 20.0)])
def test_awgn_snr_at_symbol_centres(mod, snr_db):
    cfg = osd_chan.ChanCfg(seed=11, mods=(mod,), n_symbols=40000, snr_db=snr_db)
    chan = osd_chan.make_channel(cfg)
    frame = chan["frame"]
    sel = frame["kind"] == osd_chan.KIND_PAYLOAD
    sel[:64] = False
    sel[-64:] = False
    a = frame["points"][:, sel]
    err = chan["samples"][:, ::2][:, sel] - a
    measured = 10 * math.log10(np.mean(np.abs(a) ** 2) / np.mean(np.abs(err) ** 2))
    print(f"{mod}: requested {snr_db} dB, measured {measured:.3f} dB")
    assert abs(measured - snr_db) < 0.1


def test_phase_noise_variance():
    cfg = osd_chan.ChanCfg(seed=12, n_symbols=200000, linewidth_hz=200e3)
    chan = osd_chan.make_channel(cfg)
    frame = chan["frame"]
    phase = np.unwrap(np.angle(chan["samples"][0, ::2][100:-100] / frame["points"][0, 100:-100]))
    var = np.var(np.diff(phase))
    expect = 2 * math.pi * 200e3 / osd_chan.RS_HZ
    print(f"phase step variance {var:.3e}, expected {expect:.3e}")
    assert 0.8 * expect < var < 1.25 * expect + 3e-5


def test_stimulus_format_and_levels(tmp_path):
    cfg = osd_chan.ChanCfg(seed=13, mods=("16qam",), n_symbols=8192, snr_db=16.0,
                           freq_hz=200e6, ppm=-100.0, timing=0.4)
    stim = osd_chan.make_stimulus(cfg, 4)
    path = tmp_path / "case.sc0.stim"
    osd_chan.write_stim(path, stim)
    text = path.read_text().splitlines()
    assert all(len(line.split()) == 1 + 16 for line in text)
    assert all(len(w) == 5 for w in text[0].split()[1:])
    valid, samples = osd_chan.read_stim(path, 4)
    assert np.array_equal(valid, stim["valid"])
    beats = osd_chan.beats_from_stim(valid, samples, 4)
    assert np.array_equal(beats[:, 0, :].ravel(), stim["samples"][0])
    assert np.array_equal(beats[:, 1, :].ravel(), stim["samples"][1])
    rms = np.sqrt(np.mean(np.abs(stim["samples"]) ** 2, axis=1))
    assert np.all(np.abs(rms - 90) < 3)
    assert samples.real.min() >= -256 and samples.real.max() <= 255


def test_fade_drops_the_signal_below_the_noise():
    # 16QAM at 18 dB faded by 20 dB for 8192 symbols in the middle, +100 ppm
    fade = (12000, 8192, 20.0)
    cfg = osd_chan.ChanCfg(seed=14, mods=("16qam",), n_symbols=32768, snr_db=18.0,
                           ppm=100.0, fades=(fade,))
    stim = osd_chan.make_stimulus(cfg, 4)
    power = np.mean(np.abs(stim["samples"]) ** 2, axis=0)
    inside = power[2 * (fade[0] + 200):2 * (fade[0] + fade[1] - 200)]
    outside = np.concatenate([power[:2 * (fade[0] - 200)], power[2 * (fade[0] + fade[1] + 200):]])
    level_db = 10 * math.log10(np.mean(inside) / np.mean(outside))
    # signal 20 dB down and the noise 18 dB down
    expect_db = 10 * math.log10((10 ** -2.0 + 10 ** -1.8) / (1 + 10 ** -1.8))
    print(f"level in the fade {level_db:.2f} dB, expected {expect_db:.2f} dB")
    assert abs(level_db - expect_db) < 0.3
    assert abs(math.sqrt(np.mean(outside)) - 90) < 3


def test_valid_pattern_rate_and_gaps():
    rng = np.random.default_rng(5)
    valid = osd_chan.valid_pattern(128 * 200, rng)
    assert abs(valid.mean() - 125 / 128) < 1e-3
    gaps = np.nonzero(valid == 0)[0]
    assert np.unique(gaps % 128).size > 100
    assert np.any(np.diff(gaps) == 1)


def test_dgd_half_symbol_delay():
    cfg = osd_chan.ChanCfg(seed=14, n_symbols=8000, dgd_symbols=0.5)
    chan = osd_chan.make_channel(cfg)
    x = chan["samples"][0, 200:-200]
    y = osd_chan.make_channel(osd_chan.ChanCfg(seed=14, n_symbols=8000))["samples"][0, 200:-200]
    # the X principal state lags by T/4, a half sample at two samples per symbol
    spec = np.fft.fft(x) / np.fft.fft(y)
    f = np.fft.fftfreq(x.size, d=0.5)
    band = np.abs(f) < 0.4
    delay = -np.polyfit(f[band], np.unwrap(np.angle(spec[band])), 1)[0] / (2 * math.pi)
    assert abs(delay - 0.25) < 0.01


# ------------------------------------------------------------------------------
# Closed forms against an ideal detector
# ------------------------------------------------------------------------------
@pytest.mark.parametrize("mod,snr_db", [("qpsk", 7.0), ("16qam", 14.0)])
def test_closed_form_against_monte_carlo(mod, snr_db):
    rng = np.random.default_rng(21)
    n = 400000
    code = rng.integers(0, 16 if mod == "16qam" else 4, n)
    a = osd_chan.qam16_point(code) if mod == "16qam" else osd_chan.qpsk_point(code)
    es = 10.0 if mod == "16qam" else 18.0
    sigma = math.sqrt(es / 10 ** (snr_db / 10) / 2)
    z = a + sigma * (rng.standard_normal(n) + 1j * rng.standard_normal(n))
    import osd_float_rx
    mod16 = mod == "16qam"
    d = osd_float_rx.decide(z, mod16)
    bits_rx = osd_float_rx.code_bits(osd_float_rx.symbol_code(d, mod16), mod16)
    bits_tx = osd_float_rx.code_bits(code, mod16)
    ber = np.mean(bits_rx != bits_tx)
    theory = float(osd_theory.ber(mod, snr_db))
    print(f"{mod} {snr_db} dB: Monte Carlo {ber:.4e}, closed form {theory:.4e}")
    assert abs(ber / theory - 1) < 0.05


def test_maxlog_llr_signs_match_decisions():
    import osd_float_rx
    rng = np.random.default_rng(31)
    for mod16 in (False, True):
        code = rng.integers(0, 16 if mod16 else 4, 2000)
        a = osd_chan.qam16_point(code) if mod16 else osd_chan.qpsk_point(code)
        z = a + 0.6 * (rng.standard_normal(2000) + 1j * rng.standard_normal(2000))
        llr = osd_float_rx.maxlog_llr(z, mod16, 0.72)
        bits = osd_float_rx.code_bits(osd_float_rx.symbol_code(osd_float_rx.decide(z, mod16), mod16), mod16)
        assert np.array_equal((llr < 0).astype(int), bits)
