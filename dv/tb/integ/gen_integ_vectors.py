#!/usr/bin/env python3
import argparse
import math
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from yfmodel.integ import BSUM_W, Integ, clamp, combine, hypothesis_signs, search  # noqa: E402
from yfmodel.lane import (FLAG_BLOCK_END, FLAG_DROPPED, FLAG_FLIP, FLAG_INTERVAL_END,  # noqa: E402
                          FLAG_START, Dump)

NH10 = [0, 0, 0, 0, 1, 1, 0, 1, 0, 1]
NH20 = [0, 0, 0, 0, 0, 1, 0, 0, 1, 1, 0, 1, 0, 1, 0, 0, 1, 1, 1, 0]
INTEG_UNIT = 0x100


# BANKS
def random_bank(rng, max_m):
    data = rng.random() < 0.25
    choice = rng.randrange(4)
    if choice == 0:
        length, chips = 10, NH10
    elif choice == 1:
        length, chips = 20, NH20
    elif choice == 2:
        length, chips = 1, [rng.randrange(2) for _ in range(100)]
    else:
        length = rng.randrange(2, 101)
        chips = [rng.randrange(2) for _ in range(100)]
    code = sum(bit << index for index, bit in enumerate(chips))
    return {
        "data": data,
        "sec_len": length,
        "code": code,
        "n": rng.choice([1, 4, 20]),
        "m": 1 if data else rng.randrange(1, max_m + 1),
    }


def bank_writes(channel, bank, config):
    ctrl = int(config["data"])
    words = [ctrl] + [(config["code"] >> (32 * index)) & 0xFFFFFFFF for index in range(4)]
    return [(channel, bank, INTEG_UNIT | index, word) for index, word in enumerate(words)]


# LANE FRAMING
class Channel:
    def __init__(self, rng, max_m):
        self.banks = [random_bank(rng, max_m), random_bank(rng, max_m)]
        self.gen = 0
        self.running = False
        self.seq = 0
        self.time = rng.randrange(1000)
        self.period = self.block = self.sec = 0


def next_dump(rng, number, channel, acc_width):
    flags = 0
    if not channel.running:
        channel.running = True
        channel.gen ^= 1
        bank = channel.banks[channel.gen]
        channel.period = rng.randrange(bank["n"])
        channel.block = rng.randrange(bank["m"])
        channel.sec = rng.randrange(bank["sec_len"])
        channel.seq = 0
        flags |= FLAG_START
    bank = channel.banks[channel.gen]
    channel.seq += 1
    if rng.random() < 0.02:
        channel.seq += 1
        flags |= FLAG_DROPPED
        channel.sec = (channel.sec + 1) % bank["sec_len"]
        channel.period += 1
        if channel.period >= bank["n"]:
            channel.period = 0
            channel.block = (channel.block + 1) % bank["m"]

    period, block, sec = channel.period, channel.block, channel.sec
    if period == bank["n"] - 1:
        flags |= FLAG_BLOCK_END
        if block == bank["m"] - 1:
            flags |= FLAG_INTERVAL_END
    channel.period += 1
    if channel.period >= bank["n"]:
        channel.period = 0
        channel.block = (channel.block + 1) % bank["m"]
    channel.sec = (channel.sec + 1) % bank["sec_len"]

    flip = bool(flags & FLAG_INTERVAL_END) and rng.random() < 0.15
    if flip:
        flags |= FLAG_FLIP

    top = (1 << (acc_width - 1)) - 1
    sums = []
    for _ in range(6):
        pair = []
        for _ in range(2):
            pick = rng.random()
            if pick < 0.03:
                pair.append(top)
            elif pick < 0.06:
                pair.append(-top - 1)
            else:
                pair.append(rng.randrange(-top - 1, top + 1) >> rng.randrange(8))
        sums.append(tuple(pair))
    channel.time += 75 + rng.randrange(4)
    dump = Dump(slot=number, gen=channel.gen, seq=channel.seq & 0xFFFF, epoch_time=channel.time,
                samples=rng.randrange(1, 20001), period=period, block=block, sec=sec,
                flags=flags, car_freq=rng.getrandbits(32), code_rate=rng.getrandbits(32),
                car_phase=rng.getrandbits(64), code_frac=rng.getrandbits(32), sums=sums)
    if flip:
        channel.gen ^= 1
        channel.period = channel.block = 0
        channel.sec %= channel.banks[channel.gen]["sec_len"]
    return dump, flip


# VECTOR FILE
class Vectors:
    """Parameter writes, dumps and the model's items, in the order the testbench sends them."""

    def __init__(self, acc_width, max_m):
        self.model = Integ(acc_width, max_m=max_m)
        self.lines = []
        self.updates = []  # data-channel update items with the blocks they searched
        self.items = []

    def write_bank(self, channel, bank, config):
        for number, bank_number, addr, data in bank_writes(channel, bank, config):
            self.model.write_param(number, bank_number, addr, data)
            self.lines.append(f"P {number} {bank_number} {addr:x} {data:x}")

    def send(self, dump):
        item = self.model.dump(dump.slot, dump)
        if item.kind == 1 and self.model.bank(dump.slot, dump.gen)[0]:
            blocks = self.model.state[dump.slot].searched
            signs = hypothesis_signs(item.hypothesis, len(blocks))
            item.sum_sat |= search_flag(blocks, signs, self.model.width)
        self.items.append(item)
        mask = (1 << BSUM_W) - 1
        sums = " ".join(f"{value & mask:x}" for value in item.sums)
        self.lines.append(dump.line())
        self.lines.append(f"I {item.kind} {item.samples:x} {item.periods:x} {int(item.sum_sat)} "
                          f"{item.fll_cross & mask:x} {item.fll_dot & mask:x} {sums} "
                          f"{item.hypothesis:x} {int(item.negated)}")
        if item.kind == 1 and self.model.bank(dump.slot, dump.gen)[0]:
            blocks = [list(block) for block in self.model.state[dump.slot].searched]
            self.updates.append((item, blocks))
        return item

    def write(self, out):
        out = Path(out)
        out.mkdir(parents=True, exist_ok=True)
        (out / "integ_vectors.txt").write_text("\n".join(self.lines) + "\n")


def require(condition, message):
    if not condition:
        sys.exit(f"gen_integ_vectors: {message}")


def powers(blocks):
    result = []
    for hypothesis in range(1 << (len(blocks) - 1)):
        signs = hypothesis_signs(hypothesis, len(blocks))
        prompt_i = sum(sign * block[4] for sign, block in zip(signs, blocks))
        prompt_q = sum(sign * block[5] for sign, block in zip(signs, blocks))
        result.append(prompt_i * prompt_i + prompt_q * prompt_q)
    return result


def search_flag(blocks, signs, width):
    """Whether the search's signed additions or its sign rule clamp, which sets sum_sat.

    The model in dv/model leaves the flag to the dump steps, so the vectors add this rule.
    """
    low = -(1 << (width - 1))
    sums = [0] * 12
    hit = False
    for sign, block in zip(signs, blocks):
        for index in range(12):
            sums[index], clamped = clamp(sums[index] + sign * block[index], width)
            hit |= clamped
    if len(blocks) > 1 and sums[4] < 0:
        hit |= low in sums
    return hit


def search_clamps(blocks, signs, width):
    """Whether the ordered signed sums clamp, and whether the order changed the result."""
    clamped = reordered = False
    for index in range(12):
        total = 0
        for sign, block in zip(signs, blocks):
            total, hit = clamp(total + sign * block[index], width)
            clamped |= hit
        exact = clamp(sum(sign * block[index] for sign, block in zip(signs, blocks)), width)[0]
        reordered |= total != exact
    return clamped, reordered


# HAND-WORKED SEARCH CASES
# Blocks hold only the prompt (index 4 and 5) and one more sum where it matters.
def prompt_block(prompt_i, prompt_q, other=0):
    block = [0] * 12
    block[4], block[5], block[0] = prompt_i, prompt_q, other
    return block


def hand_checks():
    width = 27
    top = (1 << (width - 1)) - 1

    # two blocks, opposite signs: h = 1 gives (5 + 5)^2
    blocks = [prompt_block(5, 0), prompt_block(-5, 0)]
    require(search(blocks) == (1, [1, -1]), "two blocks of opposite sign")
    require(combine(blocks, [1, -1], width) == ([0, 0, 0, 0, 10] + [0] * 7, False),
            "two blocks combined")

    # all-zero prompts tie everywhere, so h = 0 and nothing is negated
    blocks = [prompt_block(0, 0, 7) for _ in range(5)]
    require(search(blocks) == (0, [1] * 5), "all-zero prompts")
    require(combine(blocks, [1] * 5, width)[0][0] == 35, "all-zero prompts combined")

    # 3*4 + 4*(-3) = 0, so h = 0 and h = 1 both give 50, and 0 wins
    blocks = [prompt_block(3, 4), prompt_block(4, -3)]
    require(powers(blocks) == [50, 50] and search(blocks)[0] == 0, "symmetric pair")

    # block 1 of zero prompt: h = 0 and h = 1 tie, h = 2 flips block 2 to win
    blocks = [prompt_block(2, 0), prompt_block(0, 0), prompt_block(-2, 0)]
    require(powers(blocks) == [0, 0, 16, 16] and search(blocks)[0] == 2, "zero middle block")

    # bits of h: bit 0 flips block 1, bit 3 flips block 4
    blocks = [prompt_block(1, 0), prompt_block(-1, 0), prompt_block(1, 0), prompt_block(1, 0),
              prompt_block(-1, 0)]
    require(search(blocks)[0] == 0b1001, "bit order of the hypothesis")

    # the winner's prompt in-phase sum is negative: all twelve are negated
    blocks = [prompt_block(-3, 1, 4), prompt_block(-3, 1, -9)]
    sums, negated = combine(blocks, search(blocks)[1], width)
    require(search(blocks)[0] == 0 and negated and sums[4] == 6 and sums[5] == -2
            and sums[0] == 5, "negated sums")

    # a prompt in-phase sum of exactly zero is not negative
    blocks = [prompt_block(0, 3, 1), prompt_block(0, 3, 1)]
    require(combine(blocks, [1, 1], width) == ([2, 0, 0, 0, 0, 6] + [0] * 6, False),
            "zero prompt in-phase sum")

    # the most negative sum negates to the top of the range
    blocks = [prompt_block(-(1 << 25), 0), prompt_block(-(1 << 25), 0)]
    sums, negated = combine(blocks, [1, 1], width)
    require(negated and sums[4] == top, "most negative prompt in-phase sum")

    # clamping in order: +top, +top, -top gives top - top = 0, not the exact top
    blocks = [prompt_block(1, 0, top), prompt_block(1, 0, top), prompt_block(1, 0, -top)]
    sums, _ = combine(blocks, [1, 1, 1], width)
    require(sums[0] == 0, "ordered clamping")

    # one block: no search and no negation
    blocks = [prompt_block(-4, 0, 3)]
    require(search(blocks) == (0, [1]) and combine(blocks, [1], width) ==
            ([3, 0, 0, 0, -4] + [0] * 7, False), "single block")


# SIGNAL DUMPS
class Lane:
    """One channel's framing and signal, 1 ms code periods and N = 20 unless given."""

    def __init__(self, rng, number, data, m, cn0, acc_width, sec_len=1, bit_offset=0, n=20):
        self.rng = rng
        self.number = number
        self.config = {"data": data, "sec_len": sec_len, "code": code_of(NH20 if sec_len == 20
                                                                          else [0] * 20),
                       "n": n, "m": m}
        self.m = m
        self.n = n
        self.acc_width = acc_width
        self.sigma = float(1 << (acc_width - 8))
        self.amplitude = self.sigma * math.sqrt(2 * 10 ** (cn0 / 10) * 1e-3)
        self.bit_offset = bit_offset  # bit edges this many ms ahead of the block edges
        self.gen = 0
        self.seq = 0
        self.ms = 0
        self.period = self.block = 0
        self.start = True
        self.dropped = False
        self.phase = rng.random()
        self.freq = rng.uniform(-1.0, 1.0)
        self.time = rng.randrange(1 << 20)
        self.bits = {}
        self.patterns = []
        self.truth = {}  # epoch time of an interval end: hypothesis of the sent bits
        self.opens_at_edge = {}  # epoch time of an interval end: the interval opened at a bit edge
        self.cn0 = cn0

    def bit(self, index):
        if index not in self.bits:
            # a whole interval of bits at once, from the pattern list
            first = index - index % self.m
            if not self.patterns:
                self.patterns = self.next_patterns()
            pattern = self.patterns.pop(0)
            level = self.rng.choice([1, -1])
            for offset in range(self.m):
                if offset and (pattern >> (offset - 1)) & 1:
                    level = -level
                self.bits[first + offset] = level
        return self.bits[index]

    def next_patterns(self):
        # transition patterns as bit k-1 set for an edge before block k
        edges = list(range(self.m - 1))
        single = [1 << edge for edge in edges]
        every = [(1 << (self.m - 1)) - 1]
        randoms = [self.rng.randrange(1 << (self.m - 1)) for _ in range(max(2, self.m))]
        patterns = [0] + single + every + list(range(1 << (self.m - 1))) + randoms
        self.rng.shuffle(patterns)
        return patterns

    def sums(self):
        top = (1 << (self.acc_width - 1)) - 1
        ms = self.ms + self.bit_offset
        level = self.bit(ms // 20) if self.config["data"] else 1
        chip = NH20[self.period] if self.config["sec_len"] == 20 else 0
        sign = -level if chip else level
        angle = 2 * math.pi * (self.phase + self.freq * self.ms * 1e-3)
        shape = [0.2, 0.5, 1.0, 0.5, 0.2, 0.0]
        result = []
        for gain in shape:
            pair = []
            for part in (math.cos(angle), math.sin(angle)):
                value = sign * gain * self.amplitude * part + self.rng.gauss(0, self.sigma)
                pair.append(max(-top - 1, min(top, round(value))))
            result.append(tuple(pair))
        return result

    def next_dump(self, flip_percent=5, drop_percent=1):
        flags = 0
        if self.start:
            flags |= FLAG_START
        if self.dropped:
            flags |= FLAG_DROPPED
        self.seq = (self.seq + 1) & 0xFFFF
        if self.period == self.n - 1:
            flags |= FLAG_BLOCK_END
            if self.block == self.m - 1:
                flags |= FLAG_INTERVAL_END
        if flags & FLAG_INTERVAL_END:
            self.opens_at_edge[self.time] = (self.ms - (self.n * self.m - 1)) % 20 == 0
        if flags & FLAG_INTERVAL_END and self.config["data"]:
            # majority bit of each block, 19 or 20 of its 20 code periods
            first = self.ms // self.n - (self.m - 1)
            levels = [self.bit(first + block) for block in range(self.m)]
            expected = sum(1 << (block - 1) for block in range(1, self.m)
                           if levels[block] != levels[0])
            self.truth[self.time] = expected
        flip = bool(flags & FLAG_INTERVAL_END) and self.rng.randrange(100) < flip_percent
        if flip:
            flags |= FLAG_FLIP
        sec = self.period if self.config["sec_len"] == 20 else 0
        dump = Dump(slot=self.number, gen=self.gen, seq=self.seq, epoch_time=self.time,
                    samples=self.rng.randrange(15000, 20001), period=self.period,
                    block=self.block, sec=sec, flags=flags, car_freq=self.rng.getrandbits(32),
                    code_rate=self.rng.getrandbits(32), car_phase=self.rng.getrandbits(64),
                    code_frac=self.rng.getrandbits(32), sums=self.sums())
        if flip:
            self.gen ^= 1
        self.start = False
        self.dropped = False
        self.advance()
        # a lost dump, never the one that opens an interval
        if self.rng.randrange(100) < drop_percent and not (self.period == 0 and self.block == 0):
            self.seq = (self.seq + 1) & 0xFFFF
            self.dropped = True
            self.advance()
        return dump

    def advance(self):
        self.ms += 1
        self.time = (self.time + 75000) & ((1 << 64) - 1)
        self.period += 1
        if self.period == self.n:
            self.period = 0
            self.block = (self.block + 1) % self.m

    def restart(self):
        """Start again mid-interval, as after a commit."""
        self.start = True
        self.seq = 0
        self.ms += 20 * self.rng.randrange(1, 4) + self.rng.randrange(20)
        self.period = self.ms % self.n
        self.block = (self.ms // self.n) % self.m
        self.bits = {}
        self.patterns = []


def code_of(chips):
    return sum(bit << index for index, bit in enumerate(chips))


def interleave(vectors, lanes, rng, dumps, restart_percent=0.0):
    for lane in lanes:
        vectors.write_bank(lane.number, 0, lane.config)
        vectors.write_bank(lane.number, 1, lane.config)
    for _ in range(dumps):
        lane = rng.choice(lanes)
        if rng.random() * 100 < restart_percent:
            lane.restart()
        vectors.send(lane.next_dump())


def scenario_bts(args, rng, vectors):
    """Data channels of M = --m with transitions at block edges, a few pilots alongside."""
    m = args.m
    lanes = []
    cn0s = [25.0, 30.0, 35.0, 45.0]
    for number in range(8):
        lanes.append(Lane(rng, 3 + 5 * number, True, m, cn0s[number % 4], args.acc_width,
                          sec_len=20 if number % 2 else 1))
    for number in range(2):
        lanes.append(Lane(rng, 90 + number, False, m, 40.0, args.acc_width,
                          sec_len=20 if number else 1))
    interleave(vectors, lanes, rng, args.dumps, restart_percent=0.2)

    data = vectors.updates
    strong = check_truth(vectors, lanes, m)
    require(len(data) >= 8 * 4, f"only {len(data)} data-channel updates")
    winners = {item.hypothesis for item, _ in data}
    require(winners == set(range(1 << (m - 1))), f"winning hypotheses {sorted(winners)}")
    if m > 1:
        require(any(item.negated for item, _ in data), "no negated interval")
        require(any(not item.negated for item, blocks in data if len(blocks) == m),
                "no interval kept its sign")
        require(any(len(blocks) < m for _, blocks in data), "no interval with fewer blocks")
    else:
        require(not any(item.negated or item.hypothesis for item, _ in data), "search at M = 1")
    return f"{len(data)} data updates, winners {sorted(winners)}, {strong} at 45 dB-Hz"


def check_truth(vectors, lanes, m):
    """At 45 dB-Hz the winner must be the pattern of the sent bits."""
    by_number = {lane.number: lane for lane in lanes}
    strong = 0
    for item, blocks in vectors.updates:
        lane = by_number[item.channel]
        if lane.cn0 < 45.0 or len(blocks) != m or item.epoch_time not in lane.truth:
            continue
        strong += 1
        require(item.hypothesis == lane.truth[item.epoch_time],
                f"channel {item.channel} seq {item.seq}: hypothesis {item.hypothesis}, "
                f"sent {lane.truth[item.epoch_time]}")
    require(strong >= 4, f"only {strong} complete intervals at 45 dB-Hz")
    return strong


def scenario_fll_edges(args, rng, vectors):
    """Data channels of two code periods per interval, with bit edges on block edges.

    A pair across a block edge of a data channel is not formed, so an interval that opens at a bit
    edge keeps only the pair inside its block, and its frequency angle stays that of the signal.
    Pilots alongside keep their pairs across the block edge.
    """
    lanes = []
    for number in range(6):
        lane = Lane(rng, 7 + 11 * number, True, 1, 55.0, args.acc_width, n=2)
        lane.freq = [150.0, -150.0, 60.0][number % 3]
        lanes.append(lane)
    for number in range(2):
        lane = Lane(rng, 100 + number, False, 1, 55.0, args.acc_width, n=2)
        lane.freq = 120.0
        lanes.append(lane)
    interleave(vectors, lanes, rng, args.dumps)

    by_number = {lane.number: lane for lane in lanes}
    checked = edges = 0
    for item in vectors.items:
        lane = by_number[item.channel]
        if item.kind != 1 or item.dflags & FLAG_START:
            continue
        expected = 2 * math.pi * lane.freq * 1e-3
        angle = math.atan2(item.fll_cross, item.fll_dot)
        require(abs(angle - expected) < 0.35,
                f"channel {item.channel} seq {item.seq}: FLL angle {angle:.3f}, signal "
                f"{expected:.3f}")
        checked += 1
        edges += lane.config["data"] and lane.opens_at_edge.get(item.epoch_time, False)
    require(checked >= 200, f"only {checked} intervals checked")
    require(edges >= 10, f"only {edges} data intervals open at a bit edge")
    return f"{checked} intervals, {edges} data intervals open at a bit edge"


def scenario_last_ms(args, rng, vectors):
    """M = 5 with every bit edge one code period ahead of the block edge."""
    lanes = []
    for number in range(6):
        lanes.append(Lane(rng, 10 + 17 * number, True, 5, [45.0, 35.0, 30.0][number % 3],
                          args.acc_width, sec_len=20 if number % 2 else 1, bit_offset=1))
    lanes.append(Lane(rng, 127, False, 5, 45.0, args.acc_width, bit_offset=1))
    interleave(vectors, lanes, rng, args.dumps)

    data = vectors.updates
    winners = {item.hypothesis for item, _ in data}
    require(winners == set(range(16)), f"winning hypotheses {sorted(winners)}")
    strong = check_truth(vectors, lanes, 5)
    return f"{len(data)} data updates, {strong} at 45 dB-Hz"


# CRAFTED FRAMES
class Framer:
    """Dumps of one channel with frames and flags set by the caller, not by a lane."""

    def __init__(self, rng, number, max_m):
        self.rng = rng
        self.number = number
        self.max_m = max_m
        self.seq = 0
        self.time = rng.randrange(1 << 20)
        self.start = True

    def interval(self, blocks):
        """Dumps of one interval, each block a list of per-dump sums (six I, Q pairs)."""
        lanelike = self.max_m > 1 and len(blocks) <= self.max_m and self.rng.random() < 0.5
        for index, block in enumerate(blocks):
            for offset, sums in enumerate(block):
                if lanelike:
                    period = min(offset, 31)
                    frame_block = index
                else:
                    # only the first dump opens, so any number of blocks fits one interval
                    period = 0 if index == 0 and offset == 0 else max(1, min(offset, 31))
                    frame_block = 0
                flags = FLAG_START if self.start else 0
                if offset == len(block) - 1:
                    flags |= FLAG_BLOCK_END
                    if index == len(blocks) - 1:
                        flags |= FLAG_INTERVAL_END
                self.seq = (self.seq + 1) & 0xFFFF
                self.time += 75000
                self.start = False
                yield Dump(slot=self.number, gen=0, seq=self.seq, epoch_time=self.time,
                           samples=self.rng.randrange(1, 20001), period=period,
                           block=frame_block, sec=0, flags=flags,
                           car_freq=self.rng.getrandbits(32), code_rate=self.rng.getrandbits(32),
                           car_phase=self.rng.getrandbits(64),
                           code_frac=self.rng.getrandbits(32), sums=sums)


def run_framers(vectors, rng, streams, numbers):
    """Interleave the dump streams of several data channels, each in its own order."""
    for number in numbers:
        # no secondary code: chip 0 is 0, and the chips above it are never read
        config = {"data": True, "sec_len": 1, "code": rng.getrandbits(100) & ~1}
        vectors.write_bank(number, 0, config)
        vectors.write_bank(number, 1, config)
    streams = list(streams)
    while streams:
        stream = rng.choice(streams)
        dump = next(stream, None)
        if dump is None:
            streams.remove(stream)
        else:
            vectors.send(dump)


def spread(rng, total, count, limit):
    """`count` dump values in the A-bit range whose sum is exactly `total`."""
    values = [0] * count
    remaining = total
    for index in range(count):
        left = count - index - 1
        low = max(-limit - 1, remaining - left * limit)
        high = min(limit, remaining + left * (limit + 1))
        values[index] = rng.randint(low, high) if left else remaining
        remaining -= values[index]
    rng.shuffle(values)
    return values


def block_of(rng, length, prompt_i, prompt_q, acc_width, others=None):
    """Dumps of one block with the given prompt sums and random other sums."""
    limit = (1 << (acc_width - 1)) - 1
    column_i = spread(rng, prompt_i, length, min(limit, 3 + abs(prompt_i)))
    column_q = spread(rng, prompt_q, length, min(limit, 3 + abs(prompt_q)))
    dumps = []
    for offset in range(length):
        sums = []
        for correlator in range(6):
            if correlator == 2:
                sums.append((column_i[offset], column_q[offset]))
            elif others is not None:
                sums.append(others(correlator, offset))
            else:
                sums.append((rng.randint(-limit - 1, limit) >> 8,
                             rng.randint(-limit - 1, limit) >> 8))
        dumps.append(sums)
    return dumps


def tie_prompts(rng, m, case):
    if case == "zero":
        return [(0, 0)] * m
    if case == "sparse":
        return [(rng.choice([0, 0, 1, -1]), rng.choice([0, 0, 1, -1])) for _ in range(m)]
    if case == "orthogonal":
        # (a, c) and t(-c, a) cross to zero, so both signs of the pair give equal power
        a, c = rng.randint(-4, 4), rng.randint(-4, 4)
        scale = rng.choice([1, -1, 2])
        rest = [(0, 0)] * (m - 2)
        return [(a, c), (-scale * c, scale * a)] + rest
    if case == "mirror":
        level = rng.choice([1, -1, 3])
        return [(level if index % 2 == 0 else -level, 0) for index in range(m)]
    if case == "in_phase_zero":
        return [(0, rng.randint(-5, 5)) for _ in range(m)]
    return [(rng.randint(-3, 3), rng.randint(-3, 3)) for _ in range(m)]


def full_scale_blocks(rng, acc_width, lengths, prompt, flag_block):
    """Blocks of full-scale dumps, each correlator with its own sign per block.

    `prompt` gives the prompt in-phase value of every dump per block, and `flag_block`
    makes the first block's very-early sum clamp in the block sum.
    """
    top = (1 << (acc_width - 1)) - 1
    blocks = []
    for index, length in enumerate(lengths):
        levels = [rng.choice([1, -1]) for _ in range(12)]
        block = []
        for offset in range(length):
            sums = []
            for correlator in range(6):
                pair = []
                for part in range(2):
                    level = levels[2 * correlator + part]
                    value = level * (top - rng.randrange(64))
                    if correlator == 2:
                        value = prompt[index][part]
                    if flag_block and index == 0 and correlator == 0 and part == 0:
                        value = top
                    pair.append(max(-top - 1, min(top, value)))
                sums.append(tuple(pair))
            block.append(sums)
        blocks.append(block)
    return blocks


def scenario_ties(args, rng, vectors):
    """Hypotheses of equal power, and the sign rule at zero and at the most negative sum."""
    top = (1 << (args.acc_width - 1)) - 1
    cases = ["zero", "sparse", "orthogonal", "mirror", "in_phase_zero", "small"]

    def stream(number, intervals):
        framer = Framer(rng, number, args.max_m)
        for index in range(intervals):
            m = rng.randint(2, args.max_m)
            prompts = tie_prompts(rng, m, cases[(number + index) % len(cases)])
            blocks = [block_of(rng, rng.randint(1, 24), prompt_i, prompt_q, args.acc_width)
                      for prompt_i, prompt_q in prompts]
            yield from framer.interval(blocks)

    def extreme(number):
        framer = Framer(rng, number, args.max_m)
        low = -top - 1

        # 64 + 64 dumps of the most negative value sum to exactly -2^(W-1), and a very-early
        # sum of 130 dumps clamps in its block sum to set the flag
        def others(correlator, offset):
            return (top, 5) if correlator == 0 else (offset, -offset)
        first = block_of(rng, 130, 0, 0, args.acc_width, others)
        second = block_of(rng, 65, 0, 0, args.acc_width, others)
        for block in (first, second):
            for offset, sums in enumerate(block):
                sums[2] = (low, 0) if offset < 64 else (0, 0)
        yield from framer.interval([first, second])

        # 100 + 100 clamp to -2^(W-1) in the search, then the sign rule clamps again
        first = block_of(rng, 130, 0, 0, args.acc_width, others)
        second = block_of(rng, 100, 0, 0, args.acc_width, others)
        for block, quadrature in ((first, 3), (second, -3)):
            for offset, sums in enumerate(block):
                sums[2] = (low, quadrature) if offset < 100 else (0, 0)
        yield from framer.interval([first, second])

    numbers = [4 + 9 * number for number in range(12)]
    streams = [stream(number, 30) for number in numbers] + [extreme(120), extreme(121)]
    run_framers(vectors, rng, streams, numbers + [120, 121])

    width = args.acc_width + 7
    ties = lowest = zero_in_phase = negated = zero_power = extremes = 0
    for item, blocks in vectors.updates:
        power = powers(blocks)
        best = max(power)
        winners = [index for index, value in enumerate(power) if value == best]
        require(item.hypothesis == winners[0], "lowest hypothesis of the largest power")
        ties += len(winners) > 1
        lowest += len(winners) > 1 and winners[0] > 0
        zero_power += best == 0
        zero_in_phase += item.sums[4] == 0 and not item.negated
        negated += item.negated
        if item.negated and item.sums[4] == (1 << (width - 1)) - 1:
            require(item.sum_sat, "flag of the extreme intervals")
            extremes += 1
    require(ties >= 40 and lowest >= 5 and zero_power >= 5, f"ties {ties} lowest {lowest} zero {zero_power}")
    require(zero_in_phase >= 10 and negated >= 10, f"zero in-phase {zero_in_phase} negated {negated}")
    require(extremes == 4, f"{extremes} most-negative intervals")
    return (f"{len(vectors.updates)} data updates, {ties} ties ({lowest} not at 0), "
            f"{zero_power} all-zero, {zero_in_phase} zero in-phase, {negated} negated")


def bezout(first, second):
    """x and y with first·x + second·y = gcd(first, second)."""
    if second == 0:
        return 1, 0
    x, y = bezout(second, first % second)
    return y, x - (first // second) * y


def scenario_exact(args, rng, vectors):
    """Near-full-scale prompt sums whose hypotheses differ in power by 4 or nothing.

    Two blocks (a, c) and (b, d) with ab + cd = delta give powers that differ by 4·delta, so
    a comparison that drops low bits of the squares picks the wrong winner.
    """
    width = args.acc_width + 7
    magnitude = 1 << (width - 3)
    length = 40  # dumps of at most 2^(A-1) reach 1.25 times the magnitude

    def pair(delta):
        while True:
            a = rng.randrange(magnitude // 2, magnitude) | 1
            c = rng.randrange(magnitude // 2, magnitude) | 1
            if math.gcd(a, c) == 1:
                break
        a, c = a * rng.choice([1, -1]), c * rng.choice([1, -1])
        if delta == 0:
            scale = rng.choice([1, -1])
            return (a, c), (-scale * c, scale * a)
        x, y = bezout(a, c)
        if a * x + c * y < 0:
            x, y = -x, -y
        return (a, c), (delta * x, delta * y)

    def stream(number, intervals):
        framer = Framer(rng, number, args.max_m)
        for _ in range(intervals):
            m = rng.randint(2, args.max_m)
            prompts = [(0, 0)] * m
            first, second = sorted(rng.sample(range(m), 2))
            prompts[first], prompts[second] = pair(rng.choice([-1, 0, 1]))
            spare = [index for index in range(m) if prompts[index] == (0, 0)]
            if spare and rng.random() < 0.4:
                # a third block, small to break the tie, or large to spread the powers
                # over the whole range of the squares
                size = rng.choice([3, magnitude])
                prompts[rng.choice(spare)] = (rng.randint(-size, size), rng.randint(-size, size))
            yield from framer.interval([block_of(rng, length, prompt_i, prompt_q, args.acc_width)
                                        for prompt_i, prompt_q in prompts])

    numbers = [5 + 11 * number for number in range(8)]
    run_framers(vectors, rng, [stream(number, 8) for number in numbers], numbers)

    close = 0
    for item, blocks in vectors.updates:
        power = powers(blocks)
        best = max(power)
        require(item.hypothesis == power.index(best), "winner of the exact powers")
        others = [value for value in power if value != best]
        if others and best - max(others) <= 4 and best >= 1 << (2 * width - 8):
            close += 1
    require(close >= 20, f"only {close} intervals decided by 4 or less")
    return f"{len(vectors.updates)} data updates, {close} decided by a power difference of 4 or less"


def scenario_saturation(args, rng, vectors, flagged):
    """Full-scale blocks whose combined sums clamp in the search.

    With `flagged`, the first block of every interval clamps in its block sum and intervals
    may close more than MAX_M blocks, so the flag is set whatever the search does. Without
    it, nothing clamps before the search and the flag follows the search's own clamps.
    """
    half = 1 << (args.acc_width - 2)
    extra = []

    def stream(number, intervals):
        framer = Framer(rng, number, args.max_m)
        for _ in range(intervals):
            if flagged:
                count = rng.randint(2, args.max_m + 2)
                lengths = [rng.randint(130, 140)] + [rng.randint(20, 120) for _ in range(count - 1)]
            else:
                count = rng.randint(2, args.max_m) if args.max_m > 1 else 1
                lengths = [rng.randint(60, 120) for _ in range(count)]
            extra.append(count > args.max_m)
            prompt = [(rng.choice([1, -1]) * half, rng.choice([1, -1]) * (half >> 3))
                      for _ in range(count)]
            yield from framer.interval(full_scale_blocks(rng, args.acc_width, lengths, prompt,
                                                         flagged))

    numbers = [7 + 13 * number for number in range(6)]
    run_framers(vectors, rng, [stream(number, 6) for number in numbers], numbers)

    clamped = reordered = negated = 0
    for item, blocks in vectors.updates:
        hit, order = search_clamps(blocks, hypothesis_signs(item.hypothesis, len(blocks)),
                                   args.acc_width + 7)
        clamped += hit
        reordered += order
        negated += item.negated
        expected = flagged or search_flag(blocks, hypothesis_signs(item.hypothesis, len(blocks)),
                                          args.acc_width + 7)
        require(item.sum_sat == expected, f"saturation flag {item.sum_sat} on seq {item.seq}")
    if flagged:
        require(sum(extra) >= 5, f"only {sum(extra)} intervals with more than MAX_M blocks")
    require(clamped >= 10 and reordered >= 3, f"search clamped {clamped}, order {reordered}")
    if args.max_m > 1:
        require(negated >= 3, f"negated {negated}")
    return (f"{len(vectors.updates)} data updates, {clamped} clamped in the search, "
            f"{reordered} where the order mattered, {negated} negated")


def scenario_random(args, rng, vectors):
    """Random banks and dumps on many channels, pilots of any M and data channels of M = 1."""
    channels = [Channel(rng, args.max_m) for _ in range(args.channels)]
    for number in range(args.channels):
        vectors.write_bank(number, 0, channels[number].banks[0])
        vectors.write_bank(number, 1, channels[number].banks[1])
    for _ in range(args.dumps):
        number = rng.randrange(args.channels)
        channel = channels[number]
        dump, flip = next_dump(rng, number, channel, args.acc_width)
        vectors.send(dump)
        if flip:
            retired = dump.gen
            channel.banks[retired] = random_bank(rng, args.max_m)
            vectors.write_bank(number, retired, channel.banks[retired])
    return f"{args.dumps} dumps"


SCENARIOS = {
    "random": scenario_random,
    "bts": scenario_bts,
    "last_ms": scenario_last_ms,
    "fll_edges": scenario_fll_edges,
    "ties": scenario_ties,
    "exact": scenario_exact,
    "saturation": lambda args, rng, vectors: scenario_saturation(args, rng, vectors, True),
    "search_clamp": lambda args, rng, vectors: scenario_saturation(args, rng, vectors, False),
}


def main():
    parser = argparse.ArgumentParser(description="dumps and expected items from the integration model")
    parser.add_argument("--out", required=True)
    parser.add_argument("--scenario", choices=sorted(SCENARIOS), default="random")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--acc-width", type=int, default=24)
    parser.add_argument("--max-m", type=int, default=5)
    parser.add_argument("--m", type=int, default=1, help="blocks per interval of the bts scenario")
    parser.add_argument("--channels", type=int, default=20)
    parser.add_argument("--dumps", type=int, default=4000)
    args = parser.parse_args()

    hand_checks()
    rng = random.Random(args.seed)
    vectors = Vectors(args.acc_width, args.max_m)
    summary = SCENARIOS[args.scenario](args, rng, vectors)
    vectors.write(args.out)
    print(f"integ vectors, {args.scenario}: {summary}")


if __name__ == "__main__":
    main()
