#!/usr/bin/env python3
# ==============================================================================
# gen_cases.py : channel stimulus and expected symbols for named cases
# ==============================================================================
"""Writes <case>.sc<c>.stim, .sym and .meta for every subcarrier of a build.

The file formats are given in the osd channel stimulus document, section 3.
Every case is fixed by the seeds in CASES below.

    python3 dv/tests/gen_cases.py --nsc 4 --p 8 --out dv/tests/cases full_mix
"""

import argparse
import dataclasses
import math
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv" / "model"))

import osd_chan  # noqa: E402

RS_HZ = osd_chan.RS_HZ
SF = osd_chan.SF_SYMBOLS
Q4 = math.pi / 4
SINGULAR_JONES = ((1 / math.sqrt(2), 1j / math.sqrt(2)),
                  (1j / math.sqrt(2), 1 / math.sqrt(2)))


# ------------------------------------------------------------------------------
# Carrier paths
# ------------------------------------------------------------------------------
def slip_ramps(start, events, depth=0.825, steps=8, spacing=2):
    """Carrier steps of quarter-turn slips that the phase search follows.

    At each (superframe, position) the carrier falls by depth in steps over
    the symbols before it and then turns a quarter turn back, so the phase
    search, which cannot see the quarter turn, passes -pi/4 and keeps the
    fall. The result lags the carrier by a quarter turn from there on.
    """
    out = []
    for sf, pos in events:
        end = sf * SF + pos - start
        for k in range(steps):
            out.append((end - (steps - k) * spacing, -depth / steps))
        out.append((end, math.pi / 2))
    return tuple(out)


# ------------------------------------------------------------------------------
# Case list, one entry per subcarrier (entry c % len is used for subcarrier c)
# ------------------------------------------------------------------------------
# 16QAM at 18 dB and a DGD of T/2 on the polarization axes at +91 MHz, and at
# -267.1 MHz with the leaf clock 100 ppm fast and 1 krad/s after the DGD
AXES_16QAM = dict(mods=("16qam",), snr_db=18.0, linewidth_hz=200e3, freq_hz=91e6,
                  dgd_symbols=0.5, psp_theta=0.0, psp_phi=0.0)
AXES_16QAM_PPM = dict(AXES_16QAM, freq_hz=-267.1e6, ppm=-100.0, rot_rate=1e3,
                      rot_place="after")

# Each entry gives ChanCfg fields.  Seeds differ per subcarrier, and start
# symbols put the header at a different beat and lane in every subcarrier.
CASES = {
    "awgn_qpsk": dict(superframes=5, subcarriers=[
        dict(seed=1101, mods=("qpsk",), snr_db=14.0, start_symbol=5000),
        dict(seed=1102, mods=("qpsk",), snr_db=14.0, start_symbol=1203),
        dict(seed=1103, mods=("qpsk",), snr_db=14.0, start_symbol=7777),
        dict(seed=1104, mods=("qpsk",), snr_db=14.0, start_symbol=333),
    ]),
    "awgn_16qam": dict(superframes=5, subcarriers=[
        dict(seed=1201, mods=("16qam",), snr_db=17.0, start_symbol=2101),
        dict(seed=1202, mods=("16qam",), snr_db=17.0, start_symbol=6502),
        dict(seed=1203, mods=("16qam",), snr_db=17.0, start_symbol=12),
        dict(seed=1204, mods=("16qam",), snr_db=17.0, start_symbol=4097),
    ]),
    "full_mix": dict(superframes=10, subcarriers=[
        dict(seed=1301, mods=("16qam",), snr_db=18.0, linewidth_hz=200e3,
             freq_hz=350e6, dgd_symbols=0.5, psp_theta=0.3, psp_phi=0.7,
             rot_rate=50e3, rot_angle=0.4, rot_place="after", ppm=100.0,
             timing=0.37, start_symbol=3001),
        dict(seed=1302, mods=("qpsk",), snr_db=14.0, linewidth_hz=200e3,
             freq_hz=-210e6, dgd_symbols=0.25, psp_theta=1.1,
             rot_rate=20e3, rot_angle=1.3, rot_place="before", ppm=-60.0,
             timing=0.81, start_symbol=7000),
        dict(seed=1303, mods=("16qam",), snr_db=20.0, linewidth_hz=200e3,
             freq_hz=120e6, dgd_symbols=0.4, psp_theta=Q4,
             rot_rate=50e3, rot_angle=2.2, rot_place="after", ppm=30.0,
             timing=0.12, start_symbol=519),
        dict(seed=1304, mods=("qpsk",), snr_db=16.0, linewidth_hz=200e3,
             freq_hz=-350e6, dgd_symbols=0.5, psp_theta=0.6,
             rot_rate=50e3, rot_angle=0.9, rot_place="before", ppm=-100.0,
             timing=0.55, start_symbol=8100),
    ]),
    "edge_rs8": dict(superframes=6, subcarriers=[
        dict(seed=1401, mods=("qpsk",), snr_db=16.0, linewidth_hz=200e3,
             freq_hz=RS_HZ / 8, start_symbol=4444),
        dict(seed=1402, mods=("qpsk",), snr_db=16.0, linewidth_hz=200e3,
             freq_hz=-RS_HZ / 8, start_symbol=100),
    ]),
    "pol_singular": dict(superframes=6, subcarriers=[
        dict(seed=1501, mods=("qpsk",), snr_db=16.0, linewidth_hz=200e3,
             jones=SINGULAR_JONES, start_symbol=2500),
        dict(seed=1502, mods=("16qam",), snr_db=18.0, linewidth_hz=200e3,
             jones=SINGULAR_JONES, start_symbol=6000),
    ]),
    "dgd_half": dict(superframes=6, subcarriers=[
        dict(seed=1601, mods=("16qam",), snr_db=18.0, linewidth_hz=200e3,
             dgd_symbols=0.5, psp_theta=Q4, timing=0.5, start_symbol=900),
        dict(seed=1602, mods=("qpsk",), snr_db=14.0, linewidth_hz=200e3,
             dgd_symbols=0.5, psp_theta=Q4, timing=0.0, start_symbol=5555),
    ]),
    # 16QAM at a DGD of T/2 with the symbol centres on odd samples, so CMA
    # from reset starts on the wrong parity and the spread check restarts it
    "dgd_half_parity": dict(superframes=10, subcarriers=[
        dict(seed=1611, mods=("16qam",), snr_db=18.0, linewidth_hz=200e3,
             dgd_symbols=0.5, psp_theta=Q4, timing=0.5, start_symbol=2300),
        dict(seed=1612, mods=("16qam",), snr_db=18.0, linewidth_hz=200e3,
             freq_hz=-120e6, dgd_symbols=0.5, psp_theta=Q4, timing=0.55,
             start_symbol=6100),
    ]),
    "rot50k_after_dgd": dict(superframes=6, subcarriers=[
        dict(seed=1701, mods=("16qam",), snr_db=18.0, linewidth_hz=200e3,
             freq_hz=100e6, dgd_symbols=0.5, psp_theta=0.3,
             rot_rate=50e3, rot_place="after", start_symbol=1700),
        dict(seed=1702, mods=("qpsk",), snr_db=14.0, linewidth_hz=200e3,
             freq_hz=-100e6, dgd_symbols=0.5, psp_theta=1.0,
             rot_rate=-50e3, rot_place="after", start_symbol=3900),
    ]),
    # four 16QAM subcarriers of the default build, the rotation after the DGD
    "rot50k_after_16qam": dict(superframes=10, subcarriers=[
        dict(seed=1751, mods=("16qam",), snr_db=18.0, linewidth_hz=200e3,
             freq_hz=100e6, dgd_symbols=0.5, psp_theta=0.3,
             rot_rate=50e3, rot_place="after", start_symbol=1700),
        dict(seed=1752, mods=("16qam",), snr_db=18.0, linewidth_hz=200e3,
             freq_hz=-150e6, dgd_symbols=0.5, psp_theta=1.0,
             rot_rate=-50e3, rot_angle=0.8, rot_place="after", start_symbol=4100),
        dict(seed=1753, mods=("16qam",), snr_db=20.0, linewidth_hz=200e3,
             freq_hz=60e6, dgd_symbols=0.5, psp_theta=Q4,
             rot_rate=50e3, rot_angle=2.0, rot_place="after", start_symbol=6900),
        dict(seed=1754, mods=("16qam",), snr_db=18.0, linewidth_hz=200e3,
             freq_hz=-40e6, dgd_symbols=0.5, psp_theta=0.6,
             rot_rate=-50e3, rot_angle=1.4, rot_place="after", start_symbol=300),
    ]),
    "rot50k_before_dgd": dict(superframes=6, subcarriers=[
        dict(seed=1801, mods=("16qam",), snr_db=18.0, linewidth_hz=200e3,
             freq_hz=100e6, dgd_symbols=0.5, psp_theta=0.3,
             rot_rate=50e3, rot_place="before", start_symbol=1700),
    ]),
    "full_mix_b": dict(superframes=10, subcarriers=[
        dict(seed=1311, mods=("16qam",), snr_db=20.0, linewidth_hz=200e3,
             freq_hz=120e6, dgd_symbols=0.4, psp_theta=Q4,
             rot_rate=50e3, rot_angle=2.2, rot_place="after", ppm=30.0,
             timing=0.12, start_symbol=519),
        dict(seed=1312, mods=("qpsk",), snr_db=16.0, linewidth_hz=200e3,
             freq_hz=-350e6, dgd_symbols=0.5, psp_theta=0.6,
             rot_rate=50e3, rot_angle=0.9, rot_place="before", ppm=-100.0,
             timing=0.55, start_symbol=8100),
    ]),
    "offset_350": dict(superframes=8, subcarriers=[
        dict(seed=2001, mods=("16qam",), snr_db=20.0, linewidth_hz=200e3,
             freq_hz=350e6, rot_angle=0.5, start_symbol=2222),
        dict(seed=2002, mods=("qpsk",), snr_db=14.0, linewidth_hz=200e3,
             freq_hz=-350e6, rot_angle=1.2, start_symbol=6100),
    ]),
    "linewidth": dict(superframes=8, subcarriers=[
        dict(seed=2101, mods=("16qam",), snr_db=14.0, linewidth_hz=200e3,
             freq_hz=-40e6, rot_angle=0.2, start_symbol=3333),
        dict(seed=2102, mods=("16qam",), snr_db=17.0, linewidth_hz=200e3,
             freq_hz=60e6, rot_angle=0.9, timing=0.5, start_symbol=7000),
    ]),
    "ppm_100": dict(superframes=8, subcarriers=[
        dict(seed=2201, mods=("16qam",), snr_db=18.0, linewidth_hz=200e3,
             freq_hz=150e6, ppm=100.0, timing=0.3, start_symbol=1000),
        dict(seed=2202, mods=("qpsk",), snr_db=14.0, linewidth_hz=200e3,
             freq_hz=-150e6, ppm=-100.0, timing=0.7, start_symbol=5000),
    ]),
    "dgd_quarter": dict(superframes=8, subcarriers=[
        dict(seed=2301, mods=("16qam",), snr_db=18.0, linewidth_hz=200e3,
             dgd_symbols=0.25, psp_theta=0.5, rot_rate=20e3, rot_place="after",
             start_symbol=4000),
        dict(seed=2302, mods=("qpsk",), snr_db=14.0, linewidth_hz=200e3,
             dgd_symbols=0.35, psp_theta=1.0, rot_rate=20e3, rot_place="before",
             start_symbol=800),
    ]),
    # same seed and start on both, so the rotation is the only difference
    "rot50k_pair": dict(superframes=8, pair=True, subcarriers=[
        dict(seed=2401, mods=("16qam",), snr_db=18.0, linewidth_hz=200e3,
             rot_angle=0.3, start_symbol=1500),
        dict(seed=2401, mods=("16qam",), snr_db=18.0, linewidth_hz=200e3,
             rot_angle=0.3, rot_rate=50e3, start_symbol=1500),
    ]),
    # the SNR at which theory gives a 16QAM BER of 1e-2
    "ber_16qam": dict(superframes=8, subcarriers=[
        dict(seed=2501, mods=("16qam",), snr_db=13.9, freq_hz=100e6,
             rot_angle=0.4, start_symbol=2600),
        dict(seed=2502, mods=("16qam",), snr_db=13.9, freq_hz=-180e6,
             rot_angle=1.0, start_symbol=6600),
    ]),
    # further realizations of the BER case, four subcarriers for the default build
    "ber_16qam_b": dict(superframes=8, subcarriers=[
        dict(seed=2511, mods=("16qam",), snr_db=13.9, freq_hz=150e6,
             rot_angle=0.7, start_symbol=3300),
        dict(seed=2512, mods=("16qam",), snr_db=13.9, freq_hz=-120e6,
             rot_angle=1.3, start_symbol=7100),
        dict(seed=2513, mods=("16qam",), snr_db=13.9, freq_hz=60e6,
             rot_angle=0.2, start_symbol=500),
        dict(seed=2514, mods=("16qam",), snr_db=13.9, freq_hz=-250e6,
             rot_angle=0.9, start_symbol=5200),
    ]),
    # slips that the phase search makes in mid-period, in superframes 5 and 6
    "slip_repair": dict(superframes=8, subcarriers=[
        dict(seed=2801, mods=("16qam",), snr_db=20.0, freq_hz=100e6, rot_angle=0.4,
             jumps=slip_ramps(2600, ((5, 3016), (6, 5016))), start_symbol=2600),
        dict(seed=2802, mods=("16qam",), snr_db=20.0, freq_hz=-180e6, rot_angle=1.0,
             jumps=slip_ramps(6600, ((5, 1048), (6, 7000))), start_symbol=6600),
    ]),
    # a quarter-turn carrier step on the pilot at symbol 3264 of superframe 5
    "slip_pilot": dict(superframes=8, subcarriers=[
        dict(seed=2601, mods=("qpsk",), snr_db=16.0, linewidth_hz=200e3,
             jumps=((5 * SF + 3264 - 700, math.pi / 2),), start_symbol=700),
        dict(seed=2602, mods=("16qam",), snr_db=18.0, linewidth_hz=200e3,
             jumps=((5 * SF + 3264 - 4100, -math.pi / 2),), start_symbol=4100),
    ]),
    # input gaps of 20 to 60 cycles, each longer than a phase-search window
    "long_gaps": dict(superframes=8, subcarriers=[
        dict(seed=2701, mods=("16qam",), snr_db=18.0, linewidth_hz=200e3,
             freq_hz=200e6, long_gaps=tuple((k * 5000 + 777, 20 + 10 * (k % 5))
                                            for k in range(1, 13)),
             start_symbol=1900),
        dict(seed=2702, mods=("qpsk",), snr_db=14.0, linewidth_hz=200e3,
             freq_hz=-200e6, long_gaps=tuple((k * 4100 + 333, 60 - 10 * (k % 5))
                                             for k in range(1, 16)),
             start_symbol=5200),
    ]),
    # input lost for longer than the watchdog while the offset changes sign
    "relock_sign": dict(superframes=10, relock=True, subcarriers=[
        dict(seed=2801, mods=("qpsk",), snr_db=16.0, linewidth_hz=200e3,
             freq_hz=300e6, freq_steps=((4 * SF + 2000 - 900, -300e6),),
             long_gaps=((4 * SF + 2000 - 900, 5000),), start_symbol=900),
        dict(seed=2802, mods=("16qam",), snr_db=18.0, linewidth_hz=200e3,
             freq_hz=-250e6, freq_steps=((4 * SF + 1000 - 6000, 250e6),),
             long_gaps=((4 * SF + 1000 - 6000, 5000),), start_symbol=6000),
    ]),
    # DGD of T/2, both principal states excited alike, at +-100 ppm. A build
    # of two subcarriers runs the first two entries, and the floating-point
    # matrix runs all four, which give each angle both modulations at both
    # signs of the offset.
    "dgd_half_psp0": dict(superframes=14, subcarriers=[
        dict(seed=3001, mods=("qpsk",), snr_db=14.0, linewidth_hz=200e3,
             dgd_symbols=0.5, psp_theta=0.0, ppm=100.0, timing=0.2,
             start_symbol=2900),
        dict(seed=3002, mods=("16qam",), snr_db=18.0, linewidth_hz=200e3,
             dgd_symbols=0.5, psp_theta=0.0, ppm=-100.0, timing=0.6,
             start_symbol=6300),
        dict(seed=3003, mods=("qpsk",), snr_db=14.0, linewidth_hz=200e3,
             dgd_symbols=0.5, psp_theta=0.0, ppm=-100.0, timing=0.4,
             start_symbol=1100),
        dict(seed=3004, mods=("16qam",), snr_db=18.0, linewidth_hz=200e3,
             dgd_symbols=0.5, psp_theta=0.0, ppm=100.0, timing=0.8,
             start_symbol=4700),
    ]),
    "dgd_half_psp22": dict(superframes=14, subcarriers=[
        dict(seed=3011, mods=("qpsk",), snr_db=14.0, linewidth_hz=200e3,
             dgd_symbols=0.5, psp_theta=Q4 / 2, ppm=-100.0, timing=0.7,
             start_symbol=5100),
        dict(seed=3012, mods=("16qam",), snr_db=18.0, linewidth_hz=200e3,
             dgd_symbols=0.5, psp_theta=Q4 / 2, ppm=100.0, timing=0.1,
             start_symbol=800),
        dict(seed=3013, mods=("qpsk",), snr_db=14.0, linewidth_hz=200e3,
             dgd_symbols=0.5, psp_theta=Q4 / 2, ppm=100.0, timing=0.5,
             start_symbol=7400),
        dict(seed=3014, mods=("16qam",), snr_db=18.0, linewidth_hz=200e3,
             dgd_symbols=0.5, psp_theta=Q4 / 2, ppm=-100.0, timing=0.3,
             start_symbol=3600),
    ]),
    "dgd_half_psp45": dict(superframes=14, subcarriers=[
        dict(seed=3021, mods=("qpsk",), snr_db=14.0, linewidth_hz=200e3,
             dgd_symbols=0.5, psp_theta=Q4, ppm=100.0, timing=0.5,
             start_symbol=3700),
        dict(seed=3022, mods=("16qam",), snr_db=18.0, linewidth_hz=200e3,
             dgd_symbols=0.5, psp_theta=Q4, ppm=-100.0, timing=0.9,
             start_symbol=200),
        dict(seed=3023, mods=("qpsk",), snr_db=14.0, linewidth_hz=200e3,
             dgd_symbols=0.5, psp_theta=Q4, ppm=-100.0, timing=0.0,
             start_symbol=6000),
        dict(seed=3024, mods=("16qam",), snr_db=18.0, linewidth_hz=200e3,
             dgd_symbols=0.5, psp_theta=Q4, ppm=100.0, timing=0.35,
             start_symbol=2400),
    ]),
    # subcarrier 0 arrives with X and Y exchanged, so frame sync must swap
    "xy_swap": dict(superframes=8, subcarriers=[
        dict(seed=2901, mods=("qpsk",), snr_db=16.0, linewidth_hz=200e3,
             freq_hz=80e6, rot_angle=math.pi / 2, start_symbol=3100),
        dict(seed=2902, mods=("16qam",), snr_db=18.0, linewidth_hz=200e3,
             freq_hz=-80e6, start_symbol=6300),
    ]),
    # 16QAM at 18 dB on both subcarriers, at offsets of both signs
    "offset_16qam": dict(superframes=8, subcarriers=[
        dict(seed=3201, mods=("16qam",), snr_db=18.0, linewidth_hz=200e3,
             freq_hz=250e6, rot_angle=0.7, timing=0.4, start_symbol=3500),
        dict(seed=3202, mods=("16qam",), snr_db=18.0, linewidth_hz=200e3,
             freq_hz=-300e6, rot_angle=1.4, start_symbol=7300),
    ]),
    # subcarrier 0 sampled slow by 100 ppm, so back-to-back beats overflow
    # its elastic buffer
    "buf_overflow": dict(superframes=30, subcarriers=[
        dict(seed=3101, mods=("qpsk",), snr_db=14.0, linewidth_hz=200e3,
             freq_hz=-150e6, ppm=-100.0, timing=0.7, start_symbol=4300),
        dict(seed=3102, mods=("16qam",), snr_db=18.0, linewidth_hz=200e3,
             freq_hz=80e6, start_symbol=900),
    ]),
    # sampling phase half a symbol off at the start
    "half_symbol": dict(superframes=6, subcarriers=[
        dict(seed=3101, mods=("qpsk",), snr_db=14.0, linewidth_hz=200e3,
             timing=0.5, start_symbol=4100),
        dict(seed=3102, mods=("16qam",), snr_db=18.0, linewidth_hz=200e3,
             timing=0.5, start_symbol=900),
    ]),
    # largest carrier offset and sample clock offset together
    "offset_350_ppm": dict(superframes=6, subcarriers=[
        dict(seed=3201, mods=("qpsk",), snr_db=14.0, linewidth_hz=200e3,
             freq_hz=350e6, ppm=100.0, timing=0.3, start_symbol=6600),
        dict(seed=3202, mods=("16qam",), snr_db=18.0, linewidth_hz=200e3,
             freq_hz=350e6, ppm=100.0, timing=0.8, start_symbol=1500),
    ]),
    # a tracking leaf at +100 ppm; "dark_return_back" is the same leaf
    # after its outage, sampled at -100 ppm with another phase
    "dark_return": dict(superframes=16, subcarriers=[
        dict(seed=3301, mods=("qpsk",), snr_db=14.0, linewidth_hz=200e3,
             freq_hz=-120e6, start_symbol=5000),
        dict(seed=3302, mods=("qpsk",), snr_db=14.0, linewidth_hz=200e3,
             freq_hz=150e6, ppm=100.0, timing=0.2, start_symbol=1203),
        dict(seed=3303, mods=("16qam",), snr_db=18.0, linewidth_hz=200e3,
             freq_hz=60e6, start_symbol=7777),
        dict(seed=3304, mods=("qpsk",), snr_db=14.0, linewidth_hz=200e3,
             freq_hz=-40e6, start_symbol=333),
    ]),
    "dark_return_back": dict(superframes=16, subcarriers=[
        dict(seed=3311, mods=("qpsk",), snr_db=14.0, linewidth_hz=200e3,
             freq_hz=150e6, ppm=-100.0, timing=0.7, start_symbol=4321),
    ]),
    # four at once on the default build, subcarrier 2 at a DGD of T/2
    "four_dgd": dict(superframes=10, subcarriers=[
        dict(seed=3401, mods=("qpsk",), snr_db=14.0, linewidth_hz=200e3,
             freq_hz=100e6, start_symbol=5000),
        dict(seed=3402, mods=("qpsk",), snr_db=14.0, linewidth_hz=200e3,
             freq_hz=-200e6, start_symbol=1203),
        dict(seed=3403, mods=("qpsk",), snr_db=14.0, linewidth_hz=200e3,
             dgd_symbols=0.5, psp_theta=Q4, ppm=100.0, timing=0.5,
             start_symbol=7777),
        dict(seed=3404, mods=("qpsk",), snr_db=14.0, linewidth_hz=200e3,
             freq_hz=300e6, start_symbol=333),
    ]),
    # lone acquisition at a DGD of T/2 and 0.35 T, principal states drawn at
    # random, no clock offset
    "acq_dgd_half": dict(superframes=10, subcarriers=[
        dict(seed=3501, mods=("qpsk",), snr_db=14.0, linewidth_hz=200e3,
             freq_hz=-184e6, dgd_symbols=0.5, psp_theta=1.23, psp_phi=4.22,
             timing=0.18, start_symbol=6965),
        dict(seed=3502, mods=("qpsk",), snr_db=14.0, linewidth_hz=200e3,
             freq_hz=-183e6, dgd_symbols=0.5, psp_theta=0.24, psp_phi=1.96,
             timing=0.54, start_symbol=2839),
        dict(seed=3503, mods=("qpsk",), snr_db=14.0, linewidth_hz=200e3,
             freq_hz=182e6, dgd_symbols=0.5, psp_theta=1.44, psp_phi=2.79,
             timing=0.58, start_symbol=5369),
        dict(seed=3504, mods=("qpsk",), snr_db=14.0, linewidth_hz=200e3,
             freq_hz=291e6, dgd_symbols=0.5, psp_theta=1.03, psp_phi=5.95,
             timing=0.72, start_symbol=4193),
    ]),
    "acq_dgd_035": dict(superframes=10, subcarriers=[
        dict(seed=3511, mods=("qpsk",), snr_db=14.0, linewidth_hz=200e3,
             freq_hz=149e6, dgd_symbols=0.35, psp_theta=0.19, psp_phi=5.71,
             timing=0.35, start_symbol=3497),
        dict(seed=3512, mods=("qpsk",), snr_db=14.0, linewidth_hz=200e3,
             freq_hz=-112e6, dgd_symbols=0.35, psp_theta=1.44, psp_phi=5.13,
             timing=0.96, start_symbol=1813),
        dict(seed=3513, mods=("qpsk",), snr_db=14.0, linewidth_hz=200e3,
             freq_hz=-81e6, dgd_symbols=0.35, psp_theta=1.07, psp_phi=0.23,
             timing=0.14, start_symbol=2408),
        dict(seed=3514, mods=("qpsk",), snr_db=14.0, linewidth_hz=200e3,
             freq_hz=-73e6, dgd_symbols=0.35, psp_theta=0.44, psp_phi=4.51,
             timing=0.18, start_symbol=2901),
    ]),
    # lone acquisition through the singular Jones matrix, QPSK at 14 and 16 dB
    # and 16QAM at 18 and 20 dB
    "acq_singular": dict(superframes=10, subcarriers=[
        dict(seed=3521, mods=("qpsk",), snr_db=14.0, linewidth_hz=200e3,
             freq_hz=292e6, jones=SINGULAR_JONES, timing=0.42, start_symbol=580),
        dict(seed=3522, mods=("qpsk",), snr_db=16.0, linewidth_hz=200e3,
             freq_hz=-96e6, dgd_symbols=0.19, psp_theta=0.79, psp_phi=5.17,
             jones=SINGULAR_JONES, timing=0.49, start_symbol=1503),
        dict(seed=3523, mods=("16qam",), snr_db=18.0, linewidth_hz=200e3,
             freq_hz=138e6, jones=SINGULAR_JONES, timing=0.83, start_symbol=7501),
        dict(seed=3524, mods=("16qam",), snr_db=20.0, linewidth_hz=200e3,
             freq_hz=345e6, jones=SINGULAR_JONES, ppm=-100.0, timing=0.14,
             start_symbol=1923),
    ]),
    # four at once: 16QAM at 18 to 20 dB with one subcarrier at a small DGD,
    # and QPSK at 14 dB with subcarriers at DGDs of 0.31 and 0.40 T
    "acq_four_16qam": dict(superframes=10, subcarriers=[
        dict(seed=3531, mods=("16qam",), snr_db=18.0, linewidth_hz=200e3,
             freq_hz=-230e6, dgd_symbols=0.04, psp_theta=0.9, psp_phi=1.2,
             rot_rate=30e3, rot_angle=0.6, ppm=60.0, timing=0.3, start_symbol=4021),
        dict(seed=3532, mods=("16qam",), snr_db=19.0, linewidth_hz=200e3,
             freq_hz=310e6, dgd_symbols=0.2, psp_theta=0.4, rot_rate=-50e3,
             rot_angle=1.1, ppm=-90.0, timing=0.7, start_symbol=611),
        dict(seed=3533, mods=("16qam",), snr_db=20.0, linewidth_hz=200e3,
             freq_hz=75e6, rot_angle=2.5, ppm=100.0, timing=0.05, start_symbol=7102),
        dict(seed=3534, mods=("16qam",), snr_db=18.5, linewidth_hz=200e3,
             freq_hz=-340e6, dgd_symbols=0.1, psp_theta=1.3, psp_phi=3.0,
             rot_rate=50e3, rot_angle=0.2, ppm=-40.0, timing=0.9, start_symbol=2718),
    ]),
    "acq_four_qpsk_dgd": dict(superframes=10, subcarriers=[
        dict(seed=3541, mods=("qpsk",), snr_db=14.0, linewidth_hz=200e3,
             freq_hz=210e6, rot_angle=0.4, ppm=-70.0, timing=0.6, start_symbol=3333),
        dict(seed=3542, mods=("qpsk",), snr_db=14.0, linewidth_hz=200e3,
             freq_hz=-290e6, dgd_symbols=0.31, psp_theta=0.7, psp_phi=2.2,
             rot_rate=20e3, rot_angle=1.0, ppm=40.0, timing=0.25, start_symbol=6060),
        dict(seed=3543, mods=("qpsk",), snr_db=14.0, linewidth_hz=200e3,
             freq_hz=-20e6, dgd_symbols=0.4, psp_theta=0.5, psp_phi=4.0,
             rot_rate=-40e3, rot_angle=2.0, ppm=100.0, timing=0.85, start_symbol=150),
        dict(seed=3544, mods=("qpsk",), snr_db=14.0, linewidth_hz=200e3,
             freq_hz=330e6, rot_angle=1.7, ppm=-100.0, timing=0.4, start_symbol=5500),
    ]),
    # 16QAM at 18 dB and a DGD of T/2 with the principal states on the X and
    # Y axes, where the header search shifts a row. Entries 0 and 2 are at
    # +91 MHz, 1 and 3 at -267.1 MHz with the leaf clock 100 ppm fast and
    # rotation at 1 krad/s after the DGD for the input rotator.
    "dgd_half_axes": dict(superframes=12, subcarriers=[
        dict(AXES_16QAM, seed=117, timing=0.15, start_symbol=2663),
        dict(AXES_16QAM_PPM, seed=211, timing=0.69, start_symbol=7979),
        dict(AXES_16QAM, seed=100, timing=0.15, start_symbol=7453),
        dict(AXES_16QAM_PPM, seed=203, timing=0.92, start_symbol=7208),
    ]),
    # lone acquisition at a DGD of T/2, four channels with given principal
    # states, no clock offset
    "acq_dgd_half_psp": dict(superframes=28, subcarriers=[
        dict(seed=3550, mods=("qpsk",), snr_db=14.0, linewidth_hz=200e3,
             freq_hz=-146.2e6, dgd_symbols=0.5, psp_theta=3.07, psp_phi=0.63,
             timing=0.55, start_symbol=2158),
        dict(seed=3560, mods=("qpsk",), snr_db=14.0, linewidth_hz=200e3,
             freq_hz=-198.9e6, dgd_symbols=0.5, psp_theta=2.93, psp_phi=6.27,
             timing=0.57, start_symbol=4491),
        dict(seed=3570, mods=("qpsk",), snr_db=14.0, linewidth_hz=200e3,
             freq_hz=139.9e6, dgd_symbols=0.5, psp_theta=0.26, psp_phi=2.18,
             timing=0.1, start_symbol=8114),
        dict(seed=3580, mods=("qpsk",), snr_db=14.0, linewidth_hz=200e3,
             freq_hz=-133.1e6, dgd_symbols=0.5, psp_theta=2.87, psp_phi=4.74,
             timing=0.05, start_symbol=3844),
    ]),
    # further channels of dgd_half_axes for lone acquisition, and one at
    # -158.5 MHz with the leaf clock 100 ppm fast and no rotation
    "acq_dgd_axes": dict(superframes=28, subcarriers=[
        dict(AXES_16QAM, seed=112, timing=0.96, start_symbol=3454),
        dict(AXES_16QAM_PPM, seed=202, timing=0.14, start_symbol=4369),
        dict(AXES_16QAM, seed=6004, freq_hz=-158.5e6, ppm=-100.0, timing=0.76,
             start_symbol=7319),
        dict(AXES_16QAM_PPM, seed=218, timing=0.79, start_symbol=2386),
    ]),
    # 16QAM at 21.2 dB, +87.3 MHz, leaf clock 45.3 ppm slow, DGD of 0.33 T
    # and rotation at 49 krad/s after it, four realizations
    "acq_rot49k_16qam": dict(superframes=28, subcarriers=[
        dict(seed=seed, mods=("16qam",), snr_db=21.2, linewidth_hz=200e3,
             freq_hz=87.3e6, ppm=45.3, dgd_symbols=0.33, psp_theta=0.27,
             psp_phi=4.11, rot_rate=49e3, rot_place="after", timing=timing,
             start_symbol=start)
        for seed, timing, start in ((3902, 0.94, 2883), (3903, 0.04, 381),
                                    (3900, 0.75, 7237), (3901, 0.6, 2910))
    ]),
    # QPSK at DGDs of 0.43 T (14.8 dB) and 0.46 T (15.6 dB), the leaf clock
    # 100 ppm fast, for a return after an outage (dgd_return_back below)
    "dgd_return": dict(superframes=16, subcarriers=[
        dict(seed=3650, mods=("qpsk",), snr_db=14.8, linewidth_hz=200e3,
             freq_hz=-176.7e6, ppm=-100.0, dgd_symbols=0.43, psp_theta=2.29,
             psp_phi=2.72, timing=0.56, start_symbol=1273),
        dict(seed=3651, mods=("qpsk",), snr_db=15.6, linewidth_hz=200e3,
             freq_hz=53.3e6, ppm=-100.0, dgd_symbols=0.46, psp_theta=2.6,
             psp_phi=6.16, timing=0.35, start_symbol=6482),
        dict(seed=3652, mods=("qpsk",), snr_db=14.8, linewidth_hz=200e3,
             freq_hz=272.5e6, ppm=-100.0, dgd_symbols=0.43, psp_theta=1.23,
             psp_phi=0.78, timing=0.5, start_symbol=3334),
        dict(seed=3653, mods=("qpsk",), snr_db=15.6, linewidth_hz=200e3,
             freq_hz=16.9e6, ppm=-100.0, dgd_symbols=0.46, psp_theta=0.58,
             psp_phi=4.43, timing=0.32, start_symbol=2760),
    ]),
    "mod_change": dict(superframes=8, subcarriers=[
        dict(seed=1901, mods=("qpsk", "qpsk", "qpsk", "qpsk", "qpsk",
                              "16qam"), snr_db=18.0, linewidth_hz=200e3,
             start_symbol=0),
    ]),
    # clean QPSK for the loss-of-lock, miss-limit and watchdog tests
    "lock_clean": dict(superframes=12, subcarriers=[
        dict(seed=3501, mods=("qpsk",), snr_db=19.0, linewidth_hz=200e3,
             freq_hz=60e6, start_symbol=2700),
        dict(seed=3502, mods=("qpsk",), snr_db=19.0, linewidth_hz=200e3,
             freq_hz=-90e6, timing=0.3, start_symbol=6200),
    ]),
    # 3 MHz inside +Rs/8 with DGD, rotation and a clock offset. On the build
    # 2, 4, 7 the header passes 55 beats before each context enters SYNC, in
    # the beats derotated with the word before the estimate.
    "edge_rs8_dgd": dict(superframes=9, subcarriers=[
        dict(seed=3601, mods=("qpsk",), snr_db=16.0, linewidth_hz=200e3,
             freq_hz=387.6e6, ppm=42.8, dgd_symbols=0.19, psp_theta=0.4,
             rot_rate=35e3, rot_place="after", start_symbol=2850),
        dict(seed=3602, mods=("qpsk",), snr_db=16.0, linewidth_hz=200e3,
             freq_hz=387.6e6, ppm=42.8, dgd_symbols=0.19, psp_theta=1.1,
             rot_rate=35e3, rot_place="after", start_symbol=5426),
    ]),
    # sample clock 100 ppm slow, 150 ppm slow after 3 x 8192 symbols, so
    # that back-to-back beats overflow the elastic buffer, and 50 ppm slow
    # after 14 x 8192
    "sync_flush": dict(superframes=20, subcarriers=[
        dict(seed=3801, mods=("qpsk",), snr_db=19.0, linewidth_hz=200e3,
             freq_hz=-70e6, ppm=-100.0, timing=0.4, start_symbol=3900,
             ppm_steps=((3 * SF, -150.0), (14 * SF, -50.0))),
    ]),
    # 3 MHz inside +Rs/8 for the edge_race test, which places a header at the
    # end of the first miss period of SYNC
    "edge_race": dict(superframes=12, subcarriers=[
        dict(seed=3901, mods=("qpsk",), snr_db=16.0, linewidth_hz=200e3,
             freq_hz=387.6e6, start_symbol=1000),
    ]),
    # +300 MHz, so that the superframe ending first after frame lock holds
    # beats derotated before the estimate was applied
    "lock_offset": dict(superframes=12, subcarriers=[
        dict(seed=4001, mods=("qpsk",), snr_db=19.0, linewidth_hz=200e3,
             freq_hz=300e6, start_symbol=2700),
        dict(seed=4002, mods=("qpsk",), snr_db=19.0, linewidth_hz=200e3,
             freq_hz=300e6, timing=0.3, start_symbol=2008),
    ]),
    # sample clock 150 ppm slow throughout, so that back-to-back beats
    # overflow the elastic buffer in every attempt
    "sync_flush_repeat": dict(superframes=26, subcarriers=[
        dict(seed=3811, mods=("qpsk",), snr_db=19.0, linewidth_hz=200e3,
             freq_hz=-70e6, ppm=-150.0, timing=0.4, start_symbol=3900),
    ]),
    # 16QAM at 14 dB, roll-off 0.29, zero linewidth and a fixed real rotation,
    # where the chained model leaves one polarization of subcarriers 0 to 2
    # about 30 % wrong in TRACK and tracks subcarrier 3
    "rolloff_16qam": dict(superframes=8, subcarriers=[
        dict(seed=29208532, mods=("16qam",), snr_db=14.0, rolloff=0.29,
             freq_hz=-284010431.60899496, jones=osd_chan.rotation(0.8036495213817517),
             timing=0.21062139492425813, start_symbol=2281),
        dict(seed=189614832, mods=("16qam",), snr_db=14.0, rolloff=0.29,
             freq_hz=283958335.8053669, jones=osd_chan.rotation(1.8636273428608416),
             timing=0.1846491346005984, start_symbol=6392),
        dict(seed=48116939, mods=("16qam",), snr_db=14.0, rolloff=0.29,
             freq_hz=-28935723.23365861, jones=osd_chan.rotation(0.5724548587030417),
             timing=0.013168931650757054, start_symbol=5052),
        dict(seed=402046136, mods=("16qam",), snr_db=14.0, rolloff=0.29,
             freq_hz=-30363902.491391778, jones=osd_chan.rotation(0.17350059602312556),
             timing=0.6497696544369098, start_symbol=7777),
    ]),
    # subcarrier 0 faded by 20 dB, below the noise, for two superframes from
    # symbol 7680 of superframe 7, which is shorter than the loss-of-lock
    # rules. The fade ends 512 symbols before superframe 10 begins, so the
    # first superframe judged after it holds most of the recovery.
    "fade_16qam": dict(superframes=18, subcarriers=[
        dict(seed=4101, mods=("16qam",), snr_db=18.0, linewidth_hz=200e3,
             freq_hz=120e6, rot_angle=0.7, timing=0.4, start_symbol=3500,
             fades=((7 * SF + 7680 - 3500, 2 * SF, 20.0),)),
        dict(seed=4102, mods=("16qam",), snr_db=18.0, linewidth_hz=200e3,
             freq_hz=-200e6, rot_angle=1.4, start_symbol=7300),
    ]),
}

# The leaf of dgd_return after its outage, 100 ppm slow, with its own seed and
# sampling phase
CASES["dgd_return_back"] = dict(superframes=16, subcarriers=[
    dict(entry, seed=entry["seed"] + 10, ppm=100.0, timing=timing, start_symbol=start)
    for entry, timing, start in zip(CASES["dgd_return"]["subcarriers"], (0.81, 0.7, 0.1, 0.9),
                                    (5120, 777, 7001, 4242))
])

# The third and fourth entries of the DGD matrix cases with their own seeds,
# for builds of two subcarriers, so the RTL runs the whole matrix
for _angle in ("psp0", "psp22", "psp45"):
    _whole = CASES[f"dgd_half_{_angle}"]
    CASES[f"dgd_half_{_angle}_b"] = dict(superframes=_whole["superframes"],
                                         subcarriers=_whole["subcarriers"][2:])


def case_cfg(name, sc, superframes=None):
    case = CASES[name]
    fields = dict(case["subcarriers"][sc % len(case["subcarriers"])])
    fields.pop("ppm_steps", None)
    if sc >= len(case["subcarriers"]):
        fields["seed"] += 100 * sc
    frames = superframes or case["superframes"]
    fields["n_symbols"] = frames * SF
    return osd_chan.ChanCfg(**fields)


def ppm_steps(name, sc):
    """(symbol, ppm) changes of the sample clock of one subcarrier."""
    case = CASES[name]
    return tuple(case["subcarriers"][sc % len(case["subcarriers"])].get("ppm_steps", ()))


# ------------------------------------------------------------------------------
# Sample clock with steps
# ------------------------------------------------------------------------------
def stepped_positions(n_samples, ppm, steps, timing):
    """Channel sample positions of a receiver clock whose offset steps.

    The offset is ppm up to the first step and the step's value from its
    symbol on, and the positions run on without a jump at a step.
    """
    edges = [(0.0, ppm)] + [(2.0 * symbol, value) for symbol, value in sorted(steps)]
    end = n_samples - 2 * osd_chan.SPS * 16
    pos = timing * osd_chan.SPS
    parts = []
    for i, (_, value) in enumerate(edges):
        stop = min(edges[i + 1][0] if i + 1 < len(edges) else end, end)
        step = 1.0 / (1.0 + value * 1e-6)
        count = max(0, math.ceil((stop - pos) / step))
        parts.append(pos + step * np.arange(count))
        pos += step * count
    return np.concatenate(parts)


def make_stimulus(cfg, p, steps=()):
    """osd_chan.make_stimulus, with the sample clock stepped when steps are given."""
    if not steps:
        return osd_chan.make_stimulus(cfg, p)
    chan = osd_chan.make_channel(dataclasses.replace(cfg, ppm=0.0, timing=0.0))
    x = chan["samples"]
    position = stepped_positions(x.shape[1], cfg.ppm, steps, cfg.timing)
    chan["samples"] = osd_chan.resample(x, position)
    chan["clear"] = osd_chan.resample_mask(chan["clear"], position)
    re, im, gain = osd_chan.quantize(chan["samples"], cfg.rms, chan["clear"])
    n_beats = re.shape[1] // (2 * p)
    n = n_beats * 2 * p
    words = osd_chan.pack_words(re[:, :n], im[:, :n])
    beats = np.concatenate([words[0].reshape(n_beats, 2 * p),
                            words[1].reshape(n_beats, 2 * p)], axis=1)
    rng_fill = chan["rng_fill"]
    valid = osd_chan.valid_pattern(n_beats, rng_fill)
    for symbol, cycles in sorted(cfg.long_gaps, reverse=True):
        at = np.nonzero(np.cumsum(valid) == symbol // p)[0][0] + 1
        valid = np.concatenate([valid[:at], np.zeros(cycles, dtype=np.int8), valid[at:]])
    lines = rng_fill.integers(0, 1 << 18, (valid.size, 4 * p))
    lines[valid == 1] = beats
    return dict(valid=valid, words=lines, chan=chan, gain=gain, p=p,
                samples=(re[:, :n] + 1j * im[:, :n]))


def write_case(name, nsc, p, out, superframes=None):
    out.mkdir(parents=True, exist_ok=True)
    for sc in range(nsc):
        cfg = case_cfg(name, sc, superframes)
        steps = ppm_steps(name, sc)
        stim = make_stimulus(cfg, p, steps)
        stem = str(out / f"{name}.sc{sc}")
        osd_chan.write_stim(stem + ".stim", stim)
        osd_chan.write_symbols(stem + ".sym", stim["chan"]["frame"])
        meta = dict(case=name, subcarrier=sc, p=p, nsc=nsc,
                    cycles=stim["valid"].size, beats=int(stim["valid"].sum()),
                    symbols=cfg.n_symbols, gain=f"{stim['gain']:.6f}",
                    rolloff=cfg.rolloff)
        for key, value in vars(cfg).items():
            if key == "rolloff":
                continue
            if key == "mods":
                value = ",".join(value)
            elif key == "fades":
                if not value:
                    continue
                value = ";".join(f"{symbol}:{length}:{loss:g}" for symbol, length, loss in value)
            elif key == "jones" and value is not None:
                value = ";".join(f"{complex(v):.6f}" for row in value for v in row)
            meta[key] = value
        if steps:
            meta["ppm_steps"] = ";".join(f"{symbol}:{value:g}" for symbol, value in steps)
        osd_chan.write_meta(stem + ".meta", meta)
        print(f"{stem}.stim  cycles {meta['cycles']}  beats {meta['beats']}")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("cases", nargs="*", help="case names (default: all)")
    parser.add_argument("--nsc", type=int, default=4)
    parser.add_argument("--p", type=int, default=8, choices=(2, 4, 8))
    parser.add_argument("--out", type=pathlib.Path, default=ROOT / "dv" / "tests" / "cases")
    parser.add_argument("--superframes", type=int, default=None)
    parser.add_argument("--list", action="store_true")
    args = parser.parse_args()
    if args.list:
        print("\n".join(CASES))
        return 0
    for name in args.cases or CASES:
        if name not in CASES:
            parser.error(f"unknown case {name}")
        write_case(name, args.nsc, args.p, args.out, args.superframes)
    return 0


if __name__ == "__main__":
    sys.exit(main())
