#!/usr/bin/env python3
# ==============================================================================
# tap_response.py : tap centroid response to a timing step
# ==============================================================================
"""Step response of the tap centroid on the floating-point receiver.

A case runs alone on one subcarrier until a given number of cycles after it
enters TRACK (or CMA). The timing is then moved by a fraction of a sample,
the timing loops and the centroid term are frozen, and the energy centroid
of the engine's master taps is recorded. The time constant is the time the
centroid takes to cover 1 - 1/e of its final move. When the record is too
short for a fit, the largest move gives a lower bound of the time constant.
Not part of make test-py.

    python3 dv/unit/osd_upd/tap_response.py [--case dgd_half_psp0:0] [--state track]
"""

import argparse
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))
sys.path.insert(0, str(ROOT / "dv" / "tests"))
import gen_cases  # noqa: E402
import osd_chan  # noqa: E402
import osd_float_rx as rx_model  # noqa: E402

P = 8


# ------------------------------------------------------------------------------
# One run
# ------------------------------------------------------------------------------
def step_response(case, sc, state, settle, step, length, every, superframes):
    cfg = gen_cases.case_cfg(case, sc, superframes)
    stim = osd_chan.make_stimulus(cfg, P)
    rx_cfg = rx_model.RxCfg(p=P, nsc=1, mods=(cfg.mods[0],))
    target = dict(track=rx_model.TRACK, cma=rx_model.CMA)[state]
    run = dict(entered=None, stepped=None, trace=[], reports=0)

    def hook(rx, cycle):
        lane = rx.lanes[0]
        if run["entered"] is None:
            if rx.state[0] == target:
                run["entered"] = cycle
            return False
        if run["stepped"] is None:
            if cycle < run["entered"] + settle:
                return False
            # Freeze the loops so that only the taps answer the step
            rx_cfg.tr_kp = rx_cfg.tr_ki = rx_cfg.tr_kp_acq = rx_cfg.tr_ki_acq = 0.0
            rx_cfg.cent_kp = rx_cfg.cent_ki = 0.0
            lane.tr_prop = 0.0
            lane.tr_freq = lane.tr_int
            run["start"] = lane.centroid(rx.engine.master[0])
            lane.tr_adjust += step
            run["stepped"] = cycle
            run["state_at_step"] = rx.state[0]
            return False
        if (cycle - run["stepped"]) % every == 0:
            run["trace"].append((cycle - run["stepped"],
                                 lane.centroid(rx.engine.master[0]) - run["start"],
                                 rx.state[0]))
        return cycle - run["stepped"] >= length

    rx_model.run_stimuli([stim], rx_cfg, on_cycle=hook)
    return run


def bound(trace, step):
    """Lower bound of a first-order time constant from the largest move.

    While t is well below tau the move is about |step| t / tau, so a move of
    at most m over the record of length T gives tau >= |step| T / m.
    """
    length = trace[-1][0]
    largest = max(abs(d) for _, d, _ in trace)
    slope = sum(t * d for t, d, _ in trace) / max(sum(t * t for t, _, _ in trace), 1)
    return abs(step) * length / max(largest, 1e-9), slope, largest


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", default="dgd_half_psp0:0", help="case:subcarrier")
    parser.add_argument("--state", default="track", choices=("track", "cma"))
    parser.add_argument("--settle", type=int, default=4096, help="cycles in the state")
    parser.add_argument("--step", type=float, default=0.25, help="timing step in samples")
    parser.add_argument("--length", type=int, default=32768, help="cycles recorded")
    parser.add_argument("--every", type=int, default=256, help="cycles between samples")
    parser.add_argument("--superframes", type=int, default=None,
                        help="stimulus length, the case's own when not given")
    args = parser.parse_args()
    case, sc = args.case.split(":")
    run = step_response(case, int(sc), args.state, args.settle, args.step, args.length,
                        args.every, args.superframes)
    if run["stepped"] is None or not run["trace"]:
        print(f"{args.case}: state {args.state} not reached or held, no response measured")
        return 1
    left = [s for _, _, s in run["trace"] if s != run["state_at_step"]]
    for t, d, _ in run["trace"][:: max(1, len(run["trace"]) // 12)]:
        print(f"  {t:7d} cycles  centroid move {d:+.4f} taps")
    tau, slope, largest = bound(run["trace"], args.step)
    print(f"{args.case} {args.state}: step {args.step:+.3f} sample at cycle {run['stepped']}, "
          f"{run['trace'][-1][0]} cycles recorded, largest centroid move {largest:.4f} taps, "
          f"fitted slope {slope:+.2e} taps per cycle, time constant at least {tau:.0f} cycles"
          + (f", left the state in {len(left)} samples" if left else ""))
    return 0


if __name__ == "__main__":
    sys.exit(main())
