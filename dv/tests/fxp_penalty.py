#!/usr/bin/env python3
# ==============================================================================
# fxp_penalty.py : RTL superframe SNR against the floating-point receiver
# ==============================================================================
"""Runs the floating-point receiver on the case files a top-level test drove
and compares its payload SNR with the RTL's status dump, superframe by
superframe, for every superframe that both held wholly in TRACK.

    python3 dv/tests/fxp_penalty.py --case-dir DIR --case full_mix \\
        --nsc 2 --p 4 --ntaps 7 --sts fxp_full_mix.sts

Exit status 0 when every context has at least --min-sfs compared
superframes and none falls more than --limit dB below the model.
--known penalty:C[,C] excuses the penalty of the subcarriers named, as in
llr_ber.py, with exit status 3.
--float NAME=VALUE ... sets fields of the model's configuration (RxCfg)
for a study, for example --float cma_updates=128. For a
case whose list entry is marked as a pair, the tracking penalty of
context 1 against context 0 is printed too, on the RTL and on the model.
"""

import math
import sys

import numpy as np

import gen_cases
import llr_ber
import osd_dumps
from osd_dumps import DumpError

LIMIT_DB = 0.3


def float_overrides(words):
    """RxCfg fields from NAME=VALUE words, the values as Python literals."""
    overrides = {}
    for word in words:
        name, _, value = word.partition("=")
        if not value:
            raise DumpError(f"--float {word}: expected NAME=VALUE")
        try:
            overrides[name] = eval(value, {"__builtins__": {}}, {"inf": math.inf})
        except (NameError, SyntaxError) as exc:
            raise DumpError(f"--float {word}: {exc}") from exc
    return overrides


def rtl_sf_snr(beats, c, ends, p):
    """SNR of every RTL superframe held wholly in TRACK, by transmitted superframe."""
    mine = [b for b in beats if b["ctx"] == c]
    tolerance = osd_dumps.SF // p // 4
    latency = osd_dumps.status_latency(p)
    out = {}
    unmatched = []
    for prev, beat in zip(mine, mine[1:]):
        whole = (beat["state"] == osd_dumps.TRACK and prev["state"] == osd_dumps.TRACK
                 and beat["framed"] and not beat["cut"]
                 and beat["lol_count"] == prev["lol_count"])
        if not whole:
            continue
        sf = osd_dumps.match_sf(beat["cycle"], ends, latency, tolerance)
        if sf is None:
            unmatched.append(beat["cycle"])
            continue
        out[sf] = beat["snr"] / 256.0
    return out, unmatched


def pair_report(reference, other):
    """Mean SNR loss of context 1 against context 0 on the superframes both hold."""
    ok = True
    for index, name in ((0, "RTL"), (1, "model")):
        common = sorted(set(reference[index]) & set(other[index]))
        if not common:
            print(f"FXP FAIL pair: no superframe in TRACK on both contexts, {name}")
            ok = False
            continue
        loss = np.mean([reference[index][sf] - other[index][sf] for sf in common])
        print(f"FXP pair {name}: tracking penalty {loss:.2f} dB over superframes {common}")
    return ok


def main(argv=None):
    parser = osd_dumps.arguments(__doc__, ("ntaps", "sts"))
    parser.add_argument("--limit", type=float, default=LIMIT_DB)
    parser.add_argument("--float", nargs="*", default=[], dest="float_cfg", metavar="NAME=VALUE")
    parser.add_argument("--known", action="append", default=[], metavar="penalty:C[,C]")
    args = parser.parse_args(argv)

    try:
        known = llr_ber.Known(args.known, ("penalty", "track"), "FXP", args.nsc)
        overrides = float_overrides(args.float_cfg)
        subcarriers = osd_dumps.load_case(args.case_dir, args.case, args.nsc, args.p)
        beats = osd_dumps.read_sts(args.sts)
    except DumpError as exc:
        print(f"FXP ERROR {exc}")
        return 2

    # the model runs over the cycles the RTL saw
    last_cycle = max((b["cycle"] for b in beats), default=0)
    rx = osd_dumps.run_float(subcarriers, args.p, args.ntaps, n_cycles=last_cycle + 1, **overrides)

    failed = False
    per_ctx = []
    print(f"FXP case {args.case}, P = {args.p}, {args.ntaps} taps, limit {args.limit} dB")
    if overrides:
        print(f"FXP model configuration {' '.join(args.float_cfg)}")
    print(f"{'ctx':>3} {'mod':>6} {'sf':>3} {'RTL dB':>8} {'model dB':>9} {'penalty':>8}")
    for c, sc in enumerate(subcarriers):
        ends = osd_dumps.sf_end_cycles(sc, args.p)
        rtl, unmatched = rtl_sf_snr(beats, c, ends, args.p)
        model = osd_dumps.float_sf_snr(rx, c, sc["frame"])
        for cycle in unmatched:
            print(f"FXP ERROR ctx {c}: status beat at cycle {cycle} matches no superframe")
            failed = True
        per_ctx.append((rtl, model))
        common = sorted(set(rtl) & set(model))
        penalties = []
        for sf in common:
            penalty = model[sf] - rtl[sf]
            penalties.append(penalty)
            mark = "" if penalty <= args.limit else "  MISS"
            print(f"{c:>3} {sc['mod']:>6} {sf:>3} {rtl[sf]:>8.2f} {model[sf]:>9.2f} "
                  f"{penalty:>8.2f}{mark}")
        states = " ".join(f"{n}@{t}" for t, n in rx.log[c])
        print(f"FXP ctx {c}: RTL TRACK superframes {sorted(rtl)}, model {sorted(model)}, "
              f"model states {states}")
        if len(common) < args.min_sfs:
            if c not in known.excused_by["track"]:
                print(f"FXP FAIL ctx {c}: {len(common)} superframes in TRACK on both, "
                      f"{args.min_sfs} needed")
            failed |= known.fails(c, True, f"{len(common)} superframes in TRACK on both, "
                                  f"{args.min_sfs} needed", "track")
            continue
        failed |= known.fails(c, False, "superframes in TRACK on both", "track")
        worst = max(penalties)
        print(f"FXP ctx {c}: {len(common)} superframes, mean penalty "
              f"{np.mean(penalties):.2f} dB, worst {worst:.2f} dB, limit {args.limit} dB, "
              f"{'met' if worst <= args.limit else 'MISSED'}")
        failed |= known.fails(c, worst > args.limit, f"worst {worst:.2f} dB, limit {args.limit} dB")
    if gen_cases.CASES[args.case].get("pair") and len(per_ctx) >= 2:
        failed |= not pair_report(per_ctx[0], per_ctx[1])
    return known.verdict(failed)


if __name__ == "__main__":
    sys.exit(main())
