# ==============================================================================
# osd_dumps.py : readers of stream dumps and case files
# ==============================================================================
"""Shared by the checks that run after a top-level test.

Every reader raises DumpError on a line it cannot parse or a file it cannot
find, so that a check which cannot run fails.
"""

import argparse
import math
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
sys.path.insert(0, str(ROOT / "dv" / "model"))

import osd_chan  # noqa: E402
import osd_float_rx as rx_model  # noqa: E402

SF = osd_chan.SF_SYMBOLS
TRACK = rx_model.TRACK
STS_FIELDS = ("cycle", "ctx", "sf_count", "state", "framed", "cut", "hdr_miss", "mod16",
              "hdr_matches", "snr", "slip_count", "slips", "err_flags", "lock_count",
              "lol_count")


class DumpError(Exception):
    pass


def arguments(doc, need):
    """Command line that run_top.py gives every check, with the dumps in need."""
    parser = argparse.ArgumentParser(description=doc.splitlines()[0])
    parser.add_argument("--case-dir", required=True)
    parser.add_argument("--case", required=True)
    parser.add_argument("--nsc", type=int, required=True)
    parser.add_argument("--p", type=int, required=True)
    parser.add_argument("--ntaps", type=int, required="ntaps" in need)
    parser.add_argument("--sts", required="sts" in need, help="status dump of the test")
    parser.add_argument("--llr", required="llr" in need, help="LLR dump of the test")
    parser.add_argument("--min-sfs", type=int, default=2)
    return parser


# ------------------------------------------------------------------------------
# Stream dumps
# ------------------------------------------------------------------------------
def read_header(path, first):
    path = pathlib.Path(path)
    if not path.is_file():
        raise DumpError(f"{path}: no such dump")
    lines = path.read_text().splitlines()
    if not lines or not lines[0].startswith("#"):
        raise DumpError(f"{path}: no header line")
    names = lines[0][1:].split()
    if names[:len(first)] != list(first):
        raise DumpError(f"{path}: header {names[:len(first)]} is not {list(first)}")
    return names, lines[1:]


def read_sts(path):
    """Status beats as a list of dicts, in dump order."""
    names, lines = read_header(path, STS_FIELDS)
    beats = []
    for number, line in enumerate(lines, start=2):
        words = line.split()
        if len(words) != len(names):
            raise DumpError(f"{path} line {number}: {len(words)} fields, expected {len(names)}")
        try:
            beats.append(dict(zip(names, (int(w) for w in words))))
        except ValueError as exc:
            raise DumpError(f"{path} line {number}: {exc}") from exc
    return beats


def read_llr(path, p):
    """LLR beats as (cycle, ctx, cut, sof, mod16, payload, tlast) and (beats, P, 2, 4)."""
    names, lines = read_header(path, ("cycle", "ctx", "cut", "sof", "mod16", "payload", "tlast"))
    if len(names) != 7 + 8 * p:
        raise DumpError(f"{path}: {len(names) - 7} LLR columns, expected {8 * p} for P = {p}")
    try:
        data = np.array([[int(w) for w in line.split()] for line in lines], dtype=np.int64)
    except ValueError as exc:
        raise DumpError(f"{path}: {exc}") from exc
    if data.size == 0:
        data = np.zeros((0, len(names)), dtype=np.int64)
    if data.ndim != 2 or data.shape[1] != len(names):
        raise DumpError(f"{path}: lines of unequal length")
    return data[:, :7], data[:, 7:].reshape(-1, p, 2, 4)


# ------------------------------------------------------------------------------
# Case files
# ------------------------------------------------------------------------------
def load_case(case_dir, case, nsc, p):
    """Stimulus, transmitted frame and metadata of every subcarrier."""
    subcarriers = []
    for c in range(nsc):
        stem = pathlib.Path(case_dir) / f"{case}.sc{c}"
        for ext in (".stim", ".sym", ".meta"):
            if not stem.with_suffix(stem.suffix + ext).is_file():
                raise DumpError(f"{stem}{ext}: no such case file")
        meta = rx_model.read_meta(f"{stem}.meta")
        if int(meta.get("p", -1)) != p:
            raise DumpError(f"{stem}.meta: made for P = {meta.get('p')}, not {p}")
        valid, samples = osd_chan.read_stim(f"{stem}.stim", p)
        beats = np.stack([samples[:, :2 * p], samples[:, 2 * p:]], axis=1)
        frame = rx_model.read_frame(f"{stem}.sym", meta)
        subcarriers.append(dict(valid=valid, beats=beats, frame=frame, meta=meta,
                                mod=meta["mods"].split(",")[0]))
    return subcarriers


def load_all(args):
    """Case, status beats and LLR beats of a check's command line."""
    subcarriers = load_case(args.case_dir, args.case, args.nsc, args.p)
    head, llr = read_llr(args.llr, args.p)
    return subcarriers, read_sts(args.sts), head, llr


def sf_end_cycles(sc, p):
    """Stimulus line on which the last symbol of every transmitted superframe arrives."""
    frame = sc["frame"]
    ratio = 1.0 + float(sc["meta"].get("ppm", 0.0)) * 1e-6
    beat_line = np.nonzero(sc["valid"] == 1)[0]
    ends = {}
    for sf in np.unique(frame["sf"]):
        last = np.nonzero(frame["sf"] == sf)[0][-1]
        if frame["pos"][last] != SF - 1:
            continue
        beat = int(2 * last * ratio) // (2 * p)
        if beat < beat_line.size:
            ends[int(sf)] = int(beat_line[beat])
    return ends


def faded_sfs(sc):
    """Transmitted superframes that a fade of the case touches (meta key fades)."""
    touched = set()
    words = sc["meta"].get("fades", "")
    for word in words.split(";") if words else []:
        try:
            symbol, length, _ = (float(v) for v in word.split(":"))
        except ValueError as exc:
            raise DumpError(f"fades {words!r} is not SYMBOL:SYMBOLS:DB[;...]") from exc
        span = sc["frame"]["sf"][int(symbol):int(symbol + length)]
        touched.update(int(sf) for sf in np.unique(span))
    return touched


def record_sf(sc, p, cycle):
    """Transmitted superframe of the status record of a cycle, by its timing."""
    return match_sf(cycle, sf_end_cycles(sc, p), status_latency(p), SF // p // 4)


def status_latency(p):
    """Input beat to status beat: osd_tr, osd_mimo, osd_cpr with its lookahead
    beats, osd_demap and the status cycle."""
    return 12 + 8 + 24 + math.ceil(15 / p) + 8 + 1


def match_sf(cycle, ends, latency, tolerance):
    """Transmitted superframe whose end, plus the latency, is nearest the cycle."""
    if not ends:
        return None
    sf = min(ends, key=lambda s: abs(cycle - ends[s] - latency))
    return sf if abs(cycle - ends[sf] - latency) <= tolerance else None


# ------------------------------------------------------------------------------
# Floating-point receiver
# ------------------------------------------------------------------------------
def run_float(subcarriers, p, ntaps, n_cycles=None, **overrides):
    cfg = rx_model.RxCfg(p=p, ntaps=ntaps, nsc=len(subcarriers),
                         mods=tuple(sc["mod"] for sc in subcarriers), **overrides)
    rx = rx_model.Receiver(cfg)
    rx.run([sc["valid"] for sc in subcarriers], [sc["beats"] for sc in subcarriers],
           n_cycles=n_cycles)
    return rx


def framed_beats(lane, frame):
    """Output beats of a floating-point lane placed on the sent frame.

    A beat is placed by the frame origin that the header search found. The
    result is the list of (symbol indices, outputs) of the beats that left
    in TRACK and framed, and the set of sent superframes that any other beat
    touched, or None when the lane never framed or its origin lies more than
    64 symbols from a header.
    """
    head = np.nonzero(frame["pos"] == 0)[0]
    if not lane.framed or head.size == 0:
        return None
    nearest = head[np.argmin(np.abs(head - lane.frame_origin))]
    if abs(nearest - lane.frame_origin) > 64:
        return None
    delta = int(nearest - lane.frame_origin)
    n_sym = frame["sf"].size
    placed = []
    broken = set()
    for stream, out, track, framed in lane.out_sym:
        m = stream + delta + np.arange(lane.p)
        inside = (m >= 0) & (m < n_sym)
        if not inside.any():
            continue
        if not (track and framed):
            broken.update(int(s) for s in np.unique(frame["sf"][m[inside]]))
            continue
        placed.append((m[inside], out[:, inside]))
    return placed, broken


def float_sf_snr(rx, c, frame):
    """Payload SNR per transmitted superframe held wholly in TRACK, as the demapper forms it.

    The SNR is the decision-directed one of the status record: decided
    energy over error energy of the payload symbols of both outputs.
    """
    beats = framed_beats(rx.lanes[c], frame)
    if beats is None:
        return {}
    placed, broken = beats
    sums = {}
    for m, out in placed:
        keep = frame["kind"][m] == osd_chan.KIND_PAYLOAD
        if not keep.any():
            continue
        z = out[:, keep]
        d = rx_model.decide(z, bool(frame["is16"][m[keep]].any()))
        for s in np.unique(frame["sf"][m[keep]]):
            sel = frame["sf"][m[keep]] == s
            acc = sums.setdefault(int(s), [0.0, 0.0, 0])
            acc[0] += float(np.sum(np.abs(d[:, sel]) ** 2))
            acc[1] += float(np.sum(np.abs(z[:, sel] - d[:, sel]) ** 2))
            acc[2] += int(sel.sum())
    whole = {}
    expected = int(np.sum((osd_chan.symbol_kind(np.arange(SF)) == osd_chan.KIND_PAYLOAD)))
    for s, (sig, err, count) in sums.items():
        if s in broken or count != expected:
            continue
        whole[s] = 10 * np.log10(sig / max(err, 1e-30))
    return whole
