#!/usr/bin/env python3
import argparse
import random
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from yfmodel.integ import BSUM_W, Integ  # noqa: E402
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
    ctrl = int(config["data"]) | (config["sec_len"] << 8)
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


def main():
    parser = argparse.ArgumentParser(description="dumps and expected items from the integration model")
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--acc-width", type=int, default=24)
    parser.add_argument("--max-m", type=int, default=5)
    parser.add_argument("--channels", type=int, default=20)
    parser.add_argument("--dumps", type=int, default=4000)
    args = parser.parse_args()

    rng = random.Random(args.seed)
    model = Integ(args.acc_width)
    channels = [Channel(rng, args.max_m) for _ in range(args.channels)]
    lines = []

    def write_bank(number, bank):
        for channel, bank_number, addr, data in bank_writes(number, bank,
                                                            channels[number].banks[bank]):
            model.write_param(channel, bank_number, addr, data)
            lines.append(f"P {channel} {bank_number} {addr:x} {data:x}")

    for number in range(args.channels):
        write_bank(number, 0)
        write_bank(number, 1)

    mask = (1 << BSUM_W) - 1
    for _ in range(args.dumps):
        number = rng.randrange(args.channels)
        channel = channels[number]
        dump, flip = next_dump(rng, number, channel, args.acc_width)
        item = model.dump(number, dump)
        lines.append(dump.line())
        sums = " ".join(f"{value & mask:x}" for value in item.sums)
        lines.append(f"I {item.kind} {item.samples:x} {item.periods:x} {int(item.sum_sat)} "
                     f"{item.fll_cross & mask:x} {item.fll_dot & mask:x} {sums}")
        if flip:
            retired = dump.gen
            channel.banks[retired] = random_bank(rng, args.max_m)
            write_bank(number, retired)

    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    (out / "integ_vectors.txt").write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
