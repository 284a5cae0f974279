#!/usr/bin/env python3
# ==============================================================================
# osd_trk_study.py : rotation penalty of the float receiver
# ==============================================================================
"""Output SNR of the floating-point receiver under a polarization rotation of
50 krad/s before and after a DGD of T/2, and on static channels at DGD 0,
T/4 and T/2, for each tracker and input rotator setting. Not part of make
test-py; a run takes about 20 seconds of one core (make study-rot).

    python3 dv/model/osd_trk_study.py [--taps 3] [--mods qpsk,16qam]
        [--snr 14,20] [--rot off,7/8:0,5/16u] [--sfs 6] [--hold] [--jobs 2]

A rotator setting is off or STEP/LEAK, the exponents k of the register
values 2^-k, with a leak of 0 for none. A u after the leak takes the
rotator's error after the tracker (the tracker outputs of the two symbols,
back through its centre tap) in place of the equalizer outputs. A suffix
:N sets the equalizer taps on each side of the centre that the gradient
reads, :0 for the centre tap alone and :a for every tap, and without it
the float model's default applies. Every
penalty is taken against the static channel of the same DGD, modulation
and SNR with the rotator off. With --hold the timing loop
and the centroid terms are off. The channels have no timing offset, so this
isolates the polarization loops from the timing drift at a DGD of T/2.
"""

import argparse
import multiprocessing
import time

import numpy as np

import osd_chan
import osd_float_rx as rx_model

P = 8
NTAPS = 11
SF = osd_chan.SF_SYMBOLS
ROTATION = 50e3
DEFAULT_SPAN = rx_model.RxCfg().rot_span

# ------------------------------------------------------------------------------
# Channels
# ------------------------------------------------------------------------------
BASE = dict(seed=1701, linewidth_hz=200e3, freq_hz=100e6, psp_theta=0.3,
            start_symbol=1700)
CHANNELS = (
    ("DGD 0", 0.0, None),
    ("DGD T/4", 0.25, None),
    ("DGD T/2", 0.5, None),
    ("T/2 50k before", 0.5, "before"),
    ("T/2 50k after", 0.5, "after"),
)
STATIC = {0.0: "DGD 0", 0.25: "DGD T/4", 0.5: "DGD T/2"}


def rot_setting(text):
    """Register exponents of a rotator setting, None for off."""
    if text == "off":
        return None
    text, _, span = text.partition(":")
    step, leak = text.split("/")
    span = DEFAULT_SPAN if not span else None if span == "a" else int(span)
    return int(step), int(leak.rstrip("u")), leak.endswith("u"), span


def one(job):
    mod, snr_db, channel, taps, rot, sfs, hold = job
    _, dgd, place = next(c for c in CHANNELS if c[0] == channel)
    fields = dict(BASE, mods=(mod,), snr_db=snr_db, dgd_symbols=dgd, n_symbols=sfs * SF)
    if place is not None:
        fields.update(rot_rate=ROTATION, rot_place=place)
    stim = osd_chan.make_stimulus(osd_chan.ChanCfg(**fields), P)
    gains = dict(trk_taps=taps)
    if hold:
        gains.update(tr_kp=0.0, tr_ki=0.0, tr_kp_acq=0.0, tr_ki_acq=0.0, cent_kp=0.0,
                     cent_ki=0.0)
    if rot is not None:
        # a leak exponent of 0 turns the leak off, as in the register
        gains.update(rot_step=2.0 ** -rot[0], rot_leak=2.0 ** -rot[1] if rot[1] else 0.0,
                     rot_after_trk=rot[2], rot_span=rot[3])
    else:
        gains.update(rot_step=0.0, rot_leak=0.0)
    start = time.time()
    # A step that is too large makes the taps overflow, which counts as no TRACK
    with np.errstate(all="raise"):
        try:
            rx = rx_model.run_stimuli([stim], rx_model.RxCfg(p=P, ntaps=NTAPS, nsc=1,
                                                             mods=(mod,), **gains))
        except (FloatingPointError, ValueError) as exc:
            return job, None, time.time() - start, f"diverged: {exc}"
    track = rx.ctxs[0]["track_symbols"]
    snr = None
    if track is not None:
        score = rx_model.evaluate(rx, 0, stim["chan"]["frame"], first_symbol=track + 2 * SF)
        snr = score.get("snr_fit_db")
    return job, snr, time.time() - start, rx.log[0]


def label(rot):
    if rot is None:
        return "off"
    span = "" if rot[3] == DEFAULT_SPAN else ":a" if rot[3] is None else f":{rot[3]}"
    return f"{rot[0]}/{rot[1]}" + ("u" if rot[2] else "") + span


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--taps", type=int, default=3)
    parser.add_argument("--mods", default="qpsk,16qam")
    parser.add_argument("--snr", default="14,20")
    parser.add_argument("--channels", default=",".join(c[0] for c in CHANNELS))
    parser.add_argument("--rot", default="off",
                        help="comma-separated settings, off or STEP/LEAK exponents")
    parser.add_argument("--sfs", type=int, default=6)
    parser.add_argument("--hold", action="store_true",
                        help="timing loop held, for channels without a timing offset")
    parser.add_argument("--jobs", type=int, default=1)
    args = parser.parse_args()

    # every penalty needs the static channel with the rotator off
    rots = [rot_setting(r) for r in args.rot.split(",")]
    channels = args.channels.split(",")
    refs = {STATIC[next(c[1] for c in CHANNELS if c[0] == ch)] for ch in channels}
    jobs = []
    for mod in args.mods.split(","):
        for snr_db in (float(s) for s in args.snr.split(",")):
            for ch in refs - set(channels):
                jobs.append((mod, snr_db, ch, args.taps, None, args.sfs, args.hold))
            for ch in channels:
                for rot in ([None] + rots if None not in rots else rots):
                    jobs.append((mod, snr_db, ch, args.taps, rot, args.sfs, args.hold))

    snr = {}
    with multiprocessing.Pool(args.jobs) as pool:
        for job, value, seconds, log in pool.imap_unordered(one, jobs):
            snr[job] = value
            mod, snr_db, ch, _, rot, _, _ = job
            text = "no TRACK" if value is None else f"{value:.2f} dB"
            print(f"# {mod:5s} {snr_db:4.0f} dB  {ch:15s} rot {label(rot):8s} {text:9s}"
                  f" {seconds:4.0f} s  {log}", flush=True)

    # penalties against the static channel, rotator off
    print(f"{'mod':5s} {'SNR':>4s}  {'channel':15s} {'rotator':>7s} {'out dB':>7s} {'loss dB':>7s}")
    for mod in args.mods.split(","):
        for snr_db in (float(s) for s in args.snr.split(",")):
            for ch in channels:
                dgd = next(c[1] for c in CHANNELS if c[0] == ch)
                ref = snr.get((mod, snr_db, STATIC[dgd], args.taps, None, args.sfs, args.hold))
                for rot in ([None] + rots if None not in rots else rots):
                    value = snr[(mod, snr_db, ch, args.taps, rot, args.sfs, args.hold)]
                    out = "-" if value is None else f"{value:.2f}"
                    loss = "-" if value is None or ref is None else f"{ref - value:.2f}"
                    print(f"{mod:5s} {snr_db:4.0f}  {ch:15s} {label(rot):>7s} {out:>7s} {loss:>7s}")


if __name__ == "__main__":
    main()
