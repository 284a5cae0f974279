# ==============================================================================
# osd_float_rx.py : floating-point receiver with the hardware schedule
# ==============================================================================
"""Floating-point reference receiver of osd, cycle by cycle on a stimulus.

Units: samples are in input LSBs, taps are plain gains (1.0 is a tap of
256), and equalized symbols are in grid units (D = 1, 128 LSBs).  Loop
latencies follow the lane latencies of the interface specification.

    python3 osd_float_rx.py full_mix --dir ../tests/cases --nsc 4 --p 8
"""

import collections
import dataclasses
import math

import numpy as np

from osd_frame import HDR_X, HDR_Y, PILOT_X, PILOT_Y

# ------------------------------------------------------------------------------
# Constants
# ------------------------------------------------------------------------------
SF_SYMBOLS  = 8192
HDR_SYMBOLS = 64
PILOT_SPACE = 32
ROUND_SLOTS = 16
TR_LAT      = 12
MIMO_LAT    = 8
CPR_LAT     = 24
TRK_DELAY   = 29                  # tracker update to the first beat using it
ROT_DELAY   = 45                  # rotator update to the first beat using it
ROT_FRAC    = 20                  # fraction bits of the rotator accumulators
FOE_POINTS  = 256
FOE_PERIODS = 8
HDR_SYNC_MIN = 48
ALLOWANCE_CMA  = 800
ALLOWANCE_SYNC = 400

OFF, CMA, FOE, SYNC, TRACK, BACKOFF = range(6)
STATE_NAMES = ("OFF", "CMA", "FOE", "SYNC", "TRACK", "BACKOFF")

R2_CMA = {"qpsk": 18.0, "16qam": 13.2}
RDE_RADII2 = np.array([2.0, 10.0, 18.0])
BPS_PHASES = np.arange(16) * math.pi / 32
ANGLE_OF_CODE = np.array([0, 3, 1, 2])   # code {i<0, q<0} to quarter turns


# CMA steps of the register reset (STEPS and STEPS_16QAM), larger at P = 8
def cma_step_reset(p):
    return 5 if p == 8 else 6


def cma_step_16qam_reset(p, ntaps):
    return 4 if p == 8 and ntaps <= 15 else 5


# settle count and DD count of the register reset (CMA_UPDATES and
# SYNC_UPDATES), a quarter and twice as many at P = 8
def cma_updates_reset(p):
    return 200 if p == 8 else 800


def dd_updates_reset(p):
    return 400 if p == 8 else 200


# ------------------------------------------------------------------------------
# Configuration
# ------------------------------------------------------------------------------
@dataclasses.dataclass
class RxCfg:
    p: int = 8
    ntaps: int = 11
    nsc: int = 1
    slot_cycles: int = 16
    lead: int = 4
    caps: tuple = (8, 8, 8, 8)
    slot_table: tuple = None          # (reserved, ctx) per slot
    mods: tuple = ("qpsk",)           # per context
    enable_cycle: tuple = (0, 0, 0, 0)

    # Engine, at the register reset. osd_upd steps a tap by 2^-(s + 16) per
    # update whatever the tap count, which is mu = NORM * R2 * 2^-(s + 6) for
    # CMA, NORM * 10 * 2^-(s + 6) for RDE and NORM * 2^-(s + 2) for DD, with
    # NORM the normalization at mu_taps taps (STEPS 6, 6 and 7, the CMA step
    # 5 at P = 8). None takes the CMA step of the register reset of the build.
    mu_taps: int = 11
    mu_cma: float = None
    mu_rde: float = 22 * (90 / 128) ** 2 * 10 * 2.0 ** -12
    mu_dd: float = 22 * (90 / 128) ** 2 * 2.0 ** -9
    upd_delay: int = 8                # cycles from tap read to accumulate
    spike_gain: float = 4.0
    cma_avg: float = 1.0 / 64         # EN of osd_upd
    # CMA_THRESH of 0x3600 against EN, which is 256 R2^2 times this error
    cma_thresh: dict = dataclasses.field(
        default_factory=lambda: {"qpsk": 0x3600 / (256 * 18.0 ** 2),
                                 "16qam": 0x3600 / (256 * 13.2 ** 2)})
    # settle count and DD count, None for the register reset of the build
    cma_updates: int = None
    rde_updates: int = 200
    dd_updates: int = None
    sing_thresh: float = 0.25
    spread_share: float = 0.75        # peak tap share of a row, below it CMA restarts

    # lane loops, per window and per sample of detector error
    tr_kp: float = 2.0 ** -12        # SYNC and TRACK, increment held for a window
    tr_ki: float = 2.0 ** -17        # increment added to the integrator
    tr_kp_acq: float = 2.0 ** -11    # CMA and FOE
    tr_ki_acq: float = 2.0 ** -16
    ted_window: int = 256            # symbols per determinant
    ted_det_shift: int = 12          # windows with a small determinant are dropped
    ted_delay: int = 48              # beats to the correction, the hardware takes 46 cycles
    tr_clamp: float = 1.5e-4         # integrator clamp, samples per sample
    tr_start: float = 1.0             # input sample of output sample 0, rd + 1 in osd_tr
    cent_kp: float = 2.0 ** -4        # timing per report, of the centroid
    cent_ki: float = 2.0 ** -21       # increment per report, per tap of centroid
    cent_span: int = None             # taps off centre counted, None for all
    # trk_step 8 of the register reset, a loop gain of 2 |s|^2 2^-(3 + trk_step)
    trk_step: float = 18 * 2.0 ** -11
    trk_taps: int = 3                 # symbol-spaced tracker taps, 1 or 3
    rot_step: float = 0.0             # input rotator step, 0 for off (register reset)
    rot_leak: float = 2.0 ** -12      # rotator leak toward identity per update
    rot_after_trk: bool = False       # rotator error after the tracker, not before
    rot_span: int = 1                 # gradient taps each side of centre, None for all
    cpr_window: int = 32
    bps_phases: int = 16
    bps_l2: bool = False              # squared distance instead of clipped L1
    tie_alternate: bool = True        # pi/4 unwrap ties alternate in sign
    ft_gain: float = 2.0 ** -10
    slip_pilots: int = 3
    slip_repair: bool = True          # look-ahead repair, else the pilot count alone
    slip_lag: int = 1                 # beats from a reference's beat to its correction

    # 16QAM steps (STEPS_16QAM 5, 7 and 9, the CMA step 4 at P = 8 up to 15
    # taps). None for the CMA step of the register reset, and for the DD
    # step that of QPSK.
    mu_cma_16qam: float = None
    mu_dd_16qam: float = None
    trk_step_16qam: float = 18 * 2.0 ** -12

    # demapper
    gain_ref: bool = True             # 16QAM levels follow the measured gain
    gain_start: float = 1.0           # after every entry to CMA
    gain_shift: dict = dataclasses.field(
        default_factory=lambda: {"qpsk": 18, "16qam": 17})

    # ideal stages for the penalty breakdown
    taps_ideal: float = None          # centre spike gain fixed from TRACK on
    taps_given: np.ndarray = None     # master taps (4, NTAPS) fixed from TRACK on
    timing_ideal: bool = False        # timing loop and centroid term held at zero

    # acquisition
    foe_tail: int = 121
    snr_thresh_db: dict = dataclasses.field(
        default_factory=lambda: {"qpsk": 10.0, "16qam": 10.0})
    snr_window: int = 1024
    acq_window_rounds: int = 1000
    backoff_base: int = 4
    backoff_limit: int = 6

    def __post_init__(self):
        norm = 2 * self.mu_taps * (90 / 128) ** 2
        if self.mu_cma is None:
            self.mu_cma = norm * R2_CMA["qpsk"] * 2.0 ** -(cma_step_reset(self.p) + 6)
        if self.mu_cma_16qam is None:
            step = cma_step_16qam_reset(self.p, self.ntaps)
            self.mu_cma_16qam = norm * R2_CMA["16qam"] * 2.0 ** -(step + 6)
        if self.cma_updates is None:
            self.cma_updates = cma_updates_reset(self.p)
        if self.dd_updates is None:
            self.dd_updates = dd_updates_reset(self.p)

    def default_table(self):
        table = []
        for slot in range(ROUND_SLOTS):
            ctx = slot % 8
            table.append((ctx < self.nsc and ctx < 4, ctx))
        return table


# ------------------------------------------------------------------------------
# Helpers
# ------------------------------------------------------------------------------
def decide(z, mod16):
    if mod16:
        return (np.clip(2 * np.floor(z.real / 2) + 1, -3, 3)
                + 1j * np.clip(2 * np.floor(z.imag / 2) + 1, -3, 3))
    return 3 * np.sign(z.real + 1e-30) + 3j * np.sign(z.imag + 1e-30)


def pick(qpsk, qam16, mod16):
    """Setting of the modulation, the QPSK one where 16QAM has none."""
    return qam16 if mod16 and qam16 is not None else qpsk


def l1_metric(a):
    level = np.clip(2 * np.floor(a / 2) + 1, -3, 3)
    return np.minimum(np.abs(a - level), 1.0)


def quad_code(z):
    return (2 * (z.real < 0) + (z.imag < 0)).astype(np.int64)


def code_bits(code, mod16):
    """Bits of symbol codes, MSB first: 4 per symbol for 16QAM, else 2."""
    nbits = 4 if mod16 else 2
    return (code[..., None] >> np.arange(nbits - 1, -1, -1)) & 1


def symbol_code(d, mod16):
    """Code {i q} or {i1 q1 i0 q0} of grid points (interface section 4)."""
    i1 = (d.real < 0).astype(np.int64)
    q1 = (d.imag < 0).astype(np.int64)
    if not mod16:
        return 2 * i1 + q1
    i0 = (np.abs(d.real) < 2).astype(np.int64)
    q0 = (np.abs(d.imag) < 2).astype(np.int64)
    return 8 * i1 + 4 * q1 + 2 * i0 + q0


def maxlog_llr(z, mod16, noise_var):
    """Max-log LLRs (positive for bit 0) in the order of the frame format.

    noise_var is the complex noise variance in grid units, so an LLR is the
    difference of the nearest squared distances over noise_var.
    """
    out = []
    levels = np.array([3.0, 1.0, -1.0, -3.0]) if mod16 else np.array([3.0, -3.0])
    for part in (z.real, z.imag):
        dist = (part[..., None] - levels) ** 2
        if mod16:
            sign = dist[..., 2:].min(-1) - dist[..., :2].min(-1)
            inner = dist[..., [0, 3]].min(-1) - dist[..., [1, 2]].min(-1)
            out.append((sign / noise_var, -inner / noise_var))
        else:
            out.append((dist[..., 1] - dist[..., 0]) / noise_var)
    if mod16:
        return np.stack([out[0][0], out[1][0], out[0][1], out[1][1]], axis=-1)
    return np.stack([out[0], out[1]], axis=-1)


def cubic_weights(mu):
    """Cubic Lagrange weights for samples at -1, 0, 1, 2 and offset mu."""
    return np.stack([-mu * (mu - 1) * (mu - 2) / 6,
                     (mu + 1) * (mu - 1) * (mu - 2) / 2,
                     -(mu + 1) * mu * (mu - 2) / 2,
                     (mu + 1) * mu * (mu - 1) / 6])


# ------------------------------------------------------------------------------
# Lane: osd_tr, osd_mimo, osd_cpr and osd_demap of one subcarrier
# ------------------------------------------------------------------------------
class Lane:
    def __init__(self, cfg, ctx):
        self.cfg = cfg
        self.ctx = ctx
        self.p = cfg.p
        self.ntaps = cfg.ntaps
        self.centre = 2 * ((cfg.ntaps - 1) // 4)
        self.middle = 64 * ((cfg.ntaps - 1) // 2 - self.centre)
        self.mod16 = cfg.mods[ctx] == "16qam"
        self.trk_step = pick(cfg.trk_step, cfg.trk_step_16qam, self.mod16)
        self.lookahead = math.ceil(((cfg.cpr_window - 1) >> 1) / cfg.p)
        self.reset()

    def reset(self):
        p = self.p
        # osd_tr
        self.nco_phase = 0.0
        self.nco_acq = 0.0
        self.ft_word = 0.0
        self.ft_pending = collections.deque()
        self.nco_epoch = 0
        self.buf = np.zeros((2, 1), dtype=complex)
        self.pos = 1.0 + self.cfg.tr_start
        self.tr_freq = 0.0
        self.tr_int = 0.0
        self.tr_prop = 0.0
        self.tr_adjust = 0.0
        self.tracking = False
        self.in_track = False
        self.gard_prev = np.zeros((2, 2), dtype=complex)
        self.ted_acc = np.zeros((2, 2), dtype=complex)
        self.ted_dacc = 0.0
        self.ted_energy = 0.0
        self.ted_beats = 0
        self.ted_pending = collections.deque()
        self.ted_parity = 0
        self.ted_trace = 0.0
        self.ted_used = 0
        self.ted_dropped = 0
        self.ted_trace_used = 0
        self.tr_int_track = 0.0
        self.parity = 0
        self.centroid_held = 0
        self.beat_count = 0
        # osd_mimo
        self.bank = np.zeros((4, self.ntaps), dtype=complex)
        self.hist = np.zeros((2, self.ntaps - 1), dtype=complex)
        self.rot_reset()
        # osd_cpr
        self.jones = self.identity()
        self.jones_pending = collections.deque()
        self.trk_hold = np.zeros((2, 2), dtype=complex)
        self.sym_y = []          # tracker inputs per beat, (2, P)
        self.now = 0
        self.pending = collections.deque()
        self.sym_u = []          # tracker outputs per beat, (2, P)
        self.metric = []         # per-beat BPS metrics, (2, P, 16)
        self.vv = []             # per-beat fourth powers, (2, P)
        self.cpr_next = 0        # next beat to leave the CPR
        self.psi_last = None
        self.phi_last = np.zeros(2)
        self.tie_sign = [1, 1]
        self.framed = False
        self.frame_origin = 0
        self.swap = 0
        self.quad = np.zeros(2, dtype=np.int64)
        self.slip_count = 0
        self.slip_state = [dict(err=0, run=0, follow=0) for _ in range(2)]
        self.slip_total = np.zeros(2)
        self.slip_events = []    # (reference stream index, MIMO pol, step, repaired)
        self.delay = collections.deque()
        self.repair_reset()
        # acquisition lane
        self.codes = [[], []]
        self.search = False
        self.search_start = 0
        self.search_beats = 0
        self.found = None
        self.shift_req = None
        # outputs
        self.out_sym = []        # (stream index, symbols (2,P), track flag)
        self.snr_err = 0.0
        self.snr_sig = 0.0
        self.snr_count = 0
        # osd_demap output gain
        self.gain = self.cfg.gain_start
        self.gain_acc = [0.0, 0.0]
        self.out_gain = []       # gain used by each entry of out_sym

    def cma_entry(self):
        self.tr_int = self.tr_int_track
        self.tr_prop = 0.0
        self.tr_freq = self.tr_int
        self.parity = self.ted_parity
        self.nco_acq = 0.0
        self.ft_word = 0.0
        self.ft_pending.clear()
        self.nco_epoch += 1
        self.jones = self.identity()
        self.jones_pending.clear()
        self.rot_reset()
        self.psi_last = None
        self.framed = False
        self.swap = 0
        self.quad[:] = 0
        self.search = False
        self.found = None
        self.repair_reset()

    # --------------------------------------------------------------------------
    # osd_tr
    # --------------------------------------------------------------------------
    def tr_accept(self, beat, cycle):
        p2 = 2 * self.p
        while self.ft_pending and self.ft_pending[0][0] <= cycle:
            self.ft_word += self.ft_pending.popleft()[1]
        freq = self.nco_acq + self.ft_word
        phase = self.nco_phase + freq * np.arange(p2)
        self.nco_phase = (self.nco_phase + freq * p2) % 1.0
        rot = np.exp(-2j * math.pi * phase)
        self.buf = np.concatenate([self.buf, beat * rot], axis=1)

        beats = []
        step = 1.0 + self.tr_freq
        while self.pos + (p2 - 1) * step + 2 < self.buf.shape[1]:
            where = self.pos + np.arange(p2) * step
            base = np.floor(where).astype(np.int64)
            weight = cubic_weights(where - base)
            out = sum(weight[i] * self.buf[:, base - 1 + i] for i in range(4))
            beats.append(out)
            self.ted(out)
            self.pos += p2 * step + self.tr_adjust
            self.tr_adjust = 0.0
            drop = int(math.floor(self.pos)) - 1
            if drop > 0:
                self.buf = self.buf[:, drop:]
                self.pos -= drop
        return beats

    def ted(self, s):
        """Clock-tone matrix of the beat, and the loop once per window."""
        ext = np.concatenate([self.gard_prev, s], axis=1)
        self.gard_prev = s[:, -2:]
        centre = ext[:, 2::2]
        mid = ext[:, 1:-1:2]
        prev = ext[:, 0:-2:2]
        g = mid @ np.conj(prev - centre).T
        sign = (-1.0) ** np.arange(s.shape[1])
        d = (s * sign) @ np.conj(s).T
        self.ted_acc += d - 0.5j * (g + np.conj(g).T)
        self.ted_dacc += float(np.real(np.trace(d)))
        self.ted_energy += float(np.sum(np.abs(s) ** 2))
        self.ted_beats += 1

        while self.ted_pending and self.ted_pending[0][0] <= self.beat_count:
            self.tr_loop(self.ted_pending.popleft()[1])
        if self.ted_beats * self.p < self.cfg.ted_window:
            return
        c = self.ted_acc
        det = c[0, 0] * c[1, 1] - c[0, 1] * c[1, 0]
        self.ted_parity = int(self.ted_dacc < 0)
        self.ted_trace = self.ted_dacc
        # max(|Re|, |Im|) stands for |det|, as in the hardware
        size = max(abs(det.real), abs(det.imag))
        trace = np.trace(c) * (-1) ** self.parity
        error = 0.0
        if size * 2.0 ** self.cfg.ted_det_shift >= self.ted_energy ** 2:
            self.ted_used += 1
            # Before SYNC a strong trace holds the loop on the spike's parity,
            # which the determinant cannot tell from the other one.
            if not self.tracking and abs(trace) ** 2 >= 2 * size:
                self.ted_trace_used += 1
                error = -np.angle(trace) / math.pi
            else:
                error = -np.angle(det) / (2 * math.pi)
        else:
            self.ted_dropped += 1
        self.ted_pending.append((self.beat_count + self.cfg.ted_delay, error))
        self.ted_acc = np.zeros((2, 2), dtype=complex)
        self.ted_dacc = 0.0
        self.ted_energy = 0.0
        self.ted_beats = 0

    def tr_loop(self, error):
        if self.cfg.timing_ideal:
            return
        if self.tracking:
            kp, ki = self.cfg.tr_kp, self.cfg.tr_ki
        else:
            kp, ki = self.cfg.tr_kp_acq, self.cfg.tr_ki_acq
        clamp = self.cfg.tr_clamp
        self.tr_int = min(max(self.tr_int + ki * error, -clamp), clamp)
        self.tr_prop = kp * error
        self.tr_freq = self.tr_int + self.tr_prop
        if self.in_track:
            self.tr_int_track = self.tr_int

    def centroid(self, taps):
        energy = np.sum(np.abs(taps) ** 2, axis=0)
        k = np.arange(self.ntaps)
        if self.cfg.cent_span is not None:
            energy = np.where(np.abs(k - self.centre) <= self.cfg.cent_span, energy, 0.0)
        return float(np.sum(k * energy) / max(np.sum(energy), 1e-30))

    def centroid_report(self, taps):
        # The taps may settle on either sample parity, and a row shift moves
        # the centroid by a tap, so only the part off the nearest tap counts.
        error = self.centroid(taps) - self.centre
        self.centroid_held = int(math.copysign(math.floor(abs(error) * 64), error))
        if self.cfg.timing_ideal:
            return
        error -= math.floor(error + 0.5)
        self.tr_adjust -= self.cfg.cent_kp * error
        clamp = self.cfg.tr_clamp
        self.tr_int = min(max(self.tr_int - self.cfg.cent_ki * error, -clamp), clamp)
        self.tr_freq = self.tr_int + self.tr_prop
        if self.in_track:
            self.tr_int_track = self.tr_int

    # --------------------------------------------------------------------------
    # osd_mimo
    # --------------------------------------------------------------------------
    def mimo(self, s):
        ext = np.concatenate([self.hist, s], axis=1)
        self.hist = ext[:, -(self.ntaps - 1):]
        h = self.ntaps - 1
        idx = h + 2 * np.arange(self.p)[:, None] - np.arange(self.ntaps)[None, :]
        win = ext[:, idx]                          # (2, P, NTAPS)
        b = self.bank
        y = np.stack([win[0] @ b[0] + win[1] @ b[1], win[0] @ b[2] + win[1] @ b[3]])
        return y / 128.0, win

    # --------------------------------------------------------------------------
    # osd_mimo input rotator
    # --------------------------------------------------------------------------
    def rot_reset(self):
        self.rot = np.eye(2, dtype=complex)
        self.rot_acc = np.eye(2, dtype=complex)
        self.rot_pending = collections.deque()
        self.rot_beats = {}
        self.rot_raw = np.zeros((2, self.ntaps - 1), dtype=complex)

    def rot_apply(self, s, cycle):
        """Samples of a beat through the rotator value of the cycle it enters."""
        while self.rot_pending and self.rot_pending[0][0] <= cycle:
            self.rot = self.rot_pending.popleft()[1]
        return self.rot @ s

    def rot_taps(self):
        """Equalizer taps of the rotator gradient."""
        span = self.cfg.rot_span
        if span is None:
            return np.arange(self.ntaps)
        return np.arange(max(self.centre - span, 0), min(self.centre + span, self.ntaps - 1) + 1)

    def rot_keep(self, s, y, tag):
        """Outputs of the two picks and the input samples at the gradient taps."""
        ext = np.concatenate([self.rot_raw, s], axis=1)
        self.rot_raw = ext[:, ext.shape[1] - (self.ntaps - 1):]
        j0 = tag["beat_idx"] % (self.p // 2)
        picks = np.array([j0, j0 + self.p // 2])
        h = self.ntaps - 1
        taps = self.rot_taps()
        # (2, tap, pick): raw input under tap k of pick j
        u = ext[:, h + 2 * picks[None, :] - taps[:, None]]
        self.rot_beats[tag["stream"]] = (y[:, picks], u)
        if len(self.rot_beats) > 64:
            self.rot_beats.pop(next(iter(self.rot_beats)))

    def rot_update(self, out, state, cycle):
        """Error of the picks back through the equalizer taps, step and leak."""
        kept = self.rot_beats.pop(out["tag"]["stream"], None)
        if not self.cfg.rot_step or kept is None or state not in (SYNC, TRACK):
            return
        y, u = kept
        if self.cfg.rot_after_trk:
            # tracker outputs of the picks, back through the tracker's centre tap
            picks = np.array(out["picks"])
            err = np.conj(self.jones[1]).T @ (out["ref"] - self.sym_u[self.cpr_next - 1][:, picks])
        else:
            err = out["ref"] - y
        grad = np.zeros((2, 2), dtype=complex)
        for i, k in enumerate(self.rot_taps()):
            eps = np.conj(self.bank[:, k].reshape(2, 2)).T @ err * 128.0
            grad += eps @ np.conj(u[:, i]).T
        grad /= 2.0 ** ROT_FRAC
        leak = self.cfg.rot_leak * (self.rot_acc - np.eye(2))
        self.rot_acc = self.rot_acc + self.cfg.rot_step * grad - leak
        self.rot_pending.append((cycle + ROT_DELAY, self.rot_acc.copy()))

    # --------------------------------------------------------------------------
    # osd_cpr, header lane and osd_demap
    # --------------------------------------------------------------------------
    @staticmethod
    def identity():
        """Tracker taps for symbol offsets -1, 0 and +1, centre at identity."""
        taps = np.zeros((3, 2, 2), dtype=complex)
        taps[1] = np.eye(2)
        return taps

    def cpr_accept(self, y, tag):
        self.now = tag["cycle_now"]
        while self.jones_pending and self.jones_pending[0][0] <= self.now:
            self.jones += self.jones_pending.popleft()[1]

        # The tracker runs one symbol behind the beat, because the last
        # symbol needs the first of the next beat. The new outputs are
        # u(mP - 1) to u(mP + P - 2).
        ext = np.concatenate([self.trk_hold, y], axis=1)
        self.trk_hold = ext[:, -2:]
        p = self.p
        u_new = sum(self.jones[k] @ ext[:, k:k + p] for k in range(3))
        test = np.arange(self.cfg.bps_phases) * (math.pi / 2 / self.cfg.bps_phases)
        r = u_new[..., None] * np.exp(-1j * test)
        if self.cfg.bps_l2:
            m_new = np.abs(r - decide(r, True)) ** 2
        else:
            m_new = l1_metric(r.real) + l1_metric(r.imag)
        v_new = -(u_new ** 4)

        # complete the previous beat, open this one
        if self.sym_u:
            self.sym_u[-1][:, -1] = u_new[:, 0]
            self.metric[-1][:, -1] = m_new[:, 0]
            self.vv[-1][:, -1] = v_new[:, 0]
        u = np.concatenate([u_new[:, 1:], np.zeros((2, 1), dtype=complex)], axis=1)
        metric = np.concatenate([m_new[:, 1:], np.zeros_like(m_new[:, :1])], axis=1)
        self.sym_u.append(u)
        self.sym_y.append(y)
        self.metric.append(metric)
        self.vv.append(np.concatenate([v_new[:, 1:], np.zeros((2, 1), dtype=complex)], axis=1))
        self.pending.append(dict(y=y, u=u, tag=tag))
        if len(self.pending) <= self.lookahead:
            return None
        return self.cpr_emit(self.pending.popleft())

    def window_sum(self, arrays, b):
        w = self.cfg.cpr_window
        lo, hi = w >> 1, (w - 1) >> 1
        first = max(b - math.ceil(lo / self.p) - 1, 0)
        stack = np.concatenate(arrays[first:b + self.lookahead + 1], axis=1)
        base = (b - first) * self.p
        out = []
        for j in range(self.p):
            n = base + j
            out.append(stack[:, max(n - lo, 0):n + hi + 1].sum(axis=1))
        return np.stack(out, axis=1)

    def cpr_emit(self, item):
        b = self.cpr_next
        self.cpr_next += 1
        tag = item["tag"]
        u = item["u"]
        y = item["y"]
        if self.mod16:
            sums = self.window_sum(self.metric, b)          # (2, P, 16)
            psi = np.argmin(sums, axis=-1) * (math.pi / 2 / self.cfg.bps_phases)
        else:
            sums = self.window_sum(self.vv, b)              # (2, P)
            psi = np.mod(np.angle(sums) / 4, math.pi / 2)
        if self.psi_last is None:
            prev_psi = psi[:, 0]
            phi0 = psi[:, 0]
        else:
            prev_psi = self.psi_last
            phi0 = self.phi_last
        seq = np.concatenate([prev_psi[:, None], psi], axis=1)
        delta = np.mod(np.diff(seq, axis=1) + math.pi / 4, math.pi / 2) - math.pi / 4
        # A step of exactly pi/4 (BPS indices 8 apart) is a tie.  Resolving
        # every tie to -pi/4 biases the unwrapped phase and walks the
        # frequency tracker away, so ties alternate in sign per polarization.
        if self.cfg.tie_alternate:
            for pol, j in zip(*np.nonzero(np.isclose(delta, -math.pi / 4))):
                self.tie_sign[pol] = -self.tie_sign[pol]
                delta[pol, j] = self.tie_sign[pol] * math.pi / 4
        phi = phi0[:, None] + np.cumsum(delta, axis=1)
        advance = np.sum(delta, axis=1).mean()
        self.psi_last = psi[:, -1]

        # reference checks, once framed
        stream = tag["stream"] + np.arange(self.p)
        if self.cfg.slip_repair:
            self.slip_land(phi, stream[0])
            if self.framed and tag["framed"]:
                self.slip_check(u, phi, stream, tag["stream"] + self.cfg.slip_lag * self.p)
            else:
                self.repair_reset(keep_turns=True)
        elif self.framed and tag["framed"]:
            pos = (stream - self.frame_origin) % SF_SYMBOLS
            for j in np.nonzero((pos >= HDR_SYMBOLS) & (pos % PILOT_SPACE == 0))[0]:
                for pol in range(2):
                    src = pol ^ self.swap
                    ref = (PILOT_X, PILOT_Y)[pol][(pos[j] - HDR_SYMBOLS) // PILOT_SPACE]
                    z = u[src, j] * np.exp(-1j * (phi[src, j] + self.quad[pol] * math.pi / 2))
                    err = (ANGLE_OF_CODE[quad_code(np.array([z]))[0]] - ANGLE_OF_CODE[ref]) % 4
                    step = self.slip_rule(pol, err)
                    if step:
                        phi[src, j:] += step * math.pi / 2
                        self.slip_count += 1
                        self.slip_events.append((int(stream[j]), src, step, False))
        self.phi_last = phi[:, -1]

        # derotation, decisions and references
        z = u * np.exp(-1j * phi)
        d = decide(z, self.mod16)
        ref = d * np.exp(1j * phi)
        codes = quad_code(z)

        # frequency tracking into the NCO, after the lane delay
        if tag["state"] in (SYNC, TRACK):
            delay = TR_LAT + MIMO_LAT + 19
            self.ft_pending.append((self.now + delay,
                                    self.cfg.ft_gain * advance / (2 * math.pi * 2 * self.p)))

        # polarization tracker from the two picks
        j0 = tag["beat_idx"] % (self.p // 2)
        picks = [j0, j0 + self.p // 2]
        if tag["state"] in (SYNC, TRACK):
            err = ref[:, picks] - u[:, picks]
            before = self.sym_y[b - 1][:, -1:] if b > 0 else np.zeros((2, 1), dtype=complex)
            ext = np.concatenate([before, y, self.sym_y[b + 1][:, :1]], axis=1)
            grad = np.zeros((3, 2, 2), dtype=complex)
            for k in range(3 if self.cfg.trk_taps == 3 else 1):
                d = k - 1 if self.cfg.trk_taps == 3 else 0
                grad[d + 1] = err @ np.conj(ext[:, np.array(picks) + 1 + d]).T
            # The centre diagonal takes its gain against the reference, not
            # the input. Against the input it settles at the least-squares
            # gain, and a weak row then stays below the fixed 16QAM levels.
            # The phase estimate owns the row phase, so the centre diagonal
            # stays real. An adapted diagonal phase drifts, and the engine,
            # whose references follow the tracker, turns the taps after it.
            grad[1, [0, 1], [0, 1]] = np.sum(err * np.conj(ref[:, picks]), axis=1).real
            self.jones_pending.append((self.now + TRK_DELAY, self.trk_step * grad / 18.0))

        # look-ahead delay line ahead of the demapper
        repaired = z.copy()
        for lo, hi, pol, step in self.repairs:
            keep = (stream >= lo) & (stream < hi)
            repaired[pol, keep] *= np.exp(-1j * step * math.pi / 2)
        self.repairs = [r for r in self.repairs if r[1] > stream[-1] + 1]
        self.delay.append(dict(stream=tag["stream"], z=repaired, tag=tag, swap=self.swap,
                               quad=self.quad.copy()))
        while len(self.delay) > PILOT_SPACE // self.p + self.cfg.slip_lag:
            self.output(self.delay.popleft())
        if self.search:
            self.header_step(codes, tag)
        return dict(tag=tag, ref=ref[:, picks], picks=picks, z=z)

    def output(self, item):
        """Demapper side of one beat that leaves the delay line."""
        tag = item["tag"]
        z = item["z"]
        if tag["framed"]:
            out = z[[item["swap"], 1 - item["swap"]]] * np.exp(-1j * item["quad"][:, None] * math.pi / 2)
        else:
            out = z
        self.out_sym.append((item["stream"], out, tag["state"] == TRACK, tag["framed"]))
        self.out_gain.append(self.gain if self.cfg.gain_ref else 1.0)
        self.gain_measure(out, tag)
        if tag["framed"]:
            dd = decide(out, self.mod16)
            self.snr_err += float(np.sum(np.abs(out - dd) ** 2))
            self.snr_sig += float(np.sum(np.abs(dd) ** 2))
            self.snr_count += self.p

    def flush(self):
        while self.delay:
            self.output(self.delay.popleft())

    # --------------------------------------------------------------------------
    # Slip repair
    # --------------------------------------------------------------------------
    def repair_reset(self, keep_turns=False):
        self.u_ref = [None, None]
        self.err_last = np.zeros(2)          # u - u_ref of the previous symbol
        self.crossings = [{}, {}]            # last crossing symbol of the period
        self.counted = [dict(cnt=0, last=0, pend=0) for _ in range(2)]
        if not keep_turns:
            self.landing = []                # (first symbol, MIMO pol, quarter turns)
            self.repairs = []                # (first, end, MIMO pol, quarter turns)

    def slip_land(self, phi, first):
        for item in [i for i in self.landing if i[0] <= first]:
            phi[item[1]] += item[2] * math.pi / 2
            self.landing.remove(item)

    def slip_due(self, pol):
        return sum(step for _, m, step in self.landing if m == pol)

    def slip_log(self, pol, e, n):
        """Crossings of u - u_ref through +-pi/4 and +-3pi/4, outward only."""
        prev = self.err_last[pol]
        log = self.crossings[pol]
        for name, level in (("up1", math.pi / 4), ("up3", 3 * math.pi / 4)):
            if prev < level <= e:
                log[name] = n
        for name, level in (("down1", -math.pi / 4), ("down3", -3 * math.pi / 4)):
            if prev > level >= e:
                log[name] = n
        self.err_last[pol] = e

    def slip_check(self, u, phi, stream, land_at):
        """Reference symbols of one beat: logs, decisions and repairs.

        The references are header symbols 0 and 32 and every pilot, so one
        falls every 32 symbols. Each log holds the 32 symbols that end with
        its reference. The step of a decision reaches the unwrapper at
        land_at, and a confirmed slip turns every symbol from its crossing
        up to land_at back by a quarter turn.
        """
        quarter = math.pi / 2
        pos = (stream - self.frame_origin) % SF_SYMBOLS
        for j in range(self.p):
            for m in range(2):
                if self.u_ref[m] is not None:
                    self.slip_log(m, phi[m, j] + self.slip_due(m) * quarter - self.u_ref[m], stream[j])
            if pos[j] % PILOT_SPACE:
                continue
            for m in range(2):
                o = m ^ self.swap
                if pos[j] < HDR_SYMBOLS:
                    ref = (HDR_X, HDR_Y)[o][pos[j]]
                else:
                    ref = (PILOT_X, PILOT_Y)[o][(pos[j] - HDR_SYMBOLS) // PILOT_SPACE]
                z = u[m, j] * np.exp(-1j * (phi[m, j] + self.quad[o] * quarter))
                err = int((ANGLE_OF_CODE[quad_code(np.array([z]))[0]] - ANGLE_OF_CODE[ref]) % 4)
                self.slip_decide(m, err, phi[m, j], stream[j], land_at)

    def slip_decide(self, m, err, phi_ref, n, land_at):
        """Step and repair of one reference, in the order of the rule's rows.

        A pi error of the counted rule turns one quarter at the reference
        that completes the count and one more at the next reference, in the
        direction of u - u_ref.
        """
        quarter = math.pi / 2
        due = self.slip_due(m)
        known = self.u_ref[m] is not None
        e = phi_ref + due * quarter - self.u_ref[m] if known else 0.0
        way = 1 if (not known or e < 0) else -1
        log = self.crossings[m] if known else {}
        self.crossings[m] = {}
        count = self.counted[m]
        spans = []
        step = 0
        if count["pend"]:
            step = count["pend"] if err % 4 == count["pend"] % 4 else 0
            count.update(cnt=0, last=0, pend=0)
        elif err == 0:
            count.update(cnt=0, last=0, pend=0)
        elif err == 1 and "down1" in log:
            spans = [(log["down1"], 1)]
        elif err == 3 and "up1" in log:
            spans = [(log["up1"], -1)]
        elif err == 2 and way == 1 and "down1" in log and "down3" in log:
            spans = [(log["down1"], 1), (log["down3"], 1)]
        elif err == 2 and way == -1 and "up1" in log and "up3" in log:
            spans = [(log["up1"], -1), (log["up3"], -1)]
        else:
            cnt = min(count["cnt"] + 1, 15) if err == count["last"] else 1
            if cnt >= max(self.cfg.slip_pilots, 1):
                step = {1: 1, 3: -1, 2: way}[err]
                count.update(cnt=0, last=0, pend=way if err == 2 else 0)
            else:
                count.update(cnt=cnt, last=err)
        if spans:
            step = sum(s for _, s in spans)
            count.update(cnt=0, last=0, pend=0)
        if step:
            self.landing.append((land_at, m, step))
            self.slip_count += 1
            self.slip_events.append((int(n), m, step, bool(spans)))
        for first, s in spans:
            self.repairs.append((first, land_at, m, s))
            for item in self.delay:
                sel = item["stream"] + np.arange(self.p) >= first
                item["z"][m, sel] *= np.exp(-1j * s * quarter)
        if (err - step) % 4 == 0:
            self.slip_agree(m, phi_ref + (due + step) * quarter)

    def slip_agree(self, m, phase):
        self.u_ref[m] = phase
        self.err_last[m] = 0.0

    def gain_measure(self, out, tag):
        """Decision-directed output gain of osd_demap, updated per superframe."""
        if tag["state"] in (OFF, CMA):
            self.gain = self.cfg.gain_start
            self.gain_acc = [0.0, 0.0]
            return
        if tag["framed"]:
            n = (tag["stream"] + np.arange(self.p) - self.frame_origin) % SF_SYMBOLS
        else:
            n = tag["beat_idx"] * self.p + np.arange(self.p)
        payload = (n >= HDR_SYMBOLS) & (n % PILOT_SPACE != 0)
        x = np.concatenate([out.real, out.imag])[:, payload]
        if self.mod16:
            level = np.where(np.abs(x) > 2 * self.gain, 3.0, 1.0)
        else:
            level = np.full(x.shape, 3.0)
        d = np.where(x >= 0, level, -level)
        self.gain_acc[0] += float(np.sum(d * x))
        self.gain_acc[1] += float(np.sum(d * d))
        if n[-1] < n[0] or n[-1] == SF_SYMBOLS - 1:
            shift = self.cfg.gain_shift["16qam" if self.mod16 else "qpsk"]
            self.gain += (self.gain_acc[0] - self.gain * self.gain_acc[1]) / 2.0 ** shift
            self.gain_acc = [0.0, 0.0]

    def slip_rule(self, pol, err):
        state = self.slip_state[pol]
        if state["follow"] and err in (1, 3):
            state["follow"] = 0
            state["run"] = 0
            return 1 if err == 1 else -1
        if err == 0:
            state["run"] = 0
            state["err"] = 0
            return 0
        state["run"] = state["run"] + 1 if err == state["err"] else 1
        state["err"] = err
        if state["run"] < self.cfg.slip_pilots:
            return 0
        state["run"] = 0
        if err == 2:
            state["follow"] = 1
            return 1
        return 1 if err == 1 else -1

    def header_step(self, codes, tag):
        if not self.codes[0]:
            self.search_start = tag["stream"]
        for o in range(2):
            self.codes[o].extend(ANGLE_OF_CODE[codes[o]].tolist())
        self.search_beats += 1
        n_have = len(self.codes[0])
        if n_have < HDR_SYMBOLS + 2 * self.p + 1:
            return
        base = n_have - HDR_SYMBOLS - self.p - 1
        hx = ANGLE_OF_CODE[np.asarray(HDR_X)]
        hy = ANGLE_OF_CODE[np.asarray(HDR_Y)]
        best = None
        for e in (0, -1, 1):
            for k in range(self.p):
                for s in range(2):
                    sx = base + k
                    sy = sx + e
                    cx = np.bincount((np.asarray(self.codes[s][sx:sx + 64]) - hx) % 4, minlength=4)
                    cy = np.bincount((np.asarray(self.codes[1 - s][sy:sy + 64]) - hy) % 4, minlength=4)
                    if cx.max() >= HDR_SYNC_MIN and cy.max() >= HDR_SYNC_MIN:
                        score = cx.max() + cy.max()
                        if best is None or score > best[0]:
                            best = (score, e, k, s, int(cx.argmax()), int(cy.argmax()), sx)
        if best is None:
            return
        _, e, k, s, rx, ry, sx = best
        if e != 0:
            self.shift_req = (1 << s) if e == 1 else (1 << (1 - s))
            self.codes = [[], []]
            return
        self.found = dict(origin=self.search_start + sx, swap=s, quad=np.array([rx, ry]))
        self.search = False

    def apply_sync(self):
        self.frame_origin = self.found["origin"]
        self.swap = self.found["swap"]
        self.quad = self.found["quad"]
        self.framed = True

    def start_search(self, stream_next):
        self.search = True
        self.search_start = stream_next
        self.search_beats = 0
        self.codes = [[], []]
        self.found = None


# ------------------------------------------------------------------------------
# Engine: master taps, error modes and the delayed update
# ------------------------------------------------------------------------------
class Engine:
    def __init__(self, cfg):
        self.cfg = cfg
        self.master = np.zeros((cfg.nsc, 4, cfg.ntaps), dtype=complex)
        self.inflight = collections.deque()
        self.norm = 2 * cfg.mu_taps * (90.0 / 128.0) ** 2
        self.err_energy = np.zeros(cfg.nsc)
        self.updates = np.zeros(cfg.nsc, dtype=np.int64)

    def init_taps(self, ctx, centre):
        self.master[ctx] = 0
        self.master[ctx, 0, centre] = self.cfg.spike_gain
        self.master[ctx, 3, centre] = self.cfg.spike_gain
        self.err_energy[ctx] = 1.0
        self.inflight = collections.deque(e for e in self.inflight if e[1] != ctx)

    def fix_ideal(self, ctx, centre, spike):
        """Centre taps of each row scaled to the norm spike, all others zero."""
        h = self.master[ctx]
        for row in range(2):
            pair = h[2 * row:2 * row + 2, centre].copy()
            h[2 * row:2 * row + 2] = 0
            h[2 * row:2 * row + 2, centre] = pair * spike / max(np.linalg.norm(pair), 1e-30)

    def orthogonalise(self, ctx, centre):
        # mirror about the centre tap, zero where 2C - k leaves the row
        h = self.master[ctx]
        k = np.arange(self.cfg.ntaps)
        m = 2 * centre - k
        inside = (m >= 0) & (m < self.cfg.ntaps)
        m = np.clip(m, 0, self.cfg.ntaps - 1)
        h[2] = np.where(inside, -np.conj(h[1][m]), 0)
        h[3] = np.where(inside, np.conj(h[0][m]), 0)

    def shift_row(self, ctx, row, advance=False):
        h = self.master[ctx]
        for f in (2 * row, 2 * row + 1):
            if advance:
                h[f, :-2] = h[f, 2:].copy()
                h[f, -2:] = 0
            else:
                h[f, 2:] = h[f, :-2].copy()
                h[f, :2] = 0

    def rotate_freq(self, ctx, delta):
        k = np.arange(self.cfg.ntaps)
        self.master[ctx] *= np.exp(-2j * math.pi * delta * k)[None, :]

    def land(self, cycle):
        while self.inflight and self.inflight[0][0] <= cycle:
            _, ctx, delta = self.inflight.popleft()
            self.master[ctx] += delta

    def update(self, ctx, cycle, win, ref, mode, mod16):
        h = self.master[ctx]
        grad = np.zeros_like(h)
        cost = 0.0
        for i in range(2):
            wx = win[0, i] / 128.0
            wy = win[1, i] / 128.0
            y = np.array([h[0] @ wx + h[1] @ wy, h[2] @ wx + h[3] @ wy])
            if mode == "cma":
                r2 = R2_CMA["16qam" if mod16 else "qpsk"]
                err = y * (np.abs(y) ** 2 - r2) / r2
                cost += float(np.sum((np.abs(y) ** 2 - r2) ** 2)) / r2 ** 2
                mu = pick(self.cfg.mu_cma, self.cfg.mu_cma_16qam, mod16)
            elif mode == "rde":
                mag2 = np.abs(y) ** 2
                radius = RDE_RADII2[np.argmin(np.abs(mag2[:, None] - RDE_RADII2[None, :]), axis=1)]
                err = y * (mag2 - radius) / 10.0
                cost += float(np.sum((mag2 - radius) ** 2)) / 100.0
                mu = self.cfg.mu_rde
            else:
                err = y - ref[:, i]
                cost += float(np.sum(np.abs(err) ** 2)) / (10.0 if mod16 else 18.0)
                mu = pick(self.cfg.mu_dd, self.cfg.mu_dd_16qam, mod16)
            for row in range(2):
                grad[2 * row] += err[row] * np.conj(wx)
                grad[2 * row + 1] += err[row] * np.conj(wy)
        self.inflight.append((cycle + self.cfg.upd_delay, ctx, -(mu / self.norm) * grad))
        self.err_energy[ctx] += self.cfg.cma_avg * (cost / 4 - self.err_energy[ctx])
        self.updates[ctx] += 1
        return cost / 4


# ------------------------------------------------------------------------------
# Receiver: lanes, engine, scheduler, estimator and lock state machines
# ------------------------------------------------------------------------------
class Receiver:
    def __init__(self, cfg):
        self.cfg = cfg
        self.lanes = [Lane(cfg, c) for c in range(cfg.nsc)]
        self.engine = Engine(cfg)
        self.table = list(cfg.slot_table or cfg.default_table())
        self.state = [OFF] * cfg.nsc
        self.ptr = 0
        self.spare_taken = [0] * cfg.nsc
        self.decided = {}
        self.owner = None
        self.owner_decided_at = 0
        self.post_slot = collections.deque()
        self.exports = [collections.deque() for _ in range(cfg.nsc)]
        self.windows = [dict() for _ in range(cfg.nsc)]
        self.foe_queue = collections.deque()
        self.foe_busy = None
        self.cmd = [dict() for _ in range(cfg.nsc)]
        self.ctxs = [self.new_ctx() for _ in range(cfg.nsc)]
        self.log = [[] for _ in range(cfg.nsc)]
        self.cycle = 0
        self.round = 0

    @staticmethod
    def new_ctx():
        return dict(settle=0, dd=0, sync_updates=0, cma_round=0,
                    failures=0, backoff_end=0, edge=False, edge_tried=False,
                    snr_win=None, track_cycle=None, track_symbols=None,
                    beats_in=0, cma_updates_total=0, sync_entry=None,
                    search_beats=0, rde_done=False,
                    sing_orders=0, spread_checked=False, parity_flips=0,
                    foe_freq=None, lock_cycle=None, cma_at_foe=None,
                    sync_at_track=None, dd_err_at_allowance=None)

    # --------------------------------------------------------------------------
    # State changes
    # --------------------------------------------------------------------------
    def enter(self, c, state):
        self.state[c] = state
        self.log[c].append((self.cycle, STATE_NAMES[state]))
        ctx = self.ctxs[c]
        lane = self.lanes[c]
        if state == CMA:
            lane.cma_entry()
            self.engine.init_taps(c, lane.centre + lane.parity)
            ctx.update(settle=0, cma_round=self.round, edge=False, edge_tried=False,
                       snr_win=None, dd=0, sync_updates=0, rde_done=False,
                       spread_checked=False)
            self.windows[c].clear()
            self.exports[c].clear()
        elif state == FOE:
            ctx["cma_at_foe"] = ctx["cma_updates_total"]
            self.foe_queue.append(c)
        elif state == SYNC:
            lane.start_search(lane.beat_count * lane.p)
            ctx.update(sync_entry=self.cycle, sync_updates=0, dd=0, snr_win=None,
                       rde_done=not lane.mod16, search_beats=0)
        elif state == TRACK:
            if self.cfg.taps_ideal is not None:
                self.engine.fix_ideal(c, lane.centre, self.cfg.taps_ideal)
            elif self.cfg.taps_given is not None:
                self.engine.master[c] = np.array(self.cfg.taps_given, dtype=complex)
            ctx["failures"] = 0
            ctx["sync_at_track"] = ctx["sync_updates"]
            if ctx["track_cycle"] is None:
                ctx["track_cycle"] = self.cycle
                ctx["track_symbols"] = ctx["beats_in"] * lane.p
        elif state == BACKOFF:
            k = min(ctx["failures"], self.cfg.backoff_limit)
            ctx["failures"] += 1
            ctx["backoff_end"] = self.round + self.cfg.backoff_base * (2 ** k)

    def fail(self, c):
        self.enter(c, BACKOFF)

    # --------------------------------------------------------------------------
    # Scheduler
    # --------------------------------------------------------------------------
    def decide_slot(self, slot):
        if slot == 0:
            self.spare_taken = [0] * self.cfg.nsc
        reserved, ctx = self.table[slot]
        if reserved:
            if ctx < self.cfg.nsc and self.state[ctx] in (CMA, FOE, SYNC, TRACK):
                return ctx, True
            return None, True
        for i in range(self.cfg.nsc):
            c = (self.ptr + i) % self.cfg.nsc
            if self.state[c] in (CMA, FOE, SYNC) and self.spare_taken[c] < self.cfg.caps[c]:
                self.spare_taken[c] += 1
                self.ptr = (c + 1) % self.cfg.nsc
                return c, False
        return None, False

    def eligible(self, c, reserved):
        if c is None:
            return False
        if self.state[c] in (OFF, BACKOFF):
            return False
        if not reserved and self.state[c] == TRACK:
            return False
        return True

    # --------------------------------------------------------------------------
    # Main loop
    # --------------------------------------------------------------------------
    def run(self, valid, beats, n_cycles=None, on_cycle=None):
        """valid[c] (cycles,) and beats[c] (cycles, 2, 2P) per context."""
        cfg = self.cfg
        n_cycles = min([n_cycles or 1 << 62] + [v.size for v in valid])
        sc = cfg.slot_cycles
        for cyc in range(n_cycles):
            self.cycle = cyc
            self.round = cyc // (sc * ROUND_SLOTS)
            for c in range(cfg.nsc):
                if self.state[c] == OFF and cyc >= cfg.enable_cycle[c]:
                    self.enter(c, CMA)
                if self.state[c] == BACKOFF and self.round >= self.ctxs[c]["backoff_end"]:
                    self.enter(c, CMA)

            # slot boundaries
            if cyc % sc == 0:
                slot = (cyc // sc) % ROUND_SLOTS
                if self.owner is not None:
                    self.post_slot.append((cyc + cfg.upd_delay + 2, self.owner[0]))
                decided = self.decide_slot((slot + cfg.lead) % ROUND_SLOTS)
                self.decided[(cyc // sc + cfg.lead)] = decided + (cyc,)
                owner, reserved, when = self.decided.pop(cyc // sc, (None, False, 0))
                self.owner = (owner, when) if self.eligible(owner, reserved) else None
                if self.owner is not None:
                    self.slot_commands(owner)
            while self.post_slot and self.post_slot[0][0] <= cyc:
                _, c = self.post_slot.popleft()
                self.lanes[c].bank = self.engine.master[c].copy()
                self.lanes[c].centroid_report(self.engine.master[c])
                self.ctxs[c]["report"] = True

            self.engine.land(cyc)

            # lanes
            for c in range(cfg.nsc):
                if valid[c][cyc]:
                    self.lane_beat(c, beats[c][cyc], cyc)

            # engine update of the owner
            if self.owner is not None:
                self.engine_cycle(self.owner[0], self.owner[1], cyc)

            self.foe_cycle(cyc)
            for c in range(cfg.nsc):
                self.ctx_cycle(c)
            if on_cycle is not None and on_cycle(self, cyc):
                break
        for lane in self.lanes:
            lane.flush()
        return self

    def lane_beat(self, c, beat, cyc):
        lane = self.lanes[c]
        ctx = self.ctxs[c]
        ctx["beats_in"] += 1
        if self.state[c] == OFF:
            return
        lane.tracking = self.state[c] in (SYNC, TRACK)
        lane.in_track = self.state[c] == TRACK
        for s in lane.tr_accept(beat, cyc):
            tag = dict(beat_idx=lane.beat_count % (SF_SYMBOLS // lane.p),
                       stream=lane.beat_count * lane.p, nco_epoch=lane.nco_epoch,
                       framed=lane.framed, state=self.state[c], cycle=cyc, cycle_now=cyc)
            lane.beat_count += 1
            y, win = lane.mimo(lane.rot_apply(s, cyc))
            lane.rot_keep(s, y, tag)
            j0 = tag["beat_idx"] % (lane.p // 2)
            picks = [j0, j0 + lane.p // 2]
            self.windows[c][tag["stream"]] = (win[:, picks, :], tag)
            if len(self.windows[c]) > 64:
                self.windows[c].pop(next(iter(self.windows[c])))
            if self.foe_busy is not None and self.foe_busy["ctx"] == c:
                self.foe_collect(y[0])
            out = lane.cpr_accept(y, tag)
            if out is not None:
                out["tag"]["cycle_now"] = cyc
                lane.rot_update(out, self.state[c], cyc)
                self.exports[c].append((cyc + TR_LAT + MIMO_LAT + CPR_LAT, out))
                self.after_cpr(c, out)

    def engine_cycle(self, c, decided_at, cyc):
        queue = self.exports[c]
        while queue and queue[0][0] <= cyc:
            _, out = queue.popleft()
            tag = out["tag"]
            entry = self.windows[c].pop(tag["stream"], None)
            if entry is None or tag["cycle"] < decided_at:
                continue
            if tag["nco_epoch"] != self.lanes[c].nco_epoch:
                continue
            mode = self.mode(c)
            if mode is None:
                return
            fixed = self.cfg.taps_ideal is not None or self.cfg.taps_given is not None
            if fixed and self.state[c] == TRACK:
                return
            self.engine.update(c, cyc, entry[0], out["ref"], mode, self.lanes[c].mod16)
            self.count_update(c, mode)
            return

    def mode(self, c):
        state = self.state[c]
        if state in (CMA, FOE):
            return "cma"
        if state == SYNC and not self.ctxs[c]["rde_done"]:
            return "rde"
        if state in (SYNC, TRACK):
            return "dd"
        return None

    def count_update(self, c, mode):
        ctx = self.ctxs[c]
        if mode == "cma":
            ctx["cma_updates_total"] += 1
            thresh = self.cfg.cma_thresh[self.cfg.mods[c]]
            ctx["settle"] = ctx["settle"] + 1 if self.engine.err_energy[c] < thresh else 0
        elif mode == "rde":
            ctx["sync_updates"] += 1
            if ctx["sync_updates"] >= self.cfg.rde_updates:
                ctx["rde_done"] = True
        else:
            ctx["sync_updates"] += 1
            if self.lanes[c].framed:
                ctx["dd"] += 1
        if mode != "cma" and ctx["sync_updates"] == ALLOWANCE_SYNC:
            ctx["dd_err_at_allowance"] = float(self.engine.err_energy[c])

    def slot_commands(self, c):
        cmd = self.cmd[c]
        lane = self.lanes[c]
        if cmd.pop("orth", False):
            self.engine.orthogonalise(c, lane.centre)
        if cmd.pop("init", False):
            self.engine.init_taps(c, lane.centre + lane.parity)
        if "shift" in cmd:
            # The early rows are named. With the energy after the middle of
            # the span the late row is advanced instead of the early one
            # delayed, so the pair ends nearer the middle.
            rows = [row for row in range(2) if cmd["shift"] >> row & 1]
            advance = lane.centroid_held > lane.middle
            if advance and len(rows) == 1:
                rows = [1 - rows[0]]
            for row in rows:
                self.engine.shift_row(c, row, advance)
            del cmd["shift"]
        if "freq" in cmd:
            word = cmd.pop("freq")
            self.engine.rotate_freq(c, word - lane.nco_acq)
            lane.nco_acq = word
            lane.nco_epoch += 1
            if self.state[c] == FOE:
                self.enter(c, SYNC)
            elif self.state[c] == SYNC:
                lane.start_search(lane.beat_count * lane.p)

    # --------------------------------------------------------------------------
    # Frequency estimator (fourth-power spectrum)
    # --------------------------------------------------------------------------
    def foe_cycle(self, cyc):
        if self.foe_busy is None:
            while self.foe_queue and self.state[self.foe_queue[0]] != FOE:
                self.foe_queue.popleft()
            if self.foe_queue:
                self.foe_busy = dict(ctx=self.foe_queue.popleft(), samples=[], done=None)
            return
        busy = self.foe_busy
        if self.state[busy["ctx"]] != FOE:
            self.foe_busy = None
            return
        if busy["done"] is None and len(busy["samples"]) >= FOE_POINTS * FOE_PERIODS:
            busy["done"] = cyc + self.cfg.foe_tail
        if busy["done"] is not None and cyc >= busy["done"]:
            c = busy["ctx"]
            word, ok, edge = foe_estimate(np.array(busy["samples"][:FOE_POINTS * FOE_PERIODS]))
            self.foe_busy = None
            self.ctxs[c]["foe_freq"] = word
            if not ok:
                self.fail(c)
                return
            self.ctxs[c]["edge"] = edge
            self.cmd[c]["freq"] = word

    def foe_collect(self, x):
        self.foe_busy["samples"].extend(x.tolist())

    # --------------------------------------------------------------------------
    # Lock state machine (osd_ctx)
    # --------------------------------------------------------------------------
    def after_cpr(self, c, out):
        lane = self.lanes[c]
        ctx = self.ctxs[c]
        if self.state[c] == SYNC:
            if lane.shift_req is not None:
                self.cmd[c]["shift"] = lane.shift_req
                lane.shift_req = None
            if lane.found is not None and not lane.framed:
                lane.apply_sync()
                ctx["lock_cycle"] = self.cycle
            if lane.search:
                ctx["search_beats"] += 1
                limit = SF_SYMBOLS // lane.p
                if ctx["edge"] and not ctx["edge_tried"] and ctx["search_beats"] >= limit:
                    ctx["edge_tried"] = True
                    quarter = 0.125 if lane.nco_acq < 0 else -0.125
                    self.cmd[c]["freq"] = lane.nco_acq + quarter
                    ctx["search_beats"] = 0
                elif ctx["search_beats"] >= 2 * limit:
                    self.fail(c)
                    return
            if lane.framed and ctx["dd"] >= self.cfg.dd_updates and out["tag"]["framed"]:
                if ctx["snr_win"] is None:
                    ctx["snr_win"] = [0.0, 0.0, 0]
                win = ctx["snr_win"]
                z = out["z"]
                d = decide(z, lane.mod16)
                win[0] += float(np.sum(np.abs(d) ** 2))
                win[1] += float(np.sum(np.abs(z - d) ** 2))
                win[2] += lane.p
                if win[2] >= self.cfg.snr_window:
                    snr = 10 * math.log10(win[0] / max(win[1], 1e-30))
                    ctx.setdefault("window_log", []).append((self.cycle, snr))
                    ctx["snr_win"] = None
                    if snr >= self.cfg.snr_thresh_db[self.cfg.mods[c]]:
                        self.enter(c, TRACK)

    def ctx_cycle(self, c):
        ctx = self.ctxs[c]
        state = self.state[c]
        # At a DGD of T/2 the clock tone does not tell the two sample
        # parities apart, and a spike on the wrong one settles with each row
        # spread over taps. The first slot report that finds the settle count
        # halfway checks the reported taps, and a spread row starts CMA
        # again, once per entry, on the other parity.
        report = ctx.pop("report", False)
        half = self.cfg.cma_updates >> 1
        if state == CMA and report and not ctx["spread_checked"] and ctx["settle"] >= half:
            ctx["spread_checked"] = True
            if spread(self.lanes[c].bank, self.cfg.spread_share):
                ctx["parity_flips"] += 1
                ctx["settle"] = 0
                self.lanes[c].parity ^= 1
                self.cmd[c]["init"] = True
        if state == CMA and ctx["settle"] >= self.cfg.cma_updates:
            ctx["settle"] = 0
            if singular(self.engine.master[c], self.cfg.sing_thresh):
                ctx["sing_orders"] += 1
                self.cmd[c]["orth"] = True
            else:
                self.enter(c, FOE)
        if state in (CMA, FOE, SYNC) and self.round - ctx["cma_round"] > self.cfg.acq_window_rounds:
            self.fail(c)


# ------------------------------------------------------------------------------
# Shared estimator and checks
# ------------------------------------------------------------------------------
def foe_estimate(x, thresh=4.0):
    """Absolute frequency word in cycles per input sample, ok, edge flag."""
    acc = np.zeros(FOE_POINTS)
    for f in range(FOE_PERIODS):
        seg = x[f * FOE_POINTS:(f + 1) * FOE_POINTS]
        acc += np.abs(np.fft.fft(seg ** 4)) ** 2
    kp = int(np.argmax(acc))
    ok = acc[kp] >= thresh * acc.mean()
    am = acc[(kp - 1) % FOE_POINTS]
    ap = acc[(kp + 1) % FOE_POINTS]
    den = 2 * acc[kp] - am - ap
    frac = 0.5 * (ap - am) / den if den > 0 else 0.0
    kk = kp if kp < FOE_POINTS // 2 else kp - FOE_POINTS
    # the fourth power of a QPSK corner is negative real, a phase of pi
    per_symbol = (kk + frac) / (4 * FOE_POINTS)
    return per_symbol / 2.0, ok, kp in (127, 128, 129)


def spread(taps, share):
    """True when the largest tap of either row holds less than share of its energy."""
    if share is None:
        return False
    energy = np.abs(taps) ** 2
    for row in range(2):
        per_tap = energy[2 * row] + energy[2 * row + 1]
        if per_tap.max() < share * per_tap.sum():
            return True
    return False


def singular(taps, thresh):
    dc = taps.sum(axis=1)
    det = dc[0] * dc[3] - dc[1] * dc[2]
    nx = abs(dc[0]) ** 2 + abs(dc[1]) ** 2
    ny = abs(dc[2]) ** 2 + abs(dc[3]) ** 2
    return abs(det) ** 2 < thresh * nx * ny


# ------------------------------------------------------------------------------
# Running a stimulus and scoring the output
# ------------------------------------------------------------------------------
def stim_beats(stim):
    """Per-cycle valid flags and (cycles, 2, 2P) samples of a stimulus."""
    from osd_chan import unpack_words
    p = stim["p"]
    samples = unpack_words(stim["words"])
    return stim["valid"], np.stack([samples[:, :2 * p], samples[:, 2 * p:]], axis=1)


def run_stimuli(stims, cfg, n_cycles=None, on_cycle=None):
    valid, beats = zip(*(stim_beats(s) for s in stims))
    rx = Receiver(cfg)
    rx.run(valid, beats, n_cycles=n_cycles, on_cycle=on_cycle)
    return rx


def evaluate(rx, c, frame, first_symbol=0, track_only=True, arrays=False):
    """Output SNR against the transmitted symbols, BER and counts of one context.

    The BER decides with the demapper's 16QAM levels, scaled by its gain.
    With arrays the symbols, sent points, gains, sent bits and the symbol
    indices in the sent frame are returned too.
    """
    lane = rx.lanes[c]
    if not lane.framed:
        return dict(framed=False)
    head = np.nonzero(frame["pos"] == 0)[0]
    m_h = head[np.argmin(np.abs(head - lane.frame_origin))] if head.size else None
    if m_h is None or abs(m_h - lane.frame_origin) > 64:
        return dict(framed=True, aligned=False)
    delta = int(m_h - lane.frame_origin)
    zs = []
    idx = []
    gains = []
    for (stream, out, track, framed), g in zip(lane.out_sym, lane.out_gain):
        if not framed or (track_only and not track):
            continue
        zs.append(out)
        idx.append(stream + np.arange(lane.p))
        gains.append(np.full(lane.p, g))
    if not zs:
        return dict(framed=True, aligned=True, symbols=0)
    z = np.concatenate(zs, axis=1)
    m = np.concatenate(idx) + delta
    g = np.concatenate(gains)
    ok = (m >= first_symbol) & (m < frame["kind"].size)
    z = z[:, ok]
    m = m[ok]
    g = g[ok]
    pay = frame["kind"][m] == 2
    z = z[:, pay]
    m = m[pay]
    g = g[pay]
    a = frame["points"][:, m]
    mod16 = bool(frame["is16"][m].any())
    err = np.abs(z - a) ** 2
    snr = 10 * np.log10(np.sum(np.abs(a) ** 2) / np.sum(err))
    gain = np.sum(np.real(np.conj(a) * z)) / np.sum(np.abs(a) ** 2)
    snr_fit = 10 * np.log10(np.sum(np.abs(a) ** 2) / np.sum(np.abs(z / gain - a) ** 2))
    d = decide(z / g, mod16)
    rx_bits = code_bits(symbol_code(d, mod16), mod16)
    tx_code = frame["codes"][:, m]
    tx_bits = code_bits(tx_code if mod16 else tx_code & 3, mod16)
    errors = int(np.sum(rx_bits != tx_bits))
    nbits = rx_bits.size
    d_fit = decide(z / gain, mod16)
    fit_errors = int(np.sum(code_bits(symbol_code(d_fit, mod16), mod16) != tx_bits))
    score = dict(framed=True, aligned=True, symbols=int(m.size), snr_db=float(snr),
                 snr_fit_db=float(snr_fit), gain=float(gain), bit_errors=errors,
                 bits=int(nbits), ber=errors / max(nbits, 1),
                 ber_gain_fit=fit_errors / max(nbits, 1), delta=delta,
                 demap_gain=float(np.mean(g)))
    if arrays:
        score.update(z=z, points=a, gains=g, tx_bits=tx_bits, mod16=mod16, index=m)
    return score


# ------------------------------------------------------------------------------
# Command line: run the model on the stimulus files of a case
# ------------------------------------------------------------------------------
def read_meta(path):
    meta = {}
    with open(path) as f:
        for line in f:
            key, _, value = line.strip().partition(" ")
            meta[key] = value
    return meta


def read_frame(sym_path, meta):
    """Rebuilds the transmitted frame of a subcarrier from its symbol file."""
    import osd_chan
    data = np.loadtxt(sym_path, dtype=str, ndmin=2)
    sf, pos, cx, cy = (np.array([int(v, 16) for v in data[:, i]]) for i in range(4))
    mods = meta["mods"].split(",")
    kind = osd_chan.symbol_kind(pos)
    is16 = np.array([mods[min(s, len(mods) - 1)] == "16qam" for s in sf]) & (kind == 2)
    codes = np.stack([cx, cy])
    points = np.where(is16, osd_chan.qam16_point(codes), osd_chan.qpsk_point(codes & 3))
    return dict(sf=sf, pos=pos, kind=kind, is16=is16, codes=codes, points=points)


def main(argv=None):
    import argparse
    import osd_chan
    parser = argparse.ArgumentParser(description="floating-point osd receiver on case files")
    parser.add_argument("case")
    parser.add_argument("--dir", default="dv/tests/cases")
    parser.add_argument("--nsc", type=int, default=4)
    parser.add_argument("--p", type=int, default=8)
    parser.add_argument("--ntaps", type=int, default=11)
    parser.add_argument("--skip", type=int, default=2 * SF_SYMBOLS,
                        help="symbols after TRACK left out of the scores")
    args = parser.parse_args(argv)
    stims, frames, metas = [], [], []
    for c in range(args.nsc):
        stem = f"{args.dir}/{args.case}.sc{c}"
        metas.append(read_meta(stem + ".meta"))
        valid, samples = osd_chan.read_stim(stem + ".stim", args.p)
        stims.append((valid, np.stack([samples[:, :2 * args.p], samples[:, 2 * args.p:]], axis=1)))
        frames.append(read_frame(stem + ".sym", metas[-1]))
    cfg = RxCfg(p=args.p, ntaps=args.ntaps, nsc=args.nsc,
                mods=tuple(m["mods"].split(",")[0] for m in metas))
    rx = Receiver(cfg)
    rx.run([s[0] for s in stims], [s[1] for s in stims])
    print(f"{'ctx':>3} {'mod':>6} {'chan dB':>8} {'TRACK sym':>10} {'SNR dB':>8} {'BER':>10} {'bits':>8} states")
    for c in range(args.nsc):
        track = rx.ctxs[c]["track_symbols"]
        score = evaluate(rx, c, frames[c], first_symbol=(track or 0) + args.skip) if track else {}
        print(f"{c:>3} {cfg.mods[c]:>6} {metas[c]['snr_db']:>8} {str(track):>10} "
              f"{score.get('snr_fit_db', float('nan')):>8.2f} {score.get('ber', float('nan')):>10.3e} "
              f"{score.get('bits', 0):>8} {' '.join(f'{n}@{t}' for t, n in rx.log[c])}")
    return 0


if __name__ == "__main__":
    import sys
    sys.exit(main())
