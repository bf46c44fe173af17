#!/usr/bin/env python3
"""Writes stimulus and expected results of one loop-unit test into its build folder."""

import argparse
import copy
import math
import random
import sys
from dataclasses import replace
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from yfmodel import loop_ref as ref  # noqa: E402

T_CODE = 1e-3
FIELDS = dict(phase=0, freq=1, code=2, cn0=3, car=4, code_corr=5, atten=6)


class KalmanLoopUnit(ref.LoopUnit):
    """The reference with the Kalman-mode rule of the code filter: in a bank with filter CTRL[0]
    set, the DLL input is 0 and ACCC is 0 before the step, whatever the reload."""

    def __init__(self):
        super().__init__()
        self.kalman = {}

    def update(self, item, reload_loop):
        if not self.kalman.get((item.channel, item.gen)):
            return super().update(item, reload_loop)
        prm = self.params(item.channel, item.gen)
        saved = list(prm.words)
        prm.words[0] &= ~(1 << 3)
        prm.words[9] = 0
        old = self.state.get(item.channel)
        if old is not None:
            self.state[item.channel] = replace(old, accc=0)
        try:
            return super().update(item, reload_loop)
        finally:
            prm.words[:] = saved


class Vectors:
    def __init__(self):
        self.unit = KalmanLoopUnit()
        self.stim = []
        self.expect = []
        self.floats = []
        self.events = []
        self.results = []
        self.epoch = 1000
        self.counters = {0x004: 0, 0x008: 0, 0x00C: 0, 0x010: 0}
        self.next_cycle = None

    def param(self, channel, bank, word, value):
        value = int(value) & 0xFFFFFFFF
        self.unit.write_param(channel, bank, word, value)
        self.stim.append(f"P {channel:x} {bank:x} {word:x} {value:x}")

    def kalman_mode(self, channel, bank, on):
        self.unit.kalman[(channel, bank)] = bool(on)
        self.stim.append(f"K {channel:x} {bank:x} {int(on):x}")

    def params(self, channel, bank, words):
        for word, value in enumerate(words):
            self.param(channel, bank, word, value)

    def request(self, item, reload_loop=0, gap=1):
        self.epoch += 75000
        item.epoch_time = self.epoch
        sums = [item.p[0], item.p[1], item.e[0], item.e[1], item.l[0], item.l[1], item.n[0],
                item.n[1], item.cross, item.dot]
        text = " ".join(f"{int(v) & ((1 << 40) - 1):x}" for v in sums)
        self.stim.append(f"R {item.channel:x} {item.gen:x} {item.start:x} {reload_loop:x} "
                         f"{item.epoch_time:x} {gap:x} {text}")
        res, event, info = self.unit.update(item, reload_loop)
        self.counters[0x004] += 1
        self.counters[0x008] += event is not None
        self.counters[0x00C] += bool(info["fires"])
        self.counters[0x010] += bool(info["reload"])
        index = len(self.expect)
        r = res
        self.expect.append(
            f"X {index:x} {r.phase_err & 0xFFFF:x} {r.freq_err & 0xFFFFFFFF:x} "
            f"{r.code_err & 0xFFFF:x} {r.car_corr & 0xFFFFFFFF:x} {r.code_corr & 0xFFFFFFFF:x} "
            f"{r.closure:x} {r.pll_lock:x} {r.fll_lock:x} {r.cn0:x} {r.lock_metric & 0xFFFF:x} "
            f"{r.false_k & 0xFF:x} {r.false_atten:x} {r.lock_changed:x} {item.channel:x} "
            f"{item.epoch_time:x}")
        if event:
            self.events.append(f"V {event['channel']:x} {event['arg']:x} {event['time']:x} "
                               f"{event['data0']:x} {event['data1']:x}")
        self.results.append((item, res, info))
        return index, res, info

    # Parameter and state RAMs are invalid after a reset, so the model starts
    # afresh and the parameters must be written again.
    def reset(self):
        self.stim.append(f"Z {len(self.events):x}")
        self.unit = KalmanLoopUnit()
        self.counters = dict.fromkeys(self.counters, 0)

    def drain(self):
        self.stim.append("D")

    def reg_write(self, addr, data):
        if addr == 0x000:
            self.unit.events_enabled = data & 1
        elif addr in self.counters:
            self.counters[addr] = 0
        self.stim.append(f"W {addr:x} {data:x}")

    def reg_check(self, addr, expected=None):
        if expected is None:
            expected = self.counters[addr] if addr in self.counters else self.unit.events_enabled
        self.stim.append(f"Q {addr:x} {expected:x}")

    def float_check(self, index, name, value, tolerance):
        res = self.results[index][1]
        actual = dict(phase=res.phase_err, freq=res.freq_err, code=res.code_err, cn0=res.cn0,
                      car=res.car_corr, code_corr=res.code_corr, atten=res.false_atten)[name]
        assert abs(actual - value) <= tolerance, (index, name, actual, value, tolerance)
        self.floats.append(f"F {index} {FIELDS[name]} {int(round(value))} {int(math.ceil(tolerance))}")

    def write(self, out):
        out.mkdir(parents=True, exist_ok=True)
        (out / "stim.txt").write_text("\n".join(self.stim + ["E"]) + "\n")
        lines = self.expect + self.floats + self.events
        if self.next_cycle is not None:
            lines.append(f"N {self.next_cycle}")
        lines.append("E")
        (out / "expect.txt").write_text("\n".join(lines) + "\n")
        print(f"loop vectors: {len(self.expect)} requests, {len(self.floats)} float checks, "
              f"{len(self.events)} events in {out}")


# PARAMETER WORDS
def words(ctrl, gains=None, car_init=0, code_init=0, fll_gain=16000, eml_gain=16384, two_t=0,
          false_tol=0, false_step=0, pll_lock=(8192, 3, 3), fll_lock=(128, 3, 3), cn0_offset=3000):
    g = dict(c1p=0, c1f=0, c2p=0, c2f=0, c3p=0, c1c=0, c2c=0)
    g.update(gains or {})
    lock = lambda t: (t[0] & 0xFFFF) | t[1] << 16 | t[2] << 24  # noqa: E731
    return [ctrl, round(g["c1p"]), round(g["c1f"]), round(g["c2p"]), round(g["c2f"]), round(g["c3p"]),
            round(g["c1c"]), round(g["c2c"]), car_init, code_init, fll_gain | eml_gain << 16,
            two_t | false_tol << 16, false_step, lock(pll_lock), lock(fll_lock), cn0_offset & 0xFFFF]


def cplx(amplitude, cycles):
    return (round(amplitude * math.cos(2 * math.pi * cycles)),
            round(amplitude * math.sin(2 * math.pi * cycles)))


def make_item(channel, gen=0, start=0, phase=0.0, amp=2e7, freq=0.0, tau=0.0, spacing=1.0,
              noise=2e5, rng=None, fll_scale=2**34):
    tri = lambda x: max(0.0, 1.0 - abs(x))  # noqa: E731
    p = cplx(amp * tri(tau), phase)
    e = cplx(amp * tri(tau - spacing / 2), phase)
    l = cplx(amp * tri(tau + spacing / 2), phase)
    n = (round(noise), round(noise * 0.5)) if rng is None else (round(rng.gauss(0, noise)),
                                                               round(rng.gauss(0, noise)))
    cross, dot = (round(fll_scale * math.sin(2 * math.pi * freq * T_CODE)),
                  round(fll_scale * math.cos(2 * math.pi * freq * T_CODE)))
    return ref.Item(channel=channel, gen=gen, start=start, p=p, e=e, l=l, n=n, cross=cross, dot=dot)


def wrap_cycles(x, span):
    return (x + span / 2) % span - span / 2


# SCENARIOS
def scenario_disc(v, rng):
    open_loops = ref.make_ctrl(pll=0, fll=0, dll=0, sequence=0, init_closure=2)
    for ch, costas in ((0, 0), (1, 1)):
        v.params(ch, 0, words(open_loops | costas))
        for step in range(81):
            phase = -0.495 + step * 0.99 / 80
            item = make_item(ch, start=int(step == 0), phase=phase, amp=rng.uniform(1e5, 1e9))
            index, _, _ = v.request(item)
            expected = wrap_cycles(phase, 0.5) if costas else phase
            if abs(abs(expected) - (0.25 if costas else 0.5)) > 0.002:
                v.float_check(index, "phase", expected * 65536, 3)

    v.params(2, 0, words(open_loops))
    for step in range(49):
        freq = -480 + step * 20
        item = make_item(2, start=int(step == 0), freq=freq, fll_scale=rng.uniform(2**20, 2**38))
        index, _, _ = v.request(item)
        v.float_check(index, "freq", freq * 65536, 0.04 * 65536)

    # With Costas set the range halves, and a data-bit edge inside every other
    # pair negates both FLL sums without moving the estimate.
    v.params(5, 0, words(open_loops | 1))
    for step in range(25):
        freq = -240 + step * 20
        sign = -1 if step % 2 else 1
        item = make_item(5, start=int(step == 0), freq=freq,
                         fll_scale=sign * rng.uniform(2**20, 2**38))
        index, _, _ = v.request(item)
        v.float_check(index, "freq", freq * 65536, 0.04 * 65536)

    for ch, spacing in ((3, 1.0), (4, 0.5)):
        eml_gain = round((1 - spacing / 2) * 32768)
        v.params(ch, 0, words(open_loops, eml_gain=eml_gain))
        for step in range(41):
            tau = -1.0 + step * 0.05
            item = make_item(ch, start=int(step == 0), tau=tau, spacing=spacing,
                             phase=rng.random(), amp=rng.uniform(1e6, 1e9))
            index, _, _ = v.request(item)
            me, ml = math.hypot(*item.e), math.hypot(*item.l)
            d = 0.0 if me + ml == 0 else (me - ml) / (me + ml)
            v.float_check(index, "code", d * (1 - spacing / 2) * 16384, 4)


def bilinear_pll(errors, gains_hz, order):
    acc1 = acc2 = 0.0
    out = []
    for e in errors:
        if order == 3:
            w3, a3w2, b3w = gains_hz
            acc1_new = acc1 + w3 * e
            acc2_new = acc2 + (acc1_new + acc1) / 2 + a3w2 * e
            out.append((acc2_new + acc2) / 2 + b3w * e)
            acc1, acc2 = acc1_new, acc2_new
        else:
            w2, a2w = gains_hz
            acc_new = acc2 + w2 * e
            out.append((acc_new + acc2) / 2 + a2w * e)
            acc2 = acc_new
    return out


def scenario_filter(v, rng):
    t = 20e-3
    pll_only = ref.make_ctrl(pll=1, fll=0, dll=0, sequence=0, init_closure=2)
    car_init = 1000 << 10
    cases = []

    bn = 10.0
    w0 = bn / 0.53
    g2 = ref.pll2_fll1_gains(bn, 1.0, t)
    cases.append((20, 2, g2, (w0 * w0 * t, 1.414 * w0), [0.05] * 30))
    cases.append((21, 2, g2, (w0 * w0 * t, 1.414 * w0), [0.002 * k for k in range(30)]))
    bn3 = 15.0
    w3 = bn3 / 0.7845
    g3 = ref.pll3_fll2_gains(bn3, 1.0, t)
    cases.append((22, 3, g3, (w3**3 * t * t, 1.1 * w3 * w3 * t, 2.4 * w3),
                  [0.05] + [0.0] * 29))
    for ch, order, gains, gains_hz, phases in cases:
        v.params(ch, 0, words(pll_only, gains=dict(gains, c1f=0, c2f=0), car_init=car_init))
        expected = bilinear_pll(phases, gains_hz, order)
        for k, phase in enumerate(phases):
            item = make_item(ch, start=int(k == 0), phase=phase)
            index, res, _ = v.request(item)
            quantized = res.phase_err / 65536
            assert abs(quantized - phase) < 1e-4, (quantized, phase)
            target = (car_init / 1024) + expected[k] / ref.FS * 2**32
            tolerance = 2 + 2e-3 * abs(target - car_init / 1024)
            model_error = abs(res.car_corr - target)
            assert model_error <= tolerance, (ch, k, res.car_corr, target)
            v.float_check(index, "car", target, tolerance)

    fll_dll = ref.make_ctrl(pll=0, fll=1, dll=1, sequence=0, init_closure=0)
    bnf, bnc = 5.0, 1.0
    w0f, w0c = bnf / 0.53, bnc / 0.53
    gains = dict(c1f=w0f**2 * t * t * ref.KF, c2f=1.414 * w0f * t * ref.KF)
    gains.update(ref.dll_gains(bnc, t, 2))
    v.params(23, 0, words(fll_dll, gains=gains))
    acc1 = acc2 = accc = 0.0
    for k in range(25):
        freq, tau = 3.0, 0.1
        item = make_item(23, start=int(k == 0), freq=freq, tau=tau)
        index, res, info = v.request(item)
        ef = info["ef"] / 64
        ec = res.code_err / 16384
        acc1_new = acc1 + w0f**2 * t * t * ef
        acc2_new = acc2 + (acc1_new + acc1) / 2 + 1.414 * w0f * t * ef
        car = (acc2_new + acc2) / 2 / ref.FS * 2**32
        acc1, acc2 = acc1_new, acc2_new
        accc_new = accc + w0c * w0c * t * ec
        code = ((accc_new + accc) / 2 + 1.414 * w0c * ec) / ref.FS * 2**32
        accc = accc_new
        for name, target, actual in (("car", car, res.car_corr), ("code_corr", code, res.code_corr)):
            tolerance = 2 + 2e-3 * abs(target)
            assert abs(actual - target) <= tolerance, (name, k, actual, target)
            v.float_check(index, name, target, tolerance)


# CODE FILTER IN KALMAN MODE
# Channel 30 runs scalar in bank 0 and in Kalman mode in bank 1, flipping
# without a reload, with a constant code offset so that an open DLL would
# integrate. Channel 31 starts in Kalman mode with a CODE_INIT that the hold
# overrides, and leaves it with a reload. The first scalar update after Kalman
# mode is checked against a float DLL that starts from zero.
def scenario_kalman_code(v, rng):
    t = 20e-3
    ctrl = ref.make_ctrl(pll=1, fll=1, dll=1, sequence=1, init_closure=0)
    bnc = 5.0
    w0c = bnc / 0.53
    gains = dict(ref.pll2_fll1_gains(10.0, 5.0, t))
    gains.update(ref.dll_gains(bnc, t, 2))
    code_init = 37 << 16
    for ch in (30, 31):
        for bank in (0, 1):
            v.params(ch, bank, words(ctrl, gains=gains, code_init=code_init))
        v.kalman_mode(ch, 0, 0)
        v.kalman_mode(ch, 1, 1)

    def first_dll_output(ec):
        return ((w0c * w0c * t * ec) / 2 + 1.414 * w0c * ec) / ref.FS * 2**32

    def run(ch, gen, count, start=0, reload_loop=0, tau=0.15):
        out = []
        for k in range(count):
            item = make_item(ch, gen=gen, start=int(start and k == 0), tau=tau, freq=rng.uniform(-2, 2),
                             phase=rng.uniform(-0.05, 0.05), rng=rng)
            out.append(v.request(item, reload_loop=int(reload_loop and k == 0)))
        return out

    scalar = run(30, 0, 8, start=1)
    assert scalar[-1][2]["state"].accc - code_init > 50 << 16, "the DLL integrates in scalar mode"
    for _, res, info in run(30, 1, 12):
        assert res.code_corr == 0 and info["state"].accc == 0, "code filter held in Kalman mode"
    for n, (index, res, info) in enumerate(run(30, 0, 4)):
        if n == 0:
            target = first_dll_output(res.code_err / 16384)
            assert abs(res.code_corr - target) <= 2 + 2e-3 * abs(target), (res.code_corr, target)
            v.float_check(index, "code_corr", target, 2 + 2e-3 * abs(target))

    for _, res, info in run(31, 1, 6, start=1):
        assert res.code_corr == 0 and info["state"].accc == 0, "Kalman start ignores CODE_INIT"
    index, res, info = run(31, 0, 1, reload_loop=1)[0]
    target = 37 + first_dll_output(res.code_err / 16384)
    v.float_check(index, "code_corr", target, 2 + 2e-3 * abs(target))
    run(31, 0, 3)
    run(31, 1, 3)


def scenario_closure(v, rng):
    ctrl = ref.make_ctrl(pll=1, fll=1, dll=1, sequence=1, init_closure=0, lm_shift=1)
    t = 1e-3
    gains = ref.pll2_fll1_gains(15.0, 10.0, t)
    gains.update(ref.dll_gains(2.0, t, 1))
    for ch in (30, 31):
        for bank in (0, 1):
            v.params(ch, bank, words(ctrl, gains=gains, pll_lock=(8192, 3, 3), fll_lock=(128, 3, 3)))
    plan = ([(100.0, None)] * 5 + [(0.5, 0.4)] * 8 + [(0.2, 0.01)] * 10 + [(0.5, "loss")] * 10 +
            [(60.0, "loss")] * 10)
    visited = []
    for ch in (30, 31):
        for k, (freq, spread) in enumerate(plan):
            if spread is None:
                phase = rng.uniform(-0.5, 0.5)
            elif spread == "loss":
                phase = rng.choice((-0.25, 0.25)) + rng.uniform(-0.05, 0.05)
            else:
                phase = rng.uniform(-spread, spread)
            item = make_item(ch, start=int(k == 0), freq=freq, phase=phase, rng=rng)
            _, res, _ = v.request(item)
            if not visited or visited[-1] != res.closure:
                visited.append(res.closure)
        assert visited[:5] == [0, 1, 2, 1, 0], visited
        visited = []
    # a new generation with reload on channel 30 and without it on channel 31
    for ch, reload_loop in ((30, 1), (31, 0)):
        item = make_item(ch, gen=1, freq=0.2, phase=0.01, rng=rng)
        _, res, info = v.request(item, reload_loop=reload_loop)
        assert info["reload"] == bool(reload_loop)


def scenario_cn0(v, rng):
    t = 1e-3
    ctrl = ref.make_ctrl(pll=0, fll=0, dll=0, sequence=0, init_closure=2, pw_shift=2)
    offset = round(1000 * math.log10(1 / t))
    for ch, cn0_db in zip(range(40, 45), (25.0, 32.0, 38.0, 45.0, 52.0)):
        v.params(ch, 0, words(ctrl, cn0_offset=offset))
        sigma = rng.uniform(1e3, 1e6)
        ratio = 10 ** (cn0_db / 10) * t
        pn = 2 * sigma * sigma
        pp = pn * (1 + ratio)
        for k in range(8):
            scale = 4.0 ** (k % 3) if ch == 44 else 1.0
            item = make_item(ch, start=int(k == 0), amp=0)
            item.p = (round(math.sqrt(pp) * scale), 0)
            item.n = (round(sigma * scale), round(sigma * scale))
            index, res, _ = v.request(item)
            v.float_check(index, "cn0", cn0_db * 100, 12)
    v.params(45, 0, words(ctrl, cn0_offset=offset))
    item = make_item(45, start=1, amp=1e4, noise=1e6)
    v.request(item)


def scenario_false_lock(v, rng):
    t = 20e-3
    two_t = round(2 * t * 65536)
    step = round(2**42 / (2 * t * ref.FS))
    base = dict(two_t=two_t, false_tol=round(0.1 * 65536), false_step=step, fll_gain=16000)
    gains = ref.pll2_fll1_gains(10.0, 1.0, t)
    for ch, corr in ((50, 0), (51, 1)):
        ctrl = ref.make_ctrl(pll=1, fll=0, dll=0, sequence=0, init_closure=2, false_corr=corr)
        v.params(ch, 0, words(ctrl, gains=dict(gains, c2f=0), **base))
    plain = {}
    for k, freq in enumerate((-25.0, -25.0, 50.0, 10.0, 75.0, -24.0, 0.0)):
        for ch in (50, 51):
            item = make_item(ch, start=int(k == 0), freq=freq, phase=0.0)
            index, res, _ = v.request(item)
            if k == 0:
                delta = freq
                loss = -10 * math.log10((math.sin(math.pi * delta * t) / (math.pi * delta * t))**2)
                assert res.false_k == 1 and res.false_atten == 392
                v.float_check(index, "atten", loss * 100, 1)
                if ch == 50:
                    plain[0] = res.car_corr
                else:
                    v.float_check(index, "car", plain[0] - 25.0 / ref.FS * 2**32, 2)
            if freq == 10.0 or freq == 0.0:
                assert res.false_k == 0
            if freq == 50.0:
                assert res.false_k == -2 and res.false_atten == 65535


def coherent_item(channel, freq, t, rng, cn0=None, amp_ms=1e6, acc_width=24, start=1):
    """An interval item as extended integration forms it from 1 ms prompts with a residual `freq`.

    Returns the item and the prompt power loss of the interval sum in dB against no offset,
    measured on the noise-free prompts.
    """
    count = round(t / T_CODE)
    times = np.arange(count) * T_CODE
    clean = amp_ms * np.exp(2j * np.pi * freq * times)
    noisy = clean.copy()
    if cn0 is not None:
        sigma = amp_ms / math.sqrt(2 * 10 ** (cn0 / 10) * T_CODE)
        noisy = noisy + np.array([complex(rng.gauss(0, sigma), rng.gauss(0, sigma))
                                  for _ in range(count)])
    loss = -20 * math.log10(abs(clean.sum()) / (amp_ms * count))

    # FLL pairs of scaled 16-bit prompts, as the integration unit forms them
    dumps = [(round(z.real), round(z.imag)) for z in noisy]
    shift = acc_width - 16
    scaled = [(max(-32768, min(32767, i >> shift)), max(-32768, min(32767, q >> shift)))
              for i, q in dumps]
    cross = sum(q[0] * p[1] - q[1] * p[0] for q, p in zip(scaled, scaled[1:]))
    dot = sum(q[0] * p[0] + q[1] * p[1] for q, p in zip(scaled, scaled[1:]))
    prompt = (sum(i for i, _ in dumps), sum(q for _, q in dumps))
    half = (prompt[0] // 2, prompt[1] // 2)
    noise = (round(rng.gauss(0, amp_ms)), round(rng.gauss(0, amp_ms)))
    item = ref.Item(channel=channel, start=start, p=prompt, e=half, l=half, n=noise, cross=cross,
                    dot=dot)
    return item, loss


def scenario_false_lock_20ms(v, rng):
    """Offsets of 25 Hz and its multiples at T = 20 ms, plain and corrected, PLL and Costas."""
    t = 20e-3
    step_hz = 1 / (2 * t)
    base = dict(two_t=round(2 * t * 65536), false_tol=round(0.1 * 65536),
                false_step=round(2**42 / (2 * t * ref.FS)), fll_gain=16000)
    gains = ref.pll2_fll1_gains(10.0, 1.0, t)
    channels = {60: (0, 0), 61: (0, 1), 62: (1, 0), 63: (1, 1)}  # costas, correction
    for ch, (costas, corr) in channels.items():
        ctrl = ref.make_ctrl(costas=costas, pll=1, fll=0, dll=0, sequence=0, init_closure=2,
                             false_corr=corr)
        v.params(ch, 0, words(ctrl, gains=dict(gains, c2f=0), **base))

    # sinc loss of the reference formula at delta f = k / (2T)
    def formula(k):
        return -10 * math.log10(np.sinc(k * step_hz * t) ** 2)

    fired = {}
    offsets = [25.0, -25.0, 26.5, -23.0, 75.0, -125.0, 50.0, 28.5, 21.0, 10.0, 0.0]
    for cn0 in (None, 45.0, 40.0):
        for freq in offsets:
            plain = {}
            item_seed = rng.getrandbits(32)
            for ch, (costas, corr) in channels.items():
                item, loss = coherent_item(ch, freq, t, random.Random(item_seed), cn0)
                index, res, _ = v.request(item)
                k = res.false_k
                nearest = round(freq / step_hz)
                if cn0 is None:
                    if abs(freq - nearest * step_hz) <= 2.0 and nearest != 0:
                        assert abs(k) == abs(nearest), (freq, k)
                    else:
                        assert k == 0, (freq, k)
                if k == 0:
                    assert res.false_atten == 0
                    continue
                fired[abs(k)] = fired.get(abs(k), 0) + 1
                if abs(k) % 2:
                    v.float_check(index, "atten", formula(abs(k)) * 100, 1)
                    if abs(freq) == step_hz and cn0 is None:
                        # The prompt sums lose what the formula says at the nearest lock point.
                        # A sum of 1 ms prompts is a Dirichlet kernel rather than a sinc, which
                        # departs by 0.08 dB at k = 3, so only k = 1 is compared.
                        assert abs(loss - formula(1)) < 0.02, (freq, loss)
                else:
                    assert res.false_atten == 65535
                if corr:
                    # the correction moves the replica by -k / (2T)
                    v.float_check(index, "car", plain[costas] - k * step_hz / ref.FS * 2**32, 2)
                else:
                    plain[costas] = res.car_corr
    assert fired.get(1, 0) >= 24 and fired.get(3, 0) >= 4 and fired.get(5, 0) >= 4, fired
    assert fired.get(2, 0) >= 4, fired
    first = v.results[0][1]
    assert first.false_atten == 392, first


def scenario_throughput(v, rng):
    ctrl = ref.make_ctrl(costas=1, pll=1, fll=1, dll=1, sequence=1, init_closure=0)
    gains = ref.pll2_fll1_gains(15.0, 10.0, 1e-3)
    gains.update(ref.dll_gains(2.0, 1e-3, 2))
    channels = list(range(100, 116))
    for ch in channels:
        v.params(ch, 0, words(ctrl, gains=gains, fll_lock=(64, 2, 2), pll_lock=(6000, 2, 2),
                              car_init=rng.randrange(-2**24, 2**24), code_init=rng.randrange(-2**20, 2**20)))
    for rnd in range(6):
        for ch in channels:
            item = make_item(ch, start=int(rnd == 0), phase=rng.uniform(-0.1, 0.1),
                             freq=rng.uniform(-3, 3), tau=rng.uniform(-0.3, 0.3),
                             amp=rng.uniform(1e5, 5e8), rng=rng, noise=rng.uniform(1e3, 1e6))
            v.request(item, gap=0)


def scenario_registers(v, rng):
    v.reg_check(0x000, 1)
    ctrl = ref.make_ctrl(pll=1, fll=1, dll=1, sequence=1, init_closure=0, lm_shift=1)
    t = 20e-3
    gains = ref.pll2_fll1_gains(10.0, 5.0, t)
    false_cfg = dict(two_t=round(2 * t * 65536), false_tol=round(0.1 * 65536),
                     false_step=round(2**42 / (2 * t * ref.FS)))
    for bank in (0, 1):
        v.params(60, bank, words(ctrl, gains=gains, pll_lock=(8192, 2, 2), fll_lock=(256, 2, 2),
                                 **false_cfg))
    plan = [(0.5, 0.3)] * 6 + [(0.2, 0.01)] * 6 + [(-25.0, "loss")] * 6 + [(0.5, 0.01)] * 6
    for k, (freq, spread) in enumerate(plan):
        if k == 8:
            v.reg_write(0x000, 0)
            v.reg_check(0x000)
        if k == 16:
            v.reg_write(0x000, 1)
        phase = (rng.choice((-0.25, 0.25)) + rng.uniform(-0.05, 0.05) if spread == "loss"
                 else rng.uniform(-spread, spread))
        v.request(make_item(60, start=int(k == 0), freq=freq, phase=phase, rng=rng))
    for addr in (0x004, 0x008, 0x00C, 0x010):
        v.reg_check(addr)
    v.reg_write(0x004, 0)
    v.reg_write(0x00C, 0)
    v.reg_check(0x004)
    v.reg_check(0x00C)
    for gen, reload_loop in ((1, 1), (0, 0), (1, 1)):
        v.request(make_item(60, gen=gen, freq=0.2, phase=0.01, rng=rng), reload_loop=reload_loop)
    for addr in (0x004, 0x008, 0x00C, 0x010):
        v.reg_check(addr)
    v.reg_check(0x014, 0)
    assert v.counters[0x00C] == 0 and v.counters[0x010] == 3 and v.counters[0x008] > 0


def scenario_first_item(v, rng):
    ctrl = ref.make_ctrl(pll=1, fll=1, dll=1, sequence=1, init_closure=1)
    gains = ref.pll2_fll1_gains(15.0, 10.0, 1e-3)
    gains.update(ref.dll_gains(2.0, 1e-3, 2))
    busy = list(range(10, 14))
    first = [0, 3, 64, 127]
    setup = {ch: words(ctrl, gains=gains, car_init=rng.choice((-1, 1)) * rng.randrange(2**20, 2**24),
                       code_init=rng.choice((-1, 1)) * rng.randrange(2**16, 2**20))
             for ch in busy + first}

    def item(ch, start=0):
        return make_item(ch, start=start, phase=rng.uniform(-0.1, 0.1), freq=rng.uniform(-3, 3),
                         tau=rng.uniform(-0.3, 0.3), amp=rng.uniform(1e6, 5e8), rng=rng)

    # Each first item must differ in both outputs from the same update on a
    # state of zeros, and after the reset in car_corr or code_corr from the
    # update on the channel's state from before the reset.
    def first_sight(channels, old_states):
        for rnd in range(2):
            for ch in channels:
                for other in busy[:2] if rnd == 0 else busy:
                    v.request(item(other), gap=0)
                it = item(ch)
                stale = []
                for state in (ref.State(), old_states.get(ch)):
                    if rnd == 0 and state is not None:
                        unloaded = copy.deepcopy(v.unit)
                        unloaded.state[ch] = replace(state)
                        stale.append(unloaded.update(copy.deepcopy(it), 0)[0])
                _, res, info = v.request(it, gap=0)
                assert info["reload"] == (rnd == 0), (ch, rnd, info["reload"])
                if stale:
                    assert res.car_corr != stale[0].car_corr and res.code_corr != stale[0].code_corr, ch
                for other in stale[1:]:
                    assert (res.car_corr, res.code_corr) != (other.car_corr, other.code_corr), ch

    for ch, prm in setup.items():
        v.params(ch, 0, prm)
    for ch in busy:
        v.request(item(ch, start=1), gap=0)
    first_sight(first, {})

    # Reset with every channel tracked, the last item on channel 127, then
    # first sight again in another order.
    old_states = dict(v.unit.state)
    v.reset()
    for ch, prm in setup.items():
        v.params(ch, 0, prm)
    for ch in busy:
        v.request(item(ch, start=1), gap=0)
    first_sight([127, 0, 64, 3], old_states)


def scenario_no_pair(v, rng):
    ctrl = ref.make_ctrl(pll=1, fll=1, dll=1, sequence=1, init_closure=0)
    gains = ref.pll2_fll1_gains(15.0, 10.0, 1e-3)
    gains.update(ref.dll_gains(2.0, 1e-3, 1))
    v.params(40, 0, words(ctrl, gains=gains, fll_lock=(128, 1, 1)))
    v.params(41, 0, words(ctrl, gains=gains, fll_lock=(128, 2, 2)))

    def item(ch, start=0, pair=True):
        return make_item(ch, start=start, phase=rng.uniform(-0.05, 0.05), freq=0.5, rng=rng,
                         fll_scale=2**34 if pair else 0)

    # a lock count of 1: intervals without a pair, from the start on, leave the FLL out of lock
    for k in range(4):
        _, res, _ = v.request(item(40, start=int(k == 0), pair=False))
        assert not res.fll_lock and res.closure == 0, k
    _, res, _ = v.request(item(40))
    assert res.fll_lock and res.closure == 1

    # a lock count of 2: an interval without a pair neither counts nor clears
    _, res, _ = v.request(item(41, start=1))
    assert not res.fll_lock
    _, res, _ = v.request(item(41, pair=False))
    assert not res.fll_lock
    _, res, _ = v.request(item(41))
    assert res.fll_lock


def scenario_prm_next_cycle(v, rng):
    # Every word of the bank is rewritten before each request. The word written last, in the cycle
    # before the take, moves through all 16. The next rewrite waits for the result, because the
    # specification does not fix which word a request in the unit uses.
    def word_set():
        ctrl = ref.make_ctrl(costas=rng.randrange(2), pll=1, fll=1, dll=1,
                             sequence=rng.randrange(2), init_closure=rng.randrange(3),
                             lm_shift=rng.randrange(1, 4), pw_shift=rng.randrange(1, 5))
        gains = ref.pll2_fll1_gains(rng.uniform(5, 20), rng.uniform(2, 10), 1e-3)
        gains.update(ref.dll_gains(rng.uniform(0.5, 3), 1e-3, 2))
        t = 1e-3
        return words(ctrl, gains=gains, car_init=rng.randrange(-2**24, 2**24),
                     code_init=rng.randrange(-2**20, 2**20), fll_gain=rng.randrange(15000, 17000),
                     eml_gain=rng.randrange(12000, 16384), two_t=round(2 * t * 65536),
                     false_tol=rng.randrange(3000, 9000),
                     false_step=round(2**42 / (2 * t * ref.FS)),
                     pll_lock=(rng.randrange(4000, 9000), 1, 1),
                     fll_lock=(rng.randrange(64, 256), 1, 1),
                     cn0_offset=rng.randrange(2500, 3500))

    def item(ch, gen):
        return make_item(ch, gen=gen, start=1, phase=rng.uniform(-0.2, 0.2),
                         freq=rng.uniform(-5, 5), tau=rng.uniform(-0.3, 0.3),
                         amp=rng.uniform(1e6, 5e8), rng=rng, noise=rng.uniform(1e3, 1e6))

    current = {}
    for ch in (3, 64, 127):
        for gen in (0, 1):
            current[(ch, gen)] = word_set()
            v.params(ch, gen, current[(ch, gen)])
    cases = sensitive = 0
    for last in range(16):
        for ch in (3, 64, 127):
            for gen in ((0, 1) if last % 2 else (1, 0)):
                old, new = current[(ch, gen)], word_set()
                it = item(ch, gen)
                outcomes = []
                for stale in (old, new[:last] + old[last:last + 1] + new[last + 1:]):
                    unit = copy.deepcopy(v.unit)
                    for word, value in enumerate(stale):
                        unit.write_param(ch, gen, word, value)
                    outcomes.append(unit.update(copy.deepcopy(it), 0)[0])
                v.drain()
                for word in list(range(last)) + list(range(last + 1, 16)) + [last]:
                    v.param(ch, gen, word, new[word])
                current[(ch, gen)] = new
                _, res, _ = v.request(it, gap=0)
                assert res != outcomes[0], (ch, gen, last)
                sensitive += res != outcomes[1]
                cases += 1
    v.next_cycle = cases
    print(f"loop prm_next_cycle: {cases} requests after a write, {sensitive} of them changed by "
          "the last word alone")


def scenario_reload_generation(v, rng):
    # A reconfiguration of a running channel is followed by the next commit before the first
    # update item of the new generation arrives. The item follows the reload loop flag of the
    # commit that made its generation. The testbench holds the opposite flag in the other
    # generation, as that next commit leaves it.
    ctrl = ref.make_ctrl(pll=1, fll=1, dll=1, sequence=1, init_closure=0, lm_shift=1)
    gains = ref.pll2_fll1_gains(15.0, 10.0, 1e-3)
    gains.update(ref.dll_gains(2.0, 1e-3, 1))
    for ch in (20, 21):
        for bank in (0, 1):
            v.params(ch, bank, words(ctrl, gains=gains, car_init=rng.randrange(2**20, 2**24),
                                     code_init=rng.randrange(2**16, 2**20),
                                     pll_lock=(8192, 2, 2), fll_lock=(128, 2, 2)))

    def item(ch, gen, start=0):
        return make_item(ch, gen=gen, start=start, phase=rng.uniform(-0.05, 0.05), freq=0.3,
                         tau=rng.uniform(-0.1, 0.1), rng=rng)

    cases = 0
    for ch, first in ((20, 0), (21, 1)):
        for k in range(12):
            v.request(item(ch, 0, start=int(k == 0)))
        for gen, reload_loop in ((1, first), (0, 1 - first), (1, first)):
            it = item(ch, gen)
            other = copy.deepcopy(v.unit).update(copy.deepcopy(it), 1 - reload_loop)[0]
            _, res, info = v.request(it, reload_loop=reload_loop)
            assert info["reload"] == bool(reload_loop), (ch, gen)
            assert (res.car_corr, res.closure, res.lock_metric) != \
                (other.car_corr, other.closure, other.lock_metric), (ch, gen)
            cases += 1
            for _ in range(3):
                v.request(item(ch, gen))
    print(f"loop reload_generation: {cases} first items of a generation")


SCENARIOS = dict(registers=scenario_registers, no_pair=scenario_no_pair, disc=scenario_disc, filter=scenario_filter, closure=scenario_closure,
                 cn0=scenario_cn0, false_lock=scenario_false_lock, throughput=scenario_throughput,
                 first_item=scenario_first_item, false_lock_20ms=scenario_false_lock_20ms,
                 kalman_code=scenario_kalman_code, prm_next_cycle=scenario_prm_next_cycle,
                 reload_generation=scenario_reload_generation)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--scenario", required=True, choices=sorted(SCENARIOS))
    parser.add_argument("--out", required=True, type=Path)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    v = Vectors()
    SCENARIOS[args.scenario](v, random.Random(args.seed))
    v.write(args.out)


if __name__ == "__main__":
    main()
