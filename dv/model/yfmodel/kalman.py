import math
import struct
from dataclasses import dataclass, field
from pathlib import Path

import numpy as np

# PARAMETER WORDS
CTRL = 0x00
SHAPE = 0x01
ISO_COUNT = 0x02
DATA = 0x03
TS = 0x04
CAR_FREQ = 0x05
BETA = 0x06
H0 = 0x07
HM2 = 0x08
Q_RATE = 0x09
Q_AMP = 0x0A
Q_CODE = 0x0B
R20 = 0x0C
GATE = 0x0D
E_OFFSET = 0x0E
L_OFFSET = 0x0F
A_INIT = 0x10
P0_A = 0x11
PARAM_WORDS = 0x16
INTEGER_WORDS = (CTRL, SHAPE, ISO_COUNT, DATA)

SHAPE_BPSK = 0
SHAPE_BOC11 = 1

# STATE INDEX
AMP, CODE, PHASE, FREQ, RATE = range(5)

# SCALAR UPDATE ORDER, E I in bit 0
TAPS = ("E", "E", "P", "P", "L", "L")
MIN_DIAG = 2.0 ** -126
MAX_COUNT = 255


def float32(value):
    """Round a float64 to the nearest binary32 and return it as a float64."""
    return struct.unpack("<f", struct.pack("<f", value))[0]


def float32_bits(value):
    return struct.unpack("<I", struct.pack("<f", value))[0]


def bits_float32(bits):
    return struct.unpack("<f", struct.pack("<I", bits & 0xFFFFFFFF))[0]


def param_words(values):
    """Parameter bank as 32-bit words, from integers and binary32 values by word."""
    words = [0] * 32
    for word, value in values.items():
        words[word] = int(value) & 0xFFFFFFFF if word in INTEGER_WORDS else float32_bits(value)
    return words


def param_values(words):
    """Parameter bank as the model reads it: integers, and binary32 words as floats."""
    return {word: words[word] if word in INTEGER_WORDS else bits_float32(words[word])
            for word in range(PARAM_WORDS)}


def round_step(value):
    """Nearest integer, ties to even, saturated to 32 bits. NaN gives 0 as in the engine."""
    if math.isnan(value):
        return 0
    if math.isinf(value):
        return (1 << 31) - 1 if value > 0 else -(1 << 31)
    return max(-(1 << 31), min((1 << 31) - 1, int(round(value))))


def correlation(shape, u):
    """Correlation shape and its slope, with the slope at u = 0 taken as 0."""
    mag = abs(u)
    sign = int(u > 0) - int(u < 0)
    if shape != SHAPE_BPSK:
        if mag <= 0.5:
            return 1.0 - 3.0 * mag, -3.0 * sign
        if mag < 1.0:
            return mag - 1.0, float(sign)
        return 0.0, 0.0
    if mag < 1.0:
        return 1.0 - mag, -float(sign)
    return 0.0, 0.0


def sine(value):
    """sin, NaN for an infinite argument as in IEEE 754 rather than an exception."""
    return math.sin(value) if math.isfinite(value) else math.nan


def cosine(value):
    return math.cos(value) if math.isfinite(value) else math.nan


# Entries of the transition matrix that are not zero by its form, row and column. The covariance
# prediction multiplies only these, so that a NaN or an infinity in one element does not reach
# the others through a zero entry (0 times infinity is NaN).
TRANSITION_TERMS = tuple((row, row) for row in range(5)) + (
    (CODE, FREQ), (CODE, RATE), (PHASE, FREQ), (PHASE, RATE), (FREQ, RATE))


def covariance_transition(phi, p):
    """phi P phi', over the entries of phi that its form allows."""
    if np.all(np.isfinite(p)):
        # the plain product keeps the rounding of finite values as it was
        return phi @ p @ phi.T
    rows = np.zeros_like(p)
    for row, column in TRANSITION_TERMS:
        rows[row] = rows[row] + phi[row, column] * p[column]
    out = np.zeros_like(p)
    for row, column in TRANSITION_TERMS:
        out[:, row] = out[:, row] + rows[:, column] * phi[row, column]
    return out


def sinc_and_slope(y):
    """sin(y)/y and its derivative, by series near zero to avoid cancellation."""
    if abs(y) < 1e-2:
        y2 = y * y
        return 1.0 - y2 / 6.0 + y2 * y2 / 120.0, -y / 3.0 + y * y2 / 30.0 - y * y2 * y2 / 840.0
    s = sine(y) / y
    return s, (cosine(y) - s) / y


@dataclass
class Result:
    state: list
    diag: list
    fail: int
    fail_run: int
    isolated: int
    new_isolation: int
    phase_step: int
    freq_step: int
    started: int
    margin: float = math.inf  # smallest |nu^2 - gamma S| / (gamma S) of the update


@dataclass
class LoadReport:
    """Load report of an update item: the interval's first load was at its first epoch
    (step_loaded), a set was loaded in the interval (set_loaded), and the code periods from that
    load to the interval end (load_age)."""
    step_loaded: bool = True
    set_loaded: bool = True
    load_age: int = 0


def on_time(periods):
    """Report of an interval whose update set was loaded at its first epoch."""
    return LoadReport(True, True, periods - 1)


@dataclass
class ChannelFilter:
    """Float64 channel filter of one channel."""
    x: np.ndarray = field(default_factory=lambda: np.zeros(5))
    p: np.ndarray = field(default_factory=lambda: np.zeros((5, 5)))
    dphase: float = 0.0
    dfreq: float = 0.0
    count: int = 0
    isolated: int = 0
    valid: bool = False
    bias: tuple = (0.0, 0.0, 0.0, 0.0)  # added to sin, cos, sinc and its slope, for error studies

    def start(self, prm):
        self.x = np.array([prm[A_INIT], 0.0, 0.0, 0.0, 0.0])
        self.p = np.diag([prm[P0_A + k] for k in range(5)])
        self.dphase = 0.0
        self.dfreq = 0.0
        self.count = 0
        self.isolated = 0
        self.valid = True

    def update(self, prm, sums, samples, periods, start, report=None):
        """One update item. sums are the six integer interval sums E I, E Q, P I, P Q, L I, L Q,
        and report is the item's load report, by default a set loaded at the first epoch."""
        started = int(bool(start) or not self.valid)
        if started:
            self.start(prm)
        if report is None:
            report = on_time(periods)

        n = float(samples)
        ts = prm[TS]
        beta = prm[BETA]
        fc = prm[CAR_FREQ]
        t = n * ts
        r_var = prm[R20] * 0.02 / t

        # CORRECTIONS THE NCO TOOK IN THIS INTERVAL
        # Both at the interval's first load, lag before the interval end. Dropped dumps shorten t
        # and can put the load before the item's first sample. The load time is then clamped at 0,
        # but the lag is not, because the NCO ran with the step for all of it.
        lag = report.load_age * t / periods
        t_load = max(0.0, t - lag)
        if report.set_loaded and report.step_loaded:
            dphase, dfreq, carry = self.dphase, self.dfreq, 0.0
        elif report.set_loaded:
            dphase, dfreq, carry = 0.0, self.dfreq, 0.0
        else:
            dphase, dfreq, carry = 0.0, 0.0, self.dfreq

        # INPUTS
        z = [float32(float(s)) / n for s in sums]
        if prm[DATA] != 0 and sums[2] < 0:
            z = [-v for v in z]

        # PREDICTION
        x = self.x.copy()
        phi = np.eye(5)
        phi[CODE, FREQ] = beta * t
        phi[CODE, RATE] = beta * t * t / 2.0
        phi[PHASE, FREQ] = t
        phi[PHASE, RATE] = t * t / 2.0
        phi[FREQ, RATE] = t
        # element by element as specified, so that a NaN or infinity stays in its own element
        x_pred = x.copy()
        x_pred[CODE] = x[CODE] + beta * x[FREQ] * t + beta * x[RATE] * t * t / 2.0
        x_pred[PHASE] = x[PHASE] + x[FREQ] * t + x[RATE] * t * t / 2.0
        x_pred[FREQ] = x[FREQ] + x[RATE] * t

        # CORRECTIONS OF THE LAST LOAD EPOCH
        x_pred[PHASE] = x_pred[PHASE] - dphase - dfreq * lag
        x_pred[FREQ] = x_pred[FREQ] - dfreq
        x_pred[CODE] = x_pred[CODE] - beta * dfreq * lag
        qa = prm[Q_RATE]
        qb = fc * fc * prm[H0] / 2.0
        qd = 2.0 * math.pi ** 2 * fc * fc * prm[HM2]
        q = np.zeros((5, 5))
        q[PHASE, PHASE] = qb * t + qd * t ** 3 / 3.0 + qa * t ** 5 / 20.0
        q[PHASE, FREQ] = qd * t ** 2 / 2.0 + qa * t ** 4 / 8.0
        q[PHASE, RATE] = qa * t ** 3 / 6.0
        q[FREQ, FREQ] = qd * t + qa * t ** 3 / 3.0
        q[FREQ, RATE] = qa * t ** 2 / 2.0
        q[RATE, RATE] = qa * t
        q[CODE, CODE] = beta * beta * q[PHASE, PHASE] + prm[Q_CODE] * t
        q[CODE, PHASE] = beta * q[PHASE, PHASE]
        q[CODE, FREQ] = beta * q[PHASE, FREQ]
        q[CODE, RATE] = beta * q[PHASE, RATE]
        q[AMP, AMP] = prm[Q_AMP] * t
        q = np.triu(q) + np.triu(q, 1).T
        p = covariance_transition(phi, self.p) + q

        # MEASUREMENT MODEL
        amp, tau, ph, fr, ra = x_pred
        mean_phase = (ph - fr * t / 2.0 + ra * t * t / 6.0
                      + (dphase * t_load - dfreq * t_load * t_load / 2.0) / t)
        mean_freq = fr - ra * t / 2.0 + dfreq * t_load / t
        y = math.pi * mean_freq * t
        s, ds = sinc_and_slope(y)
        s, ds = s + self.bias[2], ds + self.bias[3]
        c = cosine(2.0 * math.pi * mean_phase) + self.bias[1]
        sn = sine(2.0 * math.pi * mean_phase) + self.bias[0]
        offsets = {"E": prm[E_OFFSET], "P": 0.0, "L": prm[L_OFFSET]}
        rows = []
        for index, tap in enumerate(TAPS):
            r, dr = correlation(prm[SHAPE], tau - offsets[tap])
            rot, drot = (c, -sn) if index % 2 == 0 else (sn, c)
            h = amp * r * s * rot
            grad = np.array([
                r * s * rot,
                amp * dr * s * rot,
                amp * r * s * 2.0 * math.pi * drot,
                amp * r * (ds * math.pi * t * rot - s * 2.0 * math.pi * drot * t / 2.0),
                amp * r * (-ds * math.pi * t * t / 2.0 * rot + s * 2.0 * math.pi * drot * t * t / 6.0),
            ])
            rows.append((h, grad))

        # SCALAR UPDATES
        x_upd = x_pred.copy()
        count = self.count
        fail = 0
        reached = False
        margin = math.inf
        for index, (h, grad) in enumerate(rows):
            nu = z[index] - h - grad @ (x_upd - x_pred)
            gain = p @ grad
            s_var = grad @ gain + r_var
            bound = prm[GATE] * s_var
            if bound != 0.0 and not math.isnan(nu * nu - bound):
                margin = min(margin, abs(nu * nu - bound) / abs(bound))
            if nu * nu <= bound:
                x_upd = x_upd + gain * (nu / s_var)
                p = p - np.outer(gain, gain) / s_var
                for k in range(5):
                    if p[k, k] < MIN_DIAG:
                        p[k, k] = MIN_DIAG
            else:
                fail |= 1 << index

        # FAILURE COUNT
        # An item fails when any of its scalar updates fails, and only a passing item clears it.
        count = min(count + 1, MAX_COUNT) if fail else 0
        reached = bool(prm[ISO_COUNT]) and count >= prm[ISO_COUNT]

        # ISOLATION
        # A frozen result carries the stored failure count, because the update stores nothing.
        if self.isolated:
            return Result(list(self.x), list(np.diag(self.p)), fail, self.count, 1, 0, 0, 0, started,
                          margin=margin)
        isolate = bool(reached)

        # CORRECTION
        t1 = t / periods
        if isolate:
            phase_step = freq_step = 0
        else:
            dphi = x_upd[PHASE] + x_upd[FREQ] * t1 + x_upd[RATE] * t1 * t1 / 2.0
            dfr = x_upd[FREQ] + x_upd[RATE] * t1
            phase_step = round_step(dphi * 2.0 ** 32)
            freq_step = round_step((dfr - carry) * ts * 2.0 ** 48)
        self.x = x_upd
        self.p = p
        self.count = count
        self.isolated = int(isolate)
        self.dphase = phase_step * 2.0 ** -32
        self.dfreq = 0.0 if isolate else freq_step * 2.0 ** -48 / ts + carry
        return Result(list(x_upd), list(np.diag(p)), fail, count, int(isolate), int(isolate),
                      phase_step, freq_step, started, margin)


# STATED APPROXIMATION ERRORS
SPEC = Path(__file__).resolve().parents[3] / "doc" / "interface" / "params_filter.rst"
APPROX_TABLE = "Approximations of the engine"
APPROX_NAMES = {"sin 2πφ̄": "sin", "cos 2πφ̄": "cos", "s = sin(y)/y": "sinc", "ds/dy": "slope"}


def stated_errors(path=SPEC):
    """Largest errors of the engine's sin, cos, sinc and sinc slope, in that order, as the
    specification's table states them. A missing table or row raises."""
    lines = path.read_text(encoding="utf-8").splitlines()
    heads = [k for k, line in enumerate(lines) if line.strip() == f".. list-table:: {APPROX_TABLE}"]
    if len(heads) != 1:
        raise ValueError(f"{path}: {len(heads)} tables named {APPROX_TABLE!r}")
    rows = []
    for line in lines[heads[0] + 1:]:
        if line and not line.startswith(" "):
            break
        text = line.strip()
        if text.startswith("* - "):
            rows.append([text[4:]])
        elif text.startswith("- ") and rows:
            rows[-1].append(text[2:])
    found = {}
    for row in rows[1:]:
        name = APPROX_NAMES.get(row[0].strip("`"))
        if name is None or len(row) != 3:
            raise ValueError(f"{path}: unexpected row {row} in {APPROX_TABLE!r}")
        found[name] = float(row[2])
    if sorted(found) != sorted(APPROX_NAMES.values()):
        raise ValueError(f"{path}: {APPROX_TABLE!r} holds {sorted(found)}")
    return {name: found[name] for name in APPROX_NAMES.values()}
