"""Bit-exact reference model of the loop unit, from doc/interface/params_loop.rst."""

import math
from dataclasses import dataclass, field, replace

FS = 75e6
CORDIC_STEPS = 18

CLOSURE_FLL = 0
CLOSURE_FLLPLL = 1
CLOSURE_PLL = 2


def rnd(x):
    return math.floor(x + 0.5)


CORDIC_ANGLES = [rnd(2**32 * math.atan(2.0**-i) / (2 * math.pi)) for i in range(CORDIC_STEPS)]
LOG2T = [rnd(1024 * math.log2(1 + f / 64)) for f in range(64)]
ATT = [0] + [rnd(2000 * math.log10(k * math.pi / 2)) if k % 2 else 65535 for k in range(1, 128)]


# INTEGER HELPERS
def wrap(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def sat(value, bits):
    return max(-(1 << (bits - 1)), min((1 << (bits - 1)) - 1, value))


def sat32(value):
    return sat(value, 32)


def sat16(value):
    return sat(value, 16)


def bits(value, high, low):
    return (value >> low) & ((1 << (high - low + 1)) - 1)


def field_signed(word, high, low):
    return wrap(bits(word, high, low), high - low + 1)


# PARAMETERS
@dataclass
class Params:
    words: list = field(default_factory=lambda: [0] * 16)

    def w(self, index):
        return self.words[index] & 0xFFFFFFFF

    costas = property(lambda s: bits(s.w(0), 0, 0))
    pll_en = property(lambda s: bits(s.w(0), 1, 1))
    fll_en = property(lambda s: bits(s.w(0), 2, 2))
    dll_en = property(lambda s: bits(s.w(0), 3, 3))
    sequence_en = property(lambda s: bits(s.w(0), 4, 4))
    init_closure = property(lambda s: min(bits(s.w(0), 6, 5), 2))
    false_corr = property(lambda s: bits(s.w(0), 7, 7))
    lm_shift = property(lambda s: bits(s.w(0), 11, 8))
    pw_shift = property(lambda s: bits(s.w(0), 15, 12))
    c1p = property(lambda s: s.w(1))
    c1f = property(lambda s: s.w(2))
    c2p = property(lambda s: s.w(3))
    c2f = property(lambda s: s.w(4))
    c3p = property(lambda s: s.w(5))
    c1c = property(lambda s: s.w(6))
    c2c = property(lambda s: s.w(7))
    car_init = property(lambda s: wrap(s.w(8), 32))
    code_init = property(lambda s: wrap(s.w(9), 32))
    fll_gain = property(lambda s: bits(s.w(10), 15, 0))
    eml_gain = property(lambda s: bits(s.w(10), 31, 16))
    two_t = property(lambda s: bits(s.w(11), 15, 0))
    false_tol = property(lambda s: bits(s.w(11), 31, 16))
    false_step = property(lambda s: s.w(12))
    pll_thr = property(lambda s: field_signed(s.w(13), 15, 0))
    pll_lock_count = property(lambda s: bits(s.w(13), 23, 16))
    pll_loss_count = property(lambda s: bits(s.w(13), 31, 24))
    fll_thr = property(lambda s: bits(s.w(14), 15, 0))
    fll_lock_count = property(lambda s: bits(s.w(14), 23, 16))
    fll_loss_count = property(lambda s: bits(s.w(14), 31, 24))
    cn0_offset = property(lambda s: field_signed(s.w(15), 15, 0))


def make_ctrl(costas=0, pll=1, fll=1, dll=1, sequence=1, init_closure=0, false_corr=0, lm_shift=2,
              pw_shift=3):
    return (costas | pll << 1 | fll << 2 | dll << 3 | sequence << 4 | init_closure << 5 |
            false_corr << 7 | lm_shift << 8 | pw_shift << 12)


# STATE
@dataclass
class State:
    acc1: int = 0
    acc2: int = 0
    accc: int = 0
    sp: int = 0
    sn: int = 0
    se: int = 0
    pw_valid: int = 0
    lmf: int = 0
    closure: int = 0
    pll_lock: int = 0
    fll_lock: int = 0
    pll_count: int = 0
    fll_count: int = 0
    gen: int = 0


@dataclass
class Item:
    channel: int = 0
    gen: int = 0
    start: int = 0
    epoch_time: int = 0
    p: tuple = (0, 0)
    e: tuple = (0, 0)
    l: tuple = (0, 0)
    n: tuple = (0, 0)
    cross: int = 0
    dot: int = 0


@dataclass
class Result:
    phase_err: int = 0
    freq_err: int = 0
    code_err: int = 0
    car_corr: int = 0
    code_corr: int = 0
    closure: int = 0
    pll_lock: int = 0
    fll_lock: int = 0
    cn0: int = 0
    lock_metric: int = 0
    false_k: int = 0
    false_atten: int = 0
    lock_changed: int = 0


# NORMALIZATION
def normalize(values):
    o = 0
    for v in values:
        v40 = v & ((1 << 40) - 1)
        o |= v40 ^ (((1 << 40) - 1) if v < 0 else 0)
    s = 0 if o == 0 else 27 - (o.bit_length() - 1)
    out = [wrap(v << s, 32) if s >= 0 else wrap(v >> -s, 32) for v in values]
    return out, s


# CORDIC
def cordic(x, y):
    if x < 0:
        x, y, z = -x, -y, 0x80000000
    else:
        z = 0
    for i in range(CORDIC_STEPS):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + CORDIC_ANGLES[i]
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - CORDIC_ANGLES[i]
        x, y, z = wrap(x, 32), wrap(y, 32), z & 0xFFFFFFFF
    return wrap(z, 32), x


def top16(z):
    return wrap(((z + (1 << 15)) & 0xFFFFFFFF) >> 16, 16)


# DISCRIMINATORS
def phase_discriminator(p, costas):
    (pi, pq), _ = normalize(list(p))
    zp, _ = cordic(pi, pq)
    if costas:
        zp = wrap(zp << 1, 32) >> 1
    return top16(zp)


def fll_discriminator(cross, dot, fll_gain, costas):
    (ncross, ndot), _ = normalize([cross, dot])
    zf, _ = cordic(ndot, ncross)
    if costas:
        zf = wrap(zf << 1, 32) >> 1
    theta = 0 if cross == 0 and dot == 0 else top16(zf)
    freq_err = (theta * fll_gain + 8) >> 4
    ef = sat16((freq_err + 512) >> 10)
    return freq_err, ef


def divide(num, den, frac):
    return 0 if den == 0 else (abs(num) << frac) // den


def code_discriminator(e, l, eml_gain):
    (ei, eq, li, lq), _ = normalize([e[0], e[1], l[0], l[1]])
    _, me = cordic(ei, eq)
    _, ml = cordic(li, lq)
    a, b = me >> 2, ml >> 2
    num, den = a - b, a + b
    q = divide(num, den, 15)
    r = min((q * eml_gain + (1 << 15)) >> 16, 32767)
    return -r if num < 0 else r


def lock_metric(p):
    (pi, pq), _ = normalize(list(p))
    i16, q16 = pi >> 14, pq >> 14
    ii, qq = i16 * i16, q16 * q16
    num, den = ii - qq, ii + qq
    q = divide(num, den, 14)
    return -q if num < 0 else q


def lock_step(locked, count, condition, lock_count, loss_count):
    met = (not condition) if locked else condition
    if not met:
        return locked, 0
    count = min(count + 1, 255)
    if count >= (loss_count if locked else lock_count):
        return 1 - locked, 0
    return locked, count


# C/N0
def shift_down(value, amount):
    return 0 if amount >= 32 else value >> amount


def log2q(x):
    m = x.bit_length() - 1
    f = bits((x << (31 - m)) & 0xFFFFFFFF, 30, 25)
    return 1024 * m + LOG2T[f]


def powers(p, n):
    (pi, pq, ni, nq), s = normalize([p[0], p[1], n[0], n[1]])
    pi, pq, ni, nq = pi >> 13, pq >> 13, ni >> 13, nq >> 13
    return pi * pi + pq * pq, ni * ni + nq * nq, s


def cn0_update(state, pp, pn, s, pw_shift, offset):
    if not state.pw_valid:
        sp, sn, se = pp, pn, s
    else:
        d = s - state.se
        if d >= 0:
            sp0, sn0, se = state.sp, state.sn, state.se
            pp, pn = shift_down(pp, 2 * d), shift_down(pn, 2 * d)
        else:
            sp0, sn0, se = shift_down(state.sp, -2 * d), shift_down(state.sn, -2 * d), s
        sp = sp0 + ((pp - sp0) >> pw_shift)
        sn = sn0 + ((pn - sn0) >> pw_shift)
    if (sp | sn) >> 29 == 0 and se < 27:
        sp, sn, se = sp << 2, sn << 2, se + 1
    if sp <= sn:
        cn0 = 0
    elif sn == 0:
        cn0 = 65535
    else:
        dl = log2q(sp - sn) - log2q(sn)
        cn0 = max(0, min(65535, ((dl * 19266 + (1 << 15)) >> 16) + offset))
    return sp, sn, se, cn0


# FALSE LOCK
def false_lock(ef, prm):
    kp = ef * prm.two_t
    j = (kp + (1 << 21)) >> 22
    e = kp - j * (1 << 22)
    fires = j != 0 and abs(j) <= 127 and abs(e) <= prm.false_tol * 64
    if not fires:
        return 0, 0, 0, 0
    k = -j
    kc = sat32(-k * prm.false_step)
    return 1, k, ATT[abs(k)], kc


# FILTERS
def mul(e, c):
    return (e * c + (1 << 15)) >> 16


def carrier_filter(acc1, acc2, ep, ef, prm, kc):
    inc1 = sat32(mul(ep, prm.c1p) + mul(ef, prm.c1f))
    v1 = sat32(acc1 + (inc1 >> 1))
    acc1 = sat32(acc1 + inc1)
    inc2 = sat32(v1 + sat32(mul(ep, prm.c2p) + mul(ef, prm.c2f)))
    out = sat32(sat32(acc2 + (inc2 >> 1)) + mul(ep, prm.c3p))
    acc2 = sat32(acc2 + inc2)
    acc2 = sat32(acc2 + kc)
    out = sat32(out + kc)
    return acc1, acc2, (out + 512) >> 10


def code_filter(accc, ec, prm):
    t1 = mul(ec, prm.c1c)
    out = sat32(sat32(accc + (t1 >> 1)) + mul(ec, prm.c2c))
    accc = sat32(accc + t1)
    return accc, (out + (1 << 15)) >> 16


# ONE UPDATE
class LoopUnit:
    def __init__(self):
        self.banks = {}
        self.state = {}
        self.events_enabled = 1

    def params(self, channel, bank):
        return self.banks.setdefault((channel, bank), Params())

    def write_param(self, channel, bank, word, data):
        self.params(channel, bank).words[word] = data & 0xFFFFFFFF

    def update(self, item, reload_loop):
        prm = self.params(item.channel, item.gen)
        old = self.state.get(item.channel)
        reload = item.start or old is None or (reload_loop and item.gen != old.gen)
        if reload:
            st = State(acc2=prm.car_init, accc=prm.code_init, closure=prm.init_closure, gen=item.gen)
        else:
            st = replace(old)
        res = Result()

        res.phase_err = phase_discriminator(item.p, prm.costas)
        res.freq_err, ef = fll_discriminator(item.cross, item.dot, prm.fll_gain, prm.costas)
        res.code_err = code_discriminator(item.e, item.l, prm.eml_gain)

        lm = lock_metric(item.p)
        lmf = st.lmf + ((lm - st.lmf) >> prm.lm_shift)
        pll_lock, pll_count = lock_step(st.pll_lock, st.pll_count, lmf > prm.pll_thr,
                                        prm.pll_lock_count, prm.pll_loss_count)
        fll_lock, fll_count = st.fll_lock, st.fll_count
        if item.cross != 0 or item.dot != 0:
            fll_lock, fll_count = lock_step(st.fll_lock, st.fll_count, abs(ef) <= prm.fll_thr,
                                            prm.fll_lock_count, prm.fll_loss_count)
        closure = st.closure
        if not prm.sequence_en:
            closure = prm.init_closure
        elif st.closure == CLOSURE_FLL:
            closure = CLOSURE_FLLPLL if fll_lock else CLOSURE_FLL
        elif st.closure == CLOSURE_FLLPLL:
            closure = CLOSURE_PLL if pll_lock else (CLOSURE_FLLPLL if fll_lock else CLOSURE_FLL)
        else:
            closure = CLOSURE_PLL if pll_lock else CLOSURE_FLLPLL

        pp, pn, s = powers(item.p, item.n)
        sp, sn, se, res.cn0 = cn0_update(st, pp, pn, s, prm.pw_shift, prm.cn0_offset)

        fires, k, att, kc = false_lock(ef, prm)
        res.false_k, res.false_atten = k, att
        if not prm.false_corr:
            kc = 0

        ep = res.phase_err if (prm.pll_en and st.closure != CLOSURE_FLL) else 0
        ef_in = ef if (prm.fll_en and st.closure != CLOSURE_PLL) else 0
        ec = res.code_err if prm.dll_en else 0
        acc1, acc2, res.car_corr = carrier_filter(st.acc1, st.acc2, ep, ef_in, prm, kc)
        accc, res.code_corr = code_filter(st.accc, ec, prm)

        res.closure, res.pll_lock, res.fll_lock = closure, pll_lock, fll_lock
        res.lock_metric = lmf
        res.lock_changed = int(closure != st.closure or pll_lock != st.pll_lock or
                               fll_lock != st.fll_lock)
        self.state[item.channel] = State(acc1, acc2, accc, sp, sn, se, 1, lmf, closure, pll_lock,
                                         fll_lock, pll_count, fll_count, item.gen)
        event = None
        if res.lock_changed and self.events_enabled:
            event = dict(channel=item.channel, arg=closure | pll_lock << 2 | fll_lock << 3,
                         time=item.epoch_time, data0=(res.cn0 | (lmf & 0xFFFF) << 16),
                         data1=res.freq_err & 0xFFFFFFFF)
        return res, event, dict(reload=reload, ef=ef, lm=lm, fires=fires, state=self.state[item.channel])


# HOST-SIDE GAINS (section "Gains from the loop bandwidth")
KP = 2**42 / FS
KF = 2**52 / FS
KC = 2**50 / FS


def pll2_fll1_gains(bn_pll, bn_fll, t):
    w0p, w0f = bn_pll / 0.53, 4 * bn_fll
    return dict(c1p=0, c1f=0, c2p=w0p**2 * t * KP, c2f=w0f * t * KF, c3p=1.414 * w0p * KP)


def pll3_fll2_gains(bn_pll, bn_fll, t):
    w0p, w0f = bn_pll / 0.7845, bn_fll / 0.53
    return dict(c1p=w0p**3 * t * t * KP, c1f=w0f**2 * t * t * KF, c2p=1.1 * w0p**2 * t * KP,
                c2f=1.414 * w0f * t * KF, c3p=2.4 * w0p * KP)


def dll_gains(bn, t, order):
    if order == 1:
        return dict(c1c=0, c2c=4 * bn * KC)
    w0 = bn / 0.53
    return dict(c1c=w0**2 * t * KC, c2c=1.414 * w0 * KC)
