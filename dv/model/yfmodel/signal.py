from dataclasses import dataclass, field

import numpy as np

SAMPLE_RATE = 75e6  # complex samples per second on each band
L1_CHIP_RATE = 1.023e6
L5_CHIP_RATE = 10.23e6
L1_CARRIER = 1575.42e6
L5_CARRIER = 1176.45e6


@dataclass
class Source:
    """One satellite signal on one band, in units of samples.

    Chip position at sample n is code_phase + n code_rate (chips), carrier phase is
    carrier_phase + n carrier_freq + n^2 carrier_rate / 2 (cycles). Secondary chips and data
    bits change at every code period and every bit_periods code periods, counted from chip 0
    of the primary code.
    """
    chips: np.ndarray  # primary code, 0/1
    code_rate: float  # chips per sample
    code_phase: float = 0.0  # chips at sample 0
    carrier_freq: float = 0.0  # cycles per sample
    carrier_rate: float = 0.0  # cycles per sample per sample
    carrier_phase: float = 0.0  # cycles at sample 0
    amplitude: float = 1.0
    boc: bool = False
    secondary: np.ndarray = None  # 0/1 per code period
    secondary_phase: int = 0  # secondary chip at code period 0
    bits: np.ndarray = None  # 0/1 data bits
    bit_periods: int = 20  # code periods per data bit
    quadrature: bool = False  # put the code on the Q rail (L5 Q, pilot)
    extra: list = field(default_factory=list)  # more sources sharing this carrier


def code_samples(source, start, count):
    """Baseband +1/-1 code, subcarrier, secondary and data of one source."""
    n = np.arange(start, start + count, dtype=np.float64)
    position = source.code_phase + n * source.code_rate
    period = np.floor(position / len(source.chips)).astype(np.int64)
    chip_float = position - period * len(source.chips)
    chip = np.minimum(chip_float.astype(np.int64), len(source.chips) - 1)
    value = 1.0 - 2.0 * source.chips[chip]
    if source.boc:
        half = (chip_float - chip) >= 0.5
        value = np.where(half, -value, value)
    if source.secondary is not None:
        index = (period + source.secondary_phase) % len(source.secondary)
        value = value * (1.0 - 2.0 * source.secondary[index])
    if source.bits is not None:
        bit = (period // source.bit_periods) % len(source.bits)
        value = value * (1.0 - 2.0 * source.bits[bit])
    return value


def complex_samples(sources, start, count):
    n = np.arange(start, start + count, dtype=np.float64)
    total = np.zeros(count, dtype=np.complex128)
    square = 0.5 * n * n
    for source in sources:
        phase = source.carrier_phase + n * source.carrier_freq + square * source.carrier_rate
        carrier = np.exp(2j * np.pi * phase)
        for part in [source] + list(source.extra):
            value = code_samples(part, start, count) * part.amplitude
            if part.quadrature:
                value = value * 1j
            total += value * carrier
    return total


def add_noise(samples, sigma, rng):
    """Complex white Gaussian noise with sigma per rail."""
    noise = rng.normal(0.0, sigma, (2, len(samples)))
    return samples + noise[0] + 1j * noise[1]


def snr_amplitude(cn0_dbhz, sigma):
    """Signal amplitude for a C/N0 at 75 MS/s, with sigma per rail (noise power 2 sigma^2)."""
    return np.sqrt(2.0 * sigma * sigma * 10.0 ** (cn0_dbhz / 10.0) / SAMPLE_RATE)


def quantize(samples, step):
    """4-bit two's complement I and Q, round to nearest with the step as one LSB, clipped."""
    rail_i = np.clip(np.rint(samples.real / step), -8, 7).astype(np.int64)
    rail_q = np.clip(np.rint(samples.imag / step), -8, 7).astype(np.int64)
    return rail_i, rail_q


def tdata(rail_i, rail_q):
    """Stream bytes, [3:0] I and [7:4] Q."""
    return ((rail_i & 0xF) | ((rail_q & 0xF) << 4)).astype(np.uint8)


def band_stream(sources, count, sigma=0.0, step=1.0, seed=1, start=0):
    samples = complex_samples(sources, start, count)
    if sigma > 0.0:
        samples = add_noise(samples, sigma, np.random.default_rng(seed))
    return tdata(*quantize(samples, step))
