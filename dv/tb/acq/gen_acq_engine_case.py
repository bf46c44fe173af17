#!/usr/bin/env python3
"""Writes window samples with one planted signal, and the record that a model of the acquisition
chain expects, for the engine test. The model follows doc/acquisition.rst, with the fixed-point
FFT model of the pipelines in fft_model.py."""
import argparse
import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))

import fft_model  # noqa: E402

N = 4096
WINDOW_RATE = 75e6
SAMPLE_RATE = 4.096e6
CHIP_RATE = 1.023e6
K = 68719477


SATURATED = {"capture": False, "rq": False, "sum": False}


def rq(value, shift, width=16, flag="rq"):
    value = np.asarray(value, dtype=np.int64)
    if shift:
        value = value + (1 << (shift - 1))
    value = value >> shift
    limit = (1 << (width - 1)) - 1
    if np.any(np.abs(value) > limit):
        SATURATED[flag] = True
    return np.clip(value, -limit, limit)


def lfsr_chips(mask, length, init, count):
    state = init & ((1 << length) - 1)
    chips = []
    for _ in range(count):
        chips.append((state >> (length - 1)) & 1)
        feedback = bin(state & mask).count("1") & 1
        state = ((state << 1) | feedback) & ((1 << length) - 1)
    return np.array(chips, dtype=np.int64)


def gold_code(g1, g2, count):
    return lfsr_chips(*g1, count) ^ lfsr_chips(*g2, count)


def capture(window_i, window_q, blocks, shift):
    out = []
    theta = 0
    sum_i = sum_q = 0
    for xi, xq in zip(window_i, window_q):
        sum_i += int(xi)
        sum_q += int(xq)
        theta += 512
        if theta >= 9375:
            theta -= 9375
            out.append((int(rq(sum_i, shift, 4, "capture")), int(rq(sum_q, shift, 4, "capture"))))
            sum_i = sum_q = 0
            if len(out) == N * blocks:
                break
    return np.array(out, dtype=np.int64)


def table():
    def away(value):
        return int(math.copysign(math.floor(abs(value) + 0.5), value))
    angles = [2 * math.pi * (index + 0.5) / 64 for index in range(64)]
    return (np.array([away(31 * math.cos(a)) for a in angles], dtype=np.int64),
            np.array([away(31 * math.sin(a)) for a in angles], dtype=np.int64))


def replica(chips, first_chip, boc):
    n = np.arange(N)
    position = 1023 * n
    chip = chips[first_chip + position // 4096]
    half = (position % 4096) >= 2048
    value = chip ^ (half & boc)
    return np.where(value == 1, -128, 128)


def search(captured, rep, first_hz, step_hz, bins, blocks, scale, four_ms):
    """Spectra stay in the forward pipeline's stream order, which the inverse takes as it is."""
    cos_table, sin_table = table()
    zeros = np.zeros(N, dtype=np.int64)
    spectrum_re, spectrum_im = fft_model.forward(rep, zeros)
    r_re = rq(spectrum_re, 4)
    r_im = -rq(spectrum_im, 4)
    grid = np.zeros((bins, N), dtype=np.int64)
    lanes = np.zeros((bins, N, 4), dtype=np.int64)
    n = np.arange(N * blocks, dtype=np.int64)
    for b in range(bins):
        hz = first_hz + b * step_hz
        word = ((hz * K) >> 16) & 0xFFFFFFFF
        phase = (n * word) & 0xFFFFFFFF
        index = phase >> 26
        c = cos_table[index]
        s = sin_table[index]
        wi = captured[:, 0] * c + captured[:, 1] * s
        wq = captured[:, 1] * c - captured[:, 0] * s
        sums = np.zeros((N, 4), dtype=np.int64)
        for k in range(blocks):
            x_re, x_im = fft_model.forward(wi[k * N:(k + 1) * N], wq[k * N:(k + 1) * N])
            x_re = rq(x_re, scale["spectrum"])
            x_im = rq(x_im, scale["spectrum"])
            p_re = rq(x_re * r_re - x_im * r_im, scale["product"])
            p_im = rq(x_re * r_im + x_im * r_re, scale["product"])
            y_re, y_im = fft_model.inverse(p_re, p_im)
            y_re = rq(y_re, scale["correlation"])
            y_im = rq(y_im, scale["correlation"])
            power = y_re * y_re + y_im * y_im
            lane = k % 4 if four_ms else 0
            if k == 0:
                sums[:] = 0
            if k == 0 or (four_ms and k < 4):
                sums[:, lane] = power
            else:
                total = sums[:, lane] + power
                if np.any(total > 2**32 - 1):
                    SATURATED["sum"] = True
                sums[:, lane] = np.minimum(total, 2**32 - 1)
        lanes[b] = sums
        total = sums.sum(axis=1)
        if np.any(total > 2**32 - 1):
            SATURATED["sum"] = True
        grid[b] = np.minimum(total, 2**32 - 1)
    flat = int(np.argmax(grid))
    peak_bin, peak_phase = divmod(flat, N)
    row = grid[peak_bin]
    distance = np.abs(np.arange(N) - peak_phase)
    distance = np.minimum(distance, N - distance)
    second = int(row[distance >= 5].max())
    noise = int(row.sum() >> 12)
    return {
        "peak_bin": peak_bin,
        "peak_phase": peak_phase,
        "peak": int(grid[peak_bin, peak_phase]),
        "second": second,
        "noise": noise,
        "sums": [int(v) for v in lanes[peak_bin, peak_phase]] if four_ms else [0, 0, 0, 0],
    }


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--blocks", type=int, default=2)
    parser.add_argument("--bins", type=int, default=7)
    parser.add_argument("--step", type=int, default=500)
    parser.add_argument("--first", type=int, default=-1500)
    parser.add_argument("--doppler", type=float, default=1000.0)
    parser.add_argument("--code-start", type=int, default=23456, help="window of the code's chip 0")
    parser.add_argument("--snr-db", type=float, default=-18.0, help="per window sample")
    parser.add_argument("--sigma", type=float, default=2.0)
    parser.add_argument("--lead", type=int, default=40, help="windows before the capture")
    parser.add_argument("--four-ms", action="store_true", help="random 4 ms memory code with BOC")
    parser.add_argument("--quarter", type=int, default=0)
    parser.add_argument("--code-num", type=int, default=5)
    parser.add_argument("--second-lead", type=int, default=0,
                        help="window at which a second search of the same kind starts, 0 for none")
    parser.add_argument("--scale", type=lambda text: int(text, 0), default=0x070B0002,
                        help="ACQ_SCALE of the search")
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed)
    g1 = (0x204, 10, 0x3FF)
    g2 = (0x3A6, 10, 0x1A5)
    length = 4092 if args.four_ms else 1023
    if args.four_ms:
        code = rng.integers(0, 2, length)
    else:
        code = gold_code(g1, g2, length)
    windows = int(N * args.blocks * WINDOW_RATE / SAMPLE_RATE) + 200 + max(args.lead, args.second_lead)
    t = (np.arange(windows) - args.lead) / WINDOW_RATE
    chip_phase = (np.arange(windows) - args.lead - args.code_start) * CHIP_RATE / WINDOW_RATE
    chip_index = np.floor(chip_phase).astype(np.int64)
    chips = code[chip_index % length]
    if args.four_ms:
        chips = chips ^ (np.floor(2 * chip_phase).astype(np.int64) & 1)
    amplitude = args.sigma * math.sqrt(2) * 10 ** (args.snr_db / 20)
    carrier = np.exp(2j * np.pi * args.doppler * t)
    signal = amplitude * np.where(chips == 1, -1.0, 1.0) * carrier
    noise = args.sigma * (rng.standard_normal(windows) + 1j * rng.standard_normal(windows))
    total = signal + noise
    window_i = np.clip(np.round(total.real), -8, 7).astype(np.int64)
    window_q = np.clip(np.round(total.imag), -8, 7).astype(np.int64)

    scale = {"capture": args.scale & 7, "spectrum": (args.scale >> 8) & 15,
             "product": (args.scale >> 16) & 31, "correlation": (args.scale >> 24) & 15}
    captured = capture(window_i[args.lead:], window_q[args.lead:], args.blocks, scale["capture"])
    rep = replica(code, 1023 * args.quarter if args.four_ms else 0, args.four_ms)
    result = search(captured, rep, args.first, args.step, args.bins, args.blocks, scale,
                    args.four_ms)
    expected_phase = round(args.code_start * SAMPLE_RATE / WINDOW_RATE) % N
    flags = [int(SATURATED["capture"]), int(SATURATED["rq"]), int(SATURATED["sum"])]
    second = {"peak_bin": 0, "peak_phase": 0, "peak": 0, "second": 0, "noise": 0}
    second_flags = [0, 0, 0]
    if args.second_lead:
        for key in SATURATED:
            SATURATED[key] = False
        captured_2 = capture(window_i[args.second_lead:], window_q[args.second_lead:], args.blocks,
                             scale["capture"])
        second = search(captured_2, rep, args.first, args.step, args.bins, args.blocks, scale,
                        args.four_ms)
        second_flags = [int(SATURATED["capture"]), int(SATURATED["rq"]), int(SATURATED["sum"])]
        print("second search", second)

    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    with open(out / "windows.hex", "w") as handle:
        for xi, xq in zip(window_i, window_q):
            handle.write(f"{(int(xi) & 15) << 4 | (int(xq) & 15):02x}\n")
    with open(out / "captured.hex", "w") as handle:
        for word in range(len(captured) // 4):
            value = 0
            for lane in range(4):
                xi, xq = captured[4 * word + lane]
                value |= ((int(xq) & 15) << 4 | (int(xi) & 15)) << (8 * lane)
            handle.write(f"{value:08x}\n")
    memory = np.zeros(20480, dtype=np.int64)
    if args.four_ms:
        for chip in range(length):
            memory[320 * args.code_num + chip // 32] |= int(code[chip]) << (chip % 32)
    with open(out / "code_mem.hex", "w") as handle:
        for word in memory:
            handle.write(f"{int(word):08x}\n")
    with open(out / "case.txt", "w") as handle:
        fields = [len(window_i), args.lead, args.first, args.step, args.bins, args.blocks,
                  g1[0], g1[1], g1[2], g2[0], g2[1], g2[2],
                  result["peak_bin"], result["peak_phase"], result["peak"], result["second"],
                  result["noise"], expected_phase,
                  int(np.abs(np.round(args.doppler - args.first) / args.step)),
                  int(args.four_ms), int(args.four_ms), args.quarter, args.code_num] + result["sums"]
        fields += flags + [args.scale, args.second_lead]
        fields += [second[key] for key in ("peak_bin", "peak_phase", "peak", "second", "noise")]
        fields += second_flags
        handle.write(" ".join(str(value) for value in fields) + "\n")
    print("model", result, "expected phase", expected_phase)


if __name__ == "__main__":
    main()
