#!/usr/bin/env python3
# =============================================================================
# tr_loop.py : osd_tr timing loop gain, margin and latency
# =============================================================================
"""Open-loop analysis of the osd_tr timing loop.

The clock-tone detector returns the mean timing error of a window in
samples, so its slope is one.  The loop is evaluated in continuous time with
the window average, the hold of the increment over a window and the latency
as pure delays, at the register gains given on the command line.  With
--centroid the tap-centroid loop is evaluated per report instead.
"""

import argparse

import numpy as np

TED_LATENCY = 48     # cycles from the emission of a window's last beat to its correction
SAMPLES_PER_CYCLE = 6.25e9 / 400e6
TIMING_FRAC = 21     # timing unit 2^-21 sample
CENT_FRAC = 33 - TIMING_FRAC      # centroid integral lands 2^-12 below the kick
CENT_DELAY = 128     # cycles from the slot's first window to the correction
# report spacing in cycles: tracking, four contexts acquiring, one acquiring
CENT_CASES = (("track", 128.0), ("acq x4", 64.0), ("acq x1", 25.6))


def margins(p, window, kp, ki, latency=TED_LATENCY):
    """Phase margin (deg), gain margin (dB), crossover (rad per sample), damping.

    window is ted_window (units of 8 symbols).  Beats arrive back to back, one
    per cycle, which makes the latency longest in samples.
    """
    tw = 16.0 * window
    td = latency * 2.0 * p
    k_p = 2.0 ** -kp
    k_i = 2.0 ** -ki / tw
    w = np.logspace(-7, np.log10(np.pi / tw), 200000)
    s = 1j * w
    hold = (1 - np.exp(-s * tw)) / (s * tw)
    open_loop = (k_p + k_i / s) / s * hold * hold * np.exp(-s * td)
    mag = np.abs(open_loop)
    cross = np.argmax(mag < 1)
    ph = np.unwrap(np.angle(open_loop))
    pm = 180 + np.degrees(ph[cross])
    idx = np.argmax(ph < -np.pi)
    gm = -20 * np.log10(mag[idx]) if idx else float("inf")
    return pm, gm, w[cross], k_p / (2 * np.sqrt(k_i))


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
    parser.add_argument("--gains", default="11,15,11,15",
                        help="kp_acq,ki_acq,kp,ki")
    parser.add_argument("--window", type=int, default=32, help="ted_window")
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
    for p in (2, 4, 8):
        for name, gp, gi in (("acq", kp_acq, ki_acq), ("track", kp, ki)):
            pm, gm, wc, zeta = margins(p, args.window, gp, gi)
            print(f"P={p} {name:5s} kp={gp:2d} ki={gi:2d} window={8 * args.window} symbols: "
                  f"zeta={zeta:.2f} crossover={wc * 2 / (2 * np.pi):.2e} of the symbol rate "
                  f"phase margin={pm:.1f} deg gain margin={gm:.1f} dB")


if __name__ == "__main__":
    main()
