#!/usr/bin/env python3
import argparse
import math
import os
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

from yfmodel import codes, cond, signal  # noqa: E402
from yfmodel.lane import sample_rails  # noqa: E402

FS = signal.SAMPLE_RATE
MASK32 = 0xFFFFFFFF
BLANK_CTRL, DC_CTRL, REQ_CTRL, STAT_CTRL = 0x000, 0x004, 0x008, 0x00C
BLANK_COUNT, STAT_POWER, DC_I, DC_Q = 0x018, 0x020, 0x030, 0x034
NOTCH_CTRL = (0x040, 0x050)
NOTCH_FREQ = (0x044, 0x054)
NOTCH_THRESHOLD = (0x048, 0x058)
NOTCH_POWER = (0x04C, 0x05C)
NOTCH_STATUS = 0x060


def freq_word(hertz):
    return round(hertz / FS * 2 ** 32) & MASK32


def word_hertz(word):
    word &= MASK32
    return (word - (1 << 32) if word >> 31 else word) * FS / 2 ** 32


def notch_ctrl(radius, step, enable=True):
    return int(enable) | radius << 8 | step << 16


class Vectors:
    """The vector file of one test and the model that gives every expected value."""

    def __init__(self, path):
        self.out = open(path, "w")
        self.model = cond.Cond()
        self.beats = 0

    def segment(self, name):
        self.out.write(f"S {name}\n")

    def mode(self, ready_percent, burst_percent):
        self.out.write(f"M {ready_percent} {burst_percent}\n")

    def write(self, offset, data):
        self.model.write(offset, data)
        self.out.write(f"W {offset:03x} {data & MASK32:08x}\n")

    def read(self, offset, mask=MASK32):
        self.out.write(f"R {offset:03x} {self.model.read(offset) & MASK32:08x} {mask:08x}\n")
        return self.model.read(offset)

    def reset(self):
        self.out.write("X\n")
        self.model = cond.Cond()

    def beats_from(self, tdata):
        rail_i, rail_q = sample_rails(tdata)
        lines = []
        for value, x_i, x_q in zip(tdata.tolist(), rail_i.tolist(), rail_q.tolist()):
            o_i, o_q = self.model.sample(x_i, x_q)
            lines.append(f"B {value:02x} {(o_i & 0xF) | (o_q & 0xF) << 4:02x}\n")
        self.out.write("".join(lines))
        self.beats += len(lines)

    def close(self):
        self.out.close()


# STIMULUS


def stream(count, tones=(), sigma=1.0, seed=1, start=0, sources=(), dc=0.0):
    """Stream bytes of CW tones (hertz, amplitude in steps, optional rate in Hz/s) on sources
    and noise."""
    n = np.arange(start, start + count, dtype=np.float64)
    samples = signal.complex_samples(list(sources), start, count) if sources else \
        np.zeros(count, dtype=np.complex128)
    for tone in tones:
        hertz, amplitude = tone[0], tone[1]
        rate = tone[2] if len(tone) > 2 else 0.0
        phase = hertz / FS * n + 0.5 * rate / FS / FS * n * n
        samples = samples + amplitude * np.exp(2j * np.pi * (phase + 0.1 * amplitude))
    rng = np.random.default_rng(seed)
    samples = samples + rng.normal(0.0, sigma, count) + 1j * rng.normal(0.0, sigma, count) + dc
    return signal.tdata(*signal.quantize(samples, 1.0))


class CheckFailed(Exception):
    pass


def require(condition, message):
    if not condition:
        raise CheckFailed(message)


def settled(vectors, notch, hertz, tolerance):
    """The stimulus must make the model's notch reach its tone, or the case tests nothing."""
    reached = word_hertz(vectors.model.notches[notch].freq)
    print(f"  notch {notch + 1}: tone {hertz / 1e6:+.4f} MHz, estimate {reached / 1e6:+.4f} MHz")
    require(abs(reached - hertz) < tolerance,
            f"model notch {notch + 1} at {reached:.0f} Hz, tone at {hertz:.0f} Hz")


def covered(vectors, tones, tolerance):
    """Each tone has a notch on it, whichever notch that is."""
    reached = [word_hertz(notch.freq) for notch in vectors.model.notches]
    print("  tones " + ", ".join(f"{hertz / 1e6:+.4f}" for hertz in tones) + " MHz, estimates "
          + ", ".join(f"{hertz / 1e6:+.4f}" for hertz in reached) + " MHz")
    for hertz in tones:
        require(min(abs(value - hertz) for value in reached) < tolerance,
                f"no model notch on the tone at {hertz:.0f} Hz")


def read_notch(vectors, notch):
    vectors.read(NOTCH_CTRL[notch], cond.NOTCH_CTRL_FIELDS)
    vectors.read(NOTCH_FREQ[notch])
    vectors.read(NOTCH_POWER[notch])
    vectors.read(NOTCH_STATUS)


# CASES


def case_tones(vectors):
    """One tone at offsets across the band, then two tones on the two notches."""
    vectors.write(STAT_CTRL, 10)
    offsets = [-35.1e6, -18.4e6, -6.25e6, -0.9e6, 0.31e6, 4.7e6, 13.9e6, 27.3e6, 36.8e6]
    settings = [(4, 20), (3, 21), (5, 19), (4, 20), (6, 18), (2, 22), (4, 20), (5, 20), (3, 19)]
    for index, (hertz, (radius, step)) in enumerate(zip(offsets, settings)):
        vectors.segment(f"one_tone_{hertz / 1e6:+.2f}MHz")
        vectors.mode(90, 20 if index % 3 == 1 else 0)
        vectors.write(NOTCH_CTRL[0], 0)
        vectors.write(NOTCH_FREQ[0], freq_word(hertz + (3e6 if index % 2 else -2.5e6)))
        vectors.write(NOTCH_THRESHOLD[0], 100000)
        vectors.write(NOTCH_CTRL[0], notch_ctrl(radius, step))
        count = 5000
        data = stream(count, [(hertz, 3.0 + index % 3)], seed=10 + index, start=index * count)
        for part in range(4):
            vectors.beats_from(data[part * count // 4:(part + 1) * count // 4])
            vectors.read(NOTCH_FREQ[0])
        read_notch(vectors, 0)
        settled(vectors, 0, hertz, 0.2e6)
        require(vectors.model.notches[0].detect, "model detects the tone")

    vectors.write(NOTCH_CTRL[0], 0)
    vectors.write(NOTCH_THRESHOLD[0], 0xFFFFFFFF)
    pairs = [((-21.3e6, 5.0), (8.2e6, 2.5)), ((2.05e6, 4.0), (-1.3e6, 3.0)),
             ((30.1e6, 3.0), (-33.7e6, 4.5))]
    for index, (first, second) in enumerate(pairs):
        vectors.segment(f"two_tones_{index}")
        vectors.mode(85, 30 if index == 1 else 0)
        for notch in (0, 1):
            vectors.write(NOTCH_CTRL[notch], 0)
        # notch 1 starts near the stronger tone, and notch 2 takes what is left
        strong, weak = sorted((first, second), key=lambda tone: -tone[1])
        vectors.write(NOTCH_FREQ[0], freq_word(strong[0] + 1.5e6))
        vectors.write(NOTCH_FREQ[1], freq_word(weak[0] - 1.5e6))
        vectors.write(NOTCH_THRESHOLD[1], 20000)
        vectors.write(NOTCH_CTRL[0], notch_ctrl(4, 20))
        vectors.write(NOTCH_CTRL[1], notch_ctrl(4, 20))
        count = 8000
        data = stream(count, [first, second], seed=40 + index, start=index * count)
        for part in range(4):
            vectors.beats_from(data[part * count // 4:(part + 1) * count // 4])
            vectors.read(NOTCH_FREQ[0])
            vectors.read(NOTCH_FREQ[1])
        for notch in (0, 1):
            read_notch(vectors, notch)
        settled(vectors, 0, strong[0], 0.2e6)
        settled(vectors, 1, weak[0], 0.2e6)


def case_moving(vectors):
    """A tone that sweeps 12 MHz in 0.4 ms, and one that jumps, followed by both notches."""
    vectors.write(STAT_CTRL, 9)
    vectors.segment("sweep")
    vectors.write(NOTCH_FREQ[0], freq_word(-6e6))
    vectors.write(NOTCH_THRESHOLD[0], 50000)
    vectors.write(NOTCH_CTRL[0], notch_ctrl(3, 21))
    count = 30000
    rate = 12e6 / (count / FS)
    data = stream(count, [(-6e6, 4.0, rate)], seed=3)
    for part in range(10):
        vectors.beats_from(data[part * count // 10:(part + 1) * count // 10])
        read_notch(vectors, 0)
        now = (part + 1) * count // 10
        settled(vectors, 0, -6e6 + rate * now / FS, 0.5e6)

    vectors.segment("jump")
    vectors.mode(95, 25)
    vectors.write(NOTCH_CTRL[1], notch_ctrl(4, 20))
    vectors.write(NOTCH_FREQ[1], freq_word(20e6))
    for index, hertz in enumerate((15e6, -25e6, 1e6)):
        data = stream(6000, [(hertz, 3.5), (22e6, 2.0)], seed=4 + index, start=index * 6000)
        vectors.beats_from(data)
        read_notch(vectors, 0)
        read_notch(vectors, 1)
        covered(vectors, [hertz, 22e6], 0.3e6)

    # a frequency written while enabled takes over for the samples that follow
    vectors.segment("freq_write")
    vectors.write(NOTCH_FREQ[0], freq_word(-3e6))
    vectors.read(NOTCH_FREQ[0])
    vectors.beats_from(stream(2000, [(-2.5e6, 3.5)], seed=9))
    vectors.read(NOTCH_FREQ[0])
    vectors.write(NOTCH_CTRL[0], notch_ctrl(3, 21, enable=False))
    vectors.beats_from(stream(500, [(-2.5e6, 3.5)], seed=10))
    read_notch(vectors, 0)
    vectors.write(NOTCH_CTRL[0], notch_ctrl(3, 21))
    vectors.beats_from(stream(1500, [(-2.5e6, 3.5)], seed=11))
    read_notch(vectors, 0)


def case_signal(vectors):
    """A tone 12 dB above the noise on a GPS L1 C/A signal, through blanking, DC removal, both
    notches and requantization."""
    vectors.write(STAT_CTRL, 11)
    vectors.write(BLANK_CTRL, 8 | 2 << 16)
    vectors.write(DC_CTRL, 7)
    vectors.write(REQ_CTRL, 12)
    vectors.write(NOTCH_FREQ[0], freq_word(1.8e6))
    vectors.write(NOTCH_FREQ[1], freq_word(-10e6))
    vectors.write(NOTCH_THRESHOLD[0], 30000)
    vectors.write(NOTCH_THRESHOLD[1], 30000)
    vectors.write(NOTCH_CTRL[0], notch_ctrl(5, 19))
    vectors.write(NOTCH_CTRL[1], notch_ctrl(5, 19))
    source = signal.Source(chips=codes.ca_code(7), code_rate=signal.L1_CHIP_RATE / FS,
                           carrier_freq=2500.0 / FS,
                           amplitude=signal.snr_amplitude(50.0, 2.0) * 2 ** 0.5)
    count = 40000
    data = stream(count, [(2.2e6, 4.0)], sigma=2.0, seed=21, sources=[source], dc=0.6)
    for part in range(8):
        vectors.segment(f"signal_{part}")
        vectors.mode(80 + 2 * part, 10 * (part % 2))
        vectors.beats_from(data[part * count // 8:(part + 1) * count // 8])
        for notch in (0, 1):
            read_notch(vectors, notch)
        for offset in (DC_I, DC_Q, BLANK_COUNT, STAT_POWER):
            vectors.read(offset)
    settled(vectors, 0, 2.2e6, 0.2e6)
    require(vectors.model.state.blank_count > 0, "model blanks some samples")


def case_reset(vectors):
    """Reset with samples in the datapath and both notches running, then the reset values and a
    fresh start."""
    for round_index in range(3):
        vectors.segment(f"before_reset_{round_index}")
        vectors.write(STAT_CTRL, 8)
        vectors.write(NOTCH_FREQ[0], freq_word(5e6))
        vectors.write(NOTCH_FREQ[1], freq_word(-5e6))
        vectors.write(NOTCH_THRESHOLD[0], 1000)
        vectors.write(NOTCH_CTRL[0], notch_ctrl(4, 20))
        vectors.write(NOTCH_CTRL[1], notch_ctrl(3, 21))
        vectors.beats_from(stream(3000 + 517 * round_index, [(6.1e6, 4.0), (-3.3e6, 2.5)],
                                  seed=30 + round_index))
        read_notch(vectors, 0)
        # back-to-back groups fill the input FIFO, so the reset meets several waiting samples
        vectors.mode(95, 100)
        vectors.beats_from(stream(43 + 7 * round_index, [(6.1e6, 4.0)], seed=50 + round_index))
        vectors.reset()
        vectors.mode(90, 0)
        vectors.segment(f"after_reset_{round_index}")
        for notch in (0, 1):
            for offset in (NOTCH_CTRL[notch], NOTCH_FREQ[notch], NOTCH_THRESHOLD[notch],
                           NOTCH_POWER[notch]):
                vectors.read(offset)
        vectors.read(NOTCH_STATUS)
        vectors.read(STAT_CTRL)
        # a notch enabled from reset starts at w = 0 and e = 0
        vectors.write(NOTCH_CTRL[0], notch_ctrl(4, 21))
        vectors.beats_from(stream(4000, [(0.7e6, 4.0)], seed=60 + round_index))
        read_notch(vectors, 0)
        settled(vectors, 0, 0.7e6, 0.2e6)


CASES = {"tones": case_tones, "moving": case_moving, "signal": case_signal, "reset": case_reset}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--case", required=True, choices=sorted(CASES))
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    vectors = Vectors(os.path.join(args.out, "vectors.txt"))
    try:
        CASES[args.case](vectors)
    except CheckFailed as failure:
        print(f"stimulus check failed: {failure}")
        vectors.close()
        os.remove(os.path.join(args.out, "vectors.txt"))
        return 1
    vectors.close()
    print(f"{args.case}: {vectors.beats} beats")
    return 0


if __name__ == "__main__":
    sys.exit(main())
