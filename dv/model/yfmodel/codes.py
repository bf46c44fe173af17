import numpy as np

# LANE GENERATOR


# Sequences already stepped in this run. A 128-channel scenario asks for the same generators
# thousands of times, and the bit loop below is slow.
_SEQUENCES = {}


def lfsr_sequence(mask, length, init, reload, count):
    """Output bits of one lane generator for chips 0 to count-1 of a period."""
    key = (mask, length, init, reload, count)
    if key not in _SEQUENCES:
        _SEQUENCES[key] = _step_lfsr(*key)
    return _SEQUENCES[key].copy()


def _step_lfsr(mask, length, init, reload, count):
    out = np.zeros(count, dtype=np.uint8)
    if length == 0:
        return out
    width_mask = (1 << length) - 1
    mask &= width_mask
    start = init & width_mask
    state = start
    since_load = 0
    for chip in range(count):
        if reload and since_load == reload:
            state = start
            since_load = 0
        out[chip] = (state >> (length - 1)) & 1
        feedback = bin(state & mask).count("1") & 1
        state = ((state << 1) | feedback) & width_mask
        since_load += 1
    return out


def gold_chips(g1, g2, code_len):
    """Chips of one period for two generators given as (mask, length, init, reload)."""
    return lfsr_sequence(*g1, code_len) ^ lfsr_sequence(*g2, code_len)


def memory_chips(memory, code_num, code_len):
    """Chips of memory code n, bit j mod 32 of word 320 n + j div 32."""
    base = 320 * code_num
    chips = np.zeros(code_len, dtype=np.uint8)
    for j in range(code_len):
        word = memory.get(base + j // 32, 0)
        chips[j] = (word >> (j % 32)) & 1
    return chips


def chips_to_words(chips):
    """Pack chips into 32-bit code-memory words, chip j in bit j mod 32."""
    count = (len(chips) + 31) // 32
    padded = np.zeros(count * 32, dtype=np.uint64)
    padded[: len(chips)] = chips
    weights = np.uint64(1) << np.arange(32, dtype=np.uint64)
    return [int(w) for w in (padded.reshape(count, 32) * weights).sum(axis=1)]


# GPS L1 C/A

CA_G1_MASK = 0x204
CA_G2_MASK = 0x3A6
CA_LENGTH = 1023

# G2 delay in chips and first ten chips in octal, per PRN 1 to 32
CA_G2_DELAY = [5, 6, 7, 8, 17, 18, 139, 140, 141, 251, 252, 254, 255, 256, 257, 258,
               469, 470, 471, 472, 473, 474, 509, 512, 513, 514, 515, 516, 859, 860, 861, 862]
CA_FIRST_CHIPS_OCTAL = [0o1440, 0o1620, 0o1710, 0o1744, 0o1133, 0o1455, 0o1131, 0o1454,
                        0o1626, 0o1504, 0o1642, 0o1750, 0o1764, 0o1772, 0o1775, 0o1776,
                        0o1156, 0o1467, 0o1633, 0o1715, 0o1746, 0o1763, 0o1063, 0o1706,
                        0o1743, 0o1761, 0o1770, 0o1774, 0o1127, 0o1453, 0o1625, 0o1712]


def ca_g2_init(prn):
    """G2 state whose output is the all-ones G2 sequence delayed by the PRN's delay."""
    delay = CA_G2_DELAY[prn - 1]
    state = 0x3FF
    for _ in range(CA_LENGTH - delay):
        feedback = bin(state & CA_G2_MASK).count("1") & 1
        state = ((state << 1) | feedback) & 0x3FF
    return state


def ca_generators(prn):
    g1 = (CA_G1_MASK, 10, 0x3FF, 0)
    g2 = (CA_G2_MASK, 10, ca_g2_init(prn), 0)
    return g1, g2


def ca_code(prn):
    g1, g2 = ca_generators(prn)
    return gold_chips(g1, g2, CA_LENGTH)


# GPS L5

L5_XA_MASK = 0x1B00  # stages 9, 10, 12, 13
L5_XB_MASK = 0x18ED  # stages 1, 3, 4, 6, 7, 8, 12, 13
L5_LENGTH = 10230
L5_XA_RELOAD = 8190

# XB initial state, stages 1 to 13 left to right
L5_XB_INIT_I = {1: "0101011100100", 2: "1100000110101", 3: "0100000001000", 4: "1011000100110"}
L5_XB_INIT_Q = {1: "1001011001100", 2: "0100011110110", 3: "1111000100011", 4: "0011101101010"}


def _stages_to_state(text):
    return sum(int(bit) << index for index, bit in enumerate(text))


def l5_generators(prn, component="I"):
    table = L5_XB_INIT_I if component == "I" else L5_XB_INIT_Q
    xa = (L5_XA_MASK, 13, 0x1FFF, L5_XA_RELOAD)
    xb = (L5_XB_MASK, 13, _stages_to_state(table[prn]), 0)
    return xa, xb


def l5_code(prn, component="I"):
    xa, xb = l5_generators(prn, component)
    return gold_chips(xa, xb, L5_LENGTH)


# SECONDARY CODES

NH10 = np.array([int(c) for c in "0000110101"], dtype=np.uint8)
NH20 = np.array([int(c) for c in "00000100110101001110"], dtype=np.uint8)
CS25 = np.array([int(c) for c in "0011100000001010110110010"], dtype=np.uint8)


# E1-LIKE MEMORY CODES

E1_LENGTH = 4092


def e1_like_code(number, seed=0xE1):
    """Random 4,092-chip code standing in for an E1 memory code (the real tables are not kept here)."""
    rng = np.random.default_rng([seed, number])
    return rng.integers(0, 2, E1_LENGTH, dtype=np.uint8)


# LANE PARAMETER WORDS


def code_word(code_len, code_num=0, memory=False, boc=False, band=0):
    return (code_len & 0x3FFF) | (code_num & 0x3F) << 14 | int(memory) << 20 \
        | int(boc) << 21 | (band & 1) << 22


def gen_ctrl_word(mask, length):
    return (mask & 0x3FFF) | (length & 0xF) << 14


def gen_state_word(init, reload):
    return (init & 0x3FFF) | (reload & 0x3FFF) << 14


def taps_words(ve, e, p, l, vl):
    def field(value):
        return value & 0x3FF
    return field(ve) | field(e) << 10 | field(p) << 20, field(l) | field(vl) << 10


def frame_word(n, m, sec_len=1, period=0, block=0, sec=0):
    return (n & 0x1F) | (m & 7) << 5 | (sec_len & 0x7F) << 8 | (period & 0x1F) << 15 \
        | (block & 7) << 20 | (sec & 0x7F) << 23


def gold_lane_words(g1, g2, code_len, band=0):
    """Words 0x00 to 0x04 for a Gold-source code."""
    return {
        0x00: code_word(code_len, band=band),
        0x01: gen_ctrl_word(g1[0], g1[1]),
        0x02: gen_state_word(g1[2], g1[3]),
        0x03: gen_ctrl_word(g2[0], g2[1]),
        0x04: gen_state_word(g2[2], g2[3]),
    }


def ca_lane_words(prn, code_len=CA_LENGTH):
    g1, g2 = ca_generators(prn)
    return gold_lane_words(g1, g2, code_len, band=0)


def l5_lane_words(prn, component="I", code_len=L5_LENGTH):
    xa, xb = l5_generators(prn, component)
    return gold_lane_words(xa, xb, code_len, band=1)


def memory_lane_words(code_num, code_len, boc=False, band=0):
    return {
        0x00: code_word(code_len, code_num, memory=True, boc=boc, band=band),
        0x01: 0,
        0x02: 0,
        0x03: 0,
        0x04: 0,
    }


# CHECKS


def first_chips_octal(chips, count=10):
    value = 0
    for bit in chips[:count]:
        value = (value << 1) | int(bit)
    return value


def periodic_cross_correlation(a, b):
    """Periodic correlation of two 0/1 codes as +1/-1, for every lag."""
    sa = 1.0 - 2.0 * a.astype(np.float64)
    sb = 1.0 - 2.0 * b.astype(np.float64)
    return np.rint(np.fft.ifft(np.fft.fft(sa) * np.conj(np.fft.fft(sb))).real).astype(np.int64)
