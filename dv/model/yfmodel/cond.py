from dataclasses import dataclass, field

import numpy as np

from .lane import sample_rails

STAT_MAX_SHIFT = 24
DC_MAX_SHIFT = 12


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

        # DC removal and requantization
        out = []
        for rail, x in enumerate((x_i, x_q)):
            if blanked:
                out.append(0)
                continue
            if shift == 0:
                y = x << 12
                state.mean[rail] = 0
            else:
                step = min(shift, DC_MAX_SHIFT)
                mean = state.mean[rail]
                y = (x << 12) - mean
                state.mean[rail] = mean + (x << (12 - step)) - (mean >> step)
            out.append(requantize(y, req))

        # statistics
        state.window_power += out[0] * out[0] + out[1] * out[1]
        state.window_full_scale += int(out[0] in (-8, 7) or out[1] in (-8, 7))
        state.window_count += 1
        size = min(regs.stat_ctrl & 0x1F, STAT_MAX_SHIFT)
        if state.window_count >= 1 << size:
            state.stat_power = state.window_power
            state.stat_full_scale = state.window_full_scale
            state.stat_windows = (state.stat_windows + 1) & 0xFFFFFFFF
            state.window_power = state.window_full_scale = state.window_count = 0
        return out[0], out[1]

    def passes_through(self):
        """Blanking and DC removal off and r = 12 leave every sample as it is."""
        regs = self.regs
        return regs.blank_ctrl & 0xF == 0 and regs.dc_ctrl & 0xF == 0 and regs.req_ctrl & 0xF == 12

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
        rail_i, rail_q = sample_rails(tdata)
        state = self.state
        size = 1 << min(self.regs.stat_ctrl & 0x1F, STAT_MAX_SHIFT)
        power = rail_i * rail_i + rail_q * rail_q
        full = ((rail_i == -8) | (rail_i == 7) | (rail_q == -8) | (rail_q == 7)).astype(np.int64)
        position = 0
        while position < len(tdata):
            take = min(size - state.window_count, len(tdata) - position)
            state.window_power += int(power[position:position + take].sum())
            state.window_full_scale += int(full[position:position + take].sum())
            state.window_count += take
            position += take
            if state.window_count >= size:
                state.stat_power = state.window_power
                state.stat_full_scale = state.window_full_scale
                state.stat_windows = (state.stat_windows + 1) & 0xFFFFFFFF
                state.window_power = state.window_full_scale = state.window_count = 0
