#!/usr/bin/env python3
"""Writes the command file of one notch-filter case for tb_cond_notch, with the expected outputs.

The model below follows the arithmetic of "Sample conditioning registers" in
doc/interface/regs_cond.rst. It shares no code with the RTL or with dv/model. Each case also
checks its own targets on the model's output (tone reduction and frequency readback), and a
target that is missed stops the generator with an error, so the test fails.
"""

import argparse
import math
import sys
from pathlib import Path

import numpy as np

MASK32 = (1 << 32) - 1
STATUS_OVERFLOW_COUNT = 0x014
NOTCH_BASE = {1: 0x040, 2: 0x050}
NOTCH_STATUS = 0x060
STAT_CTRL = 0x00C


def saturate(value, bits):
    return max(-(1 << (bits - 1)), min((1 << (bits - 1)) - 1, value))


def rotation(index):
    angle = 2 * math.pi * index / 4096
    values = []
    for exact in (16384 * math.cos(angle), 16384 * math.sin(angle)):
        values.append(0 if abs(exact) < 1e-6 else math.trunc(exact))
    return values


ROTATION = [rotation(index) for index in range(4096)]


class Notch:
    def __init__(self):
        self.enable = False
        self.radius = 0
        self.step = 0
        self.freq = 0
        self.threshold = 0
        self.estimate = [0, 0]

    def control(self, word):
        self.enable = bool(word & 1)
        self.radius = (word >> 8) & 0xF
        self.step = (word >> 16) & 0x1F
        if not self.enable:
            self.estimate = [0, 0]

    def power(self):
        if not self.enable:
            return 0
        scaled = [value >> 2 for value in self.estimate]
        return (scaled[0] ** 2 + scaled[1] ** 2) >> 16

    def filter(self, value, blanked):
        if not self.enable:
            return value
        estimate = self.estimate
        if blanked:
            out = [0, 0]
        else:
            out = [saturate(value[rail] - estimate[rail], 18) for rail in range(2)]
            sign = [-1 if v < 0 else 1 for v in out]
            sign_estimate = [-1 if v < 0 else 1 for v in estimate]
            g = sign[0] * sign_estimate[1] - sign[1] * sign_estimate[0]
            self.freq = (self.freq - (1 << self.step) * (g // 2)) & MASK32
        leaked = [estimate[rail] + (out[rail] >> self.radius) for rail in range(2)]
        assert all(-(1 << 17) <= v < (1 << 17) for v in leaked)
        scaled = [v >> 2 for v in leaked]
        index = ((self.freq + (1 << 19)) >> 20) % 4096
        a_i, a_q = ROTATION[index]
        rotated = [a_i * scaled[0] - a_q * scaled[1], a_i * scaled[1] + a_q * scaled[0]]
        self.estimate = [saturate((v + (1 << 11)) >> 12, 18) for v in rotated]
        return out


class Cond:
    """Whole conditioning unit, in stream order."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.blank_ctrl = 0
        self.dc_ctrl = 0
        self.req_ctrl = 12
        self.stat_ctrl = 16
        self.hold = 0
        self.mean = [0, 0]
        self.notches = {1: Notch(), 2: Notch()}
        self.window = [0, 0, 0]  # count, notch 1 sum, notch 2 sum
        self.notch_power = {1: 0, 2: 0}
        self.status = 0

    def write(self, offset, data):
        if offset == 0x000:
            self.blank_ctrl = data
        elif offset == 0x004:
            self.dc_ctrl = data
        elif offset == 0x008:
            self.req_ctrl = data
        elif offset == STAT_CTRL:
            self.stat_ctrl = data
            self.window = [0, 0, 0]
        for n, base in NOTCH_BASE.items():
            if offset == base:
                self.notches[n].control(data)
            elif offset == base + 4:
                self.notches[n].freq = data
            elif offset == base + 8:
                self.notches[n].threshold = data

    def read(self, offset):
        for n, base in NOTCH_BASE.items():
            notch = self.notches[n]
            if offset == base:
                return int(notch.enable) | notch.radius << 8 | notch.step << 16
            if offset == base + 4:
                return notch.freq
            if offset == base + 8:
                return notch.threshold
            if offset == base + 12:
                return self.notch_power[n]
        if offset == NOTCH_STATUS:
            return self.status
        if offset == STATUS_OVERFLOW_COUNT:
            return 0
        raise ValueError(offset)

    def sample(self, beat):
        x = [beat & 0xF, beat >> 4]
        x = [v - 16 if v >= 8 else v for v in x]
        threshold = self.blank_ctrl & 0xF
        trigger = threshold != 0 and (abs(x[0]) >= threshold or abs(x[1]) >= threshold)
        blanked = trigger or self.hold != 0
        if trigger:
            self.hold = (self.blank_ctrl >> 16) & 0xFFFF
        elif blanked:
            self.hold -= 1

        shift = self.dc_ctrl & 0xF
        y = [0, 0]
        for rail in range(2):
            if blanked:
                continue
            if shift == 0:
                y[rail] = x[rail] << 12
                self.mean[rail] = 0
            else:
                step = min(shift, 12)
                mean = self.mean[rail]
                y[rail] = (x[rail] << 12) - mean
                self.mean[rail] = mean + (x[rail] << (12 - step)) - (mean >> step)

        removed = []
        for n in (1, 2):
            removed.append(self.notches[n].power())
            y = self.notches[n].filter(y, blanked)

        r = self.req_ctrl & 0xF
        bias = 1 << (r - 1) if r else 0
        out = [max(-8, min(7, (v + bias) >> r)) for v in y]

        self.window[0] += 1
        for n in (1, 2):
            self.window[n] = min(MASK32, self.window[n] + removed[n - 1])
        if self.window[0] >= 1 << min(self.stat_ctrl & 0x1F, 24):
            for n in (1, 2):
                self.notch_power[n] = self.window[n]
                bit = 1 << (n - 1)
                self.status = (self.status | bit) if self.window[n] > self.notches[n].threshold else (self.status & ~bit)
            self.window = [0, 0, 0]
        return (out[0] & 0xF) | (out[1] & 0xF) << 4, out


def tone_beats(rng, count, tones, noise, start=0):
    """4-bit beats of complex tones (frequency in cycles per sample, or a (start, end) ramp) in noise."""
    n = np.arange(start, start + count)
    signal = np.zeros(count, dtype=complex)
    for frequency, amplitude in tones:
        if isinstance(frequency, tuple):
            f0, f1 = frequency
            rate = (f1 - f0) / count
            phase = 2 * np.pi * (f0 * (n - start) + rate * (n - start) ** 2 / 2)
        else:
            phase = 2 * np.pi * frequency * n
        signal += amplitude * np.exp(1j * phase)
    signal += noise * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    rail_i = np.clip(np.round(signal.real), -8, 7).astype(int)
    rail_q = np.clip(np.round(signal.imag), -8, 7).astype(int)
    return [int(i & 0xF) | int(q & 0xF) << 4 for i, q in zip(rail_i, rail_q)]


def freq_word(cycles):
    return round(cycles * 2**32) & MASK32


def signed_cycles(word):
    return (word - 2**32 if word >= 2**31 else word) / 2**32


class Case:
    def __init__(self, seed):
        self.model = Cond()
        self.rng = np.random.default_rng(seed)
        self.lines = []
        self.errors = []

    def write(self, offset, data):
        self.lines.append(f"W {offset:03x} {data:08x}")
        self.model.write(offset, data)

    def expect(self, offset):
        self.lines.append(f"R {offset:03x} {self.model.read(offset):08x}")

    def pace(self, mode):
        self.lines.append(f"G {mode}")

    def send(self, beats):
        outputs = []
        for beat in beats:
            byte, values = self.model.sample(beat)
            self.lines.append(f"B {beat:02x} {byte:02x}")
            outputs.append(values[0] + 1j * values[1])
        self.lines.append("D")
        return np.array(outputs)

    def junk(self, beats):
        self.lines += [f"J {beat:02x}" for beat in beats]

    def reset(self):
        self.lines.append("X")
        self.model.reset()

    def require(self, condition, text):
        print(("met: " if condition else "MISSED: ") + text)
        if not condition:
            self.errors.append(text)


def tone_level(samples, frequency, start):
    n = np.arange(start, start + len(samples))
    return abs(np.mean(samples * np.exp(-2j * np.pi * frequency * n)))


def beats_value(beats):
    rail_i = np.array([(b & 0xF) - 16 if b & 0x8 else b & 0xF for b in beats])
    rail_q = np.array([(b >> 4) - 16 if b & 0x80 else b >> 4 for b in beats])
    return rail_i + 1j * rail_q


def notch_ctrl(enable, radius, step):
    return int(enable) | radius << 8 | step << 16


def reduction_db(case, beats, outputs, frequency, start):
    before = tone_level(beats_value(beats), frequency, start)
    after = tone_level(outputs, frequency, start)
    return 20 * math.log10(max(after, 1e-9) / before)


def expect_notch_registers(case):
    for n in (1, 2):
        for offset in range(4):
            case.expect(NOTCH_BASE[n] + 4 * offset)
    case.expect(NOTCH_STATUS)
    case.expect(STATUS_OVERFLOW_COUNT)


# CASES
def case_bypass(case):
    # Disabled notches with every other field set pass the stream bit for bit.
    case.write(0x000, 2 << 16 | 7)
    case.write(0x004, 5)
    case.write(0x008, 11)
    case.write(STAT_CTRL, 8)
    case.write(0x040, notch_ctrl(False, 6, 20))
    case.write(0x044, freq_word(0.21))
    case.write(0x048, 5)
    case.write(0x050, notch_ctrl(False, 3, 12))
    case.write(0x054, freq_word(-0.4))
    case.pace(1)
    case.send(tone_beats(case.rng, 1500, [(0.21, 3.0)], 1.5))
    expect_notch_registers(case)
    # A notch enabled and disabled again starts from zero and keeps its frequency.
    case.write(0x040, notch_ctrl(True, 6, 20))
    case.send(tone_beats(case.rng, 600, [(0.21, 3.0)], 1.5))
    case.write(0x040, notch_ctrl(False, 6, 20))
    case.pace(0)
    case.send(tone_beats(case.rng, 600, [(0.21, 3.0)], 1.5))
    expect_notch_registers(case)


def case_tone(case):
    frequency = 0.13
    case.write(0x004, 6)
    case.write(STAT_CTRL, 12)
    case.write(0x048, 100000)
    case.write(0x040, notch_ctrl(True, 3, 20))
    case.pace(0)
    beats = tone_beats(case.rng, 8192, [(frequency, 3.0)], 1.5)
    case.send(beats)
    case.write(0x040, notch_ctrl(True, 6, 16))
    case.pace(1)
    beats = tone_beats(case.rng, 8192, [(frequency, 3.0)], 1.5, start=8192)
    outputs = case.send(beats)
    expect_notch_registers(case)
    reduction = reduction_db(case, beats[-4096:], outputs[-4096:], frequency, 8192 + 4096)
    error = signed_cycles(case.model.notches[1].freq) - frequency
    case.require(reduction <= -25, f"tone at {frequency} cycle reduced by {-reduction:.1f} dB (25 dB or more)")
    case.require(abs(error) <= 2**-12, f"frequency error {error:.2e} cycle (2^-12 or less)")
    case.require(case.model.status & 1 == 1, "notch 1 detection set")


def case_two_tones(case):
    tones = [(-0.2, 2.5), (0.3, 2.0)]
    case.write(STAT_CTRL, 12)
    case.write(0x048, 50000)
    case.write(0x058, 50000)
    case.write(0x044, freq_word(-0.17))
    case.write(0x054, freq_word(0.27))
    case.write(0x040, notch_ctrl(True, 4, 19))
    case.write(0x050, notch_ctrl(True, 4, 19))
    case.pace(1)
    case.send(tone_beats(case.rng, 8192, tones, 1.2))
    case.write(0x040, notch_ctrl(True, 6, 16))
    case.write(0x050, notch_ctrl(True, 6, 16))
    beats = tone_beats(case.rng, 8192, tones, 1.2, start=8192)
    outputs = case.send(beats)
    expect_notch_registers(case)
    for n, (frequency, _) in zip((1, 2), tones):
        reduction = reduction_db(case, beats[-4096:], outputs[-4096:], frequency, 8192 + 4096)
        error = signed_cycles(case.model.notches[n].freq) - frequency
        case.require(reduction <= -20, f"tone at {frequency} cycle reduced by {-reduction:.1f} dB (20 dB or more)")
        case.require(abs(error) <= 2**-12, f"notch {n} frequency error {error:.2e} cycle (2^-12 or less)")
    case.require(case.model.status == 3, "both detections set")


def case_moving(case):
    # A tone sweeping 0.02 cycle per sample over 12,288 samples (about 120 MHz/s).
    case.write(STAT_CTRL, 12)
    case.write(0x044, freq_word(0.1))
    case.write(0x040, notch_ctrl(True, 4, 18))
    case.pace(1)
    beats = tone_beats(case.rng, 12288, [((0.1, 0.12), 3.0)], 1.5)
    outputs = case.send(beats)
    expect_notch_registers(case)
    error = signed_cycles(case.model.notches[1].freq) - 0.12
    case.require(abs(error) <= 2**-10, f"frequency error at the end of the sweep {error:.2e} cycle (2^-10 or less)")
    n = np.arange(12288 - 4096, 12288)
    phase = 2 * np.pi * (0.1 * n + (0.02 / 12288) * n**2 / 2)
    before = abs(np.mean(beats_value(beats[-4096:]) * np.exp(-1j * phase)))
    after = abs(np.mean(outputs[-4096:] * np.exp(-1j * phase)))
    reduction = 20 * math.log10(max(after, 1e-9) / before)
    case.require(reduction <= -15, f"moving tone reduced by {-reduction:.1f} dB (15 dB or more)")


def case_blank_reset(case):
    # Pulses blanked while both notches run, then a reset in mid-traffic.
    case.write(0x000, 3 << 16 | 7)
    case.write(0x004, 4)
    case.write(STAT_CTRL, 10)
    case.write(0x044, freq_word(0.05))
    case.write(0x040, notch_ctrl(True, 5, 18))
    case.write(0x050, notch_ctrl(True, 5, 14))
    case.pace(1)
    beats = tone_beats(case.rng, 4096, [(0.06, 2.5)], 1.0)
    for position in case.rng.choice(4096, 60, replace=False):
        beats[position] = (beats[position] & 0xF0) | 0x7
    case.send(beats)
    expect_notch_registers(case)
    case.pace(0)
    case.junk(tone_beats(case.rng, 40, [(0.06, 2.5)], 1.0))
    case.reset()
    expect_notch_registers(case)
    case.write(0x040, notch_ctrl(True, 6, 18))
    case.write(0x044, freq_word(0.06))
    case.write(STAT_CTRL, 10)
    case.pace(1)
    case.send(tone_beats(case.rng, 2048, [(0.06, 2.5)], 1.0))
    expect_notch_registers(case)


def case_toggle(case):
    # Notches switched on and off between beats while samples are in flight. With a radius shift
    # of 15, DC removal and blanking off and r of 12, an estimate stays within 8 of zero, so the
    # output equals the input whichever path a sample takes, and any lost, doubled or reordered
    # sample shows.
    beats = [int(b) for b in case.rng.integers(0, 256, 3000)]
    choices = case.rng.random((3000, 3))
    changed = 0
    for index, beat in enumerate(beats):
        if choices[index, 0] < 0.1:
            n = 1 + int(choices[index, 1] < 0.5)
            case.write(NOTCH_BASE[n], notch_ctrl(choices[index, 2] < 0.5, 15, 12 + index % 9))
        if index % 500 == 0:
            case.pace(index // 500 % 3)
        byte, _ = case.model.sample(beat)
        changed += int(byte != beat)
        case.lines.append(f"B {beat:02x} {byte:02x}")
    case.lines.append("D")
    case.expect(STATUS_OVERFLOW_COUNT)
    case.require(changed == 0, f"{changed} beats changed by the model, none expected")


CASES = {
    "bypass": case_bypass,
    "tone": case_tone,
    "two_tones": case_two_tones,
    "moving": case_moving,
    "blank_reset": case_blank_reset,
    "toggle": case_toggle,
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", required=True, choices=sorted(CASES))
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    case = Case(args.seed)
    CASES[args.case](case)
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    (out / "notch_case.txt").write_text("\n".join(case.lines + ["E"]) + "\n")
    if case.errors:
        print(f"{len(case.errors)} target(s) missed by the model", file=sys.stderr)
        sys.exit(1)


if __name__ == "__main__":
    main()
