"""Instruction-set simulator of the Kalman engine, bit-exact in binary32.

    prog = kf_isa.load("rtl/kf/filter.kasm")       # or rtl/kf/yf_kf_program_pkg.sv
    out_words, new_state = kf_isa.run(prog, in_words, prm_words, state_words)

Words are 32-bit patterns: 16 inputs, 32 parameter words and 32 state words in, 16 result words
and 32 state words out. run_detail() also returns the sticky FP_FLAGS bits and the registers,
which start at zero. input_words() and param_words() build the inputs from Python numbers.
result() gives the filter_result_t fields and the covariance diagonal, and result_bits() the packed
filter_result_t of yf_pkg.
"""

import re
import struct
import sys
from dataclasses import dataclass
from fractions import Fraction
from pathlib import Path

import softfloatpy as sf

REPO = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(REPO / "rtl" / "kf"))
import kf_asm  # noqa: E402

MASK32 = 0xFFFFFFFF
CANONICAL_NAN = 0x7FC00000
REGS = 64
IN_WORDS = 16
PRM_WORDS = 32
STATE_WORDS = 32
OUT_WORDS = 16

# FP_FLAGS bits
FLAG_INVALID = 1
FLAG_DIV_ZERO = 2
FLAG_OVERFLOW = 4
FLAG_UNDERFLOW = 8

# PARAMETER WORDS
PRM_CTRL = 0x00
PRM_SHAPE = 0x01
PRM_ISO_COUNT = 0x02
PRM_DATA = 0x03
PRM_TS = 0x04
PRM_CAR_FREQ = 0x05
PRM_BETA = 0x06
PRM_H0 = 0x07
PRM_HM2 = 0x08
PRM_Q_RATE = 0x09
PRM_Q_AMP = 0x0A
PRM_Q_CODE = 0x0B
PRM_R20 = 0x0C
PRM_GATE = 0x0D
PRM_E_OFFSET = 0x0E
PRM_L_OFFSET = 0x0F
PRM_A_INIT = 0x10
PRM_P0 = 0x11  # five words, A first
INTEGER_PARAMS = {"CTRL": PRM_CTRL, "SHAPE": PRM_SHAPE, "ISO_COUNT": PRM_ISO_COUNT, "DATA": PRM_DATA}
FLOAT_PARAMS = {"TS": PRM_TS, "CAR_FREQ": PRM_CAR_FREQ, "BETA": PRM_BETA, "H0": PRM_H0,
                "HM2": PRM_HM2, "Q_RATE": PRM_Q_RATE, "Q_AMP": PRM_Q_AMP, "Q_CODE": PRM_Q_CODE,
                "R20": PRM_R20, "GATE": PRM_GATE, "E_OFFSET": PRM_E_OFFSET,
                "L_OFFSET": PRM_L_OFFSET, "A_INIT": PRM_A_INIT, "P0_A": PRM_P0, "P0_CODE": PRM_P0 + 1,
                "P0_PHASE": PRM_P0 + 2, "P0_FREQ": PRM_P0 + 3, "P0_RATE": PRM_P0 + 4}

# RESULT WORDS
OUT_PHASE_STEP = 0
OUT_FREQ_STEP = 1
OUT_STATE = 2
OUT_FAIL = 7
OUT_FAIL_RUN = 8
OUT_ISOLATED = 9
OUT_DIAG = 10
OUT_NEW_ISOLATION = 15

OP_NOP, OP_FMA, OP_DIV, OP_CLE, OP_CLT, OP_SEL, OP_ABS = range(7)
OP_I2F, OP_F2I, OP_LDI, OP_LD, OP_ST, OP_OUT = range(7, 13)


# CONVERSIONS


def f32_bits(value):
    """Rounds a Python number (int, float or Fraction) to binary32 bits, nearest even."""
    if not isinstance(value, (int, Fraction)):
        value = float(value)
    if isinstance(value, float):
        if value != value:
            return CANONICAL_NAN
        if value in (float("inf"), float("-inf")):
            return 0x7F800000 if value > 0 else 0xFF800000
        if value == 0:
            return 0x80000000 if str(value).startswith("-") else 0
    return kf_asm.float32_bits(Fraction(value))


def bits_f32(bits):
    """The value of binary32 bits as a Python float."""
    return struct.unpack(">f", struct.pack(">I", bits & MASK32))[0]


def signed32(bits):
    bits &= MASK32
    return bits - (1 << 32) if bits >> 31 else bits


def _sf(bits):
    return sf.Float32.from_bytes((bits & MASK32).to_bytes(4, "big"))


def _bits(value):
    return int.from_bytes(value.to_bytes(), "big")


def _canon(bits):
    if (bits & 0x7F800000) == 0x7F800000 and bits & 0x7FFFFF:
        return CANONICAL_NAN
    return bits


def _is_nan(bits):
    return (bits & 0x7F800000) == 0x7F800000 and bool(bits & 0x7FFFFF)


# PROGRAM


@dataclass
class Instruction:
    op: int
    dst: int
    src_a: int
    src_b: int
    src_c: int
    neg_product: int
    neg_addend: int
    imm: int


def decode(word):
    return Instruction(op=word >> 60 & 0xF, dst=word >> 54 & 0x3F, src_a=word >> 48 & 0x3F,
                       src_b=word >> 42 & 0x3F, src_c=word >> 36 & 0x3F,
                       neg_product=word >> 35 & 1, neg_addend=word >> 34 & 1, imm=word & MASK32)


def load(path):
    """Program from a .kasm source or from the generated package."""
    path = Path(path)
    if path.suffix == ".sv":
        words = [int(match, 16) for match in re.findall(r"64'h([0-9a-fA-F]{16})", path.read_text())]
        if not words:
            raise ValueError(f"{path}: no program words")
    else:
        words = kf_asm.assemble_file(path).words
    return [decode(word) for word in words]


# EXECUTION


@dataclass
class Run:
    out: list
    state: list
    flags: int
    registers: list


def _flags():
    raised = sf.get_exception_flags()
    flags = 0
    if raised & sf.ExceptionFlag.INVALID:
        flags |= FLAG_INVALID
    if raised & sf.ExceptionFlag.INFINITE:
        flags |= FLAG_DIV_ZERO
    if raised & sf.ExceptionFlag.OVERFLOW:
        flags |= FLAG_OVERFLOW
    if raised & sf.ExceptionFlag.UNDERFLOW:
        flags |= FLAG_UNDERFLOW
    return flags


def run_detail(prog, in_words, prm_words, state_words, registers=None):
    if len(in_words) != IN_WORDS or len(prm_words) != PRM_WORDS or len(state_words) != STATE_WORDS:
        raise ValueError("expected 16 input, 32 parameter and 32 state words")
    sf.set_rounding_mode(sf.RoundingMode.NEAR_EVEN)
    sf.set_tininess_mode(sf.TininessMode.AFTER_ROUNDING)
    spaces = [list(in_words), list(prm_words), list(state_words)]
    state = spaces[2]
    reg = list(registers) if registers is not None else [0] * REGS
    out = [0] * OUT_WORDS
    flags = 0

    for ins in prog:
        op = ins.op
        a, b, c = reg[ins.src_a], reg[ins.src_b], reg[ins.src_c]
        if op == OP_NOP:
            continue
        if op in (OP_FMA, OP_DIV, OP_F2I):
            sf.set_exception_flags(0)
        if op == OP_FMA:
            a ^= ins.neg_product << 31
            c ^= ins.neg_addend << 31
            value = _canon(_bits(sf.f32_mul_add(_sf(a), _sf(b), _sf(c))))
        elif op == OP_DIV:
            value = _canon(_bits(sf.f32_div(_sf(a), _sf(b))))
        elif op == OP_CLE:
            value = 0x3F800000 if sf.f32_le_quiet(_sf(a), _sf(b)) else 0
        elif op == OP_CLT:
            value = 0x3F800000 if sf.f32_lt_quiet(_sf(a), _sf(b)) else 0
        elif op == OP_SEL:
            value = b if a else c
        elif op == OP_ABS:
            value = _canon(a & 0x7FFFFFFF)
        elif op == OP_I2F:
            value = _bits(sf.i32_to_f32(sf.Int32.from_int(signed32(a))))
        elif op == OP_F2I:
            if _is_nan(a):
                sf.f32_to_i32(_sf(a), sf.RoundingMode.NEAR_EVEN, True)
                value = 0
            else:
                value = sf.f32_to_i32(_sf(a), sf.RoundingMode.NEAR_EVEN, True).to_int() & MASK32
        elif op == OP_LDI:
            value = ins.imm
        elif op == OP_LD:
            space, word = ins.imm >> 8 & 3, ins.imm & 0xFF
            value = spaces[space][word]
        elif op == OP_ST:
            state[ins.imm & 0xFF] = a
            continue
        elif op == OP_OUT:
            out[ins.imm & 0xFF] = a
            continue
        else:
            raise ValueError(f"undefined opcode {op}")
        if op in (OP_FMA, OP_DIV, OP_F2I):
            flags |= _flags()
        reg[ins.dst] = value & MASK32
    return Run(out=out, state=state, flags=flags, registers=reg)


def run(prog, in_words, prm_words, state_words):
    result = run_detail(prog, in_words, prm_words, state_words)
    return result.out, result.state


# WORD HELPERS


def input_words(sums, samples, periods, reload, step_loaded=False, set_loaded=False, load_age=0):
    """Input words from the six integer interval sums (E I, E Q, P I, P Q, L I, L Q).

    step_loaded, set_loaded and load_age are the item's load fields, clear by default as in an
    item that does not set them.
    """
    words = [f32_bits(int(value)) for value in sums]
    words += [f32_bits(int(samples)), f32_bits(int(periods)), 0x3F800000 if reload else 0,
              0x3F800000 if step_loaded else 0, 0x3F800000 if set_loaded else 0,
              f32_bits(int(load_age))]
    return words + [0] * (IN_WORDS - len(words))


def param_words(values):
    """Bank words from a dict of the word names (CTRL, SHAPE, TS, ...) to numbers.

    P0 may also be given as a list of the five initial variances.
    """
    words = [0] * PRM_WORDS
    for name, value in values.items():
        if name in INTEGER_PARAMS:
            words[INTEGER_PARAMS[name]] = int(value) & MASK32
        elif name in FLOAT_PARAMS:
            words[FLOAT_PARAMS[name]] = f32_bits(value)
        elif name == "P0":
            for index, element in enumerate(value):
                words[PRM_P0 + index] = f32_bits(element)
        else:
            raise KeyError(f"unknown filter parameter {name}")
    return words


def result(out_words):
    """The filter_result_t fields (state as binary32 bits) and the covariance diagonal."""
    return {
        "kalman": 1,
        "isolated": out_words[OUT_ISOLATED] & 1,
        "new_isolation": out_words[OUT_NEW_ISOLATION] & 1,
        "fail": out_words[OUT_FAIL] & 0x3F,
        "fail_run": out_words[OUT_FAIL_RUN] & 0xFF,
        "phase_step": signed32(out_words[OUT_PHASE_STEP]),
        "freq_step": signed32(out_words[OUT_FREQ_STEP]),
        "state": list(out_words[OUT_STATE:OUT_STATE + 5]),
        "diag": list(out_words[OUT_DIAG:OUT_DIAG + 5]),
    }


def result_bits(out_words, kalman=1):
    """The packed filter_result_t, kalman first and state word A in the lowest 32 bits."""
    fields = result(out_words)
    value = kalman & 1
    for field, width in (("isolated", 1), ("new_isolation", 1), ("fail", 6), ("fail_run", 8),
                         ("phase_step", 32), ("freq_step", 32)):
        value = value << width | (fields[field] & ((1 << width) - 1))
    for word in reversed(fields["state"]):
        value = value << 32 | word
    return value
