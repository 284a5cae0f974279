#!/usr/bin/env python3
# ==============================================================================
# slip_check.py : error bursts of the LLR stream and repaired slips
# ==============================================================================
"""Runs of wrong symbol decisions in the dumped LLRs, per polarization, and
the repaired slip corrections of the status records.

    python3 dv/tests/slip_check.py --case-dir DIR --case slip_repair \\
        --nsc 2 --p 4 --sts slip_repair.sts --llr slip_repair.llr

A slip that reaches the FEC unrepaired shows as a run of wrong decisions as
long as the symbols up to its correction. Every whole superframe of every
context is placed on its sent superframe as in llr_ber.py, and a payload
symbol is wrong when any of its LLRs decides a bit other than the sent one.
A zero LLR decides nothing and is not counted as wrong. A run of more than
--burst consecutive wrong payload symbols on one polarization is a burst and
fails the check. A case with carrier steps (jumps) must also report at least
one repaired slip correction (status field slips_repaired, err_flags bits
7 to 3) on every context. --known burst:C[,C] excuses the bursts of the
subcarriers named, and --known repaired:C[,C] their want of a repaired
correction, as in llr_ber.py, with exit status 3.
"""

import sys

import numpy as np

import llr_ber
import osd_dumps
from osd_dumps import DumpError

sys.path.insert(0, str(osd_dumps.ROOT / "dv" / "tests"))
import gen_cases  # noqa: E402

BURST = 8
REPAIRED_SHIFT = 3
REPAIRED_MASK = 0x1f


def longest_run(wrong):
    """Length and index of the end of the longest run of True."""
    best = (0, -1)
    run = 0
    for i, bad in enumerate(wrong):
        run = run + 1 if bad else 0
        if run > best[0]:
            best = (run, i)
    return best


def main(argv=None):
    parser = osd_dumps.arguments(__doc__, ("sts", "llr"))
    parser.add_argument("--burst", type=int, default=BURST)
    parser.add_argument("--known", action="append", default=[],
                        metavar="burst:C[,C] or repaired:C[,C]")
    args = parser.parse_args(argv)

    try:
        known = llr_ber.Known(args.known, ("burst", "repaired"), "SLIP", args.nsc)
        subcarriers, beats, head, llr = osd_dumps.load_all(args)
    except DumpError as exc:
        print(f"SLIP ERROR {exc}")
        return 2

    base = args.case.split("-r")[0]
    stepped = base in gen_cases.CASES and any(
        entry.get("jumps") for entry in gen_cases.CASES[base]["subcarriers"])
    failed = False
    print(f"SLIP case {args.case}, P = {args.p}, burst limit {args.burst} symbols")
    for c, sc in enumerate(subcarriers):
        frame = sc["frame"]
        mine = [b for b in beats if b["ctx"] == c]
        slips = sum(b["slips"] for b in mine)
        repaired = sum((b["err_flags"] >> REPAIRED_SHIFT) & REPAIRED_MASK for b in mine)
        placed = []
        worst = [(0, None), (0, None)]
        for values, mask, mod16, cycle, _ in llr_ber.superframes(head, llr, c, args.p):
            nb = 4 if mod16 else 2
            got = values[mask][:, :, :nb]
            best = llr_ber.place(got, mask, frame, mod16, zero_half=True)
            if best is None or best[0] / got.size > llr_ber.ALIGN_BER:
                print(f"SLIP ERROR ctx {c}: superframe at cycle {cycle} matches no sent superframe")
                failed = True
                continue
            sf = best[1]
            placed.append(sf)
            sent = llr_ber.tx_bits(frame, sf, mod16)[mask][:, :, :nb]
            payload = np.nonzero(mask)[0]
            wrong = (((got < 0) != (sent == 1)) & (got != 0)).any(axis=-1)
            for pol in range(2):
                length, end = longest_run(wrong[:, pol])
                if length > worst[pol][0]:
                    worst[pol] = (length, (sf, int(payload[end])))
        if len(placed) < args.min_sfs:
            print(f"SLIP FAIL ctx {c}: {len(placed)} whole superframes, {args.min_sfs} needed")
            failed = True
            continue
        print(f"SLIP ctx {c}: superframes {placed}, slip corrections {slips}, repaired {repaired}, "
              f"longest run of wrong symbols X {worst[0][0]} (ending at superframe, symbol "
              f"{worst[0][1]}), Y {worst[1][0]} ({worst[1][1]})")
        longest = max(worst[0][0], worst[1][0])
        if c not in known.contexts:
            for pol, name in enumerate("XY"):
                if worst[pol][0] > args.burst:
                    print(f"SLIP FAIL ctx {c}: a burst of {worst[pol][0]} wrong symbols on {name}")
        failed |= known.fails(c, longest > args.burst,
                              f"longest run {longest} symbols, limit {args.burst}")
        if stepped and repaired == 0 and c not in known.excused_by["repaired"]:
            print(f"SLIP FAIL ctx {c}: carrier steps but no repaired slip correction")
        if stepped:
            failed |= known.fails(c, repaired == 0, f"{repaired} repaired slip corrections",
                                  "repaired")
    return known.verdict(failed)


if __name__ == "__main__":
    sys.exit(main())
