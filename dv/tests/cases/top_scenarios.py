#!/usr/bin/env python3
import argparse
import dataclasses
import math
import os
import pathlib
import struct
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))

from yfmodel import acq, block, codes, records, signal  # noqa: E402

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


def float_word(value):
    return struct.unpack("<I", struct.pack("<f", value))[0]


def float_value(word):
    return struct.unpack("<f", struct.pack("<I", word & 0xFFFFFFFF))[0]


def signed(word):
    word &= 0xFFFFFFFF
    return word - (1 << 32) if word >> 31 else word


# CHANNEL SETUP


class Channel:
    """One tracked signal: its lane, integration, loop and composer banks, and its source."""

    def __init__(self, number, prn=1, band=0, doppler=510.0, replica_doppler=None,
                 doppler_rate=0.0, code_bias_samples=0.0, carrier_offset=0.0, cn0=None,
                 snr_db=None, raw=False, loop="dll", bn_pll=15.0, bn_fll=10.0, bn_dll=2.0,
                 code_aided=False, code_doppler=False, bits=False, periods=1, seed=1,
                 filter_bank=None, present=True):
        self.number, self.band, self.prn = number, band, prn
        self.filter = filter_bank  # unit 4 words, or None to leave the filter bank unwritten
        self.present = present  # False leaves the signal out of the stream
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
        if self.filter is not None:
            out += block.cfg_writes(self.number, 4, self.filter)
        return out


def short_code(channel, chips, rate_word, start=START, loop="dll", periods=1):
    """Cut the channel's Gold code to its first chips and run the replica at rate_word (2^-32 chip
    per sample), with the signal's code aligned to the replica at the start window."""
    band = channel.band
    generators = codes.ca_generators(channel.prn) if band == 0 else codes.l5_generators(channel.prn)
    carrier = signal.L1_CARRIER if band == 0 else signal.L5_CARRIER
    freq = channel.source.carrier_freq
    doppler = (freq - 1.0 if freq >= 0.5 else freq) * FS
    channel.source.chips = codes.gold_chips(*generators, chips)
    channel.source.code_rate = rate_word / 2 ** 32 * (1 + doppler / carrier)
    channel.source.code_phase = -start * channel.source.code_rate
    channel.lane[0x00] = codes.code_word(chips, band=band)
    channel.lane[0x0A] = rate_word
    channel.composer[0x02] = rate_word
    interval = periods * chips * 2 ** 32 / rate_word / FS
    channel.loop = loop_bank(loop, 10.0, 10.0, 2.0, costas=False, t=interval)
    return channel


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


# Noise is drawn for at least this many windows, I rail before Q, so that a test cut to a shorter
# span keeps exactly the samples of its longer one.
NOISE_WINDOWS = 0


# Streams already made in this run, by everything that goes into them, so that the runs of a test
# and the reference runs of its checks share them. They are read-only.
_STREAMS = {}


def source_key(source):
    values = []
    for item in dataclasses.fields(source):
        value = getattr(source, item.name)
        if isinstance(value, np.ndarray):
            value = (value.dtype.str, value.tobytes())
        elif item.name == "extra":
            value = tuple(source_key(part) for part in value)
        values.append(value)
    return tuple(values)


def band_stream(channels, band, windows, seed, tones=()):
    """Signals of the band's channels, CW tones (hertz, amplitude in steps) and noise."""
    sources = []
    for channel in channels:
        if channel.band != band or not channel.present:
            continue
        source = channel.source
        if channel.snr_db is not None:
            # SNR per sample at 75 MS/s, against the noise power of both rails
            source.amplitude = math.sqrt(2 * SIGMA * SIGMA * 10 ** (channel.snr_db / 10))
        else:
            source.amplitude = signal.snr_amplitude(channel.cn0 or 50.0, SIGMA)
        sources.append(source)
    noise_windows = max(windows, NOISE_WINDOWS)
    key = (band, windows, seed, tuple(tones), noise_windows,
           tuple(source_key(source) for source in sources))
    if key in _STREAMS:
        return _STREAMS[key]

    out = np.empty(windows, dtype=np.uint8)
    chunk = 1 << 20
    rng = np.random.default_rng(seed + band)
    for first in range(0, windows, chunk):
        count = min(chunk, windows - first)
        drawn = min(chunk, noise_windows - first)
        samples = signal.complex_samples(sources, first, count) if sources else \
            np.zeros(count, dtype=np.complex128)
        samples.real += rng.normal(0.0, SIGMA, drawn)[:count]
        samples.imag += rng.normal(0.0, SIGMA, drawn)[:count]
        n = np.arange(first, first + count, dtype=np.float64)
        for hertz, amplitude in tones:
            samples += amplitude * np.exp(2j * np.pi * hertz / FS * n)
        out[first:first + count] = signal.tdata(*signal.quantize(samples, 1.0))
    out.flags.writeable = False
    _STREAMS[key] = out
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
        self.reg_writes = []  # (address, data) written before the first window
        self.units = None  # units the model executes, None for those the RTL has
        for channel in channels:
            for words in channel.commands():
                self.command(0, words)
        for channel in channels:
            self.command(0, block.commit(channel.number, not_before=START))

    def command(self, window, words):
        self.commands.append(block.Command(window, words))

    def streams(self):
        if not hasattr(self, "_streams"):
            tones = getattr(self, "tones", {})
            self._streams = tuple(band_stream(self.channels, band, self.windows, self.seed,
                                              tones.get(band, ())) for band in (0, 1))
        return self._streams

    def model(self, num_lanes=2):
        # the host posts in ring order, so the ring holds the commands in window order
        self.commands.sort(key=lambda command: command.window)
        l1, l5 = self.streams()
        # A beat taken while its band is disabled is discarded (interface specification, sample
        # streams), so the windows correlate the stream from the first beat after the enable.
        skip = getattr(self, "skip_samples", 0)
        l1, l5 = l1[skip:], l5[skip:]
        model = block.Block(num_lanes=num_lanes, units=getattr(self, "units", None))
        # a timed write of ACQ_CTRL[0] aborts the search, at the receiver time of its window
        aborts = [window + block.FIRST_WINDOW_TIME
                  for window, address, data in getattr(self, "timed_writes", [])
                  if address == block.ACQ_REGS + 0x014 and data & 1]
        model.run(block.Scenario(l1, l5, self.commands, cond_writes=self.cond_writes,
                                 reg_writes=getattr(self, "reg_writes", []),
                                 acq_writes=getattr(self, "acq_writes", []),
                                 code_memory=getattr(self, "code_memory", {}),
                                 acq_aborts=aborts,
                                 compose_delay=getattr(self, "compose_delay", {}),
                                 **getattr(self, "command_timing", {})))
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
        block.raw_command(block.OP_LATCH, 0, 3),
        block.raw_command(block.OP_LATCH, 1, 1),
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
        block.cfg_write(1, 0x0416, [1]),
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


# NOTCH FILTERS
NOTCH_TONES = ((1.25e6, 6.0), (-3.7e6, 3.0))  # L1 tones, hertz and amplitude in steps


def notch_word(hertz):
    return round(hertz / FS * 2 ** 32) & 0xFFFFFFFF


def notch_scenario(windows, enabled=True):
    """Two L1 channels through a strong CW tone and a weaker one, with both notches on."""
    plan = Plan(windows, [Channel(0, prn=1, doppler=510.0, code_bias_samples=3.0, cn0=50.0,
                                  raw=True, loop="dll"),
                          Channel(1, prn=9, doppler=-1210.0, code_bias_samples=1.0, cn0=47.0,
                                  loop="dll", code_doppler=True)])
    plan.tones = {0: NOTCH_TONES}
    if enabled:
        # each notch starts 300 kHz away from its tone
        for index, (hertz, _) in enumerate(NOTCH_TONES):
            base = 0x040 + 0x10 * index
            plan.cond_writes[0] += [(base + 0x4, notch_word(hertz + 3e5)),
                                    (base + 0x8, 1000), (base, 1 | 4 << 8 | 20 << 16)]
        plan.checks = [check_notch]
    return plan


def check_notch(plan, model):
    notches = model.cond[0].notches
    for state, (hertz, _) in zip(notches, NOTCH_TONES):
        reached = signed(state.freq) * FS / 2 ** 32
        print(f"  notch at {reached / 1e6:+.4f} MHz, tone at {hertz / 1e6:+.4f} MHz")
        require(abs(reached - hertz) < 2e5, "a notch is not on its tone at the end")
    reference = notch_scenario(plan.windows, enabled=False).model()
    for channel in plan.channels:
        with_notch = [words[20] & 0xFFFF for words in tracking_words(model, channel.number)]
        without = [words[20] & 0xFFFF for words in tracking_words(reference, channel.number)]
        require(with_notch, f"channel {channel.number} has tracking records")
        print(f"  channel {channel.number} C/N0 with the notches "
              + " ".join(f"{value / 100:.1f}" for value in with_notch) + " dB-Hz, without "
              + " ".join(f"{value / 100:.1f}" for value in without))
        gain = (sum(with_notch) / len(with_notch) - sum(without) / len(without)) / 100
        require(gain >= 1.0, f"channel {channel.number} gains {gain:.1f} dB from the notches")


# ACQUISITION
# Channels 0 and 9 track from the start. An ACQ_START searches for the satellite of channel 10,
# and channel 10 then starts from the model's record.
ACQ_DOORBELL = MS // 4
ACQ_PRN = 14
ACQ_DOPPLER = 1510.0
ACQ_CHIP0 = 41234.6  # windows after START at which a period of the satellite's code begins
ACQ_SEARCH = acq.SearchCommand(first_bin=-2000, bin_step=500, bins=9, blocks=1)
ACQ_NOMINAL_DELAY = 40  # windows from the doorbell to the first captured window, for the start


def acq_start_command(search):
    return block.raw_command(block.OP_ACQ_START, 0, 0, search.words())


def acquisition_plan(windows, replica_doppler=1500.0, start=None):
    channels = [Channel(0, prn=1, doppler=510.0, code_bias_samples=3.0, cn0=50.0, loop="dll"),
                Channel(9, prn=20, doppler=-2300.0, code_bias_samples=1.0, cn0=48.0, loop="dll",
                        code_doppler=True)]
    plan = Plan(windows, channels)
    satellite = Channel(10, prn=ACQ_PRN, doppler=ACQ_DOPPLER, replica_doppler=replica_doppler,
                        code_bias_samples=ACQ_CHIP0, cn0=48.0, loop="dll", code_doppler=True,
                        raw=True)
    plan.channels.append(satellite)
    g1, g2 = codes.ca_generators(ACQ_PRN)
    generators = acq.Generators.from_lane(g1, g2)
    plan.acq_writes = [(0x020, generators.g1_ctrl), (0x024, generators.g1_state),
                       (0x028, generators.g2_ctrl), (0x02C, generators.g2_state)]
    plan.generators = generators
    plan.command(ACQ_DOORBELL, acq_start_command(ACQ_SEARCH))
    if start is not None:
        setup = start - 4000
        for words in satellite.commands():
            plan.command(setup, words)
        plan.command(setup + 1000, block.commit(10, not_before=start))
    return plan


def acquisition(windows):
    """The search's record for the nominal capture window gives channel 10's carrier word and
    its start window, as a host would set them."""
    probe = acquisition_plan(windows)
    rail_i, rail_q = signal_rails(probe.streams()[0])
    first = ACQ_DOORBELL + ACQ_NOMINAL_DELAY
    cap_i, cap_q, _, used = acq.capture(rail_i[first - block.FIRST_WINDOW_TIME:],
                                        rail_q[first - block.FIRST_WINDOW_TIME:],
                                        ACQ_SEARCH.blocks, 2)
    result = acq.search(cap_i, cap_q, ACQ_SEARCH, generators=probe.generators)
    # the code period begins inside captured sample tau, so take the middle of its windows
    offset = (2 * result.code_phase + 1) * acq.DECIMATION_MODULUS // (2 * acq.DECIMATION_STEP)
    start = first - block.FIRST_WINDOW_TIME + offset
    ready = first + used + acq.FRAME * (ACQ_SEARCH.bins * ACQ_SEARCH.blocks + 4) // 8 + 6000
    while start < ready:
        start += MS
    print(f"  search: code phase {result.code_phase}, Doppler {result.doppler} Hz, start at "
          f"window {start}, signal period begins at {START + ACQ_CHIP0:.1f} + k periods")
    plan = acquisition_plan(windows, float(result.doppler), start)
    plan.acq_start = start
    plan.checks = [check_acquisition]
    return plan


def signal_rails(stream):
    from yfmodel.lane import sample_rails
    return sample_rails(stream)


def check_acquisition(plan, model):
    acq_records = [r for r in model.records if r.record_class == records.CLASS_ACQUISITION]
    require(acq_records, "no acquisition record")
    doppler = {signed(r.words[6]) for r in acq_records}
    print(f"  {len(acq_records)} acquisition records expected (capture windows and near ties), "
          f"Doppler {sorted(doppler)} Hz, code phases {min(r.words[5] for r in acq_records)} "
          f"to {max(r.words[5] for r in acq_records)}")
    require(doppler == {1500}, "the search finds the satellite's Doppler bin")
    rows = tracking_words(model, 10)
    require(len(rows) >= 2, "channel 10 has tracking records")
    cn0 = [words[20] & 0xFFFF for words in rows]
    codes_err = [signed(words[18]) / 2 ** 14 for words in rows]
    print("  channel 10 C/N0 " + " ".join(f"{value / 100:.1f}" for value in cn0)
          + " dB-Hz, code discriminator " + " ".join(f"{value:+.3f}" for value in codes_err)
          + " chip")
    reference = [words[20] & 0xFFFF for words in tracking_words(model, 9)]
    require(min(cn0) > min(reference) - 600 and max(abs(value) for value in codes_err) < 0.5,
            "channel 10 tracks the acquired satellite within 6 dB of channel 9's C/N0")


# KALMAN MODE
# Noise figures of the filter banks: 4-bit samples with SIGMA per rail, wiped by the
# (3, 1) replica, give a variance of about 41 per sample in a normalized sum.
R20 = 41.0 / (0.02 * FS)
PHASE_LIMIT = 1e-3  # cycles, float64 model against the engine
FREQ_LIMIT = 0.01  # Hz
P0 = (0.0025, 0.01, 0.1, 100.0, 10.0)  # A, code, phase, frequency, rate
NOISE = (2e-19, 2e-20, 1.0, 1e-3, 1e-4)  # h0, h-2, frequency rate, amplitude, code


def filter_bank(kalman=True, band=0, iso_count=0, gate=25.0, a_init=0.55, p0=P0, noise=NOISE):
    """Unit 4 words of a channel filter bank, CTRL[0] set in Kalman mode."""
    carrier = signal.L1_CARRIER if band == 0 else signal.L5_CARRIER
    beta = 1 / 1540 if band == 0 else 1 / 115
    floats = [1 / FS, carrier, beta, *noise, R20, gate, 0.5, -0.5, a_init, *p0]
    words = {0x00: int(kalman), 0x01: 0, 0x02: iso_count, 0x03: 0}
    for offset, value in enumerate(floats):
        words[0x04 + offset] = float_word(value)
    return words


def kalman_channel(number, kalman=True, **options):
    """A GPS L1 C/A channel at 1 ms intervals with carrier-aided code."""
    settings = dict(prn=3 + number, doppler=1510.0, replica_doppler=1500.0,
                    carrier_offset=math.pi / 4, cn0=55.0, loop="pull_in", bn_pll=10.0,
                    code_doppler=True, code_aided=True, periods=1, seed=number)
    filter_options = {key: options.pop(key) for key in ("iso_count", "gate", "a_init", "p0",
                                                        "noise") if key in options}
    settings.update(options)
    return Channel(number, filter_bank=filter_bank(kalman, **filter_options), **settings)


def kalman_pull_in(windows):
    plan = Plan(windows, [kalman_channel(0)])
    plan.checks = [check_pull_in]
    return plan


def kalman_switch(windows):
    """Channel 0 runs scalar, is reconfigured to Kalman mode and then back to scalar."""
    channel = kalman_channel(0, kalman=False)
    plan = Plan(windows, [channel])
    for first, kalman in ((MS, True), (4 * MS, False)):
        channel.filter = filter_bank(kalman)
        for words in channel.commands():
            plan.command(first + 17000, words)
        plan.command(first + 18000, block.commit(0, reload_filter=kalman,
                                                 not_before=first + 19000))
    plan.checks = [check_switch]
    return plan


def kalman_isolation(windows, present):
    """Channel 1 tracks in Kalman mode. In the second run, channel 0 joins in Kalman mode with no
    signal and a gate that fails every scalar update, is isolated after two failed items, and
    restarts later."""
    channels = [kalman_channel(1, prn=7)]
    if present:
        channels.insert(0, kalman_channel(0, prn=12, present=False, iso_count=2, gate=1e-9))
    plan = Plan(windows, channels)
    if present:
        plan.command(START + 4 * MS + MS // 2, block.restart(0))
    plan.checks = [check_isolation] if present else []
    return plan


def kalman_mixed(windows):
    """Kalman and scalar channels on both lanes, with scalar channels that carry a filter bank in
    scalar mode and one that has none."""
    channels = [kalman_channel(0), kalman_channel(1, kalman=False, loop="dll"),
                kalman_channel(5, doppler=-2210.0, replica_doppler=-2200.0, cn0=50.0,
                               a_init=0.3),
                kalman_channel(8, doppler=820.0, replica_doppler=800.0),
                Channel(9, prn=20, doppler=300.0, code_bias_samples=2.0, cn0=50.0, loop="dll",
                        code_doppler=True),
                kalman_channel(12, kalman=False, doppler=-610.0, replica_doppler=-600.0)]
    plan = Plan(windows, channels)
    # channel 0 carries its filter over a reconfiguration, and channel 8 reloads it
    for channel, reload in ((channels[0], False), (channels[3], True)):
        for words in channel.commands():
            plan.command(MS + 17000, words)
        plan.command(MS + 18000, block.commit(channel.number, reload_filter=reload,
                                              not_before=MS + 19000))
    plan.checks = [check_mixed]
    return plan


# KALMAN CHECKS
# The generator checks what the bit-exact records cannot tell: the filter against the float64
# model and the behaviour each test is about. A failed check fails the generator.


class CheckFailed(Exception):
    pass


def require(condition, message):
    if not condition:
        raise CheckFailed(message)


def tracking_words(model, channel):
    return [record.words for record in model.records
            if record.record_class == records.CLASS_TRACKING and record.channel == channel]


def kalman_record(words):
    return bool(words[31] >> 7 & 1)


def check_float64(model):
    """Phase and frequency of every Kalman update against the float64 model fed the same items."""
    from yfmodel import kalman
    filters = {}
    worst_phase = worst_freq = 0.0
    for channel, item, filtered, bank in model.filter_trace:
        prm = kalman.param_values([bank.get(word, 0) for word in range(32)])
        reference = filters.setdefault(channel, kalman.ChannelFilter())
        report = kalman.LoadReport(item.step_loaded, item.set_loaded, item.load_age)
        result = reference.update(prm, item.sums[2:8], item.samples, item.periods,
                                  filtered.reload, report)
        phase = abs(float_value(filtered.state[2]) - result.state[2])
        freq = abs(float_value(filtered.state[3]) - result.state[3])
        require(phase <= PHASE_LIMIT and freq <= FREQ_LIMIT,
                f"channel {channel} item {item.seq}: engine phase and frequency differ from the "
                f"float64 model by {phase:.3g} cycle and {freq:.3g} Hz")
        worst_phase, worst_freq = max(worst_phase, phase), max(worst_freq, freq)
    require(model.filter_trace, "no Kalman update items")
    print(f"  float64 model: {len(model.filter_trace)} updates, largest differences "
          f"{worst_phase:.3g} cycle and {worst_freq:.3g} Hz")


def prompt_phase(words):
    return math.atan2(signed(words[13]), signed(words[12])) / (2 * math.pi)


def check_pull_in(plan, model):
    rows = tracking_words(model, 0)
    require(len(rows) >= 5 and all(kalman_record(words) for words in rows),
            "every tracking record of the pull-in is in Kalman mode")
    errors = [abs(prompt_phase(words)) for words in rows]
    print("  prompt phase error, cycles: " + " ".join(f"{value:.3f}" for value in errors))
    early, late = max(errors[:2]), max(errors[-2:])
    require(late < early / 2 and late < 0.05,
            f"carrier phase error {early:.3f} cycle at the start, {late:.3f} at the end")
    signal_hz = plan.channels[0].source.carrier_freq * FS
    start_hz, end_hz = (signed(rows[index][23]) * FS / 2 ** 32 for index in (0, -1))
    print(f"  carrier word {start_hz:.2f} Hz at the start, {end_hz:.2f} Hz at the end, "
          f"signal {signal_hz:.2f} Hz")
    require(abs(end_hz - signal_hz) < min(5.0, abs(start_hz - signal_hz) / 2),
            "carrier word does not move to the signal's frequency")


def check_switch(plan, model):
    rows = tracking_words(model, 0)
    modes = [kalman_record(words) for words in rows]
    print("  modes: " + "".join("K" if mode else "S" for mode in modes))
    entries = [index for index in range(1, len(rows)) if modes[index] and not modes[index - 1]]
    exits = [index for index in range(1, len(rows)) if modes[index - 1] and not modes[index]]
    require(len(entries) == 1 and len(exits) == 1, "one switch into Kalman mode and one out")
    for index in entries + exits:
        before, after = signed(rows[index - 1][23]), signed(rows[index][23])
        step = signed(rows[index][21]) if modes[index] else 0
        # the residue of the word carries at most one unit each way
        require(abs((after - before) * (1 << 16) - step) < 2 * (1 << 16),
                f"carrier word steps from {before} to {after} at record {index} "
                f"(filter step {step})")
    # the re-base of Fk is only seen when the loop output moved while the filter ran
    require(rows[entries[0] - 1][21] != rows[exits[0]][21],
            "loop carrier correction unchanged over the Kalman stretch")


def check_isolation(plan, model):
    rows = tracking_words(model, 0)
    events = [record.words for record in model.records
              if record.record_class == records.CLASS_EVENT and record.channel == 0
              and record.words[0] >> 16 & 0xFF == block.EV_ISOLATED]
    require(len(events) == 2, f"{len(events)} ISOLATED events of channel 0, expected 2")
    isolated = [bool(words[31] >> 6 & 1) for words in rows]
    print("  isolated: " + "".join("I" if flag else "-" for flag in isolated))
    first = isolated.index(True)
    frozen = [index for index in range(first, len(rows)) if isolated[index]]
    restart = next(index for index in range(first, len(rows)) if not isolated[index])
    require(frozen[:restart - first] == list(range(first, restart)) and restart - first >= 3,
            "the channel stays isolated until the RESTART")
    for index in range(first, restart):
        require(rows[index][21] == 0 and rows[index][25] == 0,
                f"isolated record {index} carries a correction")
        require(rows[index][26:31] == rows[first][26:31] and rows[index][31] == rows[first][31],
                f"isolated record {index} is not frozen")
    require(events[0][1] == rows[first][31] >> 8 & 0xFF,
            "ISOLATED argument is the failure count")
    amplitude = plan.channels[0].filter[0x10]
    require(rows[restart][31] >> 8 & 0xFF == 1 and rows[restart][26] == amplitude,
            "the first record after the RESTART starts from the bank")


def check_mixed(plan, model):
    modes = {}
    for channel in plan.channels:
        rows = tracking_words(model, channel.number)
        require(rows, f"channel {channel.number} has tracking records")
        modes[channel.number] = {kalman_record(words) for words in rows}
        expect = {channel.filter is not None and bool(channel.filter[0x00] & 1)}
        require(modes[channel.number] == expect, f"channel {channel.number} mode")
        if expect == {False}:
            require(all(words[26:32] == [0] * 6 for words in rows),
                    f"channel {channel.number} filter words outside Kalman mode")
    starts, flips = {}, {}
    for channel, item, filtered, _ in model.filter_trace:
        gens = flips.setdefault(channel, [])
        gens.append(item.gen)
        starts.setdefault(channel, []).append(filtered.reload)
    print("  filter starts: " + ", ".join(
        f"{channel} " + "".join("R" if reload else "-" for reload in flags)
        for channel, flags in sorted(starts.items())))
    for channel, reload in ((0, False), (8, True)):
        gens = flips[channel]
        require(len(set(gens)) == 2 and gens[-1] != gens[0], f"channel {channel} flipped")
        expect = [index == 0 or (reload and gens[index] != gens[index - 1])
                  for index in range(len(gens))]
        require(starts[channel] == expect,
                f"channel {channel} filter starts after the commit with reload filter {reload}")


def check_same_channel(first, second, channel):
    """The model's records of a channel in two runs, for the classes the testbench compares."""
    for record_class in (records.CLASS_TRACKING, records.CLASS_RAW_DUMP):
        a = [r.words for r in first.records if r.record_class == record_class
             and r.channel == channel]
        b = [r.words for r in second.records if r.record_class == record_class
             and r.channel == channel]
        require(a == b, f"channel {channel} class {record_class} differs between the runs")
        require(a or record_class != records.CLASS_TRACKING, f"channel {channel} has no records")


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
    "kalman_pull_in": kalman_pull_in,
    "kalman_switch": kalman_switch,
    "kalman_isolation_base": lambda windows: kalman_isolation(windows, False),
    "kalman_isolation": lambda windows: kalman_isolation(windows, True),
    "kalman_mixed": kalman_mixed,
    "notch": notch_scenario,
    "acquisition": acquisition,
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
        for offset, data in getattr(plan, "acq_writes", []):
            out.write(f"write {block.ACQ_REGS + offset} {data}\n")
        for address, data in getattr(plan, "reg_writes", []):
            out.write(f"write {address} {data}\n")
        if getattr(plan, "check_registers", False):
            for address, value in sorted(model.register_values().items()):
                out.write(f"expect_reg {address} {value}\n")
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
    "kalman_pull_in": [("kalman_pull_in", {})],
    "kalman_switch": [("kalman_switch", {})],
    "kalman_isolation_base": [("kalman_isolation_base", {})],
    "kalman_isolation": [("kalman_isolation", {})],
    "kalman_mixed": [("kalman_mixed", {})],
    "notch": [("notch", {})],
    "acquisition": [("acquisition", {})],
}

# checks across the runs of a test, on the models of its runs in order
RUN_CHECKS = {
    "kalman_isolation": [lambda models: check_same_channel(
        SCENARIOS["kalman_isolation_base"](models[0].total).model(), models[0], 1)],
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--test", required=True, choices=sorted(TESTS))
    parser.add_argument("--ms", type=float, default=4.0)
    parser.add_argument("--num-lanes", type=int, default=2)
    parser.add_argument("--noise-ms", type=float, default=0.0,
                        help="span the noise is drawn for, when longer than --ms")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    windows = int(args.ms * MS)
    global NOISE_WINDOWS
    NOISE_WINDOWS = int(args.noise_ms * MS)
    runs = TESTS[args.test]
    models = []
    for run, (name, extra) in enumerate(runs):
        plan = SCENARIOS[name](windows)
        # the first-cycle run plays one beat before the bands are enabled
        plan.skip_samples = extra.get("first_cycle_access", 0)
        model = plan.model(args.num_lanes)
        write_run(args.out, run, plan, model, extra)
        counts = [sum(1 for r in model.records if r.record_class == k) for k in range(5)]
        print(f"run {run} {name}: {windows} windows, records per class {counts}")
        if model.filter_trace:
            check_float64(model)
        for check in getattr(plan, "checks", []):
            check(plan, model)
        models.append(model)
    for check in RUN_CHECKS.get(args.test, []):
        check(models)
    with open(os.path.join(args.out, "runs.txt"), "w") as out:
        out.write(f"{len(runs)}\n")


if __name__ == "__main__":
    main()
