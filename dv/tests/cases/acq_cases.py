#!/usr/bin/env python3
import argparse
import math
import os
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

from yfmodel import acq, codes, signal  # noqa: E402
from yfmodel.lane import sample_rails  # noqa: E402

FS = signal.SAMPLE_RATE
MASK32 = 0xFFFFFFFF
SIGMA = 2.0  # noise per rail, in quantization steps
SNR_DB = -21.0  # per sample at 75 MS/s, against the noise of both rails
STREAM_MARGIN = 64  # windows played past the capture
REJ_RANGE = 0x06


def amplitude(snr_db):
    return math.sqrt(2 * SIGMA * SIGMA * 10 ** (snr_db / 10))


def write_stream(path, data):
    """Sixteen samples a line as one 128-bit hex word, sample 0 in the low byte."""
    padded = np.zeros(-(-len(data) // 16) * 16, dtype=np.uint8)
    padded[:len(data)] = data
    with open(path, "w") as out:
        for row in padded.reshape(-1, 16):
            out.write(bytes(row[::-1]).hex() + "\n")


class Trial:
    """One search: the signal, the command and the model's record."""

    def __init__(self, name, command, source, seed, generators=None, memory=None,
                 scale=acq.SCALE_RESET, time=0):
        self.name, self.command, self.source, self.seed = name, command, source, seed
        self.generators = generators or acq.Generators()
        self.memory = memory or {}
        self.scale = scale
        self.time = time

    def run(self, search_number):
        windows = -(-acq.DECIMATION_MODULUS * acq.FRAME * self.command.blocks
                    // acq.DECIMATION_STEP) + STREAM_MARGIN
        self.stream = signal.band_stream([self.source], windows, sigma=SIGMA, seed=self.seed)
        rail_i, rail_q = sample_rails(self.stream)
        scale = acq.Scale.from_word(self.scale)
        cap_i, cap_q, saturated, _ = acq.capture(rail_i, rail_q, self.command.blocks,
                                                 scale.capture)
        self.capture = acq.capture_words(cap_i, cap_q)
        self.result = acq.search(cap_i, cap_q, self.command, scale, self.generators, self.memory)
        self.emulated = acq.search(cap_i, cap_q, self.command, scale, self.generators,
                                   self.memory, fixed=True)
        self.record = acq.record_words(self.result, search_number, self.time, saturated)
        self.windows = windows

    def line(self):
        gens = self.generators
        fields = [self.name, str(self.windows), f"{self.time & MASK32:08x}",
                  f"{self.time >> 32 & MASK32:08x}", f"{self.scale:08x}"]
        fields += [f"{value:08x}" for value in (gens.g1_ctrl, gens.g1_state, gens.g2_ctrl,
                                                gens.g2_state)]
        fields += [f"{value & MASK32:08x}" for value in self.command.words()]
        fields.append(str(len(self.capture)))
        fields += [f"{value & MASK32:08x}" for value in self.record]
        fields.append(f"{min(self.result.runner_up(), MASK32):08x}")
        return " ".join(fields) + "\n"


def quarter_bound(value):
    """The testbench's bound on a quarter sum's difference from the float64 model."""
    return 0.01 * value + 32.0 * math.sqrt(value) + 1024.0


def emulation_margin(trial):
    """Largest difference between the float64 model and the fixed-point emulation over every
    total of the peak's bin and the four quarter sums, as a share of the testbench's bound."""
    model, emulated = trial.result, trial.emulated
    row = model.totals[model.bin_index].astype(np.float64)
    share = np.abs(emulated.totals[model.bin_index] - row) / (0.01 * row + 32 * np.sqrt(row) + 1024)
    worst = float(share.max())
    if trial.command.four_ms:
        fixed = acq.search_sums(emulated, model.bin_index, model.code_phase)
        for got, want in zip(fixed, model.quarter_sums):
            worst = max(worst, abs(got - want) / quarter_bound(want))
    return worst


def ca_source(prn, doppler, code_phase_chips, carrier_phase, snr_db=SNR_DB):
    code_rate = signal.L1_CHIP_RATE * (1 + doppler / signal.L1_CARRIER) / FS
    return signal.Source(chips=codes.ca_code(prn), code_rate=code_rate,
                         code_phase=code_phase_chips, carrier_freq=doppler / FS,
                         carrier_phase=carrier_phase, amplitude=amplitude(snr_db))


# CASES


def case_search(count, bins, blocks):
    """GPS L1 C/A on the Gold source at random Doppler and code phase, fixed seeds."""
    rng = np.random.default_rng(2027)
    step = 500
    first = -(bins // 2) * step
    trials = []
    for index in range(count):
        prn = 1 + index % 32
        # the signal stays half a bin inside the searched window
        doppler = float(rng.uniform(first + step / 2, first + (bins - 1) * step - step / 2))
        code_phase = float(rng.uniform(0, 1023))
        source = ca_source(prn, doppler, code_phase, float(rng.uniform()))
        command = acq.SearchCommand(first_bin=first, bin_step=step, bins=bins, blocks=blocks)
        generators = acq.Generators.from_lane(*codes.ca_generators(prn))
        time = (index + 1) << 32 | int(rng.integers(0, 1 << 32))
        trials.append(Trial(f"trial_{index}_prn{prn}", command, source, 500 + index,
                            generators=generators, time=time))
    return trials, {}, range_checks()


def case_e1_quarter():
    """A 4 ms memory code with BOC(1,1), searched for its second quarter over four blocks, with
    the code starting in each of the four blocks. Each start puts the quarter in another block, so
    another quarter sum must hold the peak. The start lies 100 to 600 samples into its block, so
    most of the quarter falls in one block, and a draw whose runner-up cell comes within 3% of the
    peak is drawn again, because these trials compare the quarter sums and not near ties."""
    code_num = 3
    chips = codes.e1_like_code(code_num)
    memory = {320 * code_num + index: word
              for index, word in enumerate(codes.chips_to_words(chips))}
    rng = np.random.default_rng(4092)
    trials = []
    for block in range(4):
        while True:
            doppler = float(rng.uniform(-1800, 1800))
            code_rate = signal.L1_CHIP_RATE * (1 + doppler / signal.L1_CARRIER) / FS
            first_window = (acq.FRAME * block + float(rng.uniform(100, 600))) \
                * acq.DECIMATION_MODULUS / acq.DECIMATION_STEP
            source = signal.Source(chips=chips, code_rate=code_rate,
                                   code_phase=-first_window * code_rate % len(chips),
                                   carrier_freq=doppler / FS, carrier_phase=float(rng.uniform()),
                                   amplitude=amplitude(-19.0), boc=True)
            command = acq.SearchCommand(code_num=code_num, memory=True, four_ms=True, quarter=1,
                                        first_bin=-2000, bin_step=500, bins=9, blocks=4)
            trial = Trial(f"e1_start_block{block}", command, source, 700 + block, memory=memory,
                          time=(block + 7) * 1000003)
            trial.run(block + 1)
            if trial.result.runner_up() <= 0.97 * trial.result.peak:
                break
        sums = trial.result.quarter_sums
        if sums.index(max(sums)) != (block + 1) % 4:
            raise SystemExit(f"{trial.name}: the model puts the quarter in sum "
                             f"{sums.index(max(sums))}, expected {(block + 1) % 4}")
        trials.append(trial)
    return trials, memory, []


def case_busy():
    """Two short searches, each followed by the status read once its record has been taken."""
    trials, _, checks = case_search(2, 3, 1)
    return trials, {}, checks


def range_checks():
    """Commands that the range check rejects, each with reason RANGE."""
    out = []
    for first, step, bins, blocks in ((0, 500, 0, 1), (0, 500, 256, 1), (0, 500, 10, 0),
                                      (0, 500, 10, 11), (0, 65536, 2, 1), (-2048001, 500, 5, 1),
                                      (2047999 - 4 * 500, 500, 6, 1)):
        command = acq.SearchCommand(first_bin=first, bin_step=step, bins=bins, blocks=blocks)
        assert acq.check_command(command) == REJ_RANGE
        out.append(command.words() + [REJ_RANGE])
    return out


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--case", required=True, choices=("search", "e1_quarter", "busy"))
    parser.add_argument("--trials", type=int, default=40)
    parser.add_argument("--bins", type=int, default=21)
    parser.add_argument("--blocks", type=int, default=1)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    if args.case == "search":
        trials, memory, checks = case_search(args.trials, args.bins, args.blocks)
    elif args.case == "busy":
        trials, memory, checks = case_busy()
    else:
        trials, memory, checks = case_e1_quarter()
    agree, worst = 0, 0.0
    with open(os.path.join(args.out, "trials.txt"), "w") as out:
        out.write(f"{len(trials)}\n")
        for number, trial in enumerate(trials, start=1):
            trial.run(number)
            out.write(trial.line())
            write_stream(os.path.join(args.out, f"windows_{number - 1}.hex"), trial.stream)
            with open(os.path.join(args.out, f"capture_{number - 1}.hex"), "w") as capture:
                capture.write("".join(f"{word:08x}\n" for word in trial.capture))
            result, emulated = trial.result, trial.emulated
            margin = emulation_margin(trial)
            same = (emulated.code_phase, emulated.bin_index) == (result.code_phase,
                                                                 result.bin_index)
            agree += int(same)
            worst = max(worst, margin)
            print(f"{trial.name}: code phase {result.code_phase}, Doppler {result.doppler} Hz, "
                  f"peak {result.peak}, runner-up {result.runner_up()}, second {result.second}, "
                  f"noise {result.noise_mean}, quarters {result.quarter_sums}; emulation "
                  f"{'agrees' if same else 'DIFFERS'}, {margin:.2f} of the bound")
    print(f"fixed-point emulation: same peak cell in {agree} of {len(trials)} trials, largest "
          f"difference {worst:.2f} of the quarter-sum bound")
    # the bound must hold the emulation's rounding with a margin of two, or it means nothing
    if worst > 0.5:
        print("the quarter-sum bound is too tight for the emulated pipelines")
        return 1
    with open(os.path.join(args.out, "memory.txt"), "w") as out:
        out.write("".join(f"{addr} {word:08x}\n" for addr, word in sorted(memory.items())))
    with open(os.path.join(args.out, "checks.txt"), "w") as out:
        out.write("".join(" ".join(f"{value & MASK32:08x}" for value in words) + "\n"
                          for words in checks))


if __name__ == "__main__":
    sys.exit(main())
