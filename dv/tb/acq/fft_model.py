"""Fixed-point model of the acquisition FFT dataflow of doc/acquisition.rst, with exact integers."""
import math

import numpy as np

POINTS = 4096
LOG2 = 12
QUARTER = POINTS // 4
FRACTION = 14
HALF = 1 << (FRACTION - 1)

COSINE = [round((1 << FRACTION) * math.cos(2 * math.pi * r / POINTS)) for r in range(QUARTER)] + [0]
POSITIONS = np.arange(POINTS, dtype=np.int64)


def factor(index):
    """cos and sin of 2 pi index / POINTS from the quarter-wave table, index below 3/4 turn."""
    quadrant, angle = divmod(index, QUARTER)
    cos_entry, sin_entry = COSINE[angle], COSINE[QUARTER - angle]
    if quadrant == 0:
        return cos_entry, sin_entry
    if quadrant == 1:
        return -sin_entry, cos_entry
    assert quadrant == 2
    return -cos_entry, -sin_entry


def twiddles(quarter_log2, inverse):
    """Factors of every stream position for the multiplier whose spans have quarters of
    2^quarter_log2 positions: W^(offset * reversed quarter) of a 4-quarter span."""
    offset = POSITIONS & ((1 << quarter_log2) - 1)
    quarter = (POSITIONS >> quarter_log2) & 3
    reversed_quarter = np.array([0, 2, 1, 3])[quarter]
    index = (offset * reversed_quarter) << (LOG2 - 2 - quarter_log2)
    pairs = [factor(int(k)) for k in index]
    c = np.array([p[0] for p in pairs], dtype=np.int64)
    s = np.array([p[1] for p in pairs], dtype=np.int64)
    return c, (s if inverse else -s)


def multiply(re, im, c, d):
    """(re + j im)(c + j d), each rail rounded half up at 2^-14."""
    return (re * c - im * d + HALF) >> FRACTION, (re * d + im * c + HALF) >> FRACTION


def butterfly(re, im, delay, rotate_lsb, inverse):
    """Radix-2 stage on spans of 2 delay positions. With rotate_lsb set, the samples in quarter 3
    of the position bits at rotate_lsb are turned by -j (+j inverse) first."""
    if rotate_lsb is not None:
        turn = ((POSITIONS >> rotate_lsb) & 3) == 3
        if inverse:
            re, im = np.where(turn, -im, re), np.where(turn, re, im)
        else:
            re, im = np.where(turn, im, re), np.where(turn, -re, im)
    re = re.reshape(-1, 2, delay)
    im = im.reshape(-1, 2, delay)
    out_re = np.stack((re[:, 0] + re[:, 1], re[:, 0] - re[:, 1]), axis=1)
    out_im = np.stack((im[:, 0] + im[:, 1], im[:, 0] - im[:, 1]), axis=1)
    return out_re.reshape(-1), out_im.reshape(-1)


def forward(re, im):
    """Natural-order input, stream-order (bit-reversed) output."""
    re = np.asarray(re, dtype=np.int64)
    im = np.asarray(im, dtype=np.int64)
    for pair in range(LOG2 // 2):
        quarter_log2 = LOG2 - 2 - 2 * pair
        re, im = butterfly(re, im, 2 << quarter_log2, None, False)
        re, im = butterfly(re, im, 1 << quarter_log2, quarter_log2, False)
        if quarter_log2 > 0:
            re, im = multiply(re, im, *twiddles(quarter_log2, False))
    return re, im


def inverse(re, im):
    """Stream-order (bit-reversed) input, natural-order output, without the 1/4096."""
    re = np.asarray(re, dtype=np.int64)
    im = np.asarray(im, dtype=np.int64)
    for pair in range(LOG2 // 2):
        quarter_log2 = 2 * pair
        if quarter_log2 > 0:
            re, im = multiply(re, im, *twiddles(quarter_log2, True))
        re, im = butterfly(re, im, 1 << quarter_log2, None, True)
        re, im = butterfly(re, im, 2 << quarter_log2, quarter_log2, True)
    return re, im
