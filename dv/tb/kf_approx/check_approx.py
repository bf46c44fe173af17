#!/usr/bin/env python3
"""Checks the filter program's sin, cos, sinc and sinc slope, as the program computes them in
binary32, against float64 over their whole input ranges, and writes selfcheck.txt."""

import argparse
import math
import sys
from pathlib import Path

import numpy as np
import softfloatpy as sf

REPO = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(REPO / "rtl" / "kf"))
sys.path.insert(0, str(REPO / "dv" / "model"))

import kf_asm  # noqa: E402
from yfmodel import kalman, kf_isa  # noqa: E402

# Largest absolute errors, interface specification, section "Channel filter"
STATED = kalman.stated_errors()
# The sweep skips inputs, and a stated error must exceed the swept maximum by this much for them.
BETWEEN = 5e-8

SINC_SECTION = "SINC AND ITS SLOPE"
PHASE_SECTION = "SIN AND COS OF THE MEAN PHASE"
PI32 = np.float32(math.pi)  # the clamp of y in the program, just above pi
STRIDE = 8  # every eighth binary32 of the dense part of each range
DENSE_FROM = 2.0 ** -16  # below it every 4,096th binary32


# BINARY32 ARITHMETIC ON ARRAYS


def fma32(a, b, c):
    """a·b + c with one rounding to binary32, nearest even, elementwise.

    The product is exact in binary64, and the sum is rounded there with its exact error kept, so
    the only double rounding to undo is a binary64 sum that lands on a binary32 midpoint.
    """
    a, b, c = (np.asarray(v, dtype=np.float32).astype(np.float64) for v in (a, b, c))
    product = a * b
    total = product + c
    virtual = total - product
    error = (product - (total - virtual)) + (c - virtual)
    nearest = total.astype(np.float32)
    toward = np.nextafter(nearest, np.where(total > nearest, np.float32(np.inf), np.float32(-np.inf)))
    midpoint = (nearest.astype(np.float64) + toward.astype(np.float64)) / 2.0
    tie = (total == midpoint) & (error != 0.0)
    # on a tie the exact sum lies on the side of its error
    beyond = np.sign(error) == np.sign(toward.astype(np.float64) - total)
    return np.where(tie & beyond, toward, nearest).astype(np.float32)


def run_section(marks, words, heading, inputs, outputs):
    """Runs one section of the program on arrays. inputs and outputs name registers."""
    starts = [index for _, index, _ in marks]
    position = [name for name, _, _ in marks].index(heading)
    first, aliases = starts[position], marks[position][2]
    last = starts[position + 1] if position + 1 < len(marks) else len(words)
    size = len(next(iter(inputs.values())))
    reg = {}
    for name, value in inputs.items():
        reg[int(aliases[name][1:])] = np.broadcast_to(np.asarray(value, dtype=np.float32), (size,))
    for word in words[first:last]:
        ins = kf_isa.decode(word)
        if ins.op == kf_isa.OP_LDI:
            bits = np.array([ins.imm], dtype=np.uint32)
            value = np.broadcast_to(bits.view(np.float32), (size,))
        elif ins.op == kf_isa.OP_FMA:
            a = -reg[ins.src_a] if ins.neg_product else reg[ins.src_a]
            c = -reg[ins.src_c] if ins.neg_addend else reg[ins.src_c]
            value = fma32(a, reg[ins.src_b], c)
        elif ins.op == kf_isa.OP_F2I:
            value = np.rint(reg[ins.src_a]) + np.float32(0.0)  # small integers, as binary32 with +0
        elif ins.op == kf_isa.OP_I2F:
            value = reg[ins.src_a]
        else:
            raise ValueError(f"{heading}: opcode {ins.op} has no array form here")
        reg[ins.dst] = np.asarray(value, dtype=np.float32)
    return [reg[int(aliases[name][1:])] for name in outputs]


# SWEEPS


def binary32_range(low, high):
    """Binary32 values from low to high: every STRIDE-th from DENSE_FROM, sparser below, and the
    ends."""
    start = np.float32(DENSE_FROM).view(np.uint32)
    stop = np.float32(high).view(np.uint32)
    dense = np.arange(start, stop + 1, STRIDE, dtype=np.uint32)
    sparse = np.arange(np.float32(low).view(np.uint32), start, 4096, dtype=np.uint32)
    ends = np.array([np.float32(low).view(np.uint32), stop], dtype=np.uint32)
    return np.concatenate([sparse, dense, ends]).view(np.float32)


def chunks(values, size=1 << 21):
    for begin in range(0, len(values), size):
        yield values[begin:begin + size]


def sinc_reference(y):
    y = y.astype(np.float64)
    small = np.abs(y) < 1e-3
    safe = np.where(small, 1.0, y)
    y2 = y * y
    sinc = np.where(small, 1.0 - y2 / 6.0 + y2 * y2 / 120.0, np.sin(safe) / safe)
    slope = np.where(small, -y / 3.0 + y * y2 / 30.0 - y * y2 * y2 / 840.0,
                     (np.cos(safe) - np.sin(safe) / safe) / safe)
    return sinc, slope


# BIT-EXACT CHECK OF THE ARRAY ARITHMETIC


def softfloat_section(words, marks, heading, inputs, outputs):
    """The same section through the instruction-set simulator, for single inputs."""
    position = [name for name, _, _ in marks].index(heading)
    first, aliases = marks[position][1], marks[position][2]
    last = marks[position + 1][1]
    prog = [kf_isa.decode(word) for word in words[first:last]]
    registers = [0] * kf_isa.REGS
    for name, value in inputs.items():
        registers[int(aliases[name][1:])] = kf_isa.f32_bits(float(value))
    run = kf_isa.run_detail(prog, [0] * 16, [0] * 32, [0] * 32, registers=registers)
    return [run.registers[int(aliases[name][1:])] for name in outputs]


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", type=Path, required=True)
    parser.add_argument("--program", type=Path, default=REPO / "rtl" / "kf" / "filter.kasm")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    assembler = kf_asm.assemble_file(args.program)
    words, marks = assembler.words, assembler.marks
    constants = {"ONE": 1.0, "ZERO": 0.0}
    lines = []

    def check(passed, text):
        lines.append(f"{'PASS' if passed else 'FAIL'} {text}")
        print(lines[-1])

    # array arithmetic against softfloat on random inputs of both sections
    rng = np.random.default_rng(args.seed)
    samples = {SINC_SECTION: ("Y", rng.uniform(-math.pi, math.pi, 400), ["SS", "DS"]),
               PHASE_SECTION: ("PB", rng.uniform(-4.0, 4.0, 400), ["SNR", "CSR"])}
    for heading, (name, values, outputs) in samples.items():
        values = values.astype(np.float32)
        arrays = run_section(marks, words, heading, {name: values, **constants}, outputs)
        mismatches = 0
        for index, value in enumerate(values):
            exact = softfloat_section(words, marks, heading, {name: value, **constants}, outputs)
            for array, bits in zip(arrays, exact):
                mismatches += int(array[index].view(np.uint32)) != bits
        check(mismatches == 0, f"{heading}: array arithmetic matches the instruction-set "
              f"simulator on {len(values)} inputs ({mismatches} words differ)")

    # sinc and slope over 0 <= y <= pi, the clamp's value included; both are exactly even or odd
    worst = {"sinc": (0.0, 0.0), "slope": (0.0, 0.0)}
    count = 0
    for y in chunks(binary32_range(0.0, PI32)):
        sinc, slope = run_section(marks, words, SINC_SECTION, {"Y": y, **constants}, ["SS", "DS"])
        ref_sinc, ref_slope = sinc_reference(y)
        for name, seen, ref in (("sinc", sinc, ref_sinc), ("slope", slope, ref_slope)):
            error = np.abs(seen.astype(np.float64) - ref)
            index = int(np.argmax(error))
            if error[index] > worst[name][0]:
                worst[name] = (float(error[index]), float(y[index]))
        count += len(y)
    for name in ("sinc", "slope"):
        error, where = worst[name]
        check(error + BETWEEN <= STATED[name], f"{name}: largest error {error:.4e} at y = "
              f"{where:.9g} over {count} inputs, plus {BETWEEN:.0e}, stated {STATED[name]:.1e}")

    # sin and cos of 2 pi phi over 0 <= phi <= 1/2, which the exact reduction to the nearest
    # cycle reaches from any phi below 2^23; sin is exactly odd and cos even
    worst = {"sin": (0.0, 0.0), "cos": (0.0, 0.0)}
    count = 0
    for phi in chunks(binary32_range(0.0, 0.5)):
        sin, cos = run_section(marks, words, PHASE_SECTION, {"PB": phi, **constants}, ["SNR", "CSR"])
        angle = 2.0 * np.pi * phi.astype(np.float64)
        for name, seen, ref in (("sin", sin, np.sin(angle)), ("cos", cos, np.cos(angle))):
            error = np.abs(seen.astype(np.float64) - ref)
            index = int(np.argmax(error))
            if error[index] > worst[name][0]:
                worst[name] = (float(error[index]), float(phi[index]))
        count += len(phi)
    for name in ("sin", "cos"):
        error, where = worst[name]
        check(error + BETWEEN <= STATED[name], f"{name}: largest error {error:.4e} at phi = "
              f"{where:.9g} over {count} inputs, plus {BETWEEN:.0e}, stated {STATED[name]:.1e}")

    # the reduction is exact, so a phase a whole number of cycles away gives the same bits
    phi = binary32_range(0.0, 0.5)[::64]
    base = run_section(marks, words, PHASE_SECTION, {"PB": phi, **constants}, ["SNR", "CSR"])
    for cycles in (1.0, -3.0, 1024.0):
        moved = (phi.astype(np.float64) + cycles).astype(np.float32)
        # a tie at one half may round to either neighbouring cycle
        exact = (moved.astype(np.float64) - cycles == phi.astype(np.float64)) & (phi < 0.5)
        shifted = run_section(marks, words, PHASE_SECTION, {"PB": moved, **constants}, ["SNR", "CSR"])
        same = all(np.array_equal(a[exact].view(np.uint32), b[exact].view(np.uint32))
                   for a, b in zip(base, shifted))
        check(same and exact.sum() > 1000, f"sin and cos of phi + {cycles:g} equal those of phi "
              f"({int(exact.sum())} inputs)")

    args.out.mkdir(parents=True, exist_ok=True)
    (args.out / "selfcheck.txt").write_text("\n".join(lines) + "\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
