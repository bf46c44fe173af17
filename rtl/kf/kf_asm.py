#!/usr/bin/env python3
"""Assembles a Kalman engine microprogram into the constant table package yf_kf_program_pkg."""

import argparse
import os
import re
import sys
from fractions import Fraction
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "common"))
from verible_form import verible_form  # noqa: E402

# INSTRUCTION FORMAT
OPCODES = {
    "nop": 0, "fma": 1, "div": 2, "cle": 3, "clt": 4, "sel": 5, "abs": 6,
    "i2f": 7, "f2i": 8, "ldi": 9, "ld": 10, "st": 11, "out": 12,
}
REGS = 64
MAX_PROGRAM = 2048
DIV_TURNS = 2
SPACES = {"in": (0, 16), "prm": (1, 32), "state": (2, 32)}
OUT_WORDS = 16

OP_SHIFT = 60
DST_SHIFT = 54
SRC_A_SHIFT = 48
SRC_B_SHIFT = 42
SRC_C_SHIFT = 36
NEG_PRODUCT_SHIFT = 35
NEG_ADDEND_SHIFT = 34

REPO = Path(__file__).resolve().parents[2]


class AsmError(Exception):
    def __init__(self, line, message):
        super().__init__(f"line {line}: {message}")


def float32_bits(value):
    """Rounds an exact rational to binary32, nearest even."""
    value = Fraction(value)
    sign = 0x80000000 if value < 0 else 0
    magnitude = abs(value)
    if magnitude == 0:
        return sign
    exponent = magnitude.numerator.bit_length() - magnitude.denominator.bit_length()
    if Fraction(2) ** exponent > magnitude:
        exponent -= 1
    exponent = max(exponent, -126)
    quantum = Fraction(2) ** (exponent - 23)
    scaled = magnitude / quantum
    mantissa = scaled.numerator // scaled.denominator
    remainder = scaled - mantissa
    if remainder > Fraction(1, 2) or (remainder == Fraction(1, 2) and mantissa & 1):
        mantissa += 1
    if mantissa == 1 << 24:
        mantissa >>= 1
        exponent += 1
    if exponent > 127:
        return sign | 0x7F800000
    if mantissa < 1 << 23:
        return sign | mantissa
    return sign | ((exponent + 127) << 23) | (mantissa & 0x7FFFFF)


def literal_bits(text, line):
    text = text.strip()
    if re.fullmatch(r"[+-]?0[xX][0-9a-fA-F]+", text):
        if text[0] in "+-":
            raise AsmError(line, f"raw bits take no sign: '{text}'")
        bits = int(text, 16)
        if bits >> 32:
            raise AsmError(line, f"raw bits wider than 32: '{text}'")
        return bits
    lowered = text.lower()
    if lowered in ("inf", "+inf", "-inf"):
        return 0xFF800000 if lowered[0] == "-" else 0x7F800000
    try:
        value = Fraction(text)
    except ValueError:
        raise AsmError(line, f"bad literal '{text}'") from None
    bits = float32_bits(value)
    if text.startswith("-") and value == 0:
        bits = 0x80000000
    return bits


class Assembler:
    def __init__(self):
        self.aliases = {}
        self.constants = {}
        self.words = []
        self.sources = []
        self.sections = []
        self.marks = []  # heading, first instruction and register names of every section

    def register(self, text, line):
        text = self.aliases.get(text.strip(), text.strip())
        match = re.fullmatch(r"r(\d+)", text)
        if not match or int(match.group(1)) >= REGS:
            raise AsmError(line, f"bad register '{text}'")
        return int(match.group(1))

    def word_number(self, text, limit, line):
        text = self.constants.get(text.strip(), text.strip())
        try:
            number = int(text, 0)
        except ValueError:
            raise AsmError(line, f"bad word number '{text}'") from None
        if not 0 <= number < limit:
            raise AsmError(line, f"word {number} out of range 0 to {limit - 1}")
        return number

    def memory(self, text, line):
        match = re.fullmatch(r"(\w+)\s*\[\s*([^\]]+?)\s*\]", text.strip())
        if not match or match.group(1) not in SPACES:
            raise AsmError(line, f"bad memory operand '{text}'")
        space, limit = SPACES[match.group(1)]
        return space, self.word_number(match.group(2), limit, line), match.group(1)

    def directive(self, fields, line):
        if len(fields) != 3:
            raise AsmError(line, f"{fields[0]} takes a name and a value")
        name, value = fields[1], fields[2]
        if not re.fullmatch(r"[A-Za-z_]\w*", name) or re.fullmatch(r"r\d+", name):
            raise AsmError(line, f"bad name '{name}'")
        if name in self.constants or (fields[0] == ".equ" and name in self.aliases):
            raise AsmError(line, f"'{name}' is already defined")
        # A register alias can be given again further down, so registers can be reused by name
        if fields[0] == ".reg":
            self.aliases[name] = f"r{self.register(value, line)}"
        elif fields[0] == ".equ":
            self.constants[name] = self.constants.get(value, value)
        else:
            raise AsmError(line, f"unknown directive '{fields[0]}'")

    def instruction(self, mnemonic, operands, line):
        if mnemonic not in OPCODES:
            raise AsmError(line, f"unknown mnemonic '{mnemonic}'")
        op = OPCODES[mnemonic]
        dst = src_a = src_b = src_c = 0
        neg_product = neg_addend = 0
        imm = 0
        reads = []
        arity = {"nop": 0, "fma": 4, "div": 3, "cle": 3, "clt": 3, "sel": 4, "abs": 2,
                 "i2f": 2, "f2i": 2, "ldi": 2, "ld": 2, "st": 2, "out": 2}[mnemonic]
        if len(operands) != arity:
            raise AsmError(line, f"{mnemonic} takes {arity} operands, not {len(operands)}")

        if mnemonic == "fma":
            dst = self.register(operands[0], line)
            if operands[1].startswith("-"):
                neg_product = 1
                operands[1] = operands[1][1:].strip()
            if operands[3].startswith("-"):
                neg_addend = 1
                operands[3] = operands[3][1:].strip()
            src_a = self.register(operands[1], line)
            src_b = self.register(operands[2], line)
            src_c = self.register(operands[3], line)
            reads = [src_a, src_b, src_c]
        elif mnemonic in ("div", "cle", "clt"):
            dst = self.register(operands[0], line)
            src_a = self.register(operands[1], line)
            src_b = self.register(operands[2], line)
            reads = [src_a, src_b]
        elif mnemonic == "sel":
            dst = self.register(operands[0], line)
            src_a = self.register(operands[1], line)
            src_b = self.register(operands[2], line)
            src_c = self.register(operands[3], line)
            reads = [src_a, src_b, src_c]
        elif mnemonic in ("abs", "i2f", "f2i"):
            dst = self.register(operands[0], line)
            src_a = self.register(operands[1], line)
            reads = [src_a]
        elif mnemonic == "ldi":
            dst = self.register(operands[0], line)
            imm = literal_bits(self.constants.get(operands[1], operands[1]), line)
        elif mnemonic == "ld":
            dst = self.register(operands[0], line)
            space, word, _ = self.memory(operands[1], line)
            imm = space << 8 | word
        elif mnemonic == "st":
            space, word, name = self.memory(operands[0], line)
            if name != "state":
                raise AsmError(line, "st writes the channel state only")
            src_a = self.register(operands[1], line)
            imm = SPACES["state"][0] << 8 | word
            reads = [src_a]
        elif mnemonic == "out":
            imm = self.word_number(operands[0], OUT_WORDS, line)
            src_a = self.register(operands[1], line)
            reads = [src_a]

        writes = mnemonic not in ("nop", "st", "out")
        word = (op << OP_SHIFT | dst << DST_SHIFT | src_a << SRC_A_SHIFT | src_b << SRC_B_SHIFT
                | src_c << SRC_C_SHIFT | neg_product << NEG_PRODUCT_SHIFT
                | neg_addend << NEG_ADDEND_SHIFT | imm)
        return word, reads, dst if writes else None

    def assemble(self, text):
        written = set()
        self.unset_reads = []
        for number, raw in enumerate(text.splitlines(), start=1):
            code, _, comment = raw.partition("#")
            # A comment line in capitals starts a section of the slot count
            heading = comment.strip()
            if not code.strip() and heading and heading == heading.upper() and re.search(r"[A-Z]", heading):
                self.sections.append([heading, 0, 0])
                self.marks.append((heading, len(self.words), dict(self.aliases)))
            code = code.strip()
            if not code:
                continue
            mnemonic, _, rest = code.replace("\t", " ").partition(" ")
            mnemonic = mnemonic.lower()
            if mnemonic.startswith("."):
                self.directive(code.split(), number)
                continue
            operands = [field.strip() for field in rest.split(",")] if rest.strip() else []
            word, reads, dst = self.instruction(mnemonic, operands, number)
            for register in reads:
                if register not in written:
                    self.unset_reads.append((number, register))
            if dst is not None:
                written.add(dst)
            self.words.append(word)
            self.sources.append(code)
            if not self.sections:
                self.sections.append(["(start)", 0, 0])
            self.sections[-1][1] += 1
            self.sections[-1][2] += 1 + (DIV_TURNS if mnemonic == "div" else 0)
            if self.slots() > MAX_PROGRAM:
                raise AsmError(number, f"program exceeds {MAX_PROGRAM} issue slots")
        if not self.words:
            raise AsmError(0, "no instructions")
        self.registers = sorted(written)
        return self.words

    def divides(self):
        return sum(1 for word in self.words if word >> OP_SHIFT == OPCODES["div"])

    def slots(self):
        return len(self.words) + DIV_TURNS * self.divides()


def source_name(path):
    resolved = Path(path).resolve()
    try:
        return resolved.relative_to(REPO).as_posix()
    except ValueError:
        return os.path.normpath(path)


def package_text(assembler, source):
    lines = [
        f"// Filter microprogram, generated by rtl/kf/kf_asm.py from {source_name(source)}; do not edit.",
        "package yf_kf_program_pkg;",
        "",
        "  import yf_kf_pkg::*;",
        "",
        f"  localparam int unsigned PROGRAM_LENGTH = {len(assembler.words)};",
        "",
        "  localparam logic [63:0] PROGRAM[PROGRAM_LENGTH] = '{",
    ]
    last = len(assembler.words) - 1
    for index, (word, code) in enumerate(zip(assembler.words, assembler.sources)):
        separator = "" if index == last else ","
        lines.append(f"    64'h{word:016x}{separator}  // {index:4d} {code}")
    lines += ["  };", "", "endpackage", ""]
    return "\n".join(lines)


def assemble_file(path):
    assembler = Assembler()
    assembler.assemble(Path(path).read_text())
    return assembler


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("source")
    parser.add_argument("-o", "--output", help="package to write")
    parser.add_argument("--check", metavar="FILE", help="fail when FILE differs from the assembled package")
    parser.add_argument("-q", "--quiet", action="store_true", help="print the totals only")
    args = parser.parse_args()

    try:
        assembler = assemble_file(args.source)
    except AsmError as error:
        print(f"{args.source}: {error}", file=sys.stderr)
        return 1
    except OSError as error:
        print(error, file=sys.stderr)
        return 1

    for number, register in assembler.unset_reads:
        print(f"{args.source}: line {number}: warning: r{register} is read before it is written",
              file=sys.stderr)
    if not args.quiet:
        for name, count, slots in assembler.sections:
            print(f"  {slots:5d} slots {count:5d} instructions  {name}")
    print(f"{len(assembler.words)} instructions, {assembler.divides()} divides, "
          f"{assembler.slots()} issue slots of {MAX_PROGRAM}, "
          f"{len(assembler.registers)} registers written")

    text = verible_form(package_text(assembler, args.source))
    status = 0
    if args.output:
        Path(args.output).write_text(text)
    if args.check:
        try:
            committed = Path(args.check).read_text()
        except OSError as error:
            print(error, file=sys.stderr)
            return 1
        if committed != text:
            print(f"{args.check} differs from what {args.source} assembles to", file=sys.stderr)
            status = 1
        else:
            print(f"{args.check} matches {args.source}")
    return status


if __name__ == "__main__":
    sys.exit(main())
