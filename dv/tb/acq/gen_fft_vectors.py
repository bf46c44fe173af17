#!/usr/bin/env python3
"""Writes input frames, numpy.fft results with their error bounds and the fixed-point model's
exact outputs for the FFT pipeline tests."""
import argparse
import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import fft_model  # noqa: E402

POINTS = 4096
LOG2 = 12
LATENCY = 4121
TWIDDLE_FRACTION = 14
MULTIPLIER_STAGES = (2, 4, 6, 8, 10)  # butterfly stages followed by a twiddle multiplier
ROUNDING = math.sqrt(2) / 2  # both rails rounded half up
REFERENCE_MARGIN = 1e-6  # of the largest expected magnitude, for the float64 reference


# ERROR BOUND
def twiddle_error():
    """Largest |t_hat - t| over the quantized twiddles, from the rule in doc/acquisition.rst."""
    scale = 1 << TWIDDLE_FRACTION
    r = np.arange(POINTS // 4 + 1)
    table = np.round(scale * np.cos(2 * np.pi * r / POINTS))
    worst = 0.0
    for index in range(3 * POINTS // 4):
        quadrant, angle = divmod(index, POINTS // 4)
        cos_entry, sin_entry = table[angle], table[POINTS // 4 - angle]
        if quadrant == 0:
            c, s = cos_entry, sin_entry
        elif quadrant == 1:
            c, s = -sin_entry, cos_entry
        else:
            c, s = -cos_entry, -sin_entry
        theta = 2 * np.pi * index / POINTS
        worst = max(worst, abs(complex(c / scale, s / scale) - complex(math.cos(theta), math.sin(theta))))
    return worst


TWIDDLE_ERROR = twiddle_error()


def bounds(peak, norm):
    """Bounds of one output's error and of the frame's L2 error for inputs of the given peak
    magnitude and L2 norm."""
    sample = 0.0
    energy = 0.0
    for stage in range(1, LOG2 + 1):
        sample *= 2
        energy *= math.sqrt(2)
        if stage in MULTIPLIER_STAGES:
            sample = (1 + TWIDDLE_ERROR) * sample + TWIDDLE_ERROR * 2**stage * peak + ROUNDING
            energy = ((1 + TWIDDLE_ERROR) * energy + TWIDDLE_ERROR * 2 ** (stage / 2) * norm
                      + ROUNDING * math.sqrt(POINTS))
    return sample, energy


def with_margin(sample, energy, expected):
    margin = REFERENCE_MARGIN * (1 + np.abs(expected).max())
    return sample + margin, energy + margin * math.sqrt(POINTS)


def bit_reverse(value):
    return int(format(value, f"0{LOG2}b")[::-1], 2)


REVERSED = np.array([bit_reverse(m) for m in range(POINTS)])


# FRAMES
def clip(frame, width):
    low, high = -(1 << (width - 1)), (1 << (width - 1)) - 1
    return np.clip(np.round(frame.real), low, high) + 1j * np.clip(np.round(frame.imag), low, high)


def random_frame(rng, width):
    low, high = -(1 << (width - 1)), (1 << (width - 1))
    return rng.integers(low, high, POINTS) + 1j * rng.integers(low, high, POINTS)


def extreme_frames(rng, width):
    low, high = -(1 << (width - 1)), (1 << (width - 1)) - 1
    n = np.arange(POINTS)
    frames = [np.full(POINTS, low + 1j * low), np.full(POINTS, high + 1j * high)]
    # signs that add up coherently in one bin, for the largest possible output
    bin_index = int(rng.integers(1, POINTS))
    phase = np.exp(2j * np.pi * n * bin_index / POINTS)
    frames.append(np.where(phase.real >= 0, high, low) + 1j * np.where(phase.imag >= 0, high, low))
    frames.append(rng.choice([low, high], POINTS) + 1j * rng.choice([low, high], POINTS))
    return frames


def shape_frames(rng, width):
    high = (1 << (width - 1)) - 1
    low = -(1 << (width - 1))
    n = np.arange(POINTS)
    frames = []
    for position, value in ((0, high), (1, low + 1j * high), (2047, 1j * low), (4095, low + 1j * low)):
        frame = np.zeros(POINTS, dtype=complex)
        frame[position] = value
        frames.append(frame)
    for tone in (0, 1, 7, 2048, 4095, 1234.5, 3000.25):
        frames.append(clip(high * np.exp(2j * np.pi * tone * n / POINTS), width))
    frames.append(np.zeros(POINTS, dtype=complex))
    return frames


# OUTPUT
def expected_of(frame, direction):
    if direction == "fwd":
        return np.fft.fft(frame)
    return np.fft.ifft(frame) * POINTS


def model_of(frame, direction):
    """The fixed-point model's output in natural index order."""
    if direction == "fwd":
        re, im = fft_model.forward(frame.real, frame.imag)
        exact = np.zeros(POINTS, dtype=complex)
        exact[REVERSED] = re + 1j * im
        return exact
    re, im = fft_model.inverse(frame.real[REVERSED], frame.imag[REVERSED])
    return re + 1j * im


def record(bound, expected, exact):
    """Checks the model against numpy within the bound, so that the bound holds for it too."""
    sample, energy = bound
    error = exact - expected
    worst = max(np.abs(error.real).max(), np.abs(error.imag).max())
    if worst > sample or np.linalg.norm(error) > energy:
        raise SystemExit(f"model error {worst:.3f} (L2 {np.linalg.norm(error):.3f}) above the bound "
                         f"{sample:.3f} (L2 {energy:.3f})")
    return bound, expected, exact


def write_frames(path_in, path_out, epochs, direction, width, reset_after):
    """epochs: list of frame lists; epoch 0 ends with the reset after reset_after samples."""
    samples = []
    expected_frames = []
    for epoch, frames in enumerate(epochs):
        stream = []
        records = []
        for frame in frames:
            frame = frame.astype(complex)
            order = frame[REVERSED] if direction == "inv" else frame
            stream.extend(order)
            expected = expected_of(frame, direction)
            sample, energy = bounds(np.abs(frame).max(), np.linalg.norm(frame))
            records.append(record(with_margin(sample, energy, expected), expected,
                                  model_of(frame, direction)))
        if epoch == 0 and reset_after:
            stream = stream[:reset_after]
            complete = (reset_after - LATENCY + POINTS - 1) // POINTS if reset_after > LATENCY else 0
            records = records[:complete]
        samples.extend(stream)
        expected_frames.append(records)
    write_inputs(path_in, samples, width)
    write_expected(path_out, expected_frames)


def write_round_trip(path_in, path_out, frames, width):
    samples = []
    records = []
    for frame in frames:
        frame = frame.astype(complex)
        samples.extend(frame)
        spectrum = np.fft.fft(frame)
        forward_sample, forward_energy = bounds(np.abs(frame).max(), np.linalg.norm(frame))
        inverse_sample, inverse_energy = bounds(np.abs(spectrum).max() + forward_sample,
                                                np.linalg.norm(spectrum) + forward_energy)
        # An inverse DFT turns an error vector of L2 norm e into one of norm 64 e, and no output
        # of it exceeds 64 e.
        spread = math.sqrt(POINTS) * forward_energy
        expected = frame * POINTS
        exact = model_of(model_of(frame, "fwd"), "inv")
        records.append(record(with_margin(spread + inverse_sample, spread + inverse_energy, expected),
                              expected, exact))
    write_inputs(path_in, samples, width)
    write_expected(path_out, [[], records])


def write_inputs(path, samples, width):
    low, high = -(1 << (width - 1)), (1 << (width - 1)) - 1
    with open(path, "w") as out:
        out.write(f"{len(samples)}\n")
        for value in samples:
            re, im = int(value.real), int(value.imag)
            assert low <= re <= high and low <= im <= high and re == value.real and im == value.imag
            out.write(f"{re} {im}\n")


def write_expected(path, epochs):
    with open(path, "w") as out:
        out.write(f"{len(epochs[0])} {len(epochs[1])}\n")
        for records in epochs:
            for (sample, energy), expected, exact in records:
                out.write(f"{sample:.6f} {energy:.6f}\n")
                for value, model in zip(expected, exact):
                    out.write(f"{value.real:.6f} {value.imag:.6f} {int(model.real)} {int(model.imag)}\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--direction", choices=("fwd", "inv", "round"), required=True)
    parser.add_argument("--set", choices=("random", "extreme", "shapes", "reset"), required=True)
    parser.add_argument("--width", type=int, required=True)
    parser.add_argument("--frames", type=int, default=3)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--reset-after", type=int, default=POINTS + 1500)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    args.out.mkdir(parents=True, exist_ok=True)
    path_in, path_out = args.out / "fft_inputs.txt", args.out / "fft_expected.txt"

    if args.set == "random":
        frames = [random_frame(rng, args.width) for _ in range(args.frames)]
    elif args.set == "extreme":
        frames = extreme_frames(rng, args.width) + [random_frame(rng, args.width)]
    elif args.set == "shapes":
        frames = shape_frames(rng, args.width)
    else:
        frames = [random_frame(rng, args.width) for _ in range(args.frames)]

    if args.direction == "round":
        write_round_trip(path_in, path_out, frames, args.width)
    elif args.set == "reset":
        before = [random_frame(rng, args.width) for _ in range(args.reset_after // POINTS + 1)]
        write_frames(path_in, path_out, [before, frames], args.direction, args.width, args.reset_after)
    else:
        write_frames(path_in, path_out, [[], frames], args.direction, args.width, 0)

    print(f"twiddle error {TWIDDLE_ERROR:.3e}")


if __name__ == "__main__":
    main()
