#!/usr/bin/env python3
# ==============================================================================
# osd_trk_study.py : tracking penalty of the float receiver
# ==============================================================================
"""Output SNR of the floating-point receiver with and without a rotation of
50 krad/s, on a plain channel and behind a DGD of T/2, for one or three
tracker taps. Not part of make test-py; it takes about a minute of one core
per run.

    python3 dv/model/osd_trk_study.py [--taps 1,3] [--sfs 6] [--hold]

With --hold the timing loop and the centroid terms are off. The channels
have no timing offset, so this isolates the tracker from the timing drift
at a DGD of T/2.
"""

import argparse
import time

import osd_chan
import osd_float_rx as rx_model

P = 8
NTAPS = 11
SF = osd_chan.SF_SYMBOLS

# ------------------------------------------------------------------------------
# Channels, each static and rotating with the same seed
# ------------------------------------------------------------------------------
PLAIN = dict(seed=2301, mods=("16qam",), snr_db=18.0, linewidth_hz=200e3,
             start_symbol=1500, rot_angle=0.3)
DGD = dict(seed=1701, mods=("16qam",), snr_db=18.0, linewidth_hz=200e3,
           freq_hz=100e6, dgd_symbols=0.5, psp_theta=0.3, start_symbol=1700)
RUNS = (
    ("plain", PLAIN, {}),
    ("plain 50k", PLAIN, dict(rot_rate=50e3)),
    ("DGD", DGD, {}),
    ("DGD 50k after", DGD, dict(rot_rate=50e3, rot_place="after")),
    ("DGD 50k before", DGD, dict(rot_rate=50e3, rot_place="before")),
)


def one(fields, taps, sfs, hold):
    cfg = osd_chan.ChanCfg(n_symbols=sfs * SF, **fields)
    stim = osd_chan.make_stimulus(cfg, P)
    gains = {}
    if hold:
        gains = dict(tr_kp=0.0, tr_ki=0.0, tr_kp_acq=0.0, tr_ki_acq=0.0, cent_kp=0.0,
                     cent_ki=0.0)
    rx = rx_model.run_stimuli([stim], rx_model.RxCfg(p=P, ntaps=NTAPS, nsc=1, mods=cfg.mods,
                                                     trk_taps=taps, **gains))
    track = rx.ctxs[0]["track_symbols"]
    if track is None:
        return None, rx.log[0]
    score = rx_model.evaluate(rx, 0, stim["chan"]["frame"], first_symbol=track + 2 * SF)
    return score.get("snr_fit_db"), rx.log[0]


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--taps", default="1,3")
    parser.add_argument("--sfs", type=int, default=6)
    parser.add_argument("--hold", action="store_true",
                        help="timing loop held, for channels without a timing offset")
    args = parser.parse_args()
    for taps in (int(t) for t in args.taps.split(",")):
        snr = {}
        for name, base, extra in RUNS:
            start = time.time()
            snr[name], log = one(dict(base, **extra), taps, args.sfs, args.hold)
            text = "no TRACK" if snr[name] is None else f"{snr[name]:.2f} dB"
            print(f"taps {taps}  {name:15s} {text:10s} {time.time() - start:5.0f} s  {log}",
                  flush=True)
        for rot, ref in (("plain 50k", "plain"), ("DGD 50k after", "DGD"),
                         ("DGD 50k before", "DGD")):
            if snr[rot] is None or snr[ref] is None:
                print(f"taps {taps}  penalty {rot}: not measured")
            else:
                print(f"taps {taps}  penalty {rot}: {snr[ref] - snr[rot]:.2f} dB")


if __name__ == "__main__":
    main()
