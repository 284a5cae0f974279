# ==============================================================================
# test_osd_cases.py : floating-point receiver on the named corner cases
# ==============================================================================
"""Each corner case of the case list runs alone on one subcarrier (P = 8).

The receiver must reach TRACK within the lone acquisition target of 32,768
symbols and then hold an output SNR within 1.5 dB of the channel SNR.
"""

import pathlib
import sys

import pytest

import osd_chan
import osd_float_rx as rx_model

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent.parent / "tests"))
import gen_cases  # noqa: E402

P = 8
SF = osd_chan.SF_SYMBOLS


@pytest.mark.parametrize("case,sc", [
    ("edge_rs8", 0),
    ("edge_rs8", 1),
    ("pol_singular", 0),
    pytest.param("dgd_half", 0, marks=pytest.mark.xfail(
        reason="known issue: the timing loop drifts at DGD of T/2 and frame lock is lost")),
    pytest.param("rot50k_after_dgd", 0, marks=pytest.mark.xfail(
        reason="known issue: the timing loop drifts at DGD of T/2 and frame lock is lost")),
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
