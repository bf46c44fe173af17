import math
from dataclasses import dataclass

from .lane import FLAG_START

CORDIC_STEPS = 18
CORDIC_TABLE = [round(2 ** 32 * math.atan(2.0 ** -i) / (2 * math.pi)) for i in range(CORDIC_STEPS)]
LOG2_TABLE = [round(1024 * math.log2(1 + f / 64)) for f in range(64)]
CN0_SCALE = 19266


def attenuation(k):
    """False-lock loss at k/(2T) in 0.01 dB, 65,535 at the nulls of even k."""
    if k % 2 == 0:
        return 65535
    return round(2000 * math.log10(k * math.pi / 2))


def wrap32(value):
    value &= 0xFFFFFFFF
    return value - (1 << 32) if value >> 31 else value


def sat(value, bits):
    high = (1 << (bits - 1)) - 1
    return max(-high - 1, min(high, value))


def normalize(values):
    """Shift a group of signed 40-bit values so that the largest has its leading one at bit 27."""
    combined = 0
    for value in values:
        combined |= (value ^ (value >> 39)) & ((1 << 40) - 1)
    shift = 27 - (combined.bit_length() - 1) if combined else 0
    out = [wrap32(value << shift) if shift >= 0 else wrap32(value >> -shift) for value in values]
    return out, shift


def cordic(x, y):
    """Vectoring CORDIC, angle in 2^-32 cycle and magnitude with the CORDIC gain."""
    if x < 0:
        x, y, z = wrap32(-x), wrap32(-y), wrap32(0x80000000)
    else:
        z = 0
    for step in range(CORDIC_STEPS):
        if y >= 0:
            x, y = wrap32(x + (y >> step)), wrap32(y - (x >> step))
            z = wrap32(z + CORDIC_TABLE[step])
        else:
            x, y = wrap32(x - (y >> step)), wrap32(y + (x >> step))
            z = wrap32(z - CORDIC_TABLE[step])
    return z, x


def log2_fixed(value):
    top = value.bit_length() - 1
    fraction = ((value << (31 - top)) >> 25) & 0x3F
    return 1024 * top + LOG2_TABLE[fraction]


def mul(error, gain):
    return (error * gain + (1 << 15)) >> 16


@dataclass
class LoopResult:
    phase_err: int = 0
    freq_err: int = 0
    code_err: int = 0
    car_corr: int = 0
    code_corr: int = 0
    closure: int = 0
    pll_lock: bool = False
    fll_lock: bool = False
    cn0: int = 0
    lock_metric: int = 0
    false_k: int = 0
    false_atten: int = 0
    lock_changed: bool = False


@dataclass
class LoopState:
    gen: int = None
    acc1: int = 0
    acc2: int = 0
    accc: int = 0
    lmf: int = 0
    pll_lock: bool = False
    pll_count: int = 0
    fll_lock: bool = False
    fll_count: int = 0
    closure: int = 0
    power_fresh: bool = True
    sp: int = 0
    sn: int = 0
    se: int = 0


def lock_step(locked, count, condition, lock_count, loss_count):
    """One update of a lock bit and its counter."""
    needed = max(loss_count if locked else lock_count, 1)
    meets = (not condition) if locked else condition
    if not meets:
        return locked, 0
    count = min(count + 1, 255)
    if count >= needed:
        return not locked, 0
    return locked, count


class Loop:
    """Loop unit of every channel, one update item in, one result out."""

    def __init__(self, channels=128):
        self.banks = [[{}, {}] for _ in range(channels)]
        self.state = [LoopState() for _ in range(channels)]

    def write_param(self, channel, bank, addr, data):
        self.banks[channel][bank][addr & 0xFF] = data & 0xFFFFFFFF

    def update(self, item, reload_loop=False, kalman=False):
        words = self.banks[item.channel][item.gen]

        def word(addr):
            return words.get(addr, 0)

        ctrl = word(0x00)
        costas = bool(ctrl & 1)
        pll_on, fll_on, dll_on, sequence = (bool(ctrl >> bit & 1) for bit in (1, 2, 3, 4))
        initial = min((ctrl >> 5) & 3, 2)
        correction = bool(ctrl >> 7 & 1)
        lm_shift = (ctrl >> 8) & 0xF
        pw_shift = (ctrl >> 12) & 0xF
        state = self.state[item.channel]

        # reload
        if item.dflags & FLAG_START or state.gen is None or (reload_loop and item.gen != state.gen):
            gen = state.gen
            state = LoopState(gen=gen, acc2=wrap32(word(0x08)), accc=wrap32(word(0x09)),
                              closure=initial)
            self.state[item.channel] = state
        state.gen = item.gen
        before = (state.closure, state.pll_lock, state.fll_lock)

        sums = item.sums  # VE, E, P, L, VL, noise, I then Q
        prompt, _ = normalize([sums[4], sums[5]])
        prompt_noise, s_pn = normalize([sums[4], sums[5], sums[10], sums[11]])
        early_late, _ = normalize([sums[2], sums[3], sums[6], sums[7]])
        fll, _ = normalize([item.fll_cross, item.fll_dot])
        result = LoopResult()

        # phase
        zp, _ = cordic(prompt[0], prompt[1])
        if costas:
            zp = wrap32(zp << 1) >> 1
        result.phase_err = wrap32(zp + (1 << 15)) >> 16

        # frequency
        zf, _ = cordic(fll[1], fll[0])
        if costas:
            zf = wrap32(zf << 1) >> 1
        theta = 0 if item.fll_cross == 0 and item.fll_dot == 0 else wrap32(zf + (1 << 15)) >> 16
        result.freq_err = (theta * (word(0x0A) & 0xFFFF) + 8) >> 4
        ef = sat((result.freq_err + 512) >> 10, 16)

        # code
        _, magnitude_e = cordic(early_late[0], early_late[1])
        _, magnitude_l = cordic(early_late[2], early_late[3])
        a, b = magnitude_e >> 2, magnitude_l >> 2
        num, den = a - b, a + b
        ratio = (abs(num) << 15) // den if den else 0
        scaled = (ratio * (word(0x0A) >> 16) + (1 << 15)) >> 16
        result.code_err = -min(scaled, 32767) if num < 0 else min(scaled, 32767)

        # PLL lock metric
        i16, q16 = prompt[0] >> 14, prompt[1] >> 14
        num, den = i16 * i16 - q16 * q16, i16 * i16 + q16 * q16
        ratio = (abs(num) << 14) // den if den else 0
        metric = -ratio if num < 0 else ratio
        state.lmf = state.lmf + ((metric - state.lmf) >> lm_shift)
        result.lock_metric = state.lmf & 0xFFFF

        # lock detectors
        pll_cfg, fll_cfg = word(0x0D), word(0x0E)
        pll_thr = pll_cfg & 0xFFFF
        pll_thr = pll_thr - 0x10000 if pll_thr >> 15 else pll_thr
        state.pll_lock, state.pll_count = lock_step(
            state.pll_lock, state.pll_count, state.lmf > pll_thr, (pll_cfg >> 16) & 0xFF,
            pll_cfg >> 24)
        if item.fll_cross != 0 or item.fll_dot != 0:
            state.fll_lock, state.fll_count = lock_step(
                state.fll_lock, state.fll_count, abs(ef) <= (fll_cfg & 0xFFFF),
                (fll_cfg >> 16) & 0xFF, fll_cfg >> 24)

        # C/N0
        pi, pq, ni, nq = (value >> 13 for value in prompt_noise)
        pp, pn = pi * pi + pq * pq, ni * ni + nq * nq
        if state.power_fresh:
            state.sp, state.sn, state.se = pp, pn, s_pn
            state.power_fresh = False
        else:
            delta = s_pn - state.se
            if delta >= 0:
                pp = pp >> (2 * delta) if 2 * delta < 32 else 0
                pn = pn >> (2 * delta) if 2 * delta < 32 else 0
            else:
                state.sp = state.sp >> (-2 * delta) if -2 * delta < 32 else 0
                state.sn = state.sn >> (-2 * delta) if -2 * delta < 32 else 0
                state.se = s_pn
            state.sp += (pp - state.sp) >> pw_shift
            state.sn += (pn - state.sn) >> pw_shift
        if state.sp >> 29 == 0 and state.sn >> 29 == 0 and state.se < 27:
            state.sp <<= 2
            state.sn <<= 2
            state.se += 1
        if state.sp <= state.sn:
            result.cn0 = 0
        elif state.sn == 0:
            result.cn0 = 65535
        else:
            offset = word(0x0F) & 0xFFFF
            offset = offset - 0x10000 if offset >> 15 else offset
            difference = log2_fixed(state.sp - state.sn) - log2_fixed(state.sn)
            result.cn0 = max(0, min(65535, ((difference * CN0_SCALE + (1 << 15)) >> 16) + offset))

        # false lock
        false_cfg = word(0x0B)
        kp = ef * (false_cfg & 0xFFFF)
        multiple = (kp + (1 << 21)) >> 22
        error = kp - multiple * (1 << 22)
        if multiple != 0 and abs(multiple) <= 127 and abs(error) <= (false_cfg >> 16) * 64:
            result.false_k = -multiple
            result.false_atten = attenuation(abs(multiple))

        # carrier filter, with the closure state from before the update
        ep = result.phase_err if pll_on and state.closure != 0 else 0
        ef_in = ef if fll_on and state.closure != 2 else 0
        inc1 = sat(mul(ep, word(0x01)) + mul(ef_in, word(0x02)), 32)
        v1 = sat(state.acc1 + (inc1 >> 1), 32)
        state.acc1 = sat(state.acc1 + inc1, 32)
        inc2 = sat(v1 + sat(mul(ep, word(0x03)) + mul(ef_in, word(0x04)), 32), 32)
        out = sat(sat(state.acc2 + (inc2 >> 1), 32) + mul(ep, word(0x05)), 32)
        state.acc2 = sat(state.acc2 + inc2, 32)
        if correction:
            kc = sat(-result.false_k * word(0x0C), 32)
            state.acc2 = sat(state.acc2 + kc, 32)
            out = sat(out + kc, 32)
        result.car_corr = (out + 512) >> 10

        # code filter, held at zero in Kalman mode
        ec = result.code_err if dll_on and not kalman else 0
        if kalman:
            state.accc = 0
        t1 = mul(ec, word(0x06))
        out = sat(sat(state.accc + (t1 >> 1), 32) + mul(ec, word(0x07)), 32)
        state.accc = sat(state.accc + t1, 32)
        result.code_corr = (out + (1 << 15)) >> 16

        # closure
        if sequence:
            if state.closure == 0 and state.fll_lock:
                state.closure = 1
            elif state.closure == 1:
                if state.pll_lock:
                    state.closure = 2
                elif not state.fll_lock:
                    state.closure = 0
            elif state.closure == 2 and not state.pll_lock:
                state.closure = 1
        else:
            state.closure = initial
        result.closure = state.closure
        result.pll_lock, result.fll_lock = state.pll_lock, state.fll_lock
        result.lock_changed = (state.closure, state.pll_lock, state.fll_lock) != before
        return result
