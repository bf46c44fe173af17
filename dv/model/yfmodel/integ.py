from dataclasses import dataclass, field

from .lane import FLAG_BLOCK_END, FLAG_INTERVAL_END, FLAG_START, FLAG_STEPPED

BSUM_W = 40
ISAMP_MAX = (1 << 24) - 1
PERIODS_MAX = 127
LOAD_AGE_MAX = 511


def clamp(value, bits):
    """Clamp to the signed range of `bits`, and say whether it clamped."""
    high = (1 << (bits - 1)) - 1
    low = -(1 << (bits - 1))
    if value > high:
        return high, True
    if value < low:
        return low, True
    return value, False


# TRANSITION SEARCH
def hypothesis_signs(hypothesis, count):
    """Signs of the blocks under a hypothesis, +1 for block 0 and for every clear bit."""
    return [1] + [-1 if (hypothesis >> (index - 1)) & 1 else 1 for index in range(1, count)]


def search(blocks):
    """Winning hypothesis over the stored blocks and its signs, the lowest among equal powers."""
    count = len(blocks)
    best, best_power = 0, -1
    for hypothesis in range(1 << (count - 1)):
        signs = hypothesis_signs(hypothesis, count)
        prompt_i = sum(sign * block[4] for sign, block in zip(signs, blocks))
        prompt_q = sum(sign * block[5] for sign, block in zip(signs, blocks))
        power = prompt_i * prompt_i + prompt_q * prompt_q
        if power > best_power:
            best, best_power = hypothesis, power
    return best, hypothesis_signs(best, count)


def combine(blocks, signs, width):
    """Signed blocks added in order with clamping, then the sign rule on the prompt in-phase sum."""
    return combine_clamped(blocks, signs, width)[:2]


def combine_clamped(blocks, signs, width):
    """combine, and whether any of its additions or negations clamped."""
    sums = [0] * 12
    clamped = False
    for sign, block in zip(signs, blocks):
        for index in range(12):
            sums[index], hit = clamp(sums[index] + sign * block[index], width)
            clamped |= hit
    negated = len(blocks) > 1 and sums[4] < 0
    if negated:
        pairs = [clamp(-value, width) for value in sums]
        sums = [value for value, _ in pairs]
        clamped |= any(hit for _, hit in pairs)
    return sums, negated, clamped


@dataclass
class Item:
    channel: int
    gen: int
    kind: int  # 0 epoch, 1 update
    dflags: int
    seq: int
    epoch_time: int
    period: int
    block: int
    sec: int
    car_freq: int
    code_rate: int
    car_phase: int
    code_frac: int
    samples: int = 0
    periods: int = 0
    sums: list = field(default_factory=lambda: [0] * 12)  # VE, E, P, L, VL, noise, I then Q
    fll_cross: int = 0
    fll_dot: int = 0
    sum_sat: bool = False
    sched_late: bool = False
    sched_dropped: bool = False
    hypothesis: int = 0
    negated: bool = False
    step_loaded: bool = False
    set_loaded: bool = False
    load_age: int = 0


@dataclass
class IntegState:
    block: list = field(default_factory=lambda: [0] * 12)
    stored: list = field(default_factory=list)  # closed blocks of a data-channel interval
    searched: list = field(default_factory=list)  # blocks of the last search, for coverage
    interval: list = field(default_factory=lambda: [0] * 12)
    cross: int = 0
    dot: int = 0
    samples: int = 0
    periods: int = 0
    sat: bool = False
    last_gen: int = None
    prev: tuple = None  # prompt I, prompt Q, gen, seq, long block closed, stepped


class Integ:
    """Extended integration of every channel, one dump in, one item out."""

    def __init__(self, acc_width, channels=128, max_m=5):
        self.acc_width = acc_width
        self.width = acc_width + 7
        self.max_m = max_m
        self.banks = [[{}, {}] for _ in range(channels)]
        self.state = [IntegState() for _ in range(channels)]

    def write_param(self, channel, bank, addr, data):
        self.banks[channel][bank][addr & 0xFF] = data & 0xFFFFFFFF

    def bank(self, channel, gen):
        words = self.banks[channel][gen]
        ctrl = words.get(0x00, 0)
        chips = 0
        for index in range(4):
            chips |= words.get(0x01 + index, 0) << (32 * index)
        chips &= (1 << 100) - 1
        return bool(ctrl & 1), bool(ctrl & 2), chips

    def raw_enabled(self, channel, gen):
        return self.bank(channel, gen)[1]

    def dump(self, channel, dump):
        """Take one lane dump (lane.Dump) of a channel and return its item."""
        data, _, chips = self.bank(channel, dump.gen)
        state = self.state[channel]
        width = self.width
        flat = [value for pair in dump.sums for value in pair]

        # wipe-off
        if (chips >> dump.sec) & 1:
            flat = [-value for value in flat]

        # opening
        start = bool(dump.flags & FLAG_START)
        new_gen = state.last_gen is not None and state.last_gen != dump.gen
        open_block = dump.period == 0 or start or new_gen
        open_interval = (dump.period == 0 and dump.block == 0) or start or new_gen
        if open_block:
            state.block = [0] * 12
        if open_interval:
            state.stored = []
            state.interval = [0] * 12
            state.cross = state.dot = 0
            state.samples = state.periods = 0
            state.sat = False
        state.last_gen = dump.gen

        # block sum
        for index in range(12):
            state.block[index], clamped = clamp(state.block[index] + flat[index], width)
            state.sat |= clamped

        # block close
        if dump.flags & (FLAG_BLOCK_END | FLAG_INTERVAL_END):
            if not data:
                for index in range(12):
                    state.interval[index], clamped = clamp(
                        state.interval[index] + state.block[index], width)
                    state.sat |= clamped
            elif len(state.stored) < self.max_m:
                state.stored.append(list(state.block))
            else:
                last = state.stored[-1]
                for index in range(12):
                    last[index], clamped = clamp(last[index] + state.block[index], width)
                    state.sat |= clamped
            state.block = [0] * 12

        # counts
        state.samples = min(state.samples + dump.samples, ISAMP_MAX)
        state.periods = min(state.periods + 1, PERIODS_MAX)

        # prompt and FLL pair
        shift = self.acc_width - 16
        prompt_i = clamp(flat[4] >> shift, 16)[0]
        prompt_q = clamp(flat[5] >> shift, 16)[0]
        prev = state.prev
        paired = (prev is not None and prev[2] == dump.gen
                  and prev[3] == (dump.seq - 1) & 0xFFFF and not start
                  and not prev[5] and not (data and prev[4]))
        if paired:
            q_i, q_q = prev[0], prev[1]
            state.cross, clamped = clamp(state.cross + (q_i * prompt_q - q_q * prompt_i), BSUM_W)
            state.sat |= clamped
            state.dot, clamped = clamp(state.dot + (q_i * prompt_i + q_q * prompt_q), BSUM_W)
            state.sat |= clamped
        block_edge = bool(dump.flags & (FLAG_BLOCK_END | FLAG_INTERVAL_END)) and dump.period != 0
        stepped = bool(dump.flags & FLAG_STEPPED)
        state.prev = (prompt_i, prompt_q, dump.gen, dump.seq, block_edge, stepped)

        item = Item(channel=channel, gen=dump.gen, kind=0, dflags=dump.flags, seq=dump.seq,
                    epoch_time=dump.epoch_time, period=dump.period, block=dump.block,
                    sec=dump.sec, car_freq=dump.car_freq, code_rate=dump.code_rate,
                    car_phase=dump.car_phase, code_frac=dump.code_frac)

        # interval end
        if dump.flags & FLAG_INTERVAL_END:
            item.kind = 1
            if data:
                item.hypothesis, signs = search(state.stored)
                item.sums, item.negated, clamped = combine_clamped(state.stored, signs, width)
                state.sat |= clamped
                state.searched = state.stored
                state.stored = []
            else:
                item.sums = list(state.interval)
            item.fll_cross, item.fll_dot = state.cross, state.dot
            item.samples, item.periods = state.samples, state.periods
            item.sum_sat = state.sat
            valid, first, seq = dump.load
            item.step_loaded = bool(valid and first)
            item.set_loaded = bool(valid)
            item.load_age = min((dump.seq - seq) & 0xFFFF, LOAD_AGE_MAX) if valid else 0
            state.interval = [0] * 12
            state.cross = state.dot = 0
            state.samples = state.periods = 0
            state.sat = False
        return item
