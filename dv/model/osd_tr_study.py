#!/usr/bin/env python3
# ==============================================================================
# osd_tr_study.py : timing pull-in study of the float receiver
# ==============================================================================
"""Pull-in of the clock-tone timing loop on the floating-point receiver.

Each case runs alone on one subcarrier (P = 8) until eight superframes after
TRACK, as in test_osd_dgd_matrix.py. Besides the DGD of T/2 matrix, the
study adds DGD 0 and T/4 at +-350 MHz and +-100 ppm with principal states at
0, 22.5 and 45 degrees, QPSK at 14 dB and 16QAM at 18 dB. Not part of make
test-py; about a minute of one core per case.

    python3 dv/model/osd_tr_study.py [--jobs 3] [--only dgd_half_psp0:0,...]
"""

import argparse
import math
import multiprocessing
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "tests"))
import gen_cases  # noqa: E402
import test_osd_cases  # noqa: E402

Q4 = math.pi / 4


# ------------------------------------------------------------------------------
# Study cases
# ------------------------------------------------------------------------------
def study_cases():
    cases = {}
    for dgd, tag in ((0.0, "0"), (0.25, "q")):
        subs = []
        for i, psp in enumerate((0.0, Q4 / 2, Q4)):
            sign = -1 if i == 1 else 1
            subs.append(dict(seed=4000 + 10 * i + int(dgd * 4), mods=("qpsk",), snr_db=14.0,
                             linewidth_hz=200e3, freq_hz=sign * 350e6, dgd_symbols=dgd,
                             psp_theta=psp, ppm=sign * 100.0, timing=0.3 + 0.2 * i,
                             start_symbol=1000 + 1500 * i))
            subs.append(dict(seed=4005 + 10 * i + int(dgd * 4), mods=("16qam",), snr_db=18.0,
                             linewidth_hz=200e3, freq_hz=-sign * 350e6, dgd_symbols=dgd,
                             psp_theta=psp, ppm=-sign * 100.0, timing=0.7 - 0.2 * i,
                             start_symbol=2500 + 1700 * i))
        cases["study_dgd" + tag] = dict(superframes=14, subcarriers=subs)
    return cases


def all_runs():
    runs = [(case, sc) for case in ("dgd_half_psp0", "dgd_half_psp22", "dgd_half_psp45")
            for sc in range(4)]
    runs += [(case, sc) for case in ("study_dgd0", "study_dgdq") for sc in range(6)]
    return runs


def run_one(run):
    gen_cases.CASES.update(study_cases())
    case, sc = run
    r = test_osd_cases.run_dgd_case(case, sc)
    cfg = r["cfg"]
    return (f"{case:15s} sc{sc} {cfg.mods[0]:5s} {cfg.snr_db:4.1f} dB "
            f"DGD {cfg.dgd_symbols:4.2f} psp {math.degrees(cfg.psp_theta):4.1f} "
            f"{cfg.freq_hz / 1e6:+5.0f} MHz {cfg.ppm:+4.0f} ppm: TRACK after {r['track']} "
            f"symbols, held {len(r['held'])} superframes, slips {r['slips']}, "
            f"output SNR {r['score'].get('snr_fit_db', float('nan')):.2f} dB")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--only", default=None, help="case:sc,case:sc")
    args = parser.parse_args()
    runs = all_runs()
    if args.only:
        runs = [(c, int(s)) for c, s in (item.split(":") for item in args.only.split(","))]
    with multiprocessing.Pool(args.jobs) as pool:
        for line in pool.imap(run_one, runs):
            print(line, flush=True)


if __name__ == "__main__":
    main()
