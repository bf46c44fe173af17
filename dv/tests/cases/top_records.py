#!/usr/bin/env python3
import top_scenarios as scenarios
from top_scenarios import START, Channel, Plan, block, codes, loop_bank, records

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


def credits(windows):
    """Raw dumps of all sixteen channels flood ring 1 under B stalls, and twelve commands with an
    unknown opcode are posted as the third burst of epochs is dumped, so their CMD_REJECT events
    wait beside the flood."""
    plan = busy_channels(windows)
    first = len(plan.commands)
    window = round(START + 2 * SHORT_L1 / 1.023e3 * scenarios.MS) - 16
    for _ in range(12):
        plan.command(window, block.raw_command(0xFF, 0))
    plan.config.update({"credit 0": 2, "credit 1": 3, "credit 4": 1,
                        "watch_rejects " + str(first): f"12 {len(plan.channels)}"})
    plan.checks = [check_credits]
    return plan


def check_credits(plan, model):
    """The testbench finds the rejects' events by their place in the event ring, so no other
    event may come after the starts."""
    events = [record.words[0] >> 16 & 0xFF for record in model.records
              if record.record_class == records.CLASS_EVENT]
    starts = len(plan.channels)
    scenarios.require(events[:starts] == [block.EV_START_DONE] * starts
                      and events[starts:] == [block.EV_CMD_REJECT] * 12,
                      "the starts, then the twelve rejects, in the event ring")


def pps_marks(windows):
    """PPS pulses from window 20,000 every 25,000 windows, 3,000 wide, with a time mark after each
    rise and a second, close edge after every other one."""
    plan = scenarios.one_channel(windows)
    plan.config.update({"pps 20000": "3000 25000", "marks": 1})
    return plan


# E1 FROM CODE MEMORY
# codes.py keeps no Galileo tables, so the memory code is its deterministic pseudo-random
# 4,092-chip stand-in for an E1 code, and the secondary code is CS25.
E1_CODE = 5  # memory code number, words 1,600 to 1,727
E1_HOST = 0x3000_0000  # host byte address of the code
E1_SECONDARY = 2  # first secondary index, a CS25 chip of 1, so the first epoch is wiped off


def e1_channel():
    channel = Channel(0, prn=1, doppler=-820.0, code_bias_samples=2.0, cn0=50.0, raw=True,
                      loop="dll", code_doppler=True)
    chips = codes.e1_like_code(E1_CODE)
    channel.source.chips = chips
    channel.source.boc = True
    channel.source.secondary = codes.CS25
    channel.source.secondary_phase = E1_SECONDARY
    lane = codes.memory_lane_words(E1_CODE, codes.E1_LENGTH, boc=True, band=0)
    # E and L half a chip apart for the narrow BOC(1,1) peak
    taps_a, taps_b = codes.taps_words(128, 64, 0, -64, -128)
    lane.update({0x05: taps_a, 0x06: taps_b,
                 0x07: codes.frame_word(1, 1, sec_len=25, sec=E1_SECONDARY)})
    channel.lane.update(lane)
    channel.loop = loop_bank("dll", 15.0, 10.0, 2.0, costas=False, t=4e-3)
    return channel, codes.chips_to_words(chips)


def code_load(windows):
    """The host writes the E1 code into its memory, CODE_LOAD copies it into code memory word
    1,600 on, and the channel tracks it with BOC(1,1) and CS25 on the pilot."""
    channel, words = e1_channel()
    plan = Plan(windows, [channel])
    first = 320 * E1_CODE
    plan.commands.insert(0, block.Command(0, block.raw_command(
        block.OP_CODE_LOAD, 0, 0, [first, len(words), 0, E1_HOST, 0])))
    plan.code_memory = {E1_HOST + 4 * index: word for index, word in enumerate(words)}
    plan.config.update({f"host_word {E1_HOST + 4 * index}": f"{word:08x}"
                        for index, word in enumerate(words)})
    plan.checks = [check_code_load]
    return plan


def check_code_load(plan, model):
    """The loaded code must correlate: the prompt sum stands well above the early and late
    ones, which a wrong code would not give."""
    rows = scenarios.tracking_words(model, 0)
    scenarios.require(rows, "a tracking record of the E1 channel")
    for words in rows:
        early, prompt, late = (abs(complex(scenarios.signed(words[index]),
                                           scenarios.signed(words[index + 1])))
                               for index in (10, 12, 14))
        print(f"  E {early:.0f}, P {prompt:.0f}, L {late:.0f}")
        scenarios.require(prompt > 1.5 * max(early, late), "prompt peak of the memory code")


def overflow(windows):
    """One L1 channel, and two bursts of L5 beats at one a cycle, 24 beats after 60,000 windows
    and 40 after 120,000, each followed by four windows with the L5 player held. No channel uses
    L5."""
    plan = scenarios.one_channel(windows)
    plan.config.update({"burst 60000": "24 4", "burst 120000": "40 4"})
    return plan


SCENARIOS = {"ring_wrap": ring_wrap, "coalescing": coalescing, "pps_marks": pps_marks,
             "code_load": code_load, "overflow": overflow, "credits": credits}

TESTS = {name: [(name, {})] for name in SCENARIOS}


if __name__ == "__main__":
    scenarios.SCENARIOS.update(SCENARIOS)
    scenarios.TESTS.update(TESTS)
    scenarios.main()
