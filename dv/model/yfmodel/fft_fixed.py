import numpy as np

N = 4096
QUARTER = np.round(16384 * np.cos(2 * np.pi * np.arange(1025) / N)).astype(np.int64)


def twiddle(exponent):
    """cos and sin of 2 pi e / 4096 with 14 fraction bits, from the quarter-wave table."""
    exponent = np.asarray(exponent) % N
    quadrant, rest = exponent // 1024, exponent % 1024
    cos_q, sin_q = QUARTER[rest], QUARTER[1024 - rest]
    cos = np.select([quadrant == 0, quadrant == 1, quadrant == 2, quadrant == 3],
                    [cos_q, -sin_q, -cos_q, sin_q])
    sin = np.select([quadrant == 0, quadrant == 1, quadrant == 2, quadrant == 3],
                    [sin_q, cos_q, -sin_q, -cos_q])
    return cos, sin


def _digit_reversal():
    index = np.arange(N)
    out = np.zeros(N, dtype=np.int64)
    for digit in range(6):
        out = out * 4 + ((index >> (2 * digit)) & 3)
    return out


DIGIT_REVERSAL = _digit_reversal()


def fft(real, imag, inverse=False):
    """Radix-4 decimation-in-frequency FFT on integers along the last axis, with five rounded
    twiddle multipliers between the six stages, in natural order.

    It has the pipelines' twiddle table and rounding (half up after each multiplier), but not
    necessarily their exact order of operations, so it gives the size of their rounding error
    and not their bits."""
    sign = 1 if inverse else -1
    x_r, x_i = np.array(real, dtype=np.int64), np.array(imag, dtype=np.int64)
    shape = x_r.shape[:-1]
    length = N
    while length >= 4:
        x_r = x_r.reshape(shape + (-1, 4, length // 4))
        x_i = x_i.reshape(shape + (-1, 4, length // 4))
        a_r = [x_r[..., k, :] for k in range(4)]
        a_i = [x_i[..., k, :] for k in range(4)]
        t0_r, t0_i = a_r[0] + a_r[2], a_i[0] + a_i[2]
        t1_r, t1_i = a_r[0] - a_r[2], a_i[0] - a_i[2]
        t2_r, t2_i = a_r[1] + a_r[3], a_i[1] + a_i[3]
        t3_r, t3_i = a_r[1] - a_r[3], a_i[1] - a_i[3]
        outputs = [(t0_r + t2_r, t0_i + t2_i), (t1_r - sign * t3_i, t1_i + sign * t3_r),
                   (t0_r - t2_r, t0_i - t2_i), (t1_r + sign * t3_i, t1_i - sign * t3_r)]
        n = np.arange(length // 4)
        rotated_r, rotated_i = [], []
        for m, (y_r, y_i) in enumerate(outputs):
            if length > 4 and m > 0:
                cos, sin = twiddle(m * n * (N // length))
                sin = sign * sin
                y_r, y_i = ((y_r * cos - y_i * sin + 8192) >> 14,
                            (y_r * sin + y_i * cos + 8192) >> 14)
            rotated_r.append(y_r)
            rotated_i.append(y_i)
        x_r = np.stack(rotated_r, axis=-2).reshape(shape + (-1,))
        x_i = np.stack(rotated_i, axis=-2).reshape(shape + (-1,))
        length //= 4
    out_r, out_i = np.empty_like(x_r), np.empty_like(x_i)
    out_r[..., DIGIT_REVERSAL] = x_r
    out_i[..., DIGIT_REVERSAL] = x_i
    return out_r, out_i
