#!/usr/bin/env python3
# ==============================================================================
# corner_check.py : lock, quadrant and slip checks of a corner case
# ==============================================================================
"""Checks from the stream dumps that every context of a corner case locks
and holds.

    python3 dv/tests/corner_check.py --case-dir DIR --case slip_pilot \\
        --nsc 2 --p 4 --sts slip_pilot.sts --llr slip_pilot.llr

Every context must send at least --min-sfs whole superframes, lose no lock
once in TRACK, and decide the bits of every whole superframe with a BER
below 0.05 (a wrong quadrant or frame gives 0.25 or more), with a zero
LLR counted as half an error as in llr_ber.py. No superframe before the
one in which frame lock was found may report a slip correction. A case
with a carrier step (jumps) must also report at least one slip correction
in the superframe of the step, and --known step:C[,C] excuses its want on
the subcarriers named, as in llr_ber.py, with exit status 3. A case marked
relock must instead lose its lock and return to TRACK.
"""

import sys

import numpy as np

import llr_ber
import osd_dumps
from osd_dumps import DumpError

sys.path.insert(0, str(osd_dumps.ROOT / "dv" / "tests"))
import gen_cases  # noqa: E402

SF_BER_LIMIT = 0.05


def main(argv=None):
    parser = osd_dumps.arguments(__doc__, ("sts", "llr"))
    parser.add_argument("--known", action="append", default=[], metavar="step:C[,C]")
    args = parser.parse_args(argv)

    try:
        known = llr_ber.Known(args.known, "step", "CORNER", args.nsc)
        subcarriers = osd_dumps.load_case(args.case_dir, args.case, args.nsc, args.p)
        beats = osd_dumps.read_sts(args.sts)
        head, llr = osd_dumps.read_llr(args.llr, args.p)
    except DumpError as exc:
        print(f"CORNER ERROR {exc}")
        return 2

    failed = False
    relock = gen_cases.CASES[args.case].get("relock", False)
    print(f"CORNER case {args.case}, P = {args.p}")
    for c, sc in enumerate(subcarriers):
        frame = sc["frame"]
        cfg = gen_cases.case_cfg(args.case, c)
        mine = [b for b in beats if b["ctx"] == c]
        track = [i for i, b in enumerate(mine) if b["state"] == osd_dumps.TRACK]
        states = " ".join(str(b["state"]) for b in mine)
        print(f"CORNER ctx {c}: states per superframe {states}")

        # the pilot rule is off until frame lock, which a superframe reports
        # as framed only when it held it from its first beat
        early = [b for i, b in enumerate(mine) if not b["framed"] and b["slips"]
                 and not (i + 1 < len(mine) and mine[i + 1]["framed"])]
        if early:
            print(f"CORNER FAIL ctx {c}: slip correction without frame lock at cycle "
                  f"{early[0]['cycle']}")
            failed = True

        # lock held from the first TRACK on, or lost once and taken again
        lost = []
        if track:
            first = mine[track[0]]
            lost = [b for b in mine[track[0]:] if b["lol_count"] != first["lol_count"]]
        if relock:
            again = [b for b in lost if b["state"] == osd_dumps.TRACK]
            print(f"CORNER ctx {c}: lock lost at cycle "
                  f"{lost[0]['cycle'] if lost else None}, TRACK again at cycle "
                  f"{again[0]['cycle'] if again else None}")
            if not again:
                print(f"CORNER FAIL ctx {c}: no loss of lock and return to TRACK")
                failed = True
        elif lost:
            print(f"CORNER FAIL ctx {c}: lock lost at cycle {lost[0]['cycle']}")
            failed = True

        # bits of every whole superframe
        placed = []
        for values, mask, mod16, cycle, _ in llr_ber.superframes(head, llr, c, args.p):
            nb = 4 if mod16 else 2
            got = values[mask][:, :, :nb]
            best = llr_ber.place(got, mask, frame, mod16, zero_half=True)
            ber = best[0] / got.size if best else 1.0
            print(f"CORNER ctx {c}: superframe at cycle {cycle} is sent superframe "
                  f"{best[1] if best else None}, BER {ber:.3e}")
            if ber > SF_BER_LIMIT:
                print(f"CORNER FAIL ctx {c}: BER {ber:.3e} above {SF_BER_LIMIT}")
                failed = True
            else:
                placed.append(best[1])
        if len(placed) < args.min_sfs:
            print(f"CORNER FAIL ctx {c}: {len(placed)} whole superframes decided, "
                  f"{args.min_sfs} needed")
            failed = True

        # slip corrections at a carrier step
        bare = 0
        for symbol, angle in cfg.jumps:
            sf = (cfg.start_symbol + symbol) // osd_dumps.SF
            ends = osd_dumps.sf_end_cycles(sc, args.p)
            tolerance = osd_dumps.SF // args.p // 4
            hit = [b for b in mine
                   if osd_dumps.match_sf(b["cycle"], ends, osd_dumps.status_latency(args.p),
                                         tolerance) == sf]
            slips = sum(b["slips"] for b in hit)
            print(f"CORNER ctx {c}: carrier step of {angle:+.3f} rad in superframe {sf}, "
                  f"{slips} slip corrections reported there")
            if slips == 0:
                bare += 1
                if c not in known.contexts:
                    print(f"CORNER FAIL ctx {c}: no slip correction for the carrier step")
        if cfg.jumps:
            failed |= known.fails(c, bare > 0, f"{bare} of {len(cfg.jumps)} carrier steps "
                                  f"without a slip correction")
    if failed:
        print("CORNER FAILED")
        return 1
    return known.verdict(False)


if __name__ == "__main__":
    sys.exit(main())
