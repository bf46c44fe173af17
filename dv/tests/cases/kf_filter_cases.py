#!/usr/bin/env python3
"""Writes stimulus and expected results of one channel-filter test into its build folder."""

import argparse
import math
import struct
import sys
from dataclasses import dataclass
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from yfmodel import kalman as kf  # noqa: E402

FS = 75e6
TS = 1.0 / FS
SAMPLES_PER_PERIOD = 75000
L1_FREQ = 1575.42e6
LIGHT = 299792458.0
L1_WAVELENGTH = LIGHT / L1_FREQ
SAMPLE_SIGMA = 2.0  # noise of one sample per component, sample units
SUB_STEPS = 10  # truth steps per code period
NO_ITEM = 0xFFFFFFFF
LOAD_AGE_MAX = 511

# Clock and IMU figures of the reference, section "Simulation Tests"
VCTCXO = (1e-21, 1e-20)
OCXO = (2.51e-26, 2.51e-22)
GRID_CN0 = 35.0  # dB-Hz of the grid's pilot channels


def imu_rate_density(accel):
    """Frequency-rate spectral density, Hz^2/s^3, from an IMU density in m/s^2/sqrt(Hz)."""
    return (accel / L1_WAVELENGTH) ** 2


def double_bits(value):
    return struct.unpack("<Q", struct.pack("<d", value))[0]


@dataclass
class Scenario:
    cn0: float = 45.0  # dB-Hz
    periods: int = 1  # code periods per interval
    period_samples: int = SAMPLES_PER_PERIOD  # code period
    clock: tuple = VCTCXO
    accel: float = 0.05  # IMU density, m/s^2/sqrt(Hz)
    freq0: float = 10.0  # initial frequency error, Hz
    phase0: float = 0.03  # initial phase error, cycles
    code0: float = 0.05  # initial code error, chips
    rate0: float = 0.0
    shape: int = kf.SHAPE_BPSK
    data: int = 1
    beta: float = 1.0 / 1540.0
    spacing: float = 0.5
    iso_count: int = 0
    gate: float = 25.0
    q_code: float = 1e-4
    amp_scale: float = 1.0  # A_INIT over the true amplitude


def signal_amplitude(cn0):
    return math.sqrt(10.0 ** (cn0 / 10.0) * 2.0 * SAMPLE_SIGMA ** 2 * TS)


def bank_values(sc, changes=None):
    amp = signal_amplitude(sc.cn0)
    values = {
        kf.CTRL: 1,
        kf.SHAPE: sc.shape,
        kf.ISO_COUNT: sc.iso_count,
        kf.DATA: sc.data,
        kf.TS: TS,
        kf.CAR_FREQ: L1_FREQ,
        kf.BETA: sc.beta,
        kf.H0: sc.clock[0],
        kf.HM2: sc.clock[1],
        kf.Q_RATE: imu_rate_density(sc.accel),
        kf.Q_AMP: (0.01 * amp) ** 2,
        kf.Q_CODE: sc.q_code,
        kf.R20: SAMPLE_SIGMA ** 2 * TS / 0.02,
        kf.GATE: sc.gate,
        kf.E_OFFSET: -sc.spacing,
        kf.L_OFFSET: sc.spacing,
        kf.A_INIT: amp * sc.amp_scale,
        kf.P0_A: (0.3 * amp) ** 2,
        kf.P0_A + 1: 0.1 ** 2,
        kf.P0_A + 2: 0.1 ** 2,
        kf.P0_A + 3: max(2.0 * abs(sc.freq0), 1.0) ** 2,
        kf.P0_A + 4: 1.0,
    }
    values.update(changes or {})
    return kf.param_words(values)


class Truth:
    """True signal of one channel and the NCO that the filter's steps close."""

    def __init__(self, sc, rng):
        self.sc = sc
        self.rng = rng
        self.amp = signal_amplitude(sc.cn0)
        self.state = np.array([sc.code0, sc.phase0, sc.freq0, sc.rate0])  # tau, phi, f, a
        self.nco = np.zeros(3)  # code, phase, frequency
        self.pending = None
        self.carry = 0.0  # frequency steps that no load has taken yet
        self.kept_report = None  # first load and its age, from intervals whose end was dropped
        self.uncleared = False  # an interval end without a load was dropped since the last clear
        self.merged_report = None  # the scheduler's report of update items merged away
        self.after_merge = False  # the last interval's update item was merged away
        self.taken = None  # first load since the last update: phase, frequency, time since
        self.period = 0
        self.bit = 1.0
        qa = imu_rate_density(sc.accel)
        self.q = (L1_FREQ ** 2 * sc.clock[0] / 2.0, 2.0 * math.pi ** 2 * L1_FREQ ** 2 * sc.clock[1], qa)
        self.chol = {}

    def noise_factor(self, dt):
        if dt not in self.chol:
            qb, qd, qa = self.q
            beta = self.sc.beta
            pp = qb * dt + qd * dt ** 3 / 3 + qa * dt ** 5 / 20
            pf = qd * dt ** 2 / 2 + qa * dt ** 4 / 8
            pa = qa * dt ** 3 / 6
            ff = qd * dt + qa * dt ** 3 / 3
            fa = qa * dt ** 2 / 2
            aa = qa * dt
            q = np.array([
                [beta * beta * pp + self.sc.q_code * dt, beta * pp, beta * pf, beta * pa],
                [beta * pp, pp, pf, pa],
                [beta * pf, pf, ff, fa],
                [beta * pa, pa, fa, aa],
            ])
            scale = np.sqrt(np.diag(q))
            self.chol[dt] = (np.linalg.cholesky(q / np.outer(scale, scale)), scale)
        return self.chol[dt]

    def errors(self):
        return (self.state[0] - self.nco[0], self.state[1] - self.nco[1], self.state[2] - self.nco[2])

    def load(self, with_phase=True):
        dphase, dfreq = self.pending
        self.nco[1] += dphase if with_phase else 0.0
        self.nco[2] += dfreq + self.carry
        self.pending = None
        self.carry = 0.0

    def draws(self, steps, dt):
        """Process noise of every sub-step and the data bit it sees, drawn period by period in
        the order of the generator's random stream."""
        chol, scale = self.noise_factor(dt)
        normal = np.empty((steps, 4))
        bits = np.empty(steps)
        for first in range(0, steps, SUB_STEPS):
            if self.sc.data and self.period % 20 == 0:
                self.bit = 1.0 if self.rng.random() < 0.5 else -1.0
            self.period += 1
            normal[first:first + SUB_STEPS] = self.rng.standard_normal((SUB_STEPS, 4))
            bits[first:first + SUB_STEPS] = self.bit
        return (normal @ chol.T) * scale, bits

    def interval(self, samples, periods, missed=0, dropped=(), merged=False):
        """Integer sums E I, E Q, P I, P Q, L I, L Q of one interval, its sample count and code
        periods without the dropped ones, and its load report. With the last dump dropped the
        interval gives no item, so its sums are None, and the slot keeps its report into the next
        interval. When that interval loaded no set, the next load is an epoch item's set with every
        pending frequency step and no phase step, and its report never has first set, because
        epochs have passed since the report was last cleared.

        The lane loads the pending update's set at the interval's first epoch, with its phase
        step. When the first missed epochs have no set, the first set that the lane loads is an
        epoch item's, at the end of period missed, which brings every pending frequency step and
        no phase step. With no load in the interval the frequency steps stay pending. A dropped
        period still runs on the NCO and the signal but adds nothing to the sums.

        A merged interval's update item is merged into a held item and never reaches the filter.
        Its dump was delivered, so the lane cleared its report, and the composer saw none of the
        merged items, so no set targets the next interval's first epoch. The scheduler keeps the
        merged item's report and folds it into the next update item as the specification states
        (section "Update scheduler")."""
        sc = self.sc
        beta = sc.beta
        steps = periods * SUB_STEPS
        dt = samples * TS / steps
        lost = periods - 1 in dropped
        uncleared, self.uncleared = self.uncleared, False
        after_merge, self.after_merge = self.after_merge, False
        if after_merge:
            missed = max(missed, 1)
        if self.taken is not None:
            self.taken[2] += samples * TS
        if (uncleared or after_merge) and self.pending is None:
            # no update since, so the next load is an epoch item's set, with no phase step
            self.pending = (0.0, 0.0)
        loads = self.pending is not None and missed < periods
        load_at = (missed + 1) * SUB_STEPS if loads else steps + 1
        if self.pending is not None and not loads:
            self.carry += self.pending[1]
            self.pending = None
        noise, bits = self.draws(steps, dt)

        # truth at every sub-step edge
        tau, phi, f, a = (np.empty(steps + 1) for _ in range(4))
        tau[0], phi[0], f[0], a[0] = self.state
        a[1:] = a[0] + np.cumsum(noise[:, 3])
        f[1:] = f[0] + np.cumsum(a[:-1] * dt + noise[:, 2])
        move = f[:-1] * dt + a[:-1] * dt * dt / 2
        phi[1:] = phi[0] + np.cumsum(move + noise[:, 1])
        tau[1:] = tau[0] + np.cumsum(beta * move + noise[:, 0])

        # NCO before and after the load of each edge
        dphase, dfreq = 0.0, 0.0
        if loads and load_at < steps:
            dphase = self.pending[0] if missed == 0 else 0.0
            dfreq = self.pending[1] + self.carry
        if loads and self.taken is None:
            if load_at < steps:
                self.taken = [dphase, dfreq, (steps - load_at) * dt]
            else:
                self.taken = [self.pending[0] if missed == 0 else 0.0,
                              self.pending[1] + self.carry, 0.0]
        nco_freq = self.nco[2] + np.where(np.arange(steps) >= load_at, dfreq, 0.0)
        advance = np.concatenate(([0.0], np.cumsum(nco_freq * dt)))
        nco_phase = self.nco[1] + advance
        nco_code = self.nco[0] + beta * advance
        edge = np.arange(steps + 1)
        phase_after = nco_phase + np.where(edge >= load_at, dphase, 0.0)
        phase_before = nco_phase + np.where(edge > load_at, dphase, 0.0)

        # correlation at the middle of every sub-step that a delivered dump holds
        kept = np.ones(steps, dtype=bool)
        for period in dropped:
            kept[period * SUB_STEPS:(period + 1) * SUB_STEPS] = False
        mid_tau = ((tau[:-1] - nco_code[:-1]) + (tau[1:] - nco_code[1:])) / 2
        mid_phi = ((phi[:-1] - phase_after[:-1]) + (phi[1:] - phase_before[1:])) / 2
        rot_i = self.amp * bits * np.cos(2 * math.pi * mid_phi)
        rot_q = self.amp * bits * np.sin(2 * math.pi * mid_phi)
        acc = np.zeros(6)
        for tap, offset in enumerate((-sc.spacing, 0.0, sc.spacing)):
            shape = correlation_values(sc.shape, mid_tau - offset)
            acc[2 * tap] = np.sum((shape * rot_i)[kept])
            acc[2 * tap + 1] = np.sum((shape * rot_q)[kept])

        self.state = np.array([tau[-1], phi[-1], f[-1], a[-1]])
        self.nco = np.array([nco_code[-1], phase_before[-1], nco_freq[-1]])
        if loads and load_at < steps:
            self.pending = None
            self.carry = 0.0
        elif loads:
            self.load(with_phase=missed == 0)

        # load report, kept by the slot over a lost interval end
        if self.merged_report is not None and self.merged_report.set_loaded:
            self.merged_report.load_age += periods
        first = missed == 0 and not uncleared
        first, age = (first, periods - 1 - missed) if loads else (False, None)
        if self.kept_report is not None:
            first, age = self.kept_report
            age += periods
            self.kept_report = None
        if lost:
            if age is None:
                self.uncleared = True
            else:
                self.kept_report = (first, age)
            return None, 0, 0, None
        report = kf.LoadReport(first, True, min(age, LOAD_AGE_MAX)) if age is not None \
            else kf.LoadReport(False, False, 0)

        # scheduler: the first load since the last update item that reached it is kept
        folded = self.merged_report
        if merged:
            if folded is None or (not folded.set_loaded and report.set_loaded):
                self.merged_report = kf.LoadReport(report.step_loaded and folded is None,
                                                   report.set_loaded, report.load_age)
            self.after_merge = True
            return None, 0, 0, None
        if folded is not None:
            if folded.set_loaded:
                report = kf.LoadReport(folded.step_loaded, True, min(folded.load_age, LOAD_AGE_MAX))
            else:
                report = kf.LoadReport(False, report.set_loaded, report.load_age)
            self.merged_report = None

        # each period holds its share of the samples, the last one the remainder
        share = samples // periods
        kept_samples = samples - share * len(dropped)
        z = acc / int(kept.sum())
        z += self.rng.standard_normal(6) * SAMPLE_SIGMA / math.sqrt(kept_samples)
        sums = [int(round(v * kept_samples)) for v in z]
        return sums, kept_samples, periods - len(dropped), report


def correlation_values(shape, u):
    """kf.correlation over an array, without the slope."""
    mag = np.abs(u)
    if shape != kf.SHAPE_BPSK:
        return np.where(mag <= 0.5, 1.0 - 3.0 * mag, np.where(mag < 1.0, mag - 1.0, 0.0))
    return np.where(mag < 1.0, 1.0 - mag, 0.0)


# Largest errors of the engine's approximations, interface specification, section "Channel filter"
APPROX_ERRORS = kf.stated_errors()


class Vectors:
    def __init__(self, name, step_units=0, step_bound=False):
        self.name = name
        self.step_units = step_units
        self.step_bound = step_bound
        self.twins = {}  # channel to models with one approximation biased by its stated error
        self.stim = []
        self.expect = []
        self.events = []
        self.items = 0
        self.filters = {}
        self.banks = {}
        self.last_gen = {}
        self.last_index = {}
        self.restart = set()
        self.fails = 0
        self.updates = 0
        self.isolations = 0
        self.worst_margin = math.inf
        self.epoch = 1000

    def params(self, channel, bank, words):
        self.banks[(channel, bank)] = words
        for word in range(kf.PARAM_WORDS):
            self.stim.append(f"P {channel:x} {bank:x} {word:x} {words[word]:x}")

    def reset(self):
        """Engine reset. Parameter banks are written again after it."""
        self.stim.append("Z")
        self.filters = {}
        self.last_gen = {}
        self.restart = set()
        self.fails = self.updates = self.isolations = 0

    def barrier(self):
        self.stim.append("B")

    def batch(self):
        """The items up to the next barrier are all offered now."""
        self.stim.append("A")

    def restart_command(self, channel):
        self.stim.append(f"S {channel:x}")
        self.restart.add(channel)

    def item(self, channel, gen, sums, samples, periods, start=0, reload=0, report=None):
        prm = kf.param_values(self.banks[(channel, gen)])
        first = channel not in self.filters
        new_gen = not first and reload and gen != self.last_gen[channel]
        begin = bool(start or first or new_gen or channel in self.restart)
        self.restart.discard(channel)
        self.last_gen[channel] = gen
        model = self.filters.setdefault(channel, kf.ChannelFilter())
        report = report or kf.on_time(periods)
        # the previous item of the channel, when its frequency step is carried into this one
        carry_from = self.last_index[channel] if not (begin or report.set_loaded) else NO_ITEM
        result = model.update(prm, sums, samples, periods, begin, report)
        bounds = self.twin_bounds(channel, result, prm, sums, samples, periods, begin, report)
        self.epoch += samples
        index = self.items
        self.items += 1
        self.last_index[channel] = index
        self.updates += 1
        self.fails += bin(result.fail).count("1")
        self.worst_margin = min(self.worst_margin, result.margin)
        if result.new_isolation:
            self.isolations += 1
            self.events.append(f"V {channel:x} {result.fail_run:x} {self.epoch:x}")
        text = " ".join(f"{s & ((1 << 40) - 1):x}" for s in sums)
        self.stim.append(f"I {index:x} {channel:x} {gen:x} {start:x} {reload:x} {samples:x} "
                         f"{periods:x} {self.epoch:x} {text} {int(report.step_loaded):x} "
                         f"{int(report.set_loaded):x} {report.load_age:x}")
        t = samples * prm[kf.TS]
        tol = tolerances(prm, t, result, self.step_units, bounds)
        state = " ".join(f"{double_bits(v):x}" for v in result.state)
        diag = " ".join(f"{double_bits(v):x}" for v in result.diag)
        tols = " ".join(f"{double_bits(v):x}" for v in tol)
        self.expect.append(
            f"X {index:x} {channel:x} {result.phase_step & 0xFFFFFFFF:x} "
            f"{result.freq_step & 0xFFFFFFFF:x} {result.fail:x} {result.fail_run:x} "
            f"{result.isolated:x} {result.new_isolation:x} {double_bits(t / periods):x} "
            f"{double_bits(prm[kf.TS]):x} {carry_from:x} {state} {diag} {tols}")
        return index, result

    def twin_bounds(self, channel, result, prm, sums, samples, periods, begin, report):
        """Step bounds that follow from the stated approximation errors.

        Each twin is the model with one approximation biased by its stated error, one way or the
        other, fed the same items. A step's bound is the sum over the four approximations of the
        larger change of that step in the two twins, plus four units in the last place of the
        binary32 product and one for its rounding to an integer."""
        if not self.step_bound:
            return None
        if channel not in self.twins:
            self.twins[channel] = []
            for position, error in enumerate(APPROX_ERRORS.values()):
                for sign in (1.0, -1.0):
                    bias = [0.0] * 4
                    bias[position] = sign * error
                    self.twins[channel].append(kf.ChannelFilter(bias=tuple(bias)))
        deviation = np.zeros((len(APPROX_ERRORS), 2))
        for number, twin in enumerate(self.twins[channel]):
            with np.errstate(invalid="ignore", over="ignore"):
                other = twin.update(prm, sums, samples, periods, begin, report)
            position = number // 2
            deviation[position, 0] = max(deviation[position, 0], abs(other.phase_step - result.phase_step))
            deviation[position, 1] = max(deviation[position, 1], abs(other.freq_step - result.freq_step))
        return [float(deviation[:, k].sum()) + 4.0 * step_unit(step) + 1.0
                for k, step in enumerate((result.phase_step, result.freq_step))]

    def same(self, first, second):
        """Results first and second must be bit-identical."""
        self.expect.append(f"M {first:x} {second:x}")

    def same_state(self, first, second):
        self.expect.append(f"K {first:x} {second:x}")

    def exact_word(self, index, field, bits):
        """State word field of item index must hold exactly these bits."""
        self.expect.append(f"W {index:x} {field:x} {bits:x}")

    def reg_write(self, addr, data):
        self.stim.append(f"W {addr:x} {data:x}")

    def reg_check(self, addr, value):
        self.stim.append(f"R {addr:x} {value & 0xFFFFFFFF:x}")

    def diag_check(self, addr, value, tolerance):
        self.stim.append(f"D {addr:x} {double_bits(value):x} {double_bits(tolerance):x}")

    def write(self, out, latency_limit=0):
        out.mkdir(parents=True, exist_ok=True)
        (out / "stim.txt").write_text("\n".join(self.stim + [f"L {latency_limit:x}", "E"]) + "\n")
        (out / "expect.txt").write_text("\n".join(self.expect + self.events + ["E"]) + "\n")


def step_unit(step):
    """Unit in the last place of a binary32 holding the step, at least one."""
    return 2.0 ** max(0, abs(step).bit_length() - 24)


def tolerances(prm, t, result, step_units, step_bounds=None):
    """Amplitude, code, phase, frequency, rate, then the two steps in their own units."""
    amplitude = abs(prm[kf.A_INIT]) if math.isfinite(prm[kf.A_INIT]) else 1.0
    states = [1e-3 * amplitude, 1e-3, 1e-3, 0.01, 1e-3 / t]
    if step_bounds:
        return states + step_bounds
    if step_units:
        return states + [step_units * step_unit(result.phase_step),
                         step_units * step_unit(result.freq_step)]
    return states + [1e-3 * 2.0 ** 32, 0.01 * prm[kf.TS] * 2.0 ** 48]


class Channel:
    """One channel's truth, closed by the model's steps of its own items."""

    def __init__(self, vectors, channel, sc, rng, gen=0):
        self.v = vectors
        self.channel = channel
        self.sc = sc
        self.rng = rng
        self.truth = Truth(sc, rng)
        self.gen = gen
        self.count = 0
        self.phase_errors = []
        self.audit = False

    def check_account(self, samples, periods, report):
        """The corrections that the item's report makes the filter take off must be those that the
        NCO took since the last update: the phase step, the frequency step and the phase that the
        frequency step ran up until the interval end. The run-up may differ by a few samples of
        the frequency step per code period, because the item's T/K is its kept samples' mean,
        and the frequency steps by one part in 10^6, because the model converts them with the
        bank's binary32 sample period."""
        model = self.v.filters[self.channel]
        lag = report.load_age * samples * TS / periods
        dphase = model.dphase if report.set_loaded and report.step_loaded else 0.0
        dfreq = model.dfreq if report.set_loaded else 0.0
        phase, freq, since = self.truth.taken or (0.0, 0.0, 0.0)
        slack = abs(freq) * TS * (2 * (report.load_age + periods) + 8) + 1e-6 * abs(freq * since)
        errors = (abs(dphase - phase), abs(dfreq - freq), abs(dfreq * lag - freq * since))
        if errors[0] > 1e-15 or errors[1] > 1e-6 * abs(freq) + 1e-12 or errors[2] > slack + 1e-12:
            sys.exit(f"{self.v.name}: channel {self.channel} item {self.count}: the report "
                     f"{report} accounts phase step {dphase:.3e}, frequency step {dfreq:.3e} and "
                     f"run-up {dfreq * lag:.3e}, the NCO took {phase:.3e}, {freq:.3e} and "
                     f"{freq * since:.3e}")

    def next_sums(self, missed=0, dropped=(), merged=False):
        periods = self.sc.periods
        samples = self.sc.period_samples * periods + int(self.rng.integers(-1, 2))
        return self.truth.interval(samples, periods, missed, dropped, merged)

    def close(self, result):
        self.truth.pending = (result.phase_step * 2.0 ** -32, result.freq_step * 2.0 ** -48 / TS)
        self.truth.taken = None
        error = self.truth.errors()[1] - result.state[kf.PHASE]
        self.phase_errors.append(error)

    def update(self, start=None, reload=0, sums=None, corrupt=None, missed=0, dropped=(),
               merged=False):
        """One item. sums replaces the true sums, corrupt replaces some of them by tap index.
        missed is the number of the interval's first epochs at which the lane loads no set, and
        dropped holds the periods whose dumps are dropped. A dropped last dump gives no item, and
        neither does a merged interval."""
        start = int(self.count == 0) if start is None else start
        clean, samples, periods, report = self.next_sums(missed, dropped, merged)
        if clean is None:
            return None, None
        if self.audit and not start:
            self.check_account(samples, periods, report)
        if corrupt:
            sums = [corrupt.get(k, value) for k, value in enumerate(clean)]
        index, result = self.v.item(self.channel, self.gen, sums or clean, samples, periods,
                                    start=start, reload=reload, report=report)
        self.close(result)
        self.count += 1
        return index, result


def summary(v, channels):
    for ch in channels:
        tail = np.abs(np.array(ch.phase_errors[len(ch.phase_errors) // 2:]))
        print(f"{v.name}: channel {ch.channel} updates {ch.count} model phase error against "
              f"truth, second half: rms {math.sqrt(np.mean(tail ** 2)):.2e} max {tail.max():.2e}")
    print(f"{v.name}: {v.items} items, {v.fails} failed scalar updates since the last reset, "
          f"closest gate decision {v.worst_margin:.1e} of the bound")


# SCENARIOS
def check_diagonal(v, result):
    """The covariance diagonal registers after an update of the DIAG channel: positive, and
    within 1e-3 of the model's diagonal."""
    for word in range(5):
        value = result.diag[word]
        v.diag_check(0x010 + 4 * word, value, 1e-3 * abs(value))


def scenario_accuracy(v, rng):
    """1 ms with the VCTCXO and the tactical IMU on channel 0, and on channel 1 the grid's 100 ms
    pairing with the OCXO and the MEMS IMU, which runs beside it on its own thread and stream."""
    sc = Scenario()
    v.params(0, 0, bank_values(sc))
    slow = grid_scenario(100, "OCXO", 0.2)
    v.params(1, 0, bank_values(slow))
    v.reg_write(0x00C, 0)
    ch = Channel(v, 0, sc, rng)
    other = Channel(v, 1, slow, np.random.default_rng([v.seed, 1]))
    for _ in range(1000):
        other.update()
        _, result = ch.update()
        check_diagonal(v, result)
    summary(v, [ch, other])


def scenario_intervals(v, rng):
    channels = []
    for m in range(1, 6):
        sc = Scenario(cn0=32.0, periods=20 * m, clock=OCXO, accel=0.2, freq0=0.5, data=0)
        v.params(m, 0, bank_values(sc))
        channels.append(Channel(v, m, sc, rng))
    v.reg_write(0x00C, 5)
    for _ in range(60):
        for ch in channels:
            _, result = ch.update()
            if ch.channel == 5:
                check_diagonal(v, result)
    summary(v, channels)


def mixed_scenario(channel, rng):
    periods = (1, 1, 2, 5, 20)[channel % 5]
    return Scenario(cn0=float(rng.uniform(38.0, 50.0)), periods=periods,
                    clock=OCXO if channel % 2 else VCTCXO,
                    accel=0.05 if channel % 3 else 0.2,
                    freq0=float(rng.uniform(-10.0, 10.0)) / periods,
                    phase0=float(rng.uniform(-0.05, 0.05)),
                    code0=float(rng.uniform(-0.1, 0.1)),
                    shape=kf.SHAPE_BOC11 if channel % 7 == 3 else kf.SHAPE_BPSK,
                    spacing=0.15 if channel % 7 == 3 else 0.5,
                    data=int(periods < 20))


def record_items(v, channels, updates):
    """Items of every channel, in turn, with each channel's index list."""
    indices = {ch.channel: [] for ch in channels}
    sent = []
    for _ in range(updates):
        for ch in channels:
            index, _ = ch.update()
            indices[ch.channel].append(index)
            sent.append((ch.channel, v.stim[-1]))
    return indices, sent


def replay(v, channels, indices, sent, alone):
    """Sends the recorded items again after a reset, each channel alone or in the first order."""
    v.reset()
    for ch in channels:
        v.params(ch.channel, 0, v.banks[(ch.channel, 0)])
    groups = [[x for x in sent if x[0] == ch.channel] for ch in channels] if alone else [sent]
    position = {ch.channel: 0 for ch in channels}
    for group in groups:
        for channel, line in group:
            words = line.split()
            sums = [int(w, 16) for w in words[9:15]]
            sums = [s - (1 << 40) if s >> 39 else s for s in sums]
            report = kf.LoadReport(*(int(word, 16) for word in words[15:18]))
            index, _ = v.item(channel, int(words[3], 16), sums, int(words[6], 16), int(words[7], 16),
                              start=int(words[4], 16), report=report)
            v.same(indices[channel][position[channel]], index)
            position[channel] += 1
        v.barrier()


def scenario_interleave(v, rng):
    channels = []
    for channel in range(24):
        sc = mixed_scenario(channel, rng)
        v.params(channel, 0, bank_values(sc))
        channels.append(Channel(v, channel, sc, rng))
    indices, sent = record_items(v, channels, 12)
    v.barrier()
    replay(v, channels, indices, sent, alone=True)
    summary(v, channels)


def scenario_isolation(v, rng):
    good = []
    for channel in (0, 1, 2, 5):
        sc = mixed_scenario(channel, rng)
        sc.periods = 1
        sc.iso_count = 10
        v.params(channel, 0, bank_values(sc))
        good.append(Channel(v, channel, sc, rng))
    bad_sc = Scenario(iso_count=10, freq0=3.0)
    v.params(3, 0, bank_values(bad_sc))
    bad = Channel(v, 3, bad_sc, rng)
    nan_sc = Scenario(iso_count=10, freq0=3.0)
    v.params(4, 0, bank_values(nan_sc, {kf.R20: float("nan")}))
    nan = Channel(v, 4, nan_sc, rng)
    # The signal of channel 6 is lost at item 12: only the in-phase updates fail, and the
    # quadrature updates keep passing.
    lost_sc = Scenario(iso_count=3, freq0=1.0)
    v.params(6, 0, bank_values(lost_sc))
    lost = Channel(v, 6, lost_sc, rng)
    indices = {ch.channel: [] for ch in good}
    sent = []
    isolating = {}
    for step in range(40):
        for ch in good:
            index, _ = ch.update()
            indices[ch.channel].append(index)
            sent.append((ch.channel, v.stim[-1]))
        garbage = None
        if 8 <= step < 20:
            garbage = [int(g) for g in rng.integers(-(1 << 38), 1 << 38, 6)]
        if step == 20:
            v.barrier()
            v.restart_command(3)
        index, result = bad.update(sums=garbage)
        if result.new_isolation:
            isolating[3] = index
        elif result.isolated and 3 in isolating:
            v.same_state(isolating[3], index)
        index, result = nan.update()
        if result.new_isolation:
            isolating[4] = index
        elif result.isolated and 4 in isolating:
            v.same_state(isolating[4], index)
        if step == 12:
            lost.truth.amp = 0.0
        index, result = lost.update()
        if result.new_isolation:
            isolating[6] = index
        elif result.isolated and 6 in isolating:
            v.same_state(isolating[6], index)
        if step < 12 and result.fail:
            sys.exit(f"isolation: channel 6 failed an update at item {step} before its signal was lost")
    if sorted(isolating) != [3, 4, 6]:
        sys.exit(f"isolation: the model isolated channels {sorted(isolating)}, not 3, 4 and 6")
    v.barrier()
    replay(v, good, indices, sent, alone=False)
    summary(v, good + [bad])


def scenario_reload(v, rng):
    channels = []
    for channel in range(3):
        sc = mixed_scenario(channel, rng)
        sc.periods = 1
        v.params(channel, 0, bank_values(sc))
        v.params(channel, 1, bank_values(sc, {kf.Q_RATE: 4.0 * imu_rate_density(sc.accel),
                                                kf.R20: 2.0 * SAMPLE_SIGMA ** 2 * TS / 0.02,
                                                kf.GATE: 16.0,
                                                kf.A_INIT: 0.8 * signal_amplitude(sc.cn0),
                                                kf.P0_A + 2: 0.05 ** 2}))
        channels.append(Channel(v, channel, sc, rng))
    # gen, reload, start per step
    plan = ([(0, 0, 0)] * 10 + [(1, 1, 0)] + [(1, 1, 0)] * 9 + [(0, 0, 0)] * 10
            + [(1, 1, 0)] * 10 + [(1, 0, 1)] + [(1, 0, 0)] * 9 + [(0, 1, 0)] * 10)
    for gen, reload, start in plan:
        for ch in channels:
            missed = int(gen != ch.gen)
            ch.gen = gen
            ch.update(start=start or int(ch.count == 0), reload=reload, missed=missed)
    summary(v, channels)


def scenario_load(v, rng):
    channels = []
    for channel in range(128):
        sc = mixed_scenario(channel, rng)
        sc.periods = 1
        v.params(channel, 0, bank_values(sc))
        channels.append(Channel(v, channel, sc, rng))
    v.reg_check(0x000, 0)
    v.reg_check(0x004, 0)
    v.reg_check(0x008, 0)
    v.reg_write(0x00C, 77)
    results = {}
    for round_index in range(2):
        v.batch()
        for ch in channels:
            gross = round_index == 1 and ch.channel % 16 == 5
            _, results[ch.channel] = ch.update(corrupt={5: 1 << 36} if gross else None)
        v.barrier()
    if v.fails != 8:
        sys.exit(f"load: {v.fails} failed scalar updates, 8 planned")
    for word in range(5):
        value = results[77].diag[word]
        v.diag_check(0x010 + 4 * word, value, 1e-3 * value)
    v.reg_check(0x000, v.updates)
    v.reg_check(0x004, v.fails)
    v.reg_check(0x008, v.isolations)
    v.reg_write(0x000, 0)
    v.reg_check(0x000, 0)
    v.reg_check(0x004, v.fails)
    summary(v, channels[:4])


def missed_run(v, rng, periods, misses, flip=False):
    """One channel whose sets miss their load epochs at the given items, during its pull-in, and
    a second channel that loads every set. With flip, the first missed item is also the first of
    a new generation that keeps the filter."""
    sc = Scenario(periods=periods, freq0=10.0 / periods, clock=OCXO if periods > 1 else VCTCXO)
    channels = []
    for channel in range(2):
        v.params(channel, 0, bank_values(sc))
        v.params(channel, 1, bank_values(sc, {kf.GATE: 16.0}))
        channels.append(Channel(v, channel, sc, rng))
    for step in range(30):
        for ch in channels:
            missed = ch.channel == 0 and step in misses
            if missed and flip and step == misses[0]:
                ch.gen = 1
            ch.update(missed=int(missed))
    summary(v, channels)


def scenario_miss_one_period(v, rng):
    missed_run(v, rng, 1, [4])


def scenario_miss_periods(v, rng):
    missed_run(v, rng, 4, [3])


def scenario_miss_flip(v, rng):
    missed_run(v, rng, 1, [5], flip=True)


def scenario_miss_twice(v, rng):
    missed_run(v, rng, 1, [4, 5])


def scenario_period_flip(v, rng):
    """Flips that keep the filter and the NCO and change the code period, the first of each
    channel during its pull-in, where the discarded set's frequency step is large."""
    # code period in ms and periods per interval of generations 0 and 1
    plans = {0: ((1, 1), (4, 2)), 1: ((4, 2), (1, 1)), 2: ((4, 2), (1, 4)), 3: ((1, 2), (4, 1))}
    channels = []
    for channel, plan in plans.items():
        millis, periods = plan[0]
        sc = Scenario(periods=periods, period_samples=millis * SAMPLES_PER_PERIOD, freq0=5.0, data=0)
        v.params(channel, 0, bank_values(sc))
        v.params(channel, 1, bank_values(sc, {kf.GATE: 16.0}))
        channels.append(Channel(v, channel, sc, rng))
    for step in range(24):
        for ch in channels:
            flip = step in (3, 12)
            if flip:
                ch.gen ^= 1
                millis, ch.sc.periods = plans[ch.channel][ch.gen]
                ch.sc.period_samples = millis * SAMPLES_PER_PERIOD
            ch.update(missed=int(flip))
    summary(v, channels)


def planned_run(v, rng, plans, updates):
    """Channels with their own code periods per interval, each with a plan of the items whose
    sets miss epochs or whose dumps are dropped, item to (missed epochs, dropped periods). The
    channels without a plan load every set, as references."""
    channels = []
    for channel, (periods, _) in enumerate(plans):
        freq0 = max(10.0 / periods, 2.0) if periods <= 20 else 0.5
        sc = Scenario(periods=periods, freq0=freq0, data=int(periods < 20),
                      clock=OCXO if periods > 1 else VCTCXO, cn0=45.0 if periods < 20 else 38.0)
        v.params(channel, 0, bank_values(sc))
        channels.append(Channel(v, channel, sc, rng))
        channels[-1].audit = True
    for step in range(updates):
        for ch, (_, plan) in zip(channels, plans):
            missed, dropped, *merged = plan.get(step, (0, ()))
            ch.update(missed=missed, dropped=dropped, merged=bool(merged and merged[0]))
    summary(v, channels)


def scenario_drop_first(v, rng):
    """First dumps of intervals dropped during the pull-in, once alone and twice in a row, with
    the set loaded at the dropped epoch. Channel 0 also has a dropped middle dump, a dropped
    first dump whose set was late, so that the next set is missing too, and the first two dumps
    dropped, which puts the load age above the item's periods."""
    planned_run(v, rng, [
        (4, {2: (0, (0,)), 5: (0, (0,)), 6: (0, (0,)), 9: (0, (1,)), 12: (2, (0,)),
             15: (0, (0, 1))}),
        (20, {2: (0, (0,)), 3: (0, (0,)), 7: (0, (0,))}),
        (2, {2: (0, (0,)), 3: (0, (0,))}),
        (4, {}),
    ], 24)


def scenario_drop_many(v, rng):
    """Two or more dumps dropped ahead of the interval end during the pull-in, so that the load
    age exceeds the item's periods and the load lies before the item's first sample. One channel
    per case, and the last planned channel keeps its load inside the item."""
    planned_run(v, rng, [
        (4, {1: (0, (0, 1, 2))}),
        (4, {2: (1, (0, 1, 2))}),
        (4, {1: (0, (1, 2))}),
        (20, {1: (0, tuple(range(10)))}),
        (20, {2: (3, tuple(range(12)))}),
        (3, {1: (0, (0, 1))}),
        (4, {2: (2, (0, 1))}),
        (4, {}),
    ], 16)


def scenario_drop_end(v, rng):
    """Interval-end dumps dropped during the pull-in after the interval loaded its set, so that
    the next item reports that load with an age that counts back into the lost interval. One
    channel per case: at one period per interval a lost end once and twice in a row, at four
    periods after loads at the first, second and last epochs, with a middle dump dropped too and
    after no load, at two periods, and at 100 periods, where the age reaches 199."""
    planned_run(v, rng, [
        (1, {2: (0, (0,))}),
        (1, {2: (0, (0,)), 3: (0, (0,))}),
        (4, {1: (0, (3,))}),
        (4, {2: (1, (3,))}),
        (4, {2: (3, (3,))}),
        (4, {2: (0, (1, 3))}),
        (4, {2: (4, (3,))}),
        (2, {1: (0, (1,))}),
        (100, {2: (0, (99,))}),
        (1, {}),
    ], 16)


def scenario_merge(v, rng):
    """Update items merged into a held item during the pull-in, so that the next update item
    carries the scheduler's report of the merged interval. One channel per case: at four periods
    with the merged interval's load at its first or third epoch or missing, two merged intervals
    in a row after a load and after none, at two periods, and at one period, where the held item
    is an update item whose set comes too late to load."""
    planned_run(v, rng, [
        (4, {2: (0, (), True)}),
        (4, {2: (2, (), True)}),
        (4, {2: (4, (), True)}),
        (4, {2: (0, (), True), 3: (4, (), True)}),
        (4, {2: (4, (), True), 3: (4, (), True)}),
        (2, {2: (0, (), True), 6: (0, (), True)}),
        (1, {2: (1, (), True)}),
        (4, {}),
    ], 16)


def scenario_late_sets(v, rng):
    """Two and three late sets in a row above one code period per interval. At four periods the
    first load is at the third or the last epoch, at two and three periods no set is loaded, and
    the frequency steps wait for the next interval."""
    planned_run(v, rng, [
        (4, {2: (2, ()), 3: (3, ()), 7: (2, ()), 8: (2, ()), 12: (3, ())}),
        (2, {2: (2, ()), 3: (2, ()), 7: (1, ())}),
        (3, {2: (3, ()), 5: (2, ())}),
        (20, {2: (2, ()), 3: (3, ())}),
        (4, {}),
    ], 24)


# ACCURACY GRID
# Every pairing of interval, clock and IMU density of the reference, section "Simulation Tests",
# on one thread each. The 1 ms channels track a data channel at 45 dB-Hz as kf_filter_accuracy,
# and the longer ones a pilot channel.
GRID_INTERVALS = (1, 20, 40, 60, 80, 100)
GRID_CLOCKS = {"VCTCXO": VCTCXO, "OCXO": OCXO}
GRID_DENSITIES = (0.05, 0.2)


def grid_pairings(intervals=GRID_INTERVALS):
    return [(millis, clock, accel) for millis in intervals for clock in GRID_CLOCKS
            for accel in GRID_DENSITIES]


def grid_scenario(millis, clock, accel):
    if millis == 1:
        return Scenario(clock=GRID_CLOCKS[clock], accel=accel)
    return Scenario(cn0=GRID_CN0, periods=millis, clock=GRID_CLOCKS[clock], accel=accel,
                    freq0=0.5, data=0)


def grid_run(v, rng, pairings, updates):
    channels = []
    for channel, (millis, clock, accel) in enumerate(pairings):
        sc = grid_scenario(millis, clock, accel)
        v.params(channel, 0, bank_values(sc))
        channels.append(Channel(v, channel, sc, np.random.default_rng([v.seed, channel])))
        print(f"{v.name}: channel {channel} {millis} ms {clock} {accel * 100:.0f} cm/s2/rtHz")
    for _ in range(updates):
        for ch in channels:
            ch.update()
    summary(v, channels)


def scenario_grid(v, rng):
    grid_run(v, rng, grid_pairings(), 1000)


# A NaN or an infinity planted in the covariance, the state or the bank, where the float64 model's
# matrix products and the engine's element-wise prediction agree on which elements hold it. An
# infinity in P is planted as -inf, because +inf in P gives NaN from zero terms of the model's
# product where the engine keeps the infinity.
PLANTS = {
    "P0_PHASE NaN": {kf.P0_A + 2: float("nan")},
    "P0_FREQ -inf": {kf.P0_A + 3: float("-inf")},
    "A_INIT NaN": {kf.A_INIT: float("nan")},
    "A_INIT +inf": {kf.A_INIT: float("inf")},
    "H0 NaN": {kf.H0: float("nan")},
    "Q_AMP -inf": {kf.Q_AMP: float("-inf")},
    "A_INIT -0.0, R20 NaN": {kf.A_INIT: -0.0, kf.R20: float("nan")},
}

# Bank words planted by their bits, which a float cannot carry. A failing update keeps the words
# of x, and the prediction leaves A alone, so every item of these channels returns A_INIT's word.
PLANT_WORDS = {
    "A_INIT signaling NaN": 0x7F800001,
    "A_INIT negative quiet NaN with a payload": 0xFFC12345,
}


def scenario_planted(v, rng):
    clean = []
    for channel in range(3):
        sc = mixed_scenario(channel, rng)
        sc.periods = 1
        v.params(channel, 0, bank_values(sc))
        clean.append(Channel(v, channel, sc, rng))
    planted = []
    for channel, (name, change) in enumerate(PLANTS.items(), start=3):
        sc = Scenario(freq0=3.0)
        v.params(channel, 0, bank_values(sc, change))
        planted.append(Channel(v, channel, sc, rng))
    kept = {}
    for channel, bits in enumerate(PLANT_WORDS.values(), start=3 + len(PLANTS)):
        sc = Scenario(freq0=3.0)
        words = bank_values(sc)
        words[kf.A_INIT] = bits
        v.params(channel, 0, words)
        planted.append(Channel(v, channel, sc, rng))
        kept[channel] = bits
    kept[3 + list(PLANTS).index("A_INIT -0.0, R20 NaN")] = kf.float32_bits(-0.0)
    indices = {ch.channel: [] for ch in clean}
    sent = []
    for _ in range(8):
        for ch in clean + planted:
            with np.errstate(invalid="ignore", over="ignore"):
                index, result = ch.update()
            if ch in clean:
                indices[ch.channel].append(index)
                sent.append((ch.channel, v.stim[-1]))
            elif result.fail != 0x3F:
                sys.exit(f"planted: channel {ch.channel} passed a scalar update in the model")
            if ch.channel in kept:
                v.exact_word(index, kf.AMP, kept[ch.channel])
    v.barrier()
    replay(v, clean, indices, sent, alone=True)
    summary(v, clean)


SCENARIOS = {
    "accuracy": scenario_accuracy,
    "intervals": scenario_intervals,
    "interleave": scenario_interleave,
    "isolation": scenario_isolation,
    "reload": scenario_reload,
    "load": scenario_load,
    "miss_one_period": scenario_miss_one_period,
    "miss_periods": scenario_miss_periods,
    "miss_flip": scenario_miss_flip,
    "miss_twice": scenario_miss_twice,
    "period_flip": scenario_period_flip,
    "planted": scenario_planted,
    "drop_first": scenario_drop_first,
    "late_sets": scenario_late_sets,
    "drop_many": scenario_drop_many,
    "drop_end": scenario_drop_end,
    "merge": scenario_merge,
    "grid": scenario_grid,
}
LATENCY_LIMITS = {"load": 600000}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--scenario", choices=sorted(SCENARIOS), required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--step-units", type=int, default=0,
                        help="bound the steps by this many units in the last place of the model's")
    parser.add_argument("--step-bound", action="store_true",
                        help="bound the steps by the stated errors of the approximations")
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    v = Vectors(args.scenario, args.step_units, args.step_bound)
    v.seed = args.seed
    SCENARIOS[args.scenario](v, rng)
    v.write(args.out, LATENCY_LIMITS.get(args.scenario, 0))


if __name__ == "__main__":
    main()
