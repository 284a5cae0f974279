#!/usr/bin/env python3
# ==============================================================================
# hold_check.py : TRACK and held frame lock of a long case
# ==============================================================================
"""Checks from the stream dumps that every context reaches TRACK and then
holds frame lock for --min-held whole superframes.

    python3 dv/tests/hold_check.py --case-dir DIR --case dgd_half_psp45 \\
        --nsc 2 --p 4 --sts dgd_half_psp45.sts --llr dgd_half_psp45.llr

After the status record of the superframe in which TRACK was entered,
every record must be in TRACK and framed, with no header miss, no cut, no
pilot slip correction and no loss of lock. At least --min-held whole LLR superframes must follow, each
decided with a BER below 0.05 on each polarization and placed on the sent
superframe after the previous one, so that a symbol slip of the timing
fails the check. A zero LLR counts as half an error, as in llr_ber.py.

A context whose case has a fade (meta key fades) must hold TRACK and
frame lock through it. The records of transmitted superframes that the
fade touches, and of the first one after it, whose header arrives while
the lane is still recovering, may show header misses and slip
corrections. The LLR superframes that the fade touches are not judged or
counted, and every LLR superframe after the fade is held to the rules
above.

The status stream gives the TRACK entry only to within one superframe. The
check fails when the entry lies wholly beyond --acq-target symbols and
prints the interval otherwise. The acquisition target itself is checked by
the lone acquisition test of the same case.
"""

import sys

import numpy as np

import llr_ber
import osd_dumps
from osd_dumps import DumpError

SF_BER_LIMIT = 0.05
ACQ_TARGET = 32768
MIN_HELD = 8


def symbols_by_cycle(sc, p, cycle):
    """Symbols sent to the block up to a cycle, from the valid pattern."""
    return int(np.sum(sc["valid"][:max(cycle, 0)])) * p


def main(argv=None):
    parser = osd_dumps.arguments(__doc__, ("sts", "llr"))
    parser.add_argument("--min-held", type=int, default=MIN_HELD)
    parser.add_argument("--acq-target", type=int, default=ACQ_TARGET)
    args = parser.parse_args(argv)

    try:
        subcarriers = osd_dumps.load_case(args.case_dir, args.case, args.nsc, args.p)
        beats = osd_dumps.read_sts(args.sts)
        head, llr = osd_dumps.read_llr(args.llr, args.p)
    except DumpError as exc:
        print(f"HOLD ERROR {exc}")
        return 2

    failed = False
    print(f"HOLD case {args.case}, P = {args.p}")
    for c, sc in enumerate(subcarriers):
        meta = sc["meta"]
        frame = sc["frame"]
        mine = [b for b in beats if b["ctx"] == c]
        print(f"HOLD ctx {c}: {sc['mod']} at {meta['snr_db']} dB, psp_theta {meta['psp_theta']}, "
              f"ppm {meta['ppm']}, states per superframe "
              f"{' '.join(str(b['state']) for b in mine)}")
        track = [i for i, b in enumerate(mine) if b["state"] == osd_dumps.TRACK]
        if not track:
            print(f"HOLD FAIL ctx {c}: never in TRACK")
            failed = True
            continue

        # TRACK entry between the previous record and the first one in TRACK
        first = track[0]
        latest = symbols_by_cycle(sc, args.p, mine[first]["cycle"])
        earliest = symbols_by_cycle(sc, args.p, mine[first - 1]["cycle"]) if first else 0
        print(f"HOLD ctx {c}: TRACK entered after {earliest} to {latest} symbols, "
              f"target {args.acq_target}")
        if earliest > args.acq_target:
            print(f"HOLD FAIL ctx {c}: TRACK after the acquisition target")
            failed = True

        # Status of every superframe after the one in which TRACK was entered,
        # which still holds the acquisition.
        base = dict(mine[first])
        faded = osd_dumps.faded_sfs(sc)
        for b in mine[first + 1:]:
            faults = []
            recovering = faded and osd_dumps.record_sf(sc, args.p, b["cycle"]) in faded | {max(faded) + 1}
            if b["state"] != osd_dumps.TRACK:
                faults.append(f"state {b['state']}")
            if not b["framed"]:
                faults.append("not framed")
            if b["lol_count"] != base["lol_count"]:
                faults.append(f"lol_count {b['lol_count']}")
            if b["hdr_miss"] and not recovering:
                faults.append(f"header miss ({b['hdr_matches']} matches)")
            if b["cut"]:
                faults.append("cut")
            if recovering:
                base["slip_count"] = b["slip_count"]
            elif b["slips"] or b["slip_count"] != base["slip_count"]:
                faults.append(f"{b['slips']} pilot slips")
            if faults:
                print(f"HOLD FAIL ctx {c}: superframe ending at cycle {b['cycle']}: "
                      f"{', '.join(faults)}")
                failed = True

        # whole LLR superframes after TRACK, placed on consecutive sent superframes
        held = []
        previous = None
        for values, mask, mod16, cycle, _ in llr_ber.superframes(head, llr, c, args.p):
            nb = 4 if mod16 else 2
            got = values[mask][:, :, :nb]
            best = llr_ber.place(got, mask, frame, mod16, zero_half=True)
            ber = max(llr_ber.pol_ber(got, mask, frame, best[1], mod16)) if best else 1.0
            # the status record follows the superframe's last beat
            record = next((b for b in mine if b["cycle"] > cycle), None)
            if record is None:
                print(f"HOLD FAIL ctx {c}: no status record after the superframe at cycle {cycle}")
                failed = True
                continue
            print(f"HOLD ctx {c}: superframe at cycle {cycle} is sent superframe "
                  f"{best[1] if best else None}, BER {ber:.3e} on the worse polarization, "
                  f"SNR {record['snr'] / 256:.2f} dB")
            timed = osd_dumps.record_sf(sc, args.p, record["cycle"]) if faded else None
            if faded and timed in faded:
                print(f"HOLD ctx {c}: sent superframe {timed} lies in a fade, not judged")
                previous = timed
            elif ber > SF_BER_LIMIT:
                print(f"HOLD FAIL ctx {c}: BER {ber:.3e} above {SF_BER_LIMIT}")
                failed = True
                previous = best[1] if best else previous
            elif previous is not None and best[1] != previous + 1:
                print(f"HOLD FAIL ctx {c}: sent superframe {best[1]} follows {previous}")
                failed = True
            else:
                held.append((best[1], record["snr"] / 256))
                previous = best[1]
        snr = [s for _, s in held]
        print(f"HOLD ctx {c}: {len(held)} superframes held, {args.min_held} needed, "
              f"SNR mean {np.mean(snr) if snr else float('nan'):.2f} dB, "
              f"worst {min(snr) if snr else float('nan'):.2f} dB")
        if len(held) < args.min_held:
            print(f"HOLD FAIL ctx {c}: {len(held)} whole superframes held, "
                  f"{args.min_held} needed")
            failed = True
    print("HOLD FAILED" if failed else "HOLD PASSED")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
