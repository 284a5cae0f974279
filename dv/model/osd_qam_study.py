#!/usr/bin/env python3
# ==============================================================================
# osd_qam_study.py : 16QAM BER penalty breakdown of the float receiver
# ==============================================================================
"""BER penalty at 13.9 dB, where AWGN theory gives 1e-2, with each stage of
the floating-point receiver made ideal in turn. Run by make study-16qam.

    python3 dv/model/osd_qam_study.py [--jobs 3] [--channels p8] [--before]

Stages made ideal in a new run of the receiver:

* ideal taps: from TRACK on, the centre taps of each output row are scaled
  to the gain that maps the channel's symbols to the grid, every other tap
  is zero, and the engine makes no update.
* tracker off: trk_step of zero, the tracker stays at identity.

Stages made ideal on the output of a run:

* known phase: the output is derotated by the phase of the sum of
  z * conj(a) over 257 symbols centred on each symbol, a the sent point.
* known gain: decisions on the output divided by its least-squares gain.
* unquantized LLRs: hard decisions on the output, against the 6-bit LLRs
  of the demapper, where a zero LLR counts as half an error.

The penalty is the channel SNR minus the SNR at which theory gives the BER,
counted from two superframes after TRACK.

With --dgd the study runs the DGD cases instead (make study-dgd), each at a
DGD of 0, T/4 and T/2 and in both modulations, and reports the output SNR
below the channel from half a superframe after TRACK:

    python3 dv/model/osd_qam_study.py --dgd [--jobs 3] [--mods 16qam,qpsk]

* ideal taps: from TRACK on, the least-squares taps of the equalizer input
  of the adapted run against the sent symbols over the case, at the phase
  of the adapted output, and the engine makes no update.
* ideal timing: the channel samples at its own symbol clock (no static
  delay, no sampling offset), with the timing loop held.
* tracker off, and single parity: the spike parity is not changed when the
  taps settle spread (the receiver before the spread check).
* known phase: the output derotated by the data-aided phase over
  DGD_PHASE_SPAN symbols, on the adapted run.
"""

import argparse
import dataclasses
import multiprocessing
import pathlib
import sys

import numpy as np

import osd_chan
import osd_float_rx as rx_model
import osd_theory

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "tests"))
import gen_cases  # noqa: E402

SF = osd_chan.SF_SYMBOLS
SNR_DB = 13.9
PHASE_SPAN = 257
LLR_MAX = 31
SCALE_RESET = 128

# ------------------------------------------------------------------------------
# Channels: the float BER test and the two subcarriers of the top-level case
# ------------------------------------------------------------------------------
CHANNELS = {
    "p8": (8, 11, dict(seed=2002, mods=("16qam",), n_symbols=6 * SF, start_symbol=3000,
                       snr_db=SNR_DB, freq_hz=100e6)),
    "p4a": (4, 7, dict(seed=2501, mods=("16qam",), n_symbols=8 * SF, start_symbol=2600,
                       snr_db=SNR_DB, freq_hz=100e6, rot_angle=0.4)),
    "p4b": (4, 7, dict(seed=2502, mods=("16qam",), n_symbols=8 * SF, start_symbol=6600,
                       snr_db=SNR_DB, freq_hz=-180e6, rot_angle=1.0)),
}
RUNS = ("adapted", "ideal taps", "tracker off")

# receiver defaults before the gain-referenced levels, for --before
BEFORE = (("trk_step_16qam", 2.0 ** -7), ("mu_cma_16qam", 0.05), ("ft_gain", 2.0 ** -7),
          ("slip_pilots", 2), ("dd_updates", 100),
          ("snr_thresh_db", (("qpsk", 8.0), ("16qam", 12.0))))


# ------------------------------------------------------------------------------
# Demapper emulation
# ------------------------------------------------------------------------------
def llr_16qam(z, gains, scale, floor_one):
    """6-bit LLRs (..., 4) of the demapper, i1 q1 i0 q0, for outputs z.

    Without gains the levels are those of the unit grid. With floor_one a
    non-zero metric never gives a zero LLR.
    """
    bound = np.round(256 * gains) if gains is not None else np.full(z.shape, 256.0)
    out = []
    for part in (z.real, z.imag):
        x = np.clip(np.round(part * 128), -2048, 2047)
        sign = np.where(x > bound, 2 * x - bound, np.where(x < -bound, 2 * x + bound, x))
        out.append((sign, np.abs(x) - bound))
    metric = np.stack([out[0][0], out[1][0], out[0][1], out[1][1]], axis=-1)
    v = metric * scale
    llr = np.sign(v) * np.floor(np.abs(v) / 4096 + 0.5)
    if floor_one:
        llr = np.where((llr == 0) & (v != 0), np.sign(v), llr)
    return np.clip(llr, -LLR_MAX, LLR_MAX)


def llr_errors(llr, tx_bits):
    wrong = (llr < 0) != (tx_bits == 1)
    return float(np.sum(wrong & (llr != 0))) + 0.5 * float(np.sum(llr == 0))


def hard_errors(z, gains, tx_bits):
    d = rx_model.decide(z / gains, True)
    return float(np.sum(rx_model.code_bits(rx_model.symbol_code(d, True), True) != tx_bits))


def known_phase(z, a):
    """Output derotated by the data-aided phase over PHASE_SPAN symbols."""
    kernel = np.ones(PHASE_SPAN)
    out = np.empty_like(z)
    for pol in range(z.shape[0]):
        corr = np.convolve(z[pol] * np.conj(a[pol]), kernel, mode="same")
        out[pol] = z[pol] * np.exp(-1j * np.angle(corr))
    return out


def penalty(errors, bits):
    return SNR_DB - osd_theory.implied_snr_db("16qam", max(errors / bits, 1e-9))


# ------------------------------------------------------------------------------
# One run of the receiver and its scores
# ------------------------------------------------------------------------------
def one(job):
    channel, run, overrides = job
    p, ntaps, fields = CHANNELS[channel]
    stim = osd_chan.make_stimulus(osd_chan.ChanCfg(**fields), p)
    extra = {k: dict(v) if isinstance(v, tuple) else v for k, v in overrides}
    if run == "ideal taps":
        extra["taps_ideal"] = 128.0 / stim["gain"]
    elif run == "tracker off":
        extra["trk_step"] = 0.0
        extra["trk_step_16qam"] = 0.0
    cfg = rx_model.RxCfg(p=p, ntaps=ntaps, nsc=1, mods=("16qam",), **extra)
    rx = rx_model.run_stimuli([stim], cfg)
    track = rx.ctxs[0]["track_symbols"]
    if track is None:
        return job, None
    s = rx_model.evaluate(rx, 0, stim["chan"]["frame"], first_symbol=track + 2 * SF,
                          arrays=True)
    z, a, g, tx = s["z"], s["points"], s["gains"], s["tx_bits"]
    unit = np.ones_like(g)
    bits = tx.size
    zk = known_phase(z, a)
    fit = np.full_like(g, s["gain"])
    scores = {
        "unit levels, LLRs": llr_errors(llr_16qam(z, None, SCALE_RESET, False), tx),
        "unit levels, hard": hard_errors(z, unit, tx),
        "known phase": hard_errors(zk, unit, tx),
        "known gain": hard_errors(z, fit, tx),
        "known phase and gain": hard_errors(zk, fit, tx),
        "gain levels, hard": hard_errors(z, g, tx),
        "gain levels, LLRs": llr_errors(llr_16qam(z, g, SCALE_RESET, True), tx),
        "gain levels, old rounding": llr_errors(llr_16qam(z, g, SCALE_RESET, False), tx),
    }
    result = {name: penalty(err, bits) for name, err in scores.items()}
    result["output gain"] = s["gain"]
    result["demapper gain"] = s["demap_gain"]
    result["output SNR"] = s["snr_fit_db"]
    return job, result


# ------------------------------------------------------------------------------
# DGD study: output SNR against the same case at a DGD of zero
# ------------------------------------------------------------------------------
DGD_CASES = (("dgd_half", 0), ("rot50k_after_dgd", 0))
DGD_VALUES = (0.0, 0.25, 0.5)
DGD_RUNS = ("adapted", "ideal taps", "ideal timing", "tracker off", "single parity")
DGD_P = 8
DGD_PHASE_SPAN = 33
DGD_SUPERFRAMES = 4


def dgd_stimulus(case, sc, mod, dgd, ideal_timing):
    cfg = gen_cases.case_cfg(case, sc, superframes=DGD_SUPERFRAMES)
    cfg = dataclasses.replace(cfg, mods=(mod,), dgd_symbols=dgd)
    if ideal_timing:
        cfg = dataclasses.replace(cfg, timing=0.0, ppm=0.0)
    return cfg, osd_chan.make_stimulus(cfg, DGD_P)


def recorded_run(stim, rx_cfg):
    """Receiver run that keeps the equalizer input and output of every beat."""
    rx = rx_model.Receiver(rx_cfg)
    lane = rx.lanes[0]
    record = {}
    mimo = lane.mimo

    def mimo_kept(s):
        y, win = mimo(s)
        record[lane.beat_count - 1] = (s, y)
        return y, win

    lane.mimo = mimo_kept
    valid, beats = rx_model.stim_beats(stim)
    rx.run([valid], [beats])
    return rx, record


def data_phase(z, a, span):
    corr = np.convolve(z * np.conj(a), np.ones(span), mode="same")
    return np.exp(1j * np.angle(corr))


def least_squares_taps(rx, record, frame, first_symbol):
    """Master taps (4, NTAPS) that map the recorded input to the sent symbols.

    The target of each row is its sent symbol at the phase of the adapted
    output, refined once with the phase of the least-squares output.
    """
    lane = rx.lanes[0]
    p, ntaps = lane.p, lane.ntaps
    score = rx_model.evaluate(rx, 0, frame, first_symbol=first_symbol)
    delta = score["delta"]
    first, last = min(record), max(record)
    samples = np.concatenate([record[b][0] for b in range(first, last + 1)], axis=1)
    outputs = np.concatenate([record[b][1] for b in range(first, last + 1)], axis=1)
    n = np.arange((first + 1) * p, last * p)
    m = n + delta
    keep = (m >= first_symbol) & (m < frame["kind"].size)
    n, m = n[keep], m[keep]
    keep = frame["kind"][m] == osd_chan.KIND_PAYLOAD
    n, m = n[keep], m[keep]
    at = 2 * (n - first * p)[:, None] - np.arange(ntaps)[None, :]
    x = np.concatenate([samples[0][at], samples[1][at]], axis=1) / 128.0
    taps = np.zeros((4, ntaps), dtype=complex)
    for row in range(2):
        sent = frame["points"][row ^ lane.swap, m]
        phase = data_phase(outputs[row, n - first * p], sent, DGD_PHASE_SPAN)
        for _ in range(2):
            w = np.linalg.lstsq(x, sent * phase, rcond=None)[0]
            phase = data_phase(x @ w, sent, DGD_PHASE_SPAN)
        taps[2 * row] = w[:ntaps]
        taps[2 * row + 1] = w[ntaps:]
    return taps


def dgd_one(job):
    case, sc, mod, dgd, run, overrides = job
    cfg, stim = dgd_stimulus(case, sc, mod, dgd, run == "ideal timing")
    extra = dict(overrides)
    if run == "ideal timing":
        extra["timing_ideal"] = True
    elif run == "tracker off":
        extra["trk_step"] = 0.0
        extra["trk_step_16qam"] = 0.0
    elif run == "single parity":
        extra["spread_share"] = None
    rx_cfg = rx_model.RxCfg(p=DGD_P, nsc=1, mods=(mod,), **extra)
    frame = stim["chan"]["frame"]
    rx, record = recorded_run(stim, rx_cfg)
    track = rx.ctxs[0]["track_symbols"]
    if track is None:
        return job, None
    first = track + SF // 2
    result = {"TRACK symbols": float(track), "parity flips": float(rx.ctxs[0]["parity_flips"])}
    if run == "ideal taps":
        taps = least_squares_taps(rx, record, frame, first)
        rx = rx_model.run_stimuli([stim], dataclasses.replace(rx_cfg, taps_given=taps))
        result["TRACK symbols"] = float(rx.ctxs[0]["track_symbols"])
    s = rx_model.evaluate(rx, 0, frame, first_symbol=first, arrays=True)
    result["output SNR"] = s["snr_fit_db"]
    result["below channel"] = cfg.snr_db - s["snr_fit_db"]
    if run == "adapted":
        z, a = s["z"], s["points"]
        known = np.stack([z[pol] * np.conj(data_phase(z[pol], a[pol], DGD_PHASE_SPAN))
                          for pol in range(2)])
        gain = np.sum(np.real(np.conj(a) * known)) / np.sum(np.abs(a) ** 2)
        error = np.sum(np.abs(known / gain - a) ** 2)
        result["known phase below"] = cfg.snr_db - 10 * np.log10(np.sum(np.abs(a) ** 2) / error)
    return job, result


def dgd_main(args, overrides):
    jobs = [(case, sc, mod, dgd, run, overrides)
            for case, sc in DGD_CASES if case in args.cases.split(",")
            for mod in args.mods.split(",")
            for dgd in DGD_VALUES
            for run in args.runs.split(",")]
    with multiprocessing.Pool(args.jobs, maxtasksperchild=1) as pool:
        results = dict(pool.map(dgd_one, jobs))
    print(f"{'case':18s} {'mod':6s} {'DGD':>5s} {'run':14s} {'TRACK':>7s} {'flips':>5s} "
          f"{'SNR dB':>7s} {'below':>6s} {'vs DGD 0':>8s} {'known phase':>11s}")
    failed = 0
    for job in jobs:
        case, sc, mod, dgd, run, _ = job
        res = results[job]
        head = f"{case + ' sc' + str(sc):18s} {mod:6s} {dgd:5.2f} {run:14s}"
        if res is None:
            print(f"{head} no TRACK")
            failed = 1
            continue
        base = results[(case, sc, mod, 0.0, run, overrides)]
        versus = res["below channel"] - base["below channel"] if base else float("nan")
        known = res.get("known phase below", float("nan"))
        print(f"{head} {res['TRACK symbols']:7.0f} {res['parity flips']:5.0f} "
              f"{res['output SNR']:7.2f} {res['below channel']:6.2f} {versus:8.2f} {known:11.2f}")
    return failed


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--channels", default="p8,p4a,p4b")
    parser.add_argument("--runs", default=None)
    parser.add_argument("--dgd", action="store_true", help="the DGD study")
    parser.add_argument("--cases", default=",".join(c for c, _ in DGD_CASES))
    parser.add_argument("--mods", default="16qam,qpsk")
    parser.add_argument("--set", action="append", default=[],
                        help="receiver setting for every run, as NAME=VALUE")
    parser.add_argument("--before", action="store_true",
                        help="the receiver defaults before the gain-referenced levels")
    args = parser.parse_args()
    overrides = (BEFORE if args.before else ()) + tuple(
        (k, float(v)) for k, v in (s.split("=") for s in args.set))
    if args.dgd:
        args.runs = args.runs or ",".join(DGD_RUNS)
        return dgd_main(args, overrides)
    args.runs = args.runs or ",".join(RUNS)
    jobs = [(c, r, overrides) for c in args.channels.split(",") for r in args.runs.split(",")]
    with multiprocessing.Pool(args.jobs) as pool:
        results = dict(pool.map(one, jobs))
    names = None
    for job in jobs:
        if results[job] is not None:
            names = list(results[job])
            break
    if names is None:
        print("no run reached TRACK")
        return 1
    print(f"{'channel':8s} {'run':12s} " + " ".join(f"{n[:26]:>26s}" for n in names))
    failed = 0
    for job in jobs:
        res = results[job]
        if res is None:
            print(f"{job[0]:8s} {job[1]:12s} no TRACK")
            failed = 1
            continue
        print(f"{job[0]:8s} {job[1]:12s} " + " ".join(f"{res[n]:26.3f}" for n in names))
    return failed


if __name__ == "__main__":
    raise SystemExit(main())
