#!/usr/bin/env python3
# ==============================================================================
# acq_study.py : acquisition times of the chained model, state by state
# ==============================================================================
"""Runs the chained model (osd_chain_trace) on acquisition cases, every
context alone and all contexts at once, at several enable times and seeds,
and prints for every run the symbols from enable to each acquisition step.

    python3 dv/tests/acq_study.py --trace build/fxp/osd_chain_trace \\
        --out build/acq acq_dgd_half acq_singular

A case name <case>-r<k> moves every channel seed by 10000 k, as in the
top-level test list. The enable time moves the header against the end of
CMA, which decides most of the spread of the times. --set writes a context
register before the enable, which also moves the enable by three cycles.
"""

import argparse
import concurrent.futures
import copy
import pathlib
import re
import subprocess
import sys

import gen_cases

STATES = {0: "OFF", 1: "CMA", 2: "FOE", 3: "SYNC", 4: "TRACK", 5: "BACKOFF"}
STEPS = ("FOE", "SYNC", "framed", "TRACK")
LONE_TARGET = 32768
ALL_TARGET = 65536
RESEEDED = re.compile(r"(\w+)-r(\d+)")


def make_case(name, args):
    if (args.out / f"{name}.sc0.stim").exists():
        return
    match = RESEEDED.fullmatch(name)
    if match:
        base, k = match.groups()
        case = copy.deepcopy(gen_cases.CASES[base])
        for entry in case["subcarriers"]:
            entry["seed"] += 10000 * int(k)
        gen_cases.CASES[name] = case
    gen_cases.write_case(name, args.nsc, args.p, args.out)


def valid_counts(path):
    counts = [0]
    with open(path) as stim:
        for line in stim:
            counts.append(counts[-1] + (line[0] == "1"))
    return counts


def run(case, contexts, start, args):
    """Events of every traced context as (symbols since enable, event)."""
    stims = [str(args.out / f"{case}.sc{c}.stim") for c in range(args.nsc)]
    mod16 = 0
    for c in range(args.nsc):
        meta = (args.out / f"{case}.sc{c}.meta").read_text()
        if re.search(r"^mods .*16qam", meta, re.M):
            mod16 |= 1 << c
    cmd = [str(args.trace), str(args.nsc), str(args.p), str(args.ntaps), str(mod16), *stims,
           "reset=5", f"slot={args.slot_cycles}", f"lead={args.lead}"]
    cmd += [f"{c}@{start if c in contexts else 1 << 40}" for c in range(args.nsc)]
    cmd += args.set
    out = subprocess.run(cmd, capture_output=True, text=True, check=True).stdout
    counts = {c: valid_counts(stims[c]) for c in contexts}
    events = {c: [] for c in contexts}
    enable = {}
    state = {}
    parity = {}
    for line in out.splitlines():
        field = line.split()
        if not field or field[0] != "TRACE" or int(field[2]) not in contexts:
            continue
        cycle, c, kind = int(field[1]), int(field[2]), field[3]
        what = None
        if kind == "state":
            state[c] = STATES[int(field[4])]
            what = state[c]
            if what == "CMA":
                enable.setdefault(c, cycle)
        elif kind == "report":
            flip = parity.get(c)
            parity[c] = field[field.index("parity") + 1]
            if state.get(c) == "CMA" and flip is not None and flip != parity[c]:
                what = "restart"
        elif kind in ("orth", "shift", "framed"):
            what = kind
        if what is None or c not in enable:
            continue
        beats = counts[c][min(cycle, len(counts[c]) - 1)] - counts[c][enable[c]]
        events[c].append((beats * args.p, what))
    return events


def summary(case, c, mode, start, events):
    first = {}
    count = {"CMA": 0, "restart": 0, "orth": 0, "shift": 0}
    for symbols, what in events:
        if what in STEPS and what not in first:
            first[what] = symbols
        if what in count:
            count[what] += 1
    steps = " ".join(f"{s} {first.get(s, '-'):>6}" for s in STEPS)
    extra = (f"attempts {count['CMA']} restarts {count['restart']} orth {count['orth']} "
             f"shifts {count['shift']}")
    print(f"{case:22s} ctx {c} {mode:4s} enable {start:5d}  {steps}  {extra}", flush=True)
    return first.get("TRACK")


def report(label, times, target):
    done = sorted(t for t in times if t is not None)
    missed = sum(1 for t in times if t is None or t > target)
    if not done:
        print(f"{label}: {len(times)} runs, none in TRACK")
        return missed
    print(f"{label}: {len(times)} runs, median {done[len(done) // 2]}, 90th percentile "
          f"{done[int(0.9 * (len(done) - 1))]}, largest {done[-1]}, above {target}: {missed}")
    return missed


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("cases", nargs="+")
    parser.add_argument("--trace", type=pathlib.Path, required=True)
    parser.add_argument("--out", type=pathlib.Path, required=True)
    parser.add_argument("--nsc", type=int, default=4)
    parser.add_argument("--p", type=int, default=8)
    parser.add_argument("--ntaps", type=int, default=11)
    parser.add_argument("--slot-cycles", type=int, default=16)
    parser.add_argument("--lead", type=int, default=4)
    parser.add_argument("--starts", default="40,400,800", help="enable lines, comma separated")
    parser.add_argument("--modes", default="lone,all")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--set", action="append", default=[], metavar="OFFSET=VALUE",
                        help="context register written before the enable, page offset in hex")
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)
    for name in args.cases:
        make_case(name, args)

    runs = []
    for start in (int(s) for s in args.starts.split(",")):
        for case in args.cases:
            if "lone" in args.modes:
                runs += [(case, [c], start, "lone") for c in range(args.nsc)]
            if "all" in args.modes:
                runs.append((case, list(range(args.nsc)), start, "all"))
    times = {"lone": [], "all": []}
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        futures = [pool.submit(run, case, contexts, start, args) for case, contexts, start, _ in runs]
        for (case, contexts, start, mode), future in zip(runs, futures):
            events = future.result()
            for c in contexts:
                times[mode].append(summary(case, c, mode, start, events[c]))
    missed = 0
    if times["lone"]:
        missed += report("lone", times["lone"], LONE_TARGET)
    if times["all"]:
        missed += report("all at once", times["all"], ALL_TARGET)
    return 1 if missed else 0


if __name__ == "__main__":
    sys.exit(main())
