# ==============================================================================
# test_osd_cases.py : floating-point receiver on the named corner cases
# ==============================================================================
"""Each corner case of the case list runs alone on one subcarrier (P = 8).

The receiver must reach TRACK within the lone acquisition target of 32,768
symbols and then hold an output SNR within 1.5 dB of the channel SNR.

The cases of a DGD of T/2 at +-100 ppm must in addition hold frame lock for
eight whole superframes after TRACK. CI runs two of them here, and
test_osd_dgd_matrix.py runs all twelve.
"""

import pathlib
import sys

import numpy as np
import pytest

import osd_chan
import osd_float_rx as rx_model

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "tests"))
import gen_cases  # noqa: E402
import osd_dumps  # noqa: E402

P = 8
SF = osd_chan.SF_SYMBOLS

# ------------------------------------------------------------------------------
# Targets
# ------------------------------------------------------------------------------
ACQ_TARGET   = 32768           # lone acquisition, symbols
HELD_SFS     = 8               # whole superframes held after TRACK
HDR_THRESH   = 96              # header matches of 128, reset value of hdr_thresh
SF_BER_LIMIT = 0.05            # a wrong quadrant or frame gives 0.25 or more


@pytest.mark.parametrize("case,sc", [
    ("edge_rs8", 0),
    ("edge_rs8", 1),
    ("pol_singular", 0),
    ("dgd_half", 0),
    pytest.param("rot50k_after_dgd", 0, marks=pytest.mark.xfail(
        reason="known issue: 16QAM at DGD of T/2 tracks about 2.2 dB below the channel SNR")),
])
def test_case_acquires_and_holds(case, sc):
    cfg = gen_cases.case_cfg(case, sc, superframes=4)
    stim = osd_chan.make_stimulus(cfg, P)
    rx = rx_model.run_stimuli([stim], rx_model.RxCfg(p=P, nsc=1, mods=(cfg.mods[0],)))
    ctx = rx.ctxs[0]
    track = ctx["track_symbols"]
    score = {}
    if track is not None:
        score = rx_model.evaluate(rx, 0, stim["chan"]["frame"], first_symbol=track + SF // 2)
    print(f"\n{case} sc{sc} ({cfg.mods[0]}, {cfg.snr_db} dB): states {rx.log[0]}, "
          f"TRACK after {track} symbols, orthogonalise orders {ctx['sing_orders']}, "
          f"output SNR {score.get('snr_fit_db', float('nan')):.2f} dB, "
          f"BER {score.get('ber', float('nan')):.3e} of {score.get('bits', 0)} bits")
    assert track is not None and track <= 32768
    assert score["snr_fit_db"] > cfg.snr_db - 1.5


# ------------------------------------------------------------------------------
# DGD of T/2 at +-100 ppm: acquisition and held frame lock
# ------------------------------------------------------------------------------
def held_superframes(rx, c, frame):
    """Scores of every sent superframe whose symbols all left in TRACK and framed.

    A superframe is placed by the frame origin that the header search found,
    so a symbol slip of the timing loop shows as failed headers and a BER
    near one half from there on.
    """
    lane = rx.lanes[c]
    beats = osd_dumps.framed_beats(lane, frame)
    if beats is None:
        return {}
    placed, broken = beats
    mod16 = lane.mod16
    sums = {}
    for m, z in placed:
        kind = frame["kind"][m]
        codes = frame["codes"][:, m]
        for s in np.unique(frame["sf"][m]):
            sel = frame["sf"][m] == s
            acc = sums.setdefault(int(s), dict(symbols=0, hdr=0, sig=0.0, err=0.0,
                                               bit_errors=0, bits=0))
            acc["symbols"] += int(sel.sum())
            hdr = sel & (kind == osd_chan.KIND_HEADER)
            acc["hdr"] += int(np.sum(rx_model.quad_code(z[:, hdr]) == (codes[:, hdr] & 3)))
            pay = sel & (kind == osd_chan.KIND_PAYLOAD)
            zp = z[:, pay]
            d = rx_model.decide(zp, mod16)
            acc["sig"] += float(np.sum(np.abs(d) ** 2))
            acc["err"] += float(np.sum(np.abs(zp - d) ** 2))
            sent = codes[:, pay] if mod16 else codes[:, pay] & 3
            got = rx_model.code_bits(rx_model.symbol_code(d, mod16), mod16)
            acc["bit_errors"] += int(np.sum(got != rx_model.code_bits(sent, mod16)))
            acc["bits"] += got.size
    whole = {}
    for s, acc in sorted(sums.items()):
        if s in broken or acc["symbols"] != SF:
            continue
        whole[s] = dict(hdr=acc["hdr"], snr_db=10 * np.log10(acc["sig"] / max(acc["err"], 1e-30)),
                        ber=acc["bit_errors"] / max(acc["bits"], 1))
    return whole


def run_dgd_case(case, sc):
    """Runs one subcarrier of a DGD case until eight superframes after TRACK are out."""
    cfg = gen_cases.case_cfg(case, sc)
    stim = osd_chan.make_stimulus(cfg, P)
    rx_cfg = rx_model.RxCfg(p=P, nsc=1, mods=(cfg.mods[0],))
    seen = dict(slips_at_track=None)

    # Stop once the last held superframe has left the lane, or early when
    # TRACK is far out of reach, to keep the run short.
    def stop(rx, cycle):
        if cycle % 512:
            return False
        ctx = rx.ctxs[0]
        if seen["slips_at_track"] is None and ctx["track_symbols"] is not None:
            seen["slips_at_track"] = rx.lanes[0].slip_count
        symbols = ctx["beats_in"] * P
        if ctx["track_symbols"] is None:
            return symbols > 2 * ACQ_TARGET
        return symbols > ctx["track_symbols"] + (HELD_SFS + 1) * SF + 1024

    rx = rx_model.run_stimuli([stim], rx_cfg, on_cycle=stop)
    ctx = rx.ctxs[0]
    lane = rx.lanes[0]
    frame = stim["chan"]["frame"]
    track = ctx["track_symbols"]
    if seen["slips_at_track"] is None and track is not None:
        seen["slips_at_track"] = lane.slip_count
    whole = held_superframes(rx, 0, frame) if track is not None else {}
    after = [s for s in whole if s > (cfg.start_symbol + track) // SF] if track else []
    # consecutive held superframes from the first whole one after TRACK
    run = []
    for s in after:
        if run and s != run[-1] + 1:
            break
        score = whole[s]
        if (score["hdr"] < HDR_THRESH or score["ber"] > SF_BER_LIMIT
                or score["snr_db"] < rx_cfg.snr_thresh_db[cfg.mods[0]]):
            break
        run.append(s)
    score = {}
    if track is not None:
        score = rx_model.evaluate(rx, 0, frame, first_symbol=track + SF // 2)
    left_track = [name for cycle, name in rx.log[0]
                  if ctx["track_cycle"] is not None and cycle > ctx["track_cycle"]]
    slips = None if track is None else lane.slip_count - seen["slips_at_track"]
    return dict(cfg=cfg, track=track, whole=whole, after=after, held=run, slips=slips,
                left_track=left_track, score=score, log=rx.log[0],
                integ_ppm=lane.tr_int * 1e6)


def check_dgd_case(case, sc):
    r = run_dgd_case(case, sc)
    cfg = r["cfg"]
    print(f"\n{case} sc{sc} ({cfg.mods[0]}, {cfg.snr_db} dB, psp "
          f"{np.degrees(cfg.psp_theta):.1f} deg, {cfg.ppm:+.0f} ppm): states {r['log']}")
    print(f"  TRACK after {r['track']} symbols (target {ACQ_TARGET}), "
          f"held {len(r['held'])} of {len(r['after'])} whole superframes after TRACK "
          f"(need {HELD_SFS}), pilot slips after TRACK {r['slips']}, "
          f"integrator {r['integ_ppm']:+.1f} ppm")
    for s in r["after"]:
        w = r["whole"][s]
        print(f"  superframe {s}: header {w['hdr']}/128, SNR {w['snr_db']:.2f} dB, "
              f"BER {w['ber']:.3e}")
    print(f"  output SNR {r['score'].get('snr_fit_db', float('nan')):.2f} dB, "
          f"BER {r['score'].get('ber', float('nan')):.3e}")
    assert r["track"] is not None and r["track"] <= ACQ_TARGET
    assert not r["left_track"]
    assert len(r["held"]) >= HELD_SFS
    assert r["slips"] == 0
    return r


# Both modulations, both signs of the offset, principal states at 45 degrees
@pytest.mark.parametrize("case,sc", [
    ("dgd_half_psp45", 0),
    ("dgd_half_psp45", 1),
])
def test_dgd_half_holds(case, sc):
    check_dgd_case(case, sc)
