import math
from dataclasses import dataclass, field

import numpy as np

from .lane import sample_rails

STAT_MAX_SHIFT = 24

# power and full-scale flag of a sample, by tdata byte
_RAILS = sample_rails(np.arange(256, dtype=np.uint8))
POWER_BY_BYTE = _RAILS[0] * _RAILS[0] + _RAILS[1] * _RAILS[1]
FULL_SCALE_BY_BYTE = ((_RAILS[0] == -8) | (_RAILS[0] == 7) | (_RAILS[1] == -8)
                      | (_RAILS[1] == 7)).astype(np.int64)
DC_MAX_SHIFT = 12
MASK32 = 0xFFFFFFFF
NOTCH_BASE = (0x040, 0x050)
NOTCH_STATUS = 0x060
NOTCH_CTRL_FIELDS = 0x001F0F01


def saturate(value, bits):
    limit = 1 << (bits - 1)
    return min(limit - 1, max(-limit, value))


def _rotation_table():
    """A = trunc(16384 cos), trunc(16384 sin) at 4,096 points, from one quarter wave."""
    quarter = [int(16384 * math.sin(2 * math.pi * k / 4096)) for k in range(1025)]
    quarter[0], quarter[1024] = 0, 16384
    sine = quarter + [quarter[2048 - k] for k in range(1025, 2048)]
    sine += [-value for value in sine]
    cosine = [sine[(k + 1024) % 4096] for k in range(4096)]
    return cosine, sine


ROT_COS, ROT_SIN = _rotation_table()


def _sign(value):
    return -1 if value < 0 else 1


@dataclass
class Notch:
    """One adaptive notch in prediction form, on the 18-bit pair from DC removal."""
    ctrl: int = 0
    freq: int = 0
    threshold: int = 0
    estimate: list = field(default_factory=lambda: [0, 0])
    power_sum: int = 0
    power: int = 0
    detect: bool = False

    def enabled(self):
        return bool(self.ctrl & 1)

    def step(self, y_i, y_q, blanked):
        """Return the output pair and the removed power q of one sample."""
        if not self.enabled():
            self.estimate = [0, 0]
            return y_i, y_q, 0
        radius = (self.ctrl >> 8) & 0xF
        step = (self.ctrl >> 16) & 0x1F
        e_i, e_q = self.estimate
        if blanked:
            out_i = out_q = 0
        else:
            out_i = saturate(y_i - e_i, 18)
            out_q = saturate(y_q - e_q, 18)
            g = _sign(out_i) * _sign(e_q) - _sign(out_q) * _sign(e_i)
            self.freq = (self.freq - (g // 2) * (1 << step)) & MASK32
        s_i = e_i + (out_i >> radius)
        s_q = e_q + (out_q >> radius)
        s_i, s_q = s_i >> 2, s_q >> 2
        index = ((self.freq + (1 << 19)) >> 20) & 0xFFF
        a_i, a_q = ROT_COS[index], ROT_SIN[index]
        r_i = a_i * s_i - a_q * s_q
        r_q = a_i * s_q + a_q * s_i
        self.estimate = [saturate((r_i + (1 << 11)) >> 12, 18),
                         saturate((r_q + (1 << 11)) >> 12, 18)]
        removed = ((e_i >> 2) ** 2 + (e_q >> 2) ** 2) >> 16
        return out_i, out_q, removed


@dataclass
class CondRegs:
    blank_ctrl: int = 0
    dc_ctrl: int = 0
    req_ctrl: int = 12
    stat_ctrl: int = 16


@dataclass
class CondState:
    hold: int = 0
    mean: list = field(default_factory=lambda: [0, 0])
    blank_count: int = 0
    stat_power: int = 0
    stat_full_scale: int = 0
    stat_windows: int = 0
    window_power: int = 0
    window_full_scale: int = 0
    window_count: int = 0


def requantize(value, shift):
    bias = 1 << (shift - 1) if shift >= 1 else 0
    return min(7, max(-8, (value + bias) >> shift))


class Cond:
    """Sample conditioning of one band, one sample in, one sample out, in stream order."""

    def __init__(self, regs=None):
        self.regs = regs or CondRegs()
        self.state = CondState()
        self.notches = [Notch(), Notch()]

    def write(self, offset, data):
        if offset == 0x000:
            self.regs.blank_ctrl = data
        elif offset == 0x004:
            self.regs.dc_ctrl = data
        elif offset == 0x008:
            self.regs.req_ctrl = data
        elif offset == 0x00C:
            self.regs.stat_ctrl = data
            self.state.window_power = self.state.window_full_scale = self.state.window_count = 0
            for notch in self.notches:
                notch.power_sum = 0
        for notch, base in zip(self.notches, NOTCH_BASE):
            if offset == base:
                notch.ctrl = data & NOTCH_CTRL_FIELDS
                if not notch.enabled():
                    notch.estimate = [0, 0]
            elif offset == base + 0x4:
                notch.freq = data & MASK32
            elif offset == base + 0x8:
                notch.threshold = data & MASK32

    def read(self, offset):
        """Register value as the block returns it, for the registers the tests read."""
        regs, state = self.regs, self.state
        values = {0x000: regs.blank_ctrl, 0x004: regs.dc_ctrl, 0x008: regs.req_ctrl,
                  0x00C: regs.stat_ctrl, 0x018: state.blank_count, 0x020: state.stat_power,
                  0x024: state.stat_full_scale, 0x028: state.stat_windows,
                  0x030: state.mean[0] & MASK32, 0x034: state.mean[1] & MASK32,
                  NOTCH_STATUS: sum(int(notch.detect) << n for n, notch in enumerate(self.notches))}
        for notch, base in zip(self.notches, NOTCH_BASE):
            values.update({base: notch.ctrl, base + 0x4: notch.freq, base + 0x8: notch.threshold,
                           base + 0xC: notch.power})
        return values[offset]

    def sample(self, x_i, x_q):
        regs, state = self.regs, self.state
        threshold = regs.blank_ctrl & 0xF
        hold = (regs.blank_ctrl >> 16) & 0xFFFF
        shift = regs.dc_ctrl & 0xF
        req = regs.req_ctrl & 0xF

        # blanking
        trigger = threshold != 0 and (abs(x_i) >= threshold or abs(x_q) >= threshold)
        blanked = trigger or state.hold != 0
        if trigger:
            state.hold = hold
        elif blanked:
            state.hold -= 1
        if blanked:
            state.blank_count = min(state.blank_count + 1, 0xFFFFFFFF)

        # DC removal
        y = []
        for rail, x in enumerate((x_i, x_q)):
            if blanked:
                y.append(0)
            elif shift == 0:
                y.append(x << 12)
                state.mean[rail] = 0
            else:
                step = min(shift, DC_MAX_SHIFT)
                mean = state.mean[rail]
                y.append((x << 12) - mean)
                state.mean[rail] = mean + (x << (12 - step)) - (mean >> step)

        # notches and requantization
        removed = []
        for notch in self.notches:
            y_i, y_q, power = notch.step(y[0], y[1], blanked)
            y = [y_i, y_q]
            removed.append(power)
        out = [requantize(value, req) for value in y]

        # statistics
        state.window_power += out[0] * out[0] + out[1] * out[1]
        state.window_full_scale += int(out[0] in (-8, 7) or out[1] in (-8, 7))
        state.window_count += 1
        size = min(regs.stat_ctrl & 0x1F, STAT_MAX_SHIFT)
        for notch, power in zip(self.notches, removed):
            notch.power_sum = min(notch.power_sum + power, MASK32)
        if state.window_count >= 1 << size:
            state.stat_power = state.window_power
            state.stat_full_scale = state.window_full_scale
            state.stat_windows = (state.stat_windows + 1) & 0xFFFFFFFF
            state.window_power = state.window_full_scale = state.window_count = 0
            self._close_notch_window()
        return out[0], out[1]

    def _close_notch_window(self):
        for notch in self.notches:
            notch.power = notch.power_sum
            notch.detect = notch.power_sum > notch.threshold
            notch.power_sum = 0

    def passes_through(self):
        """Blanking, DC removal and the notches off and r = 12 leave every sample as it is."""
        regs = self.regs
        return regs.blank_ctrl & 0xF == 0 and regs.dc_ctrl & 0xF == 0 \
            and regs.req_ctrl & 0xF == 12 and not any(notch.enabled() for notch in self.notches)

    def stream(self, tdata):
        """Condition a whole band stream of tdata bytes and return the bytes the lanes see."""
        tdata = np.asarray(tdata, dtype=np.uint8)
        if self.passes_through():
            self._fast_stats(tdata)
            return tdata.copy()
        rail_i, rail_q = sample_rails(tdata)
        out = np.empty(len(tdata), dtype=np.uint8)
        for index, (x_i, x_q) in enumerate(zip(rail_i.tolist(), rail_q.tolist())):
            o_i, o_q = self.sample(x_i, x_q)
            out[index] = (o_i & 0xF) | (o_q & 0xF) << 4
        return out

    def _fast_stats(self, tdata):
        state = self.state
        size = 1 << min(self.regs.stat_ctrl & 0x1F, STAT_MAX_SHIFT)
        position = 0
        while position < len(tdata):
            take = min(size - state.window_count, len(tdata) - position)
            counts = np.bincount(tdata[position:position + take], minlength=256)
            state.window_power += int(counts @ POWER_BY_BYTE)
            state.window_full_scale += int(counts @ FULL_SCALE_BY_BYTE)
            state.window_count += take
            position += take
            if state.window_count >= size:
                state.stat_power = state.window_power
                state.stat_full_scale = state.window_full_scale
                state.stat_windows = (state.stat_windows + 1) & 0xFFFFFFFF
                state.window_power = state.window_full_scale = state.window_count = 0
                self._close_notch_window()
