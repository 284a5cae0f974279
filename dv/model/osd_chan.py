# ==============================================================================
# osd_chan.py : subcarrier transmitter, fiber channel and channelizer model
# ==============================================================================
"""Dual-polarization subcarrier stimulus for osd.

Every random draw comes from a generator spawned from the case seed, so a
case is fixed by its seed and parameters alone.  Symbols are in grid units
(D = 1).  The SNR is Es/N0 per polarization with Es the mean payload symbol
energy.  The carrier offset and phase noise are applied after the matched
filter, which stands for a channelizer filter wide enough to pass the offset
subcarrier.  The channel steps and the case file formats are given in the
osd channel stimulus document.
"""

import dataclasses
import math

import numpy as np
from scipy import signal as sps_signal

from osd_frame import HDR_X, HDR_Y, PILOT_X, PILOT_Y

# ------------------------------------------------------------------------------
# Constants
# ------------------------------------------------------------------------------
RS_HZ        = 3.125e9
SPS          = 2
SF_SYMBOLS   = 8192
HDR_SYMBOLS  = 64
PILOT_SPACE  = 32
ROLLOFF      = 0.2
RRC_SPAN     = 32
TARGET_RMS   = 90.0
IN_MAX       = 255
IN_MIN       = -256
GAPS_PER_128 = 3
KIND_HEADER  = 0
KIND_PILOT   = 1
KIND_PAYLOAD = 2

GRAY_LEVEL = np.array([3.0, 1.0, -3.0, -1.0])  # index = 2-bit code b1 b0


# ------------------------------------------------------------------------------
# Case description
# ------------------------------------------------------------------------------
@dataclasses.dataclass
class ChanCfg:
    seed: int = 1
    mods: tuple = ("qpsk",)          # modulation per superframe, last repeats
    n_symbols: int = 4 * SF_SYMBOLS
    start_symbol: int = 0            # position in superframe 0 of symbol 0
    snr_db: float = None             # None for no noise
    linewidth_hz: float = 0.0        # combined linewidth
    freq_hz: float = 0.0             # carrier offset
    dgd_symbols: float = 0.0         # DGD in symbol periods
    psp_theta: float = 0.0           # principal-state azimuth, pi/4 for equal
    psp_phi: float = 0.0             # principal-state ellipticity phase
    rot_rate: float = 0.0            # Jones rotation angle rate, rad/s
    rot_angle: float = 0.0           # rotation angle at t = 0
    rot_place: str = "after"         # "before" or "after" the DGD
    jones: tuple = None              # fixed 2x2 Jones matrix, after all else
    ppm: float = 0.0                 # receiver sample clock offset
    jumps: tuple = ()                # (symbol, rad) carrier phase steps
    freq_steps: tuple = ()           # (symbol, Hz) new carrier offset from there
    long_gaps: tuple = ()            # (symbol, cycles) extra input gaps
    fades: tuple = ()                # (symbol, symbols, dB) signal loss before the noise
    timing: float = 0.0              # static delay in symbol periods
    rms: float = TARGET_RMS
    rolloff: float = ROLLOFF         # root-raised cosine of both filters


def mod_of_sf(cfg, sf):
    return cfg.mods[min(sf, len(cfg.mods) - 1)]


# ------------------------------------------------------------------------------
# Frame
# ------------------------------------------------------------------------------
def qpsk_point(code):
    code = np.asarray(code)
    return (np.where(code & 2, -3.0, 3.0) + 1j * np.where(code & 1, -3.0, 3.0))


def qam16_point(code):
    code = np.asarray(code)
    i_code = ((code >> 2) & 2) | ((code >> 1) & 1)
    q_code = ((code >> 1) & 2) | (code & 1)
    return GRAY_LEVEL[i_code] + 1j * GRAY_LEVEL[q_code]


def symbol_kind(pos):
    pos = np.asarray(pos)
    kind = np.full(pos.shape, KIND_PAYLOAD, dtype=np.int8)
    kind[(pos >= HDR_SYMBOLS) & (pos % PILOT_SPACE == 0)] = KIND_PILOT
    kind[pos < HDR_SYMBOLS] = KIND_HEADER
    return kind


def make_frame(cfg, rng):
    """Symbol codes, grid points and positions of both polarizations."""
    index = cfg.start_symbol + np.arange(cfg.n_symbols)
    sf = index // SF_SYMBOLS
    pos = index % SF_SYMBOLS
    kind = symbol_kind(pos)
    is16 = np.array([mod_of_sf(cfg, s) == "16qam" for s in range(sf[-1] + 1)])[sf]
    is16 &= kind == KIND_PAYLOAD

    codes = np.zeros((2, cfg.n_symbols), dtype=np.int64)
    points = np.zeros((2, cfg.n_symbols), dtype=complex)
    tables = ((HDR_X, PILOT_X), (HDR_Y, PILOT_Y))
    for pol, (hdr, pil) in enumerate(tables):
        hdr = np.asarray(hdr)
        pil = np.asarray(pil)
        code = rng.integers(0, 16, cfg.n_symbols)
        code = np.where(is16, code, code & 3)
        head = kind == KIND_HEADER
        code[head] = hdr[pos[head]]
        pilot = kind == KIND_PILOT
        code[pilot] = pil[(pos[pilot] - HDR_SYMBOLS) // PILOT_SPACE]
        codes[pol] = code
        points[pol] = np.where(is16, qam16_point(code), qpsk_point(code & 3))
    return dict(sf=sf, pos=pos, kind=kind, is16=is16, codes=codes, points=points)


def payload_es(mod):
    return 10.0 if mod == "16qam" else 18.0


# ------------------------------------------------------------------------------
# Filters and resampling
# ------------------------------------------------------------------------------
def rrc_taps(beta=ROLLOFF, sps=SPS, span=RRC_SPAN):
    t = np.arange(-span * sps // 2, span * sps // 2 + 1) / sps
    taps = np.zeros(t.size)
    for i, ti in enumerate(t):
        if abs(ti) < 1e-12:
            taps[i] = 1.0 - beta + 4.0 * beta / math.pi
        elif abs(abs(ti) - 1.0 / (4.0 * beta)) < 1e-9:
            taps[i] = beta / math.sqrt(2.0) * (
                (1 + 2 / math.pi) * math.sin(math.pi / (4 * beta))
                + (1 - 2 / math.pi) * math.cos(math.pi / (4 * beta)))
        else:
            taps[i] = (math.sin(math.pi * ti * (1 - beta))
                       + 4 * beta * ti * math.cos(math.pi * ti * (1 + beta))) / (
                math.pi * ti * (1 - (4 * beta * ti) ** 2))
    return taps / np.sqrt(np.sum(taps ** 2))


def filter_centred(x, taps):
    """Linear filter with the delay of a symmetric FIR removed."""
    delay = (taps.size - 1) // 2
    pad = np.concatenate([x, np.zeros(x.shape[:-1] + (delay,), x.dtype)], axis=-1)
    return sps_signal.lfilter(taps, 1.0, pad, axis=-1)[..., delay:]


def resample(x, position, half=24):
    """Windowed-sinc interpolation of x (last axis) at fractional positions."""
    kaiser = np.kaiser(2 * half, 8.0)
    base = np.floor(position).astype(np.int64)
    frac = position - base
    out = np.zeros(x.shape[:-1] + position.shape, dtype=complex)
    for k in range(-half + 1, half + 1):
        idx = base + k
        ok = (idx >= 0) & (idx < x.shape[-1])
        weight = np.sinc(k - frac) * kaiser[k + half - 1]
        out += np.where(ok, x[..., np.clip(idx, 0, x.shape[-1] - 1)], 0) * weight
    return out


def resample_mask(mask, position):
    """Flags of the nearest channel samples, or None for none."""
    if mask is None:
        return None
    return mask[np.clip(np.round(position).astype(np.int64), 0, mask.size - 1)]


# ------------------------------------------------------------------------------
# Polarization
# ------------------------------------------------------------------------------
def rotation(angle):
    c = np.cos(angle)
    s = np.sin(angle)
    return np.array([[c, -s], [s, c]])


def apply_rotation(x, cfg):
    if cfg.rot_rate == 0.0 and cfg.rot_angle == 0.0:
        return x
    t = np.arange(x.shape[1]) / (SPS * RS_HZ)
    angle = cfg.rot_angle + cfg.rot_rate * t
    c = np.cos(angle)
    s = np.sin(angle)
    return np.stack([c * x[0] - s * x[1], s * x[0] + c * x[1]])


def apply_dgd(x, cfg):
    if cfg.dgd_symbols == 0.0:
        return x
    n = x.shape[1]
    f = np.fft.fftfreq(n, d=1.0 / SPS)
    c = math.cos(cfg.psp_theta)
    s = math.sin(cfg.psp_theta)
    e = np.exp(1j * cfg.psp_phi)
    basis = np.array([[c, s * e], [-s * np.conj(e), c]])
    spec = np.fft.fft(x, axis=1)
    spec = basis @ spec
    spec[0] *= np.exp(-1j * math.pi * f * cfg.dgd_symbols)
    spec[1] *= np.exp(1j * math.pi * f * cfg.dgd_symbols)
    spec = basis.conj().T @ spec
    return np.fft.ifft(spec, axis=1)


# ------------------------------------------------------------------------------
# Channel
# ------------------------------------------------------------------------------
def make_channel(cfg):
    """Float samples at the channelizer output and the transmitted frame."""
    root = np.random.SeedSequence(cfg.seed)
    rng_bits, rng_noise, rng_phase, rng_fill = [np.random.default_rng(s) for s in root.spawn(4)]
    frame = make_frame(cfg, rng_bits)
    taps = rrc_taps(cfg.rolloff)

    # pulse shaping
    n_samples = cfg.n_symbols * SPS
    up = np.zeros((2, n_samples), dtype=complex)
    up[:, ::SPS] = frame["points"]
    x = filter_centred(up, taps)

    # fiber
    if cfg.rot_place == "before":
        x = apply_rotation(x, cfg)
        x = apply_dgd(x, cfg)
    else:
        x = apply_dgd(x, cfg)
        x = apply_rotation(x, cfg)
    if cfg.jones is not None:
        x = np.asarray(cfg.jones, dtype=complex) @ x

    # fades
    clear = None
    if cfg.fades:
        clear = np.ones(n_samples, dtype=bool)
        for symbol, length, loss_db in cfg.fades:
            x[:, SPS * symbol:SPS * (symbol + length)] *= 10.0 ** (-loss_db / 20.0)
            clear[SPS * symbol:SPS * (symbol + length)] = False

    # noise and channelizer filter
    if cfg.snr_db is not None:
        es = payload_es(mod_of_sf(cfg, 0)) if len(set(cfg.mods)) == 1 else float(
            np.mean(np.abs(frame["points"][:, frame["kind"] == KIND_PAYLOAD]) ** 2))
        sigma = math.sqrt(es / 10.0 ** (cfg.snr_db / 10.0) / 2.0)
        x = x + sigma * (rng_noise.standard_normal(x.shape)
                         + 1j * rng_noise.standard_normal(x.shape))
    x = filter_centred(x, taps)

    # lasers
    t = np.arange(n_samples) / (SPS * RS_HZ)
    phase = 2.0 * math.pi * cfg.freq_hz * t
    for symbol, hz in sorted(cfg.freq_steps):
        since = t[SPS * symbol:] - t[SPS * symbol]
        phase[SPS * symbol:] = phase[SPS * symbol] + 2.0 * math.pi * hz * since
    if cfg.linewidth_hz > 0.0:
        step = math.sqrt(2.0 * math.pi * cfg.linewidth_hz / (SPS * RS_HZ))
        phase = phase + np.cumsum(step * rng_phase.standard_normal(n_samples))
    for symbol, angle in cfg.jumps:
        phase[SPS * symbol:] += angle
    x = x * np.exp(1j * phase)

    # receiver sample clock
    if cfg.ppm != 0.0 or cfg.timing != 0.0:
        ratio = 1.0 + cfg.ppm * 1e-6
        n_out = int((n_samples - 2 * SPS * 16) * ratio)
        position = np.arange(n_out) / ratio + cfg.timing * SPS
        x = resample(x, position)
        clear = resample_mask(clear, position)

    return dict(samples=x, frame=frame, rng_fill=rng_fill, cfg=cfg, clear=clear)


def quantize(x, rms=TARGET_RMS, level=None):
    """Rounds and saturates x, with the gain set on the samples selected by level."""
    power = np.abs(x) ** 2 if level is None else np.abs(x[:, level]) ** 2
    gain = rms / math.sqrt(np.mean(power))
    y = x * gain
    re = np.clip(np.round(y.real), IN_MIN, IN_MAX).astype(np.int64)
    im = np.clip(np.round(y.imag), IN_MIN, IN_MAX).astype(np.int64)
    return re, im, gain


# ------------------------------------------------------------------------------
# Beats and valid pattern
# ------------------------------------------------------------------------------
def valid_pattern(n_beats, rng):
    """Three gaps at random places in every 128 cycles (97.66% valid)."""
    valid = []
    while sum(valid) < n_beats:
        block = np.ones(128, dtype=np.int8)
        block[rng.choice(128, GAPS_PER_128, replace=False)] = 0
        valid.extend(block.tolist())
    valid = np.array(valid, dtype=np.int8)
    last = np.nonzero(np.cumsum(valid) == n_beats)[0][0]
    return valid[: last + 1]


def pack_words(re, im):
    return ((re & 0x1FF) << 9) | (im & 0x1FF)


def make_stimulus(cfg, p):
    """Channel, quantization, beats and valid pattern of one subcarrier."""
    chan = make_channel(cfg)
    re, im, gain = quantize(chan["samples"], cfg.rms, chan["clear"])
    n_beats = re.shape[1] // (2 * p)
    n = n_beats * 2 * p
    words = pack_words(re[:, :n], im[:, :n])
    beats = np.concatenate([words[0].reshape(n_beats, 2 * p),
                            words[1].reshape(n_beats, 2 * p)], axis=1)
    rng_fill = chan["rng_fill"]
    valid = valid_pattern(n_beats, rng_fill)
    for symbol, cycles in sorted(cfg.long_gaps, reverse=True):
        at = np.nonzero(np.cumsum(valid) == symbol // p)[0][0] + 1
        valid = np.concatenate([valid[:at], np.zeros(cycles, dtype=np.int8), valid[at:]])
    lines = rng_fill.integers(0, 1 << 18, (valid.size, 4 * p))
    lines[valid == 1] = beats
    return dict(valid=valid, words=lines, chan=chan, gain=gain, p=p,
                samples=(re[:, :n] + 1j * im[:, :n]))


def unpack_words(words):
    re = (words >> 9) & 0x1FF
    im = words & 0x1FF
    re = np.where(re >= 256, re - 512, re)
    im = np.where(im >= 256, im - 512, im)
    return re + 1j * im


# ------------------------------------------------------------------------------
# Files
# ------------------------------------------------------------------------------
def write_stim(path, stim):
    with open(path, "w") as f:
        for v, row in zip(stim["valid"], stim["words"]):
            f.write(f"{v} " + " ".join(f"{w:05x}" for w in row) + "\n")


def read_stim(path, p):
    data = np.loadtxt(path, dtype=str, ndmin=2)
    valid = data[:, 0].astype(np.int8)
    words = np.vectorize(lambda s: int(s, 16))(data[:, 1:]).astype(np.int64)
    assert words.shape[1] == 4 * p, "stimulus width does not match P"
    return valid, unpack_words(words)


def write_symbols(path, frame):
    with open(path, "w") as f:
        for sf, pos, cx, cy in zip(frame["sf"], frame["pos"],
                                   frame["codes"][0], frame["codes"][1]):
            f.write(f"{sf:x} {pos:04x} {cx:x} {cy:x}\n")


def write_meta(path, fields):
    with open(path, "w") as f:
        for key, value in fields.items():
            f.write(f"{key} {value}\n")


def beats_from_stim(valid, samples, p):
    """Valid beats only, as (beats, 2, 2P) complex samples."""
    beats = samples[valid == 1]
    return np.stack([beats[:, : 2 * p], beats[:, 2 * p:]], axis=1)
