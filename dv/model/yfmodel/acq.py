import math
from dataclasses import dataclass, field

import numpy as np

from . import codes, fft_fixed

MASK32 = 0xFFFFFFFF
FRAME = 4096  # captured samples per millisecond block
DECIMATION_MODULUS = 9375
DECIMATION_STEP = 512
CAPTURE_WORDS = 10240
FREQ_CONSTANT = 68719477  # 2^48 / 4,096,000, rounded
REPLICA_AMPLITUDE = 128
EXCLUSION = 5  # code phases around the peak left out of the second peak
SCALE_RESET = 0x070B0002
CLASS_ACQUISITION = 3

FLAG_FOUR_MS = 1 << 0
FLAG_CAPTURE_SAT = 1 << 1
FLAG_RQ_SAT = 1 << 2
FLAG_SUM_SAT = 1 << 3


def rq(value, shift, width):
    """Round half up by a right shift and saturate to the symmetric width, on integer arrays.

    Returns the values and whether any saturated."""
    value = np.asarray(value, dtype=np.int64)
    if shift:
        value = (value + (1 << (shift - 1))) >> shift
    limit = (1 << (width - 1)) - 1
    return np.clip(value, -limit, limit), bool(np.any(np.abs(value) > limit))


def rq_float(value, shift, width):
    """rq on float64 values, the stand-in for the pipelines' exact integers."""
    value = np.floor((np.asarray(value, dtype=np.float64) + (2.0 ** (shift - 1) if shift else 0.0))
                     / 2.0 ** shift)
    limit = float((1 << (width - 1)) - 1)
    return np.clip(value, -limit, limit), bool(np.any(np.abs(value) > limit))


def _round_away(value):
    return int(math.floor(abs(value) + 0.5)) * (1 if value >= 0 else -1)


SINE_INDEX = np.arange(64)
TABLE_COS = np.array([_round_away(31 * math.cos(2 * math.pi * (i + 0.5) / 64)) for i in SINE_INDEX],
                     dtype=np.int64)
TABLE_SIN = np.array([_round_away(31 * math.sin(2 * math.pi * (i + 0.5) / 64)) for i in SINE_INDEX],
                     dtype=np.int64)


@dataclass
class Scale:
    capture: int = 2
    spectrum: int = 0
    product: int = 11
    correlation: int = 7

    @classmethod
    def from_word(cls, word):
        return cls(word & 7, (word >> 8) & 0xF, (word >> 16) & 0x1F, (word >> 24) & 0xF)

    def word(self):
        return self.capture | self.spectrum << 8 | self.product << 16 | self.correlation << 24


@dataclass
class SearchCommand:
    code_num: int = 0
    memory: bool = False
    four_ms: bool = False
    quarter: int = 0
    first_bin: int = 0  # Hz
    bin_step: int = 500  # Hz
    bins: int = 1
    blocks: int = 1

    def words(self):
        """Command words 1 to 5 of ACQ_START."""
        return [(self.code_num & 0x3F) | int(self.memory) << 6 | int(self.four_ms) << 7
                | (self.quarter & 3) << 8, self.first_bin & MASK32, self.bin_step & MASK32,
                self.bins & MASK32, self.blocks & MASK32]

    def bin_hertz(self, index):
        return self.first_bin + index * self.bin_step


def check_command(command):
    """Reject reason of the engine's range check, or 0."""
    last = command.first_bin + (command.bins - 1) * command.bin_step
    if not 1 <= command.bins <= 255 or not 1 <= command.blocks <= 10 \
            or not 0 <= command.bin_step <= 65535 or command.first_bin < -2048000 \
            or last > 2047999:
        return 0x06
    return 0


@dataclass
class Generators:
    """ACQ_G1_* and ACQ_G2_* register words."""
    g1_ctrl: int = 0
    g1_state: int = 0
    g2_ctrl: int = 0
    g2_state: int = 0

    @staticmethod
    def _unpack(ctrl, state):
        return (ctrl & 0x3FFF, min((ctrl >> 14) & 0xF, 14), state & 0x3FFF, (state >> 14) & 0x3FFF)

    def chips(self, count):
        return codes.lfsr_sequence(*self._unpack(self.g1_ctrl, self.g1_state), count) \
            ^ codes.lfsr_sequence(*self._unpack(self.g2_ctrl, self.g2_state), count)

    @classmethod
    def from_lane(cls, g1, g2):
        """From (mask, length, init, reload) tuples as codes.py gives them."""
        return cls(g1[0] | g1[1] << 14, g1[2] | g1[3] << 14, g2[0] | g2[1] << 14,
                   g2[2] | g2[3] << 14)


# CAPTURE


def capture(window_samples_i, window_samples_q, blocks, shift):
    """Decimate window samples from the first captured window on into 4,096 B samples.

    Returns the captured I and Q, whether any saturated, and the number of windows used."""
    count = FRAME * blocks
    # dump m falls after input j_m, the first input with 512 (j + 1) >= 9375 (m + 1)
    ends = -(-DECIMATION_MODULUS * np.arange(1, count + 1, dtype=np.int64) // DECIMATION_STEP)
    used = int(ends[-1])
    if len(window_samples_i) < used:
        raise ValueError(f"capture needs {used} windows, {len(window_samples_i)} given")
    out = []
    saturated = False
    for rail in (window_samples_i, window_samples_q):
        total = np.concatenate(([0], np.cumsum(np.asarray(rail[:used], dtype=np.int64))))
        sums = total[ends] - total[np.concatenate(([0], ends[:-1]))]
        values, sat = rq(sums, shift, 4)
        out.append(values)
        saturated |= sat
    return out[0], out[1], saturated, used


def capture_words(capture_i, capture_q):
    """Capture RAM words, sample m in byte m mod 4, I in [3:0] and Q in [7:4]."""
    data = ((capture_i & 0xF) | (capture_q & 0xF) << 4).astype(np.uint64)
    data = np.concatenate((data, np.zeros(-len(data) % 4, dtype=np.uint64)))
    rows = data.reshape(-1, 4)
    return [int(word) for word in rows[:, 0] | rows[:, 1] << 8 | rows[:, 2] << 16
            | rows[:, 3] << 24]


# REPLICA


def replica_frame(command, generators=None, memory=None):
    """One millisecond of the code at 4.096 MS/s, +-128."""
    n = np.arange(FRAME, dtype=np.int64)
    chip = 1023 * n // FRAME
    half = (1023 * n) % FRAME >= FRAME // 2
    length = 4092 if command.four_ms else 1023
    if command.memory:
        chips = codes.memory_chips(memory or {}, command.code_num, length)
    else:
        chips = (generators or Generators()).chips(length)
    first = 1023 * command.quarter if command.four_ms else 0
    value = np.where(chips[first + chip] == 0, REPLICA_AMPLITUDE, -REPLICA_AMPLITUDE)
    if command.four_ms:
        value = np.where(half, -value, value)
    return value.astype(np.int64)


# SEARCH


def freq_word(hertz):
    return (hertz * FREQ_CONSTANT >> 16) & MASK32


def wipe(capture_i, capture_q, word, count):
    """Carrier wipe-off of the bin over count samples, the phase running from 0."""
    phase = (np.arange(count, dtype=np.uint64) * np.uint64(word)) & np.uint64(MASK32)
    index = (phase >> np.uint64(26)).astype(np.int64)
    c, s = TABLE_COS[index], TABLE_SIN[index]
    x_i, x_q = capture_i[:count], capture_q[:count]
    return x_i * c + x_q * s, x_q * c - x_i * s


@dataclass
class SearchResult:
    peak: int
    code_phase: int
    bin_index: int
    doppler: int
    second: int
    noise_mean: int
    quarter_sums: list
    flags: int
    totals: np.ndarray = field(repr=False, default=None)  # bins x 4,096
    quarters: np.ndarray = field(repr=False, default=None)  # bins x 4 x 4,096

    def runner_up(self):
        """Largest total outside the peak's cell, anywhere in the search."""
        flat = self.totals.ravel().copy()
        flat[self.bin_index * FRAME + self.code_phase] = -1
        return int(flat.max())


def _float_fft(real, imag, inverse=False):
    values = np.asarray(real, dtype=np.float64) + 1j * np.asarray(imag, dtype=np.float64)
    out = np.fft.ifft(values, axis=-1) * FRAME if inverse else np.fft.fft(values, axis=-1)
    return out.real, out.imag


def search(capture_i, capture_q, command, scale=None, generators=None, memory=None,
           fixed=False):
    """The search following the engine's scaling steps, its transforms in float64 with
    numpy.fft, or with fixed=True in the integer emulation of fft_fixed."""
    scale = scale or Scale()
    transform, narrow = (fft_fixed.fft, rq) if fixed else (_float_fft, rq_float)
    flags = FLAG_FOUR_MS if command.four_ms else 0
    rq_sat = False
    frame = replica_frame(command, generators, memory)
    spectrum_r, spectrum_i = transform(frame, np.zeros_like(frame))
    replica_r, sat_r = narrow(spectrum_r, 4, 16)
    replica_i, sat_i = narrow(spectrum_i, 4, 16)
    rq_sat |= sat_r or sat_i
    conj_r, conj_i = replica_r, -replica_i

    count = FRAME * command.blocks
    sums_count = 4 if command.four_ms else 1
    totals = np.zeros((command.bins, FRAME), dtype=np.int64)
    quarter = np.zeros((command.bins, 4, FRAME), dtype=np.int64)
    sum_sat = False
    for index in range(command.bins):
        wiped_i, wiped_q = wipe(capture_i, capture_q, freq_word(command.bin_hertz(index)), count)
        forward_r, forward_i = transform(wiped_i.reshape(command.blocks, FRAME),
                                         wiped_q.reshape(command.blocks, FRAME))
        x_r, sat_a = narrow(forward_r, scale.spectrum, 16)
        x_i, sat_b = narrow(forward_i, scale.spectrum, 16)
        p_r = (x_r * conj_r - x_i * conj_i).astype(np.int64)
        p_i = (x_r * conj_i + x_i * conj_r).astype(np.int64)
        p_r, sat_c = rq(p_r, scale.product, 16)
        p_i, sat_d = rq(p_i, scale.product, 16)
        inverse_r, inverse_i = transform(p_r, p_i, inverse=True)
        y_r, sat_e = narrow(inverse_r, scale.correlation, 16)
        y_i, sat_f = narrow(inverse_i, scale.correlation, 16)
        rq_sat |= sat_a or sat_b or sat_c or sat_d or sat_e or sat_f
        power = (y_r * y_r + y_i * y_i).astype(np.int64)
        for block in range(command.blocks):
            slot = block % sums_count
            quarter[index, slot] = np.minimum(quarter[index, slot] + power[block], MASK32)
            sum_sat |= bool(np.any(quarter[index, slot] == MASK32))
        total = quarter[index].sum(axis=0)
        sum_sat |= bool(np.any(total > MASK32))
        totals[index] = np.minimum(total, MASK32)

    flat = int(np.argmax(totals))
    bin_index, code_phase = divmod(flat, FRAME)
    row = totals[bin_index]
    distance = np.abs(np.arange(FRAME) - code_phase)
    distance = np.minimum(distance, FRAME - distance)
    outside = row[distance >= EXCLUSION]
    second = int(outside.max()) if len(outside) else 0
    if rq_sat:
        flags |= FLAG_RQ_SAT
    if sum_sat:
        flags |= FLAG_SUM_SAT
    sums = [int(quarter[bin_index, slot, code_phase]) for slot in range(4)] \
        if command.four_ms else [0, 0, 0, 0]
    return SearchResult(int(row[code_phase]), code_phase, bin_index,
                        command.bin_hertz(bin_index), second, int(row.sum() // FRAME), sums,
                        flags, totals, quarter)


def search_sums(result, bin_index, code_phase):
    """The four quarter sums of any cell of a search."""
    return [int(result.quarters[bin_index, slot, code_phase]) for slot in range(4)]


def record_words(result, search_number, capture_time, capture_saturated):
    """The 16 words of the acquisition record."""
    flags = result.flags | (FLAG_CAPTURE_SAT if capture_saturated else 0)
    words = [CLASS_ACQUISITION | flags << 16, search_number & 0xFFFF, capture_time & MASK32,
             capture_time >> 32 & MASK32, result.peak & MASK32, result.code_phase & 0xFFF,
             result.doppler & MASK32, result.second & MASK32, result.noise_mean & MASK32]
    words += [value & MASK32 for value in result.quarter_sums]
    return words + [0, 0, 0]
