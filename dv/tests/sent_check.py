#!/usr/bin/env python3
# ==============================================================================
# sent_check.py : every whole LLR superframe sent in TRACK with true data
# ==============================================================================
"""Checks from the stream dumps that no superframe is sent whole unless the
context tracks its subcarrier.

    python3 dv/tests/sent_check.py --case-dir DIR --case lock_clean \\
        --nsc 2 --p 4 --sts lol_cut.sts --llr lol_cut.llr

Every whole LLR superframe (TLAST without cut) of every context must have
its status record one cycle after its TLAST, that record must show state
TRACK, and the hard decisions of its payload must match the sent
superframe that they match best with a BER below 0.05 on each
polarization. A zero LLR counts as half an error, as in llr_ber.py. A wrong
frame position, quadrant or polarization gives a BER of 0.25 or more on the
polarization concerned. Every context with a status record must send at
least --min-sfs whole superframes.

A superframe whose status record falls, by its timing, on a transmitted
superframe that a fade of the case touches must still be sent in TRACK,
but its BER is printed and not judged. Every superframe after the fade is
judged.

--known ber:C[,C] excuses a BER above the limit on the subcarriers named,
which then exit with 3 instead of 1. Every other figure still fails them.
"""

import bisect
import sys

import llr_ber
import osd_dumps
from osd_dumps import DumpError

SF_BER_LIMIT = 0.05


def main(argv=None):
    parser = osd_dumps.arguments(__doc__, ("sts", "llr"))
    parser.add_argument("--known", action="append", default=[], metavar="ber:C[,C]")
    args = parser.parse_args(argv)

    try:
        known = llr_ber.Known(args.known, "ber", "SENT", args.nsc)
        subcarriers, beats, head, llr = osd_dumps.load_all(args)
    except DumpError as exc:
        print(f"SENT ERROR {exc}")
        return 2

    failed = False
    print(f"SENT case {args.case}, P = {args.p}")
    for c, sc in enumerate(subcarriers):
        frame = sc["frame"]
        records = [b for b in beats if b["ctx"] == c]
        cycles = [b["cycle"] for b in records]
        if not records:
            print(f"SENT ctx {c}: no status record, context not enabled")
            continue
        sent = llr_ber.superframes(head, llr, c, args.p)
        faded = osd_dumps.faded_sfs(sc)
        good = 0
        worst = 0.0
        for values, mask, mod16, sof_cycle, last_cycle in sent:
            at = bisect.bisect_left(cycles, last_cycle + 1)
            record = records[at] if at < len(records) and cycles[at] == last_cycle + 1 else None
            nb = 4 if mod16 else 2
            got = values[mask][:, :, :nb]
            best = llr_ber.place(got, mask, frame, mod16, zero_half=True)
            ber = llr_ber.pol_ber(got, mask, frame, best[1], mod16) if best else (1.0, 1.0)
            state = record["state"] if record else None
            matches = record["hdr_matches"] if record else None
            snr = f"{record['snr'] / 256:.2f} dB" if record else None
            print(f"SENT ctx {c}: superframe from cycle {sof_cycle} to {last_cycle}, state {state}, "
                  f"{matches} header matches, SNR {snr}, sent superframe "
                  f"{best[1] if best else None}, BER X {ber[0]:.3e} Y {ber[1]:.3e}")
            in_fade = faded and osd_dumps.record_sf(sc, args.p, last_cycle + 1) in faded
            if in_fade:
                print(f"SENT ctx {c}: superframe ending at {last_cycle} lies in a fade, BER not judged")
            ok = True
            if record is None:
                print(f"SENT FAIL ctx {c}: no status record one cycle after TLAST {last_cycle}")
                ok = False
            elif state != osd_dumps.TRACK:
                print(f"SENT FAIL ctx {c}: superframe ending at {last_cycle} sent whole in state "
                      f"{state}")
                ok = False
            wrong = False
            for pol, value in zip("XY", ber):
                if value > SF_BER_LIMIT and not in_fade:
                    wrong = True
                    if c not in known.contexts:
                        print(f"SENT FAIL ctx {c}: BER {value:.3e} of {pol} above {SF_BER_LIMIT}")
                        ok = False
            if not in_fade:
                worst = max(worst, *ber)
            good += ok and not wrong and not in_fade
            failed |= not ok
        if len(sent) < args.min_sfs:
            print(f"SENT FAIL ctx {c}: {len(sent)} whole superframes sent, {args.min_sfs} needed")
            failed = True
        failed |= known.fails(c, worst > SF_BER_LIMIT,
                              f"worst BER {worst:.3e} of a polarization, limit {SF_BER_LIMIT}")
        print(f"SENT ctx {c}: {len(sent)} whole superframes, {good} in TRACK with true data"
              f"{f', faded superframes {sorted(faded)}' if faded else ''}")
    return known.verdict(failed)


if __name__ == "__main__":
    sys.exit(main())
