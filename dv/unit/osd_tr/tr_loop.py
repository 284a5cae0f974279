#!/usr/bin/env python3
# =============================================================================
# tr_loop.py : osd_tr timing loop gain, margin and latency
# =============================================================================
"""Open-loop analysis of the osd_tr timing loop per beat.

The detector slope is measured on QPSK at two samples per symbol, root-raised
cosine roll-off 0.2 matched, complex RMS 90 per polarization.  The loop is
then evaluated at the register gains given on the command line.  With
--centroid the tap-centroid loop is evaluated per report instead.
"""

import argparse

import numpy as np

BETA = 0.2
OVERSAMPLE = 16
SPAN = 32
RMS = 90.0
LOOP_DELAY = 13      # decision to first decision that sees its correction
TIMING_FRAC = 21     # timing unit 2^-21 sample
INT_FRAC = 12        # extra integrator fraction bits
INT_SHIFT = 3        # integral path runs 2^-3 below its register gain
SAMPLES_PER_CYCLE = 6.25e9 / 400e6
CENT_FRAC = 33 - TIMING_FRAC      # centroid integral lands 2^-12 below the kick
CENT_DELAY = 128     # cycles from the slot's first window to the correction
# report spacing in cycles: tracking, four contexts acquiring, one acquiring
CENT_CASES = (("track", 128.0), ("acq x4", 64.0), ("acq x1", 25.6))


def rrc(beta, sps, span):
    t = np.arange(-span * sps // 2, span * sps // 2 + 1) / sps
    with np.errstate(all="ignore"):
        h = (np.sin(np.pi * t * (1 - beta))
             + 4 * beta * t * np.cos(np.pi * t * (1 + beta))) \
            / (np.pi * t * (1 - (4 * beta * t) ** 2))
    h[t == 0] = 1 - beta + 4 * beta / np.pi
    edge = np.isclose(np.abs(4 * beta * t), 1)
    h[edge] = beta / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * beta))
                                   + (1 - 2 / np.pi) * np.cos(np.pi / (4 * beta)))
    return h


def detector_slope(seed=1, symbols=40000):
    """Mean Gardner term per symbol and polarization per sample of delay."""
    rng = np.random.default_rng(seed)
    h = rrc(BETA, OVERSAMPLE, SPAN)
    g = np.convolve(h, h)
    sym = rng.choice([-1, 1], symbols) + 1j * rng.choice([-1, 1], symbols)
    up = np.zeros(symbols * OVERSAMPLE, complex)
    up[::OVERSAMPLE] = sym
    r = np.convolve(up, g)[(len(g) - 1) // 2:][:symbols * OVERSAMPLE]
    r *= RMS / np.sqrt(np.mean(np.abs(r) ** 2))
    step = OVERSAMPLE // 2
    slopes = []
    for off in (-1, 1):
        idx = np.arange(200, symbols - 200) * OVERSAMPLE + off
        a, b, mid = r[idx], r[idx - OVERSAMPLE], r[idx - step]
        e = np.real((b - a) * np.conj(mid)).mean()
        slopes.append(e / (-off / step))
    return float(np.mean(slopes))


def margins(kd_beat, p, kp, ki, delay):
    """Phase margin (deg) and crossover (rad per beat) of the sampled loop."""
    k_p = 2 * p * kd_beat * 2.0 ** -(TIMING_FRAC + kp)
    k_i = 2 * p * kd_beat * 2.0 ** -(TIMING_FRAC + ki + INT_SHIFT)
    w = np.logspace(-6, np.log10(np.pi), 200000)
    z = np.exp(1j * w)
    open_loop = (k_p + k_i / (1 - 1 / z)) * z ** -(delay + 1) / (1 - 1 / z)
    mag = np.abs(open_loop)
    cross = np.argmax(mag < 1)
    pm = 180 + np.degrees(np.angle(open_loop[cross]))
    pm = (pm + 180) % 360 - 180
    # gain margin at the first -180 crossing
    ph = np.unwrap(np.angle(open_loop))
    idx = np.argmax(ph < -np.pi)
    gm = -20 * np.log10(mag[idx]) if idx else float("inf")
    return pm, w[cross], gm, k_p, k_i


def centroid_margins(kp, ki, spacing, tap_lag=0.0):
    """Phase margin (deg), gain margin (dB) and damping of the centroid loop.

    The loop is sampled once per report.  A report moves the phase by
    2^-kp of the centroid and the per-sample increment by 2^-(12 + ki) of it,
    and the correction lands CENT_DELAY cycles after the data it measures.
    A nonzero tap_lag adds a first-order tap response of that many cycles.
    """
    k_p = 2.0 ** -kp
    k_i = SAMPLES_PER_CYCLE * spacing * 2.0 ** -(CENT_FRAC + ki)
    delay = CENT_DELAY / spacing
    w = np.logspace(-5, np.log10(np.pi), 200000)
    z = np.exp(1j * w)
    open_loop = (k_p + k_i / (z - 1)) / (z - 1) * np.exp(-1j * w * delay)
    if tap_lag > 0:
        pole = np.exp(-spacing / tap_lag)
        open_loop *= (1 - pole) / (z - pole)
    mag = np.abs(open_loop)
    cross = np.argmax(mag < 1)
    pm = (np.degrees(np.angle(open_loop[cross])) + 360) % 360 - 180
    ph = np.unwrap(np.angle(open_loop))
    idx = np.argmax(ph < -np.pi)
    gm = -20 * np.log10(mag[idx]) if idx else float("inf")
    return pm, gm, k_p / (2 * np.sqrt(k_i)), w[cross] / spacing


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--gains", default="4,9,6,12",
                        help="kp_acq,ki_acq,kp,ki")
    parser.add_argument("--centroid", default=None, metavar="KP,KI",
                        help="evaluate the centroid loop at cent_kp,cent_ki")
    parser.add_argument("--tap-lag", type=float, default=0.0, metavar="CYCLES",
                        help="first-order tap response added to the centroid loop")
    args = parser.parse_args()
    if args.centroid:
        cent_kp, cent_ki = (int(v) for v in args.centroid.split(","))
        for name, spacing in CENT_CASES:
            pm, gm, zeta, wc = centroid_margins(cent_kp, cent_ki, spacing, args.tap_lag)
            print(f"centroid {name:6s} report every {spacing:5.1f} cycles "
                  f"kp={cent_kp:2d} ki={cent_ki:2d}: zeta={zeta:.2f} "
                  f"crossover={wc:.2e} rad/cycle phase margin={pm:.1f} deg "
                  f"gain margin={gm:.1f} dB")
        return
    kp_acq, ki_acq, kp, ki = (int(v) for v in args.gains.split(","))

    slope = detector_slope()
    print(f"detector slope per symbol and polarization: {slope:.0f} per sample")
    for p in (2, 4, 8):
        # sum over P symbols and two polarizations, normalized to P = 8
        kd_beat = slope * 2 * p * (8 // p)
        for name, gp, gi in (("acq", kp_acq, ki_acq), ("track", kp, ki)):
            pm, wc, gm, k_p, k_i = margins(kd_beat, p, gp, gi, LOOP_DELAY)
            zeta = k_p / (2 * np.sqrt(k_i))
            bw_sym = wc / (2 * np.pi * p)
            print(f"P={p} {name:5s} kp={gp:2d} ki={gi:2d}: K_p={k_p:.4f} "
                  f"K_i={k_i:.2e} zeta={zeta:.2f} crossover={wc:.4f} rad/beat "
                  f"({bw_sym:.2e} of the symbol rate) "
                  f"phase margin={pm:.1f} deg gain margin={gm:.1f} dB")


if __name__ == "__main__":
    main()
