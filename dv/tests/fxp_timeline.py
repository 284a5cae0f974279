#!/usr/bin/env python3
# ==============================================================================
# fxp_timeline.py : acquisition steps of the RTL chain and the float model
# ==============================================================================
"""Runs the chained model (through osd_chain_trace) and the floating-point
receiver on the case files of a build and prints, per context, the cycle of
every acquisition step on both, then the values each step ended with.

    python3 dv/tests/fxp_timeline.py --case-dir DIR --case dgd_half \\
        --nsc 2 --p 4 --ntaps 7 --trace build/fxp/osd_chain_trace --sts DUMP

The scoreboard compares the chained model with the RTL stream for stream in
the top-level tests, and --sts checks that this run of the chain placed the
stimulus and the enables as the test did, so its cycles are the RTL's. The
chain runs the register reset values unless --rtl writes others, and
--float NAME=VALUE ... sets fields of the float model's configuration
(RxCfg). make study-fxp runs the three DGD cases of the fixed-point penalty.
"""

import math
import pathlib
import subprocess
import sys

import osd_dumps
from fxp_penalty import float_overrides
from osd_dumps import DumpError, rx_model

STATES = rx_model.STATE_NAMES
RADIUS2 = {"qpsk": 18.0, "16qam": 13.2}


# ------------------------------------------------------------------------------
# Chained model
# ------------------------------------------------------------------------------
# Reset lines and the line of every context's first write in a top-level test
# with +seed=1, so that the chained model takes the stimulus exactly as the
# testbench plays it. Checked with --sts against the test's status dump.
TB_RESET_LINES = 9
TB_ENABLE_LINE = 11
TB_ENABLE_STEP = 12
STATUS_DELAY = 1                  # dump cycle of a status beat after its stimulus line


def chain_events(binary, case_dir, case, subcarriers, p, ntaps, settings=()):
    mod16 = sum(1 << c for c, sc in enumerate(subcarriers) if sc["mod"] == "16qam")
    stims = [str(pathlib.Path(case_dir) / f"{case}.sc{c}.stim") for c in range(len(subcarriers))]
    enables = [f"{c}@{TB_ENABLE_LINE + TB_ENABLE_STEP * c}" for c in range(len(subcarriers))]
    cmd = [str(binary), str(len(subcarriers)), str(p), str(ntaps), str(mod16), *stims,
           f"reset={TB_RESET_LINES}", *enables, *settings]
    run = subprocess.run(cmd, capture_output=True, text=True)
    if run.returncode != 0:
        raise DumpError(f"{binary} exited with {run.returncode}: {run.stderr.strip()}")
    events = [dict(states=[], reports=[], freq=[], framed=None, windows=[], shifts=0,
                   orth=0, dd_at_track=None, status=[]) for _ in subcarriers]
    for number, line in enumerate(run.stdout.splitlines(), start=1):
        words = line.split()
        if not words or words[0] != "TRACE":
            raise DumpError(f"trace line {number} not understood: {line}")
        cycle, c, kind = int(words[1]), int(words[2]), words[3]
        ev = events[c]
        if kind == "state":
            ev["states"].append((cycle, STATES[int(words[4])]))
            if int(words[4]) == rx_model.TRACK and ev["dd_at_track"] is None:
                ev["dd_at_track"] = int(words[6])
        elif kind == "report":
            ev["reports"].append((cycle, int(words[4]), int(words[5]), int(words[7]), float(words[11])))
        elif kind == "freq":
            ev["freq"].append((cycle, int(words[4])))
        elif kind == "framed":
            if int(words[4]) and ev["framed"] is None:
                ev["framed"] = (cycle, int(words[6]), int(words[8]), int(words[9]))
        elif kind == "window":
            ev["windows"].append((cycle, float(words[4]), int(words[6])))
        elif kind == "status":
            ev["status"].append((cycle + STATUS_DELAY, c, *(int(w) for w in words[4:])))
        elif kind == "shift":
            ev["shifts"] += 1
        elif kind == "orth":
            ev["orth"] += 1
        elif kind != "sing_done":
            raise DumpError(f"trace line {number}: unknown event {kind}")
    return events


# ------------------------------------------------------------------------------
# Floating-point receiver
# ------------------------------------------------------------------------------
class FloatTrace:
    """on_cycle hook of the float receiver that keeps the same events."""

    def __init__(self, nsc):
        self.events = [dict(reports=[], freq=[], framed=None, shifts=0, orth=0,
                            dd_at_track=None, flips=0) for _ in range(nsc)]
        self.updates = [0] * nsc
        self.nco = [0.0] * nsc
        self.state = [rx_model.OFF] * nsc

    def __call__(self, rx, cycle):
        for c, ev in enumerate(self.events):
            lane = rx.lanes[c]
            ctx = rx.ctxs[c]
            if rx.engine.updates[c] != self.updates[c]:
                self.updates[c] = int(rx.engine.updates[c])
                mod = rx.cfg.mods[c]
                energy = rx.engine.err_energy[c] * 256 * RADIUS2[mod] ** 2
                instant = lane.pos + 2 * lane.p * ctx["beats_in"] - lane.buf.shape[1]
                ev["reports"].append((cycle, energy, 1, ctx["settle"], instant % 2))
            if lane.nco_acq != self.nco[c]:
                self.nco[c] = lane.nco_acq
                ev["freq"].append((cycle, int(round(lane.nco_acq * 2.0 ** 32))))
            if lane.framed and ev["framed"] is None:
                ev["framed"] = (cycle, int(lane.swap), int(lane.quad[0]), int(lane.quad[1]))
            if rx.state[c] != self.state[c]:
                if rx.state[c] == rx_model.TRACK and ev["dd_at_track"] is None:
                    ev["dd_at_track"] = ctx["sync_at_track"]
                if rx.state[c] == rx_model.CMA:
                    ev["framed"] = None
                self.state[c] = rx.state[c]
            ev["orth"] = ctx["sing_orders"]
            ev["flips"] = ctx["parity_flips"]
        return False


def float_events(subcarriers, p, ntaps, n_cycles, overrides):
    hook = FloatTrace(len(subcarriers))
    cfg = rx_model.RxCfg(p=p, ntaps=ntaps, nsc=len(subcarriers),
                         mods=tuple(sc["mod"] for sc in subcarriers), **overrides)
    rx = rx_model.Receiver(cfg)
    rx.run([sc["valid"] for sc in subcarriers], [sc["beats"] for sc in subcarriers],
           n_cycles=n_cycles, on_cycle=hook)
    for c, ev in enumerate(hook.events):
        ev["states"] = list(rx.log[c])
        ev["windows"] = [(t, snr, int(snr >= cfg.snr_thresh_db[cfg.mods[c]]))
                         for t, snr in rx.ctxs[c].get("window_log", [])]
    return hook.events, rx


# ------------------------------------------------------------------------------
# Table
# ------------------------------------------------------------------------------
def first_entry(states, name, after=0):
    for cycle, state in states:
        if state == name and cycle >= after:
            return cycle
    return None


def settle_start(reports, start, end):
    """First report of the run of reports below threshold that ended CMA."""
    first = None
    for cycle, _, n, settle, *_ in reports:
        if cycle < start or (end is not None and cycle >= end):
            continue
        if settle == 0:
            first = None
        elif first is None or settle <= n:
            first = cycle
    return first


def cma_updates_taken(reports, start, end):
    return sum(n for cycle, _, n, *_ in reports if start <= cycle < (end or math.inf))


def instant_at(reports, cycle):
    """Sampling instant of the lane, modulo one symbol, at the last report before the cycle."""
    before = [r[4] for r in reports if cycle is not None and r[0] <= cycle]
    return f"{before[-1]:.2f}" if before else "-"


def fmt(value, width=8):
    return f"{'-' if value is None else value:>{width}}"


def steps(ev):
    """Cycles of the acquisition steps of the last attempt that reached TRACK, or of the last."""
    states = ev["states"]
    track = first_entry(states, "TRACK")
    cmas = [t for t, s in states if s == "CMA" and (track is None or t <= track)]
    cma = cmas[-1] if cmas else None
    foe = first_entry(states, "FOE", cma or 0)
    sync = first_entry(states, "SYNC", cma or 0)
    below = settle_start(ev["reports"], cma, foe) if cma is not None else None
    framed = ev["framed"][0] if ev["framed"] else None
    return dict(attempts=len([s for _, s in states if s == "CMA"]),
                backoffs=len([s for _, s in states if s == "BACKOFF"]),
                cma=cma, below=below, foe=foe, sync=sync, framed=framed, track=track)


def print_context(c, mod, rtl, flt, p):
    cycles_per_sf = osd_dumps.SF / p / 0.9766
    a = steps(rtl)
    b = steps(flt)
    print(f"ctx {c} ({mod})")
    print(f"  {'step':<26}{'RTL':>8}{'float':>8}{'float-RTL':>10}{'RTL sf':>8}{'float sf':>9}")
    for key, label in (("cma", "CMA entry (last attempt)"), ("below", "settle run start"),
                       ("foe", "FOE entry"), ("sync", "SYNC entry"), ("framed", "header found"),
                       ("track", "TRACK entry")):
        x, y = a[key], b[key]
        delta = y - x if x is not None and y is not None else None
        sf = [f"{v / cycles_per_sf:.2f}" if v is not None else "-" for v in (x, y)]
        print(f"  {label:<26}{fmt(x)}{fmt(y)}{fmt(delta, 10)}{sf[0]:>8}{sf[1]:>9}")
    for label, key in (("attempts (CMA entries)", "attempts"), ("backoffs", "backoffs")):
        print(f"  {label:<26}{a[key]:>8}{b[key]:>8}")
    settle = [cma_updates_taken(e["reports"], s["below"] or math.inf, s["foe"])
              for e, s in ((rtl, a), (flt, b))]
    print(f"  {'CMA updates of the run':<26}{settle[0]:>8}{settle[1]:>8}")
    total = [cma_updates_taken(e["reports"], s["cma"] or 0, s["foe"]) for e, s in ((rtl, a), (flt, b))]
    print(f"  {'CMA updates in all':<26}{total[0]:>8}{total[1]:>8}")
    instants = [instant_at(e["reports"], s["foe"]) for e, s in ((rtl, a), (flt, b))]
    print(f"  {'sampling instant at FOE':<26}{instants[0]:>8}{instants[1]:>8}")
    print(f"  {'orthogonalizations':<26}{rtl['orth']:>8}{flt['orth']:>8}")
    print(f"  {'parity restarts':<26}{'-':>8}{flt['flips']:>8}")
    words = [" ".join(str(w) for _, w in e["freq"]) or "-" for e in (rtl, flt)]
    print(f"  {'frequency words':<26}{words[0]:>8}   float {words[1]}")
    heads = [("swap %d quad %d %d" % e["framed"][1:]) if e["framed"] else "-" for e in (rtl, flt)]
    print(f"  {'header':<26}RTL {heads[0]}, float {heads[1]}")
    print(f"  {'row shifts':<26}{rtl['shifts']:>8}{'-':>8}")
    print(f"  {'updates in SYNC at TRACK':<26}{fmt(rtl['dd_at_track'])}{fmt(flt['dd_at_track'])}")
    windows = [" ".join(f"{snr:.2f}{'' if ok else '(fail)'}" for _, snr, ok in e["windows"]) or "-"
               for e in (rtl, flt)]
    print(f"  {'SNR windows dB':<26}RTL {windows[0]}, float {windows[1]}")
    return a, b


def energy_table(c, rtl, flt, start, every):
    """Engine error energy of both, sampled at the same cycles, in EN units."""
    print(f"ctx {c} error energy (EN units, 13824 is the reset threshold)")
    print(f"  {'cycle':>7}{'RTL':>9}{'float':>9}")
    for t in range(start, start + 40 * every, every):
        x = [e for e in rtl["reports"] if e[0] <= t]
        y = [e for e in flt["reports"] if e[0] <= t]
        if not x and not y:
            continue
        print(f"  {t:>7}{fmt(x[-1][1] if x else None, 9)}"
              f"{fmt(int(y[-1][1]) if y else None, 9)}")


# Status fields that place the chain's run on the RTL's. The others are
# compared and printed, but the testbench's scoreboard owns them.
PLACING = ("cycle", "ctx", "sf_count", "state", "framed", "cut", "snr", "lock_count", "lol_count")


def check_status(rtl, beats):
    """Status beats of the chained model against the RTL's dump, over the dump's beats."""
    ok = True
    for c, ev in enumerate(rtl):
        dump = [b for b in beats if b["ctx"] == c]
        chain = [dict(zip(osd_dumps.STS_FIELDS, beat)) for beat in ev["status"][:len(dump)]]
        if len(chain) < len(dump):
            print(f"TIMELINE ctx {c}: the chain has {len(chain)} status beats, the RTL dump {len(dump)}")
            ok = False
        others = set()
        for index, (x, y) in enumerate(zip(chain, dump)):
            wrong = [name for name in osd_dumps.STS_FIELDS if x[name] != y[name]]
            others.update(name for name in wrong if name not in PLACING)
            if any(name in PLACING for name in wrong):
                print(f"TIMELINE ctx {c}: status beat {index} differs in {' '.join(wrong)}: "
                      f"chain {x}, RTL {y}")
                ok = False
                break
        else:
            note = f", except {' '.join(sorted(others))}" if others else ""
            print(f"TIMELINE ctx {c}: the chain's {len(dump)} status beats match the RTL dump{note}")
    return ok


def write_status(rtl, path, last_cycle):
    """The chain's status beats up to a cycle, as the testbench's status dump."""
    lines = sorted(beat for ev in rtl for beat in ev["status"] if beat[0] <= last_cycle)
    with open(path, "w") as out:
        out.write("# " + " ".join(osd_dumps.STS_FIELDS) + "\n")
        for beat in lines:
            out.write(" ".join(str(v) for v in beat) + "\n")
    print(f"TIMELINE {len(lines)} status beats of the chain written to {path}")


def main(argv=None):
    parser = osd_dumps.arguments(__doc__, ("ntaps",))
    # --sts, the test's status dump, checks that the chain ran as the RTL did
    parser.add_argument("--trace", required=True, help="osd_chain_trace binary")
    parser.add_argument("--float", nargs="*", default=[], dest="float_cfg", metavar="NAME=VALUE")
    parser.add_argument("--rtl", nargs="*", default=[], metavar="OFFSET=VALUE",
                        help="context registers written before enable, page offset in hex")
    parser.add_argument("--write-sts", metavar="FILE",
                        help="write the chain's status beats up to --cycles as a status dump")
    parser.add_argument("--cycles", type=int, default=None, help="cycles to run, all when not given")
    parser.add_argument("--energy", type=int, default=0,
                        help="print the error energy every N cycles from CMA entry")
    args = parser.parse_args(argv)

    try:
        subcarriers = osd_dumps.load_case(args.case_dir, args.case, args.nsc, args.p)
        overrides = float_overrides(args.float_cfg)
        rtl = chain_events(args.trace, args.case_dir, args.case, subcarriers, args.p, args.ntaps,
                           args.rtl)
        beats = osd_dumps.read_sts(args.sts) if args.sts else None
    except DumpError as exc:
        print(f"TIMELINE ERROR {exc}")
        return 2
    if args.write_sts:
        write_status(rtl, args.write_sts, args.cycles if args.cycles is not None else math.inf)
    flt, _ = float_events(subcarriers, args.p, args.ntaps, args.cycles, overrides)
    names = " ".join(f"{k}={v}" for k, v in overrides.items()) or "its defaults"
    print(f"TIMELINE case {args.case}, P = {args.p}, {args.ntaps} taps, float model with {names}")
    print(f"RTL registers {' '.join(args.rtl) or 'at reset'}")
    print("cycles are stimulus lines, sf the same in superframes of input")
    matched = check_status(rtl, beats) if beats is not None else None
    if beats is None:
        print("TIMELINE no status dump given, so the chain is not checked against the RTL")
    for c, sc in enumerate(subcarriers):
        print_context(c, sc["mod"], rtl[c], flt[c], args.p)
        if args.energy:
            energy_table(c, rtl[c], flt[c], 0, args.energy)
    missing = [c for c in range(len(subcarriers))
               if first_entry(rtl[c]["states"], "TRACK") is None
               or first_entry(flt[c]["states"], "TRACK") is None]
    if missing:
        print(f"TIMELINE contexts without TRACK on one receiver: {missing}")
    if matched is False:
        print("TIMELINE FAILED: the chain did not run as the RTL did")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
