#!/usr/bin/env python3
import argparse
import math
import os
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

from yfmodel import block, codes, signal  # noqa: E402

FS = signal.SAMPLE_RATE
MS = 75000  # windows per millisecond
T_CODE = 1e-3
CODE_NOM = round(signal.L1_CHIP_RATE / FS * 2 ** 32)
CODE_NOM_L5 = round(signal.L5_CHIP_RATE / FS * 2 ** 32)
RATIO_L1 = 2788953  # 1/1540
RATIO_L5 = round(2 ** 32 / 115)
KP = 2 ** 42 / FS
KF = 2 ** 52 / FS
KC = 2 ** 50 / FS
START = 256  # first start window of the setup commits
SIGMA = 2.0  # noise per rail, in quantization steps


def carrier_word(hertz):
    return round(hertz / FS * 2 ** 32) & 0xFFFFFFFF


def signed_word(value):
    return int(value) & 0xFFFFFFFF


# CHANNEL SETUP


class Channel:
    """One tracked signal: its lane, integration, loop and composer banks, and its source."""

    def __init__(self, number, prn=1, band=0, doppler=510.0, replica_doppler=None,
                 doppler_rate=0.0, code_bias_samples=0.0, carrier_offset=0.0, cn0=None,
                 snr_db=None, raw=False, loop="dll", bn_pll=15.0, bn_fll=10.0, bn_dll=2.0,
                 code_aided=False, code_doppler=False, bits=False, periods=1, seed=1):
        self.number, self.band, self.prn = number, band, prn
        chip_rate = signal.L1_CHIP_RATE if band == 0 else signal.L5_CHIP_RATE
        carrier = signal.L1_CARRIER if band == 0 else signal.L5_CARRIER
        chips = codes.ca_code(prn) if band == 0 else codes.l5_code(prn)
        replica = doppler if replica_doppler is None else replica_doppler
        code_nom = CODE_NOM if band == 0 else CODE_NOM_L5
        replica_code = chip_rate * (1 + replica / carrier) / FS if code_doppler else None

        # lane bank
        lane = codes.ca_lane_words(prn) if band == 0 else codes.l5_lane_words(prn)
        # the early taps read ahead in the code, so their offsets are positive
        taps_a, taps_b = codes.taps_words(256, 128, 0, -128, -256)
        car_freq = carrier_word(replica)
        code_rate = round(replica_code * 2 ** 32) if code_doppler else code_nom
        lane.update({0x05: taps_a, 0x06: taps_b, 0x07: codes.frame_word(periods, 1),
                     0x08: car_freq, 0x09: 0, 0x0A: code_rate, 0x0B: 0, 0x0C: 0})
        self.lane = lane
        self.integ = {0x00: 1 << 8 | int(raw) << 1 | int(bits), 0x01: 0, 0x02: 0, 0x03: 0, 0x04: 0}
        self.loop = loop_bank(loop, bn_pll, bn_fll, bn_dll, costas=bits, t=periods * T_CODE)
        self.composer = {0x00: int(code_aided), 0x01: 0, 0x02: signed_word(code_nom),
                         0x03: RATIO_L1 if band == 0 else RATIO_L5,
                         0x04: signed_word(-(1 << 31)), 0x05: (1 << 31) - 1,
                         0x06: signed_word(-(1 << 31)), 0x07: (1 << 31) - 1, 0x08: 0}

        # source, aligned to the replica at the start window
        true_code = chip_rate * (1 + doppler / carrier) / FS
        self.source = signal.Source(
            chips=chips, code_rate=true_code,
            code_phase=-(START + code_bias_samples) * true_code,
            carrier_freq=doppler / FS if replica_doppler is not None else car_freq / 2 ** 32,
            carrier_rate=doppler_rate / FS / FS,
            carrier_phase=1 / 16 + carrier_offset / (2 * math.pi)
            - START * (doppler / FS if replica_doppler is not None else car_freq / 2 ** 32),
            amplitude=1.0)
        if bits:
            self.source.bits = np.random.default_rng(seed).integers(0, 2, 64, dtype=np.uint8)
        self.cn0, self.snr_db = cn0, snr_db

    def commands(self):
        out = []
        for unit, words in ((0, self.lane), (1, self.integ), (2, self.loop), (3, self.composer)):
            out += block.cfg_writes(self.number, unit, words)
        return out


def loop_bank(kind, bn_pll, bn_fll, bn_dll, costas, t):
    """Loop words from noise bandwidths and the gain table for a coherent interval of t."""
    w3 = bn_pll / 0.7845
    w2f = bn_fll / 0.53
    w1f = 4 * bn_fll
    gains = {0x01: 0, 0x02: 0, 0x03: 0, 0x04: 0, 0x05: 0}
    ctrl = 1 << 3  # DLL
    if kind == "pull_in":
        gains = {0x01: w3 ** 3 * t * t * KP, 0x02: w2f ** 2 * t * t * KF,
                 0x03: 1.1 * w3 ** 2 * t * KP, 0x04: 1.414 * w2f * t * KF, 0x05: 2.4 * w3 * KP}
        ctrl |= 1 << 1 | 1 << 2 | 1 << 4  # PLL, FLL, closure sequence from FLL
    elif kind == "fll2":
        gains.update({0x02: w2f ** 2 * t * t * KF, 0x04: 1.414 * w2f * t * KF})
        ctrl |= 1 << 2
    elif kind == "fll1":
        gains.update({0x04: w1f * t * KF})
        ctrl |= 1 << 2
    elif kind == "dll":
        ctrl |= 2 << 5  # closure PLL with the PLL off, so the carrier loop stays open
    ctrl |= int(costas) | 3 << 8 | 4 << 12
    words = {addr: round(value) for addr, value in gains.items()}
    words.update({
        0x00: ctrl,
        0x06: 0,
        0x07: round(4 * bn_dll * KC),
        0x08: 0,
        0x09: 0,
        0x0A: 16000 | 16384 << 16,
        0x0B: round(2 * t * 2 ** 16) | 100 << 16,
        0x0C: round(2 ** 42 / (2 * t * FS)),
        0x0D: 13107 | 10 << 16 | 10 << 24,
        0x0E: 1280 | 10 << 16 | 10 << 24,
        0x0F: signed_word(round(1000 * math.log10(1 / t))),
    })
    return words


def band_stream(channels, band, windows, seed):
    sources = []
    for channel in channels:
        if channel.band != band:
            continue
        source = channel.source
        if channel.snr_db is not None:
            # SNR per sample at 75 MS/s, against the noise power of both rails
            source.amplitude = math.sqrt(2 * SIGMA * SIGMA * 10 ** (channel.snr_db / 10))
        else:
            source.amplitude = signal.snr_amplitude(channel.cn0 or 50.0, SIGMA)
        sources.append(source)
    out = np.empty(windows, dtype=np.uint8)
    chunk = 1 << 20
    rng = np.random.default_rng(seed + band)
    for first in range(0, windows, chunk):
        count = min(chunk, windows - first)
        samples = signal.complex_samples(sources, first, count) if sources else \
            np.zeros(count, dtype=np.complex128)
        samples = samples + rng.normal(0.0, SIGMA, count) + 1j * rng.normal(0.0, SIGMA, count)
        out[first:first + count] = signal.tdata(*signal.quantize(samples, 1.0))
    return out


# SCENARIOS


class Plan:
    """What one run of the testbench plays: streams, commands and what it expects."""

    def __init__(self, windows, channels, seed=1):
        self.windows = windows
        self.channels = channels
        self.seed = seed
        self.commands = []
        self.config = {}
        self.cond_writes = {0: [], 1: []}
        for channel in channels:
            for words in channel.commands():
                self.command(0, words)
        for channel in channels:
            self.command(0, block.commit(channel.number, not_before=START))

    def command(self, window, words):
        self.commands.append(block.Command(window, words))

    def streams(self):
        if not hasattr(self, "_streams"):
            self._streams = (band_stream(self.channels, 0, self.windows, self.seed),
                             band_stream(self.channels, 1, self.windows, self.seed))
        return self._streams

    def model(self, num_lanes=2):
        # the host posts in ring order, so the ring holds the commands in window order
        self.commands.sort(key=lambda command: command.window)
        l1, l5 = self.streams()
        # A beat taken while its band is disabled is discarded (interface specification, sample
        # streams), so the windows correlate the stream from the first beat after the enable.
        skip = getattr(self, "skip_samples", 0)
        l1, l5 = l1[skip:], l5[skip:]
        model = block.Block(num_lanes=num_lanes)
        model.run(block.Scenario(l1, l5, self.commands, cond_writes=self.cond_writes))
        return model


def one_channel(windows):
    return Plan(windows, [Channel(0, prn=1, doppler=510.0, code_bias_samples=3.0, cn0=50.0,
                                  raw=True, loop="dll", bn_dll=2.0)])


def pull_in(windows):
    return Plan(windows, [Channel(0, prn=3, doppler=1510.0, replica_doppler=1500.0,
                                  carrier_offset=math.pi / 4, cn0=55.0, loop="pull_in", bn_pll=10.0,
                                  code_doppler=True, code_aided=True, periods=5, raw=True)])


def dynamics(windows, bn):
    return Plan(windows, [Channel(0, prn=5, doppler=1550.0, replica_doppler=1500.0,
                                  doppler_rate=50.0, snr_db=-21.0, loop="fll2", bn_fll=bn,
                                  code_doppler=True, code_aided=True, periods=2, raw=True)])


def conditioning(windows):
    """One channel behind blanking of the -8 and 7 codes, DC removal and a requantization that
    halves the input."""
    plan = one_channel(windows)
    for band in (0, 1):
        plan.cond_writes[band] = [(0x000, 7 | 3 << 16), (0x004, 6), (0x008, 13)]
    return plan


def all_channels(windows):
    channels = []
    for number in range(16):
        band = 1 if number % 8 >= 6 else 0
        prn = number + 1 if band == 0 else 1 + number % 8 - 6 + 2 * (number // 8)
        channels.append(Channel(number, prn=prn, band=band, doppler=-3000.0 + 400.0 * number,
                                code_bias_samples=number % 5, cn0=48.0, raw=number % 3 == 0,
                                loop="dll", code_doppler=True, seed=number))
    return Plan(windows, channels)


def isolation(windows, touched):
    """Channels 0 to 15 run, and the touched ones are started late, stopped, reconfigured."""
    base = all_channels(windows)
    if not touched:
        return base
    plan = Plan.__new__(Plan)
    plan.windows, plan.seed, plan.config = windows, base.seed, {}
    plan.cond_writes = {0: [], 1: []}
    plan.channels = base.channels
    plan.commands = []
    untouched = [channel for channel in base.channels if channel.number not in (3, 9, 14)]
    for channel in base.channels:
        for words in channel.commands():
            plan.command(0, words)
    for channel in untouched:
        plan.command(0, block.commit(channel.number, not_before=START))
    # channel 3 starts late, 9 is stopped, and 14 is reconfigured with a new carrier word
    plan.command(0, block.commit(9, not_before=START))
    plan.command(0, block.commit(14, not_before=START))
    reconfigured = dict(base.channels[14].lane)
    reconfigured[0x08] = carrier_word(-300.0)
    for unit, words in ((0, reconfigured), (1, base.channels[14].integ),
                        (2, base.channels[14].loop), (3, base.channels[14].composer)):
        for command in block.cfg_writes(14, unit, words):
            plan.command(MS + 17000, command)
    plan.command(MS + 18000, block.commit(14, reload_nco=True, reload_loop=True,
                                          not_before=MS + 19000))
    plan.command(18000, block.commit(3, not_before=30000))
    plan.command(MS + 18000, block.commit(9, enable=False, not_before=MS + 19000))
    return plan


def errors(windows):
    """Command rejects of every reason, next to a running channel."""
    plan = one_channel(windows)
    window = MS // 2
    checks = [
        block.raw_command(0x09, 0),
        block.raw_command(0xFF, 0),
        block.cfg_write(20, 0x0008, [1]),
        block.commit(16, not_before=0),
        block.raw_command(block.OP_HANDOVER, 1, words=[2]),
        block.raw_command(block.OP_HANDOVER, 1, words=[40]),
        block.raw_command(block.OP_AIDING, 1),
        block.raw_command(block.OP_ACQ_START, 0),
        block.raw_command(block.OP_LATCH, 0, 1),
        block.raw_command(block.OP_RESTART, 1),
        block.raw_command(block.OP_CFG_WRITE, 1, 0, [0x0008, 5]),
        block.raw_command(block.OP_CFG_WRITE, 1, 7, [0x0008, 5]),
        block.cfg_write(1, 0x000D, [1]),
        block.cfg_write(1, 0x0210, [1]),
        block.cfg_write(1, 0x0400, [1]),
        block.cfg_write(1, 0x0007, [codes.frame_word(0, 1)]),
        block.cfg_write(1, 0x0007, [codes.frame_word(1, 6)]),
        block.cfg_write(1, 0x0006, [0, codes.frame_word(2, 1, period=2)]),
        block.cfg_write(1, 0x0000, [codes.code_word(10231)]),
        block.cfg_write(1, 0x0100, [0]),
        block.raw_command(block.OP_CODE_LOAD, 0, 0, [0, 0, 0, 0x2000, 0]),
        block.raw_command(block.OP_CODE_LOAD, 0, 0, [20000, 481, 0, 0x2000, 0]),
        block.raw_command(block.OP_CODE_LOAD, 0, 0, [0, 4, 0, 0x2008, 0]),
        block.cfg_write(1, 0x0100, [1 << 8 | 1]),
        block.cfg_write(1, 0x0007, [codes.frame_word(20, 2)]),
        block.commit(1, not_before=0),
        block.commit(2, enable=False),
        block.nop(),
    ]
    for offset, words in enumerate(checks):
        plan.command(window + 8 * offset, words)

    # busy staging: a second commit and a write while channel 0 flips
    for words in plan.channels[0].commands():
        plan.command(2 * MS + 19000, words)
    plan.command(2 * MS + 20000, block.commit(0, reload_nco=False, not_before=2 * MS + 25000))
    plan.command(2 * MS + 20200, block.commit(0, not_before=0))
    plan.command(2 * MS + 20400, block.cfg_write(0, 0x0008, [1]))

    # the last check is read with an error, and runs again after the resume
    plan.config["read_error_command"] = len(plan.commands) - 4
    plan.config["ring_full_class"] = 1
    plan.config["ring_full_rd"] = 128
    plan.trim = trim_errors
    return plan


def trim_errors(plan, model):
    """The raw dump ring holds one record before it is full, and the event ring fails at the
    record after channel 0's START_DONE, so only the records before those are expected."""
    raw = [r for r in model.records if r.record_class == 1]
    events = [r for r in model.records if r.record_class == 4]
    started = next(index for index, r in enumerate(events)
                   if r.words[0] >> 16 & 0xFF == block.EV_START_DONE)
    kept = started + 1
    plan.config["write_error_record"] = kept
    plan.config["expect_overflow 1"] = len(raw) - 1
    plan.config["expect_overflow 4"] = len(events) - kept
    return {1: raw[:1], 4: events[:kept]}


SCENARIOS = {
    "one_channel": one_channel,
    "conditioning": conditioning,
    "pull_in": pull_in,
    "dynamics_100": lambda windows: dynamics(windows, 100.0),
    "dynamics_5": lambda windows: dynamics(windows, 5.0),
    "all_channels": all_channels,
    "isolation_base": lambda windows: isolation(windows, False),
    "isolation": lambda windows: isolation(windows, True),
    "errors": errors,
}


# FILES


def write_stream(path, data):
    """Sixteen samples a line as one 128-bit hex word, sample 0 in the low byte."""
    padded = np.zeros(-(-len(data) // 16) * 16, dtype=np.uint8)
    padded[:len(data)] = data
    with open(path, "w") as out:
        for row in padded.reshape(-1, 16):
            out.write(bytes(row[::-1]).hex() + "\n")


def write_run(out_dir, run, plan, model, extra):
    l1, l5 = plan.streams()
    write_stream(os.path.join(out_dir, f"l1_{run}.hex"), l1)
    write_stream(os.path.join(out_dir, f"l5_{run}.hex"), l5)
    with open(os.path.join(out_dir, f"cmds_{run}.txt"), "w") as out:
        for command in plan.commands:
            out.write(f"{command.window} " + " ".join(f"{w & 0xFFFFFFFF:08x}"
                                                     for w in command.words) + "\n")
    trimmed = plan.trim(plan, model) if hasattr(plan, "trim") else {}
    with open(os.path.join(out_dir, f"config_{run}.txt"), "w") as out:
        out.write(f"windows {plan.windows}\n")
        for band, writes in getattr(plan, "cond_writes", {}).items():
            for offset, data in writes:
                out.write(f"write {0x2000 + 0x1000 * band + offset} {data}\n")
        for key, value in list(plan.config.items()) + list(extra.items()):
            out.write(f"{key} {value}\n")
    for record_class in range(5):
        recs = trimmed.get(record_class,
                           [r for r in model.records if r.record_class == record_class])
        recs = sorted(recs, key=lambda r: (r.channel, r.time))
        block.write_expected(os.path.join(out_dir, f"expect_{run}_{record_class}.txt"), recs)


# runs of each test, with the testbench settings of the run
TOUCHED = 1 << 3 | 1 << 9 | 1 << 14
TESTS = {
    "one_channel": [("one_channel", {})],
    "conditioning": [("conditioning", {})],
    "pull_in": [("pull_in", {})],
    "dynamics": [("dynamics_100", {}), ("dynamics_5", {})],
    "all_channels": [("all_channels", {})],
    "isolation": [("isolation_base", {}), ("isolation", {"touched_mask": TOUCHED})],
    "reset": [("one_channel", {"reset_at": MS + 258}), ("one_channel", {"first_cycle_access": 1})],
    "errors": [("errors", {})],
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--test", required=True, choices=sorted(TESTS))
    parser.add_argument("--ms", type=float, default=4.0)
    parser.add_argument("--num-lanes", type=int, default=2)
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    windows = int(args.ms * MS)
    runs = TESTS[args.test]
    for run, (name, extra) in enumerate(runs):
        plan = SCENARIOS[name](windows)
        # the first-cycle run plays one beat before the bands are enabled
        plan.skip_samples = extra.get("first_cycle_access", 0)
        model = plan.model(args.num_lanes)
        write_run(args.out, run, plan, model, extra)
        counts = [sum(1 for r in model.records if r.record_class == k) for k in range(5)]
        print(f"run {run} {name}: {windows} windows, records per class {counts}")
    with open(os.path.join(args.out, "runs.txt"), "w") as out:
        out.write(f"{len(runs)}\n")


if __name__ == "__main__":
    main()
