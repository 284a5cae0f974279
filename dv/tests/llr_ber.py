#!/usr/bin/env python3
# ==============================================================================
# llr_ber.py : BER of the RTL's LLR stream against theory
# ==============================================================================
"""Hard decisions of the dumped LLRs against the bits of the case's .sym
file, for every whole superframe on the LLR stream.

    python3 dv/tests/llr_ber.py --case-dir DIR --case ber_16qam \\
        --nsc 2 --p 4 --llr ber_16qam.llr

A negative LLR decides 1 and a positive one decides 0. A zero LLR carries
no decision and counts as half an error, as a coin toss would. Deciding it
as 0 instead moves the effective threshold of the inner 16QAM bits with
the LLR scale, and flattered the figure of a receiver whose gain sits a
little low. The count of zero LLRs is printed. Each LLR
superframe is placed on the transmitted superframe whose payload bits it
matches best. The implied SNR is the Es/N0 at which AWGN theory gives the
measured BER, and the penalty is the channel SNR minus the implied SNR.

--known penalty:C[,C] names the subcarriers whose penalty miss is on the
known-issues list. Such a miss is printed as excused and the check exits
with 3 instead of 1, and every other check still fails it. An exempt
subcarrier that meets the limit is printed as an exemption no longer
needed.
"""

import sys

import numpy as np

import osd_dumps
from osd_dumps import DumpError

sys.path.insert(0, str(osd_dumps.ROOT / "dv" / "model"))
import osd_theory  # noqa: E402

LIMIT_DB = 0.5
ALIGN_BER = 0.2

# Exit status of a check that failed only on excused figures
EXIT_KNOWN = 3


# ------------------------------------------------------------------------------
# Known misses
# ------------------------------------------------------------------------------
class Known:
    """Subcarriers whose miss of a figure is on the known-issues list."""

    def __init__(self, words, figures, tag, nsc):
        self.figures = (figures,) if isinstance(figures, str) else tuple(figures)
        self.tag = tag
        self.excused_by = {f: set() for f in self.figures}
        self.excused = False
        allowed = " or ".join(f"{f}:C[,C]" for f in self.figures)
        for word in words:
            name, _, contexts = word.partition(":")
            if name not in self.figures or not contexts:
                raise DumpError(f"--known {word}: this check excuses only {allowed}")
            try:
                self.excused_by[name] |= {int(c) for c in contexts.split(",")}
            except ValueError as exc:
                raise DumpError(f"--known {word}: {exc}") from exc
            if any(c < 0 or c >= nsc for c in self.excused_by[name]):
                raise DumpError(f"--known {name}: subcarriers {sorted(self.excused_by[name])} "
                                f"beyond the build's {nsc}")

    @property
    def contexts(self):
        """Subcarriers excused for the first figure."""
        return self.excused_by[self.figures[0]]

    def fails(self, c, missed, figure_text, figure=None):
        """True when a result of the figure fails the check."""
        figure = figure or self.figures[0]
        if c not in self.excused_by[figure]:
            return missed
        if missed:
            print(f"{self.tag} KNOWN ctx {c}: {figure} {figure_text}, "
                  f"excused by the known-issues list")
            self.excused = True
        else:
            print(f"{self.tag} EXEMPTION NOT NEEDED ctx {c}: {figure} {figure_text} "
                  f"is met")
        return False

    def verdict(self, failed):
        """Closing line and exit status."""
        if failed:
            print(f"{self.tag} FAILED")
            return 1
        if self.excused:
            print(f"{self.tag} PASSED but for known misses")
            return EXIT_KNOWN
        print(f"{self.tag} PASSED")
        return 0


def superframes(head, llr, c, p):
    """Whole superframes of one context as (LLRs (8192, 2, 4), payload mask, mod16, sof
    cycle, TLAST cycle)."""
    rows = np.nonzero(head[:, 1] == c)[0]
    out = []
    start = None
    for r in rows:
        cycle, _, cut, sof, mod16, payload, tlast = head[r]
        if sof:
            start = r
        if tlast and start is not None:
            span = rows[(rows >= start) & (rows <= r)]
            if not cut and span.size == osd_dumps.SF // p:
                values = llr[span].reshape(-1, 2, 4)
                mask = ((head[span, 5][:, None] >> np.arange(p)) & 1).reshape(-1).astype(bool)
                out.append((values, mask, bool(head[start, 4]), int(head[start, 0]), int(cycle)))
            start = None
    return out


def tx_bits(frame, sf, mod16):
    """Sent bits of the payload of one transmitted superframe, (symbols, 2, 4)."""
    sel = np.nonzero(frame["sf"] == sf)[0]
    if sel.size != osd_dumps.SF:
        return None
    codes = frame["codes"][:, sel].T
    bits = np.zeros((osd_dumps.SF, 2, 4), dtype=np.int64)
    if mod16:
        # i1 q1 i0 q0, code MSB first
        for b in range(4):
            bits[:, :, b] = (codes >> (3 - b)) & 1
    else:
        bits[:, :, 0] = (codes >> 1) & 1
        bits[:, :, 1] = codes & 1
    return bits


def bit_errors(got, sent, zero_half):
    """Decided bits of the LLRs that differ from the sent ones.

    With zero_half a zero LLR counts as half an error, else it decides 0.
    """
    wrong = (got < 0) != (sent == 1)
    if not zero_half:
        return int(np.sum(wrong))
    return float(np.sum(wrong & (got != 0))) + 0.5 * float(np.sum(got == 0))


def pol_ber(got, mask, frame, sf, mod16):
    """BER of the X and Y polarizations of LLRs placed on sent superframe sf, a zero LLR as
    half an error."""
    nb = got.shape[-1]
    sent = tx_bits(frame, sf, mod16)[mask][:, :, :nb]
    return tuple(bit_errors(got[:, q], sent[:, q], True) / got[:, q].size for q in range(2))


def place(got, mask, frame, mod16, zero_half):
    """(errors, superframe) of the sent superframe that the LLRs match best, or None."""
    nb = got.shape[-1]
    best = None
    for sf in np.unique(frame["sf"]):
        sent = tx_bits(frame, sf, mod16)
        if sent is None:
            continue
        err = bit_errors(got, sent[mask][:, :, :nb], zero_half)
        if best is None or err < best[0]:
            best = (err, int(sf))
    return best


def main(argv=None):
    parser = osd_dumps.arguments(__doc__, ("llr",))
    parser.add_argument("--limit", type=float, default=LIMIT_DB)
    parser.add_argument("--known", action="append", default=[], metavar="penalty:C[,C]")
    args = parser.parse_args(argv)

    try:
        known = Known(args.known, "penalty", "BER", args.nsc)
        subcarriers = osd_dumps.load_case(args.case_dir, args.case, args.nsc, args.p)
        head, llr = osd_dumps.read_llr(args.llr, args.p)
    except DumpError as exc:
        print(f"BER ERROR {exc}")
        return 2

    failed = False
    print(f"BER case {args.case}, P = {args.p}, limit {args.limit} dB")
    for c, sc in enumerate(subcarriers):
        frame = sc["frame"]
        snr_db = float(sc["meta"]["snr_db"])
        mod = sc["mod"]
        errors = 0.0
        bits = 0
        zeros = 0
        placed = []
        for values, mask, mod16, cycle, _ in superframes(head, llr, c, args.p):
            if mod16 != (mod == "16qam"):
                print(f"BER ERROR ctx {c}: superframe at cycle {cycle} has mod16 {int(mod16)}")
                failed = True
                continue
            nb = 4 if mod16 else 2
            got = values[mask][:, :, :nb]
            best = place(got, mask, frame, mod16, zero_half=True)
            if best is None or best[0] / got.size > ALIGN_BER:
                print(f"BER ERROR ctx {c}: superframe at cycle {cycle} matches no sent superframe")
                failed = True
                continue
            errors += best[0]
            bits += got.size
            zeros += int(np.sum(got == 0))
            placed.append(best[1])
        if len(placed) < args.min_sfs:
            print(f"BER FAIL ctx {c}: {len(placed)} whole superframes, {args.min_sfs} needed")
            failed = True
            continue
        ber = errors / bits
        theory = float(osd_theory.ber(mod, snr_db))
        implied = osd_theory.implied_snr_db(mod, max(ber, 1e-9))
        penalty = snr_db - implied
        print(f"BER ctx {c}: {mod} at {snr_db:.2f} dB, superframes {placed}, BER {ber:.4e} "
              f"({errors:.1f} of {bits} bits, {zeros} zero LLRs), theory {theory:.4e}, "
              f"implied SNR {implied:.2f} dB, penalty {penalty:.2f} dB, limit {args.limit} dB, "
              f"{'met' if penalty <= args.limit else 'MISSED'}")
        failed |= known.fails(c, penalty > args.limit, f"{penalty:.3f} dB, limit {args.limit} dB")
    return known.verdict(failed)


if __name__ == "__main__":
    sys.exit(main())
