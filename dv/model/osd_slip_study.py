#!/usr/bin/env python3
# ==============================================================================
# osd_slip_study.py : 16QAM slips, slip repair and phase-search window
# ==============================================================================
"""Slip counts and BER penalty of the float receiver on the 16QAM BER cases,
and the 16QAM penalty against the phase-search window. Run by make
study-slips and make study-window.

    python3 dv/model/osd_slip_study.py slips [--jobs 2]
    python3 dv/model/osd_slip_study.py window [--jobs 2]

The slip study runs the receiver on the stimulus of the top-level cases
(the same seeds, build and length as run_top.py gives them), once with the
pilot count alone and once with the look-ahead repair. The penalty counts
hard decisions against the demapper's gain-scaled levels over the whole
superframes after TRACK, as the LLR check of the top-level tests does. A
turned period is a period of 32 symbols of one polarization whose output
sits a quarter turn or more off the sent symbols, and runs count the turned
periods that follow an untouched one.

The window study runs the default build at zero and 200 kHz linewidth and at
14 and 20 dB. At 20 dB the BER of 1e-5 and below gives too few errors to
place an SNR, so the output SNR against the channel SNR is given as well.
"""

import argparse
import copy
import multiprocessing
import pathlib
import sys

import numpy as np

import osd_chan
import osd_float_rx as rx_model
import osd_theory

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "tests"))
import gen_cases  # noqa: E402

SF = osd_chan.SF_SYMBOLS

# ------------------------------------------------------------------------------
# Cases of the top-level BER tests: (case, seed offset, NSC, P, taps, superframes)
# ------------------------------------------------------------------------------
BER_CASES = {
    "ber_16qam": ("ber_16qam", 0, 2, 4, 7, 10),
    "ber_16qam_r1": ("ber_16qam", 10000, 2, 4, 7, 10),
    "ber_16qam_full": ("ber_16qam", 0, 4, 8, 11, 16),
}
RULES = {"count": dict(slip_repair=False), "repair": dict(slip_repair=True)}

WINDOWS = (32, 48, 64)
LINEWIDTHS = (0.0, 200e3)
SNRS = (14.0, 20.0)
WINDOW_SEEDS = (4101,)
WINDOW_SUPERFRAMES = 6


# ------------------------------------------------------------------------------
# Scores
# ------------------------------------------------------------------------------
def turned_blocks(s):
    """Periods of 32 symbols and runs of them whose output sits a quarter turn off.

    The turn of a period is that of the sum of z * conj(a) over its payload
    symbols, per polarization.
    """
    period = s["index"] // 32
    starts = np.r_[0, np.nonzero(np.diff(period))[0] + 1]
    off = runs = 0
    for pol in range(2):
        corr = np.add.reduceat(s["z"][pol] * np.conj(s["points"][pol]), starts)
        turn = np.round(np.angle(corr) / (np.pi / 2)).astype(int) % 4
        bad = turn != 0
        off += int(bad.sum())
        runs += int(np.sum(bad[1:] & ~bad[:-1]) + bad[0])
    return off, runs


def whole_superframes(rx, frame, first_symbol):
    """Bit errors, bits and kept superframes of the payload after first_symbol,
    with the turned periods and runs of turned periods."""
    s = rx_model.evaluate(rx, 0, frame, first_symbol=first_symbol, arrays=True)
    if not s.get("symbols"):
        return 0, 0, [], (0, 0)
    d = rx_model.decide(s["z"] / s["gains"], True)
    wrong = rx_model.code_bits(rx_model.symbol_code(d, True), True) != s["tx_bits"]
    wrong = wrong.reshape(2, s["index"].size, -1)
    sf = frame["sf"][s["index"]]
    payload = int(np.sum(osd_chan.symbol_kind(np.arange(SF)) == 2))
    errors = bits = 0
    kept = []
    for k in np.unique(sf):
        sel = sf == k
        if sel.sum() != payload:
            continue
        errors += int(wrong[:, sel].sum())
        bits += int(wrong[:, sel].size)
        kept.append(int(k))
    return errors, bits, kept, turned_blocks(s)


def penalty(snr_db, errors, bits):
    if bits == 0:
        return float("nan")
    return snr_db - osd_theory.implied_snr_db("16qam", max(errors / bits, 1e-9))


def slips_after(rx, first_symbol, delta):
    events = [e for e in rx.lanes[0].slip_events if e[0] + delta >= first_symbol]
    return len(events), sum(1 for e in events if e[3])


# ------------------------------------------------------------------------------
# Slip study on the top-level cases
# ------------------------------------------------------------------------------
def slip_job(job):
    name, sc, rule = job
    case, offset, nsc, p, ntaps, superframes = BER_CASES[name]
    cfg = copy.deepcopy(gen_cases.case_cfg(case, sc, superframes))
    cfg.seed += offset
    stim = osd_chan.make_stimulus(cfg, p)
    rx_cfg = rx_model.RxCfg(p=p, ntaps=ntaps, nsc=1, mods=("16qam",), **RULES[rule])
    rx = rx_model.run_stimuli([stim], rx_cfg)
    track = rx.ctxs[0]["track_symbols"]
    if track is None:
        return job, None
    frame = stim["chan"]["frame"]
    errors, bits, kept, turned = whole_superframes(rx, frame, track)
    score = rx_model.evaluate(rx, 0, frame, first_symbol=track)
    slips, repaired = slips_after(rx, track, score["delta"])
    return job, dict(snr=cfg.snr_db, seed=cfg.seed, sfs=len(kept), errors=errors, bits=bits,
                     penalty=penalty(cfg.snr_db, errors, bits), slips=slips,
                     repaired=repaired, span=(frame["sf"].size - track) / SF, turned=turned)


def slip_study(jobs):
    work = [(name, sc, rule) for name, spec in BER_CASES.items()
            for sc in range(spec[2]) for rule in RULES]
    with multiprocessing.Pool(jobs) as pool:
        results = dict(pool.map(slip_job, work))
    print(f"{'case':16s} {'ctx':>3s} {'seed':>6s} {'rule':7s} {'sfs':>4s} {'BER':>10s} "
          f"{'penalty dB':>10s} {'slips':>6s} {'repaired':>8s} {'per sf':>7s} {'turned':>6s} "
          f"{'runs':>5s}")
    failed = 0
    for job in work:
        res = results[job]
        name, sc, rule = job
        if res is None:
            print(f"{name:16s} {sc:3d} {'':6s} {rule:7s} no TRACK")
            failed = 1
            continue
        print(f"{name:16s} {sc:3d} {res['seed']:6d} {rule:7s} {res['sfs']:4d} "
              f"{res['errors'] / max(res['bits'], 1):10.4e} {res['penalty']:10.2f} "
              f"{res['slips']:6d} {res['repaired']:8d} {res['slips'] / res['span']:7.2f} "
              f"{res['turned'][0]:6d} {res['turned'][1]:5d}")
    return failed


# ------------------------------------------------------------------------------
# Phase-search window study
# ------------------------------------------------------------------------------
def window_job(job):
    window, linewidth, snr_db, seed = job
    cfg = osd_chan.ChanCfg(seed=seed, mods=("16qam",), n_symbols=WINDOW_SUPERFRAMES * SF,
                           start_symbol=3000, snr_db=snr_db, freq_hz=100e6,
                           linewidth_hz=linewidth, rot_angle=0.4)
    stim = osd_chan.make_stimulus(cfg, 8)
    rx_cfg = rx_model.RxCfg(p=8, ntaps=11, nsc=1, mods=("16qam",), cpr_window=window)
    rx = rx_model.run_stimuli([stim], rx_cfg)
    track = rx.ctxs[0]["track_symbols"]
    if track is None:
        return job, None
    errors, bits, _, _ = whole_superframes(rx, stim["chan"]["frame"], track)
    score = rx_model.evaluate(rx, 0, stim["chan"]["frame"], first_symbol=track)
    return job, dict(errors=errors, bits=bits, snr_out=score["snr_fit_db"],
                     slips=len(rx.lanes[0].slip_events))


def window_study(jobs):
    work = [(w, lw, snr, seed) for w in WINDOWS for lw in LINEWIDTHS for snr in SNRS
            for seed in WINDOW_SEEDS]
    with multiprocessing.Pool(jobs) as pool:
        results = dict(pool.map(window_job, work))
    print(f"{'window':>6s} {'linewidth':>9s} {'SNR dB':>6s} {'errors':>7s} {'bits':>8s} "
          f"{'BER':>10s} {'penalty dB':>10s} {'out SNR':>8s} {'SNR loss':>8s} {'slips':>5s}")
    failed = 0
    for w in WINDOWS:
        for lw in LINEWIDTHS:
            for snr in SNRS:
                runs = [results[(w, lw, snr, seed)] for seed in WINDOW_SEEDS]
                if any(r is None for r in runs):
                    print(f"{w:6d} {lw / 1e3:7.0f} k {snr:6.1f} no TRACK")
                    failed = 1
                    continue
                errors = sum(r["errors"] for r in runs)
                bits = sum(r["bits"] for r in runs)
                out = float(np.mean([r["snr_out"] for r in runs]))
                print(f"{w:6d} {lw / 1e3:7.0f} k {snr:6.1f} {errors:7d} {bits:8d} "
                      f"{errors / bits:10.3e} {penalty(snr, errors, bits):10.2f} "
                      f"{out:8.2f} {snr - out:8.2f} {sum(r['slips'] for r in runs):5d}")
    return failed


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("study", choices=("slips", "window"))
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    if args.study == "slips":
        return slip_study(args.jobs)
    return window_study(args.jobs)


if __name__ == "__main__":
    raise SystemExit(main())
