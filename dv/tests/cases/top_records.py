#!/usr/bin/env python3
import top_scenarios as scenarios
from top_scenarios import Channel, Plan, codes, loop_bank

SHORT_L1 = 256  # chips, a quarter of a C/A period
SHORT_L5 = 2560


def short_code(channel):
    """Cut a channel's Gold code to a quarter period, so that records come four times as often."""
    if channel.band == 0:
        generators, length, rate = codes.ca_generators(channel.prn), SHORT_L1, 1.023e6
    else:
        generators, length, rate = codes.l5_generators(channel.prn), SHORT_L5, 10.23e6
    channel.source.chips = codes.gold_chips(*generators, length)
    channel.lane[0x00] = codes.code_word(length, band=channel.band)
    channel.loop = loop_bank("dll", 15.0, 10.0, 2.0, costas=False, t=length / rate)
    return channel


def busy_channels(windows):
    """Sixteen channels on both bands with quarter-period codes, each with a raw dump record and
    a tracking record every 0.25 ms."""
    channels = []
    for number in range(16):
        band = 1 if number % 8 >= 6 else 0
        prn = number + 1 if band == 0 else 1 + number % 8 - 6 + 2 * (number // 8)
        channels.append(short_code(Channel(number, prn=prn, band=band,
                                           doppler=-3000.0 + 400.0 * number,
                                           code_bias_samples=number % 5, cn0=48.0, raw=True,
                                           loop="dll", code_doppler=True, seed=number)))
    return Plan(windows, channels)


def ring_wrap(windows):
    """4 KB rings, so the tracking ring wraps about every 31 records and the raw dump ring about
    every 63."""
    plan = busy_channels(windows)
    plan.config.update({"ring_size_log": 12, "min_wraps 0": 3, "min_wraps 1": 2})
    return plan


def coalescing(windows):
    """Count rule on the tracking ring, timer rule on the raw dump ring and both on the event
    ring, with every record compared as well."""
    plan = busy_channels(windows)
    plan.config.update({"coalesce 0": "5 0", "coalesce 1": "0 2000", "coalesce 4": "3 30000"})
    return plan


def pps_marks(windows):
    """PPS pulses from window 20,000 every 25,000 windows, 3,000 wide, with a time mark after each
    rise and a second, close edge after every other one."""
    plan = scenarios.one_channel(windows)
    plan.config.update({"pps 20000": "3000 25000", "marks": 1})
    return plan


SCENARIOS = {"ring_wrap": ring_wrap, "coalescing": coalescing, "pps_marks": pps_marks}

TESTS = {name: [(name, {})] for name in SCENARIOS}


if __name__ == "__main__":
    scenarios.SCENARIOS.update(SCENARIOS)
    scenarios.TESTS.update(TESTS)
    scenarios.main()
