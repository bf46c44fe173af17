#!/usr/bin/env python3
import top_scenarios as scenarios
from top_scenarios import MS, START, Channel, Plan, block, codes, loop_bank, records, require

# DATA CHANNEL THROUGH THE TRANSITION SEARCH
# A 128-chip cut of the PRN 4 code makes a code period 9,384 windows long. With N = 2 and M = 5
# an interval is ten periods (1.25 ms), and a data bit lasts one block.
SEARCH_CHIPS = 128
SEARCH_N = 2
SEARCH_M = 5
# bits of the blocks, 1 for a negated bit: a transition into the last block, an interval of
# negated bits with none, and three transitions from a negated bit
SEARCH_BITS = (0, 0, 0, 0, 1) + (1, 1, 1, 1, 1) + (1, 0, 0, 1, 0) + (0,) * 10
SEARCH_EXPECT = ((0b1000, False), (0, True), (0b1011, True))  # hypothesis and negated per interval


def data_search(windows):
    channel = Channel(0, prn=4, doppler=-760.0, code_bias_samples=2.0, cn0=56.0, raw=True,
                      loop="dll", code_doppler=True, bits=True)
    generators = codes.ca_generators(4)
    channel.source.chips = codes.gold_chips(*generators, SEARCH_CHIPS)
    channel.source.bits = scenarios.np.array(SEARCH_BITS, dtype=scenarios.np.uint8)
    channel.source.bit_periods = SEARCH_N
    channel.lane[0x00] = codes.code_word(SEARCH_CHIPS)
    channel.lane[0x07] = codes.frame_word(SEARCH_N, SEARCH_M)
    interval = SEARCH_N * SEARCH_M * SEARCH_CHIPS / 1.023e6
    channel.loop = loop_bank("dll", 15.0, 10.0, 2.0, costas=True, t=interval)
    plan = Plan(windows, [channel])
    plan.checks = [check_data_search]
    return plan


def check_data_search(plan, model):
    rows = scenarios.tracking_words(model, 0)
    found = [(words[19] >> 4 & 0xF, bool(words[9] >> 31)) for words in rows]
    print("  hypothesis and negated per interval: "
          + ", ".join(f"{hypothesis} {'N' if negated else '-'}" for hypothesis, negated in found))
    require(len(found) >= len(SEARCH_EXPECT), "a tracking record for every interval of bits")
    require(tuple(found[:len(SEARCH_EXPECT)]) == SEARCH_EXPECT,
            "the search finds the bit transitions of the signal")
    require(all(words[9] >> 24 & 0x7F == SEARCH_N * SEARCH_M for words in rows),
            "every interval holds N times M code periods")


# L5 NOTCHES
# Two L5 channels, one on each lane, through a strong CW tone and a weaker one with both L5
# notches on. The L1 band carries noise only.
NOTCH_L5_TONES = ((2.9e6, 6.0), (-1.6e6, 3.0))  # hertz and amplitude in steps
COND_L5 = 0x3000
NOTCH_REGS = (0x040, 0x044, 0x048, 0x04C, 0x050, 0x054, 0x058, 0x05C, 0x060)


def notch_l5(windows, enabled=True):
    channels = [Channel(2, prn=3, band=1, doppler=640.0, code_bias_samples=5.0, cn0=50.0,
                        raw=True, loop="dll", code_doppler=True),
                Channel(9, prn=4, band=1, doppler=-1830.0, code_bias_samples=1.0, cn0=48.0,
                        loop="dll", code_doppler=True)]
    plan = Plan(windows, channels)
    plan.tones = {1: NOTCH_L5_TONES}
    if enabled:
        # each notch starts 300 kHz away from its tone
        for index, (hertz, _) in enumerate(NOTCH_L5_TONES):
            base = 0x040 + 0x10 * index
            plan.cond_writes[1] += [(base + 0x4, scenarios.notch_word(hertz + 3e5)),
                                    (base + 0x8, 1000), (base, 1 | 4 << 8 | 20 << 16)]
        plan.checks = [check_notch_l5]
        plan.trim = expect_notch_registers
    return plan


def expect_notch_registers(plan, model):
    """The L5 notch registers at the end of the run, which the testbench reads after the last
    sample, as the model leaves them."""
    for offset in NOTCH_REGS:
        plan.config[f"expect_reg {COND_L5 + offset}"] = model.cond[1].read(offset)
    return {}


def check_notch_l5(plan, model):
    for state, (hertz, _) in zip(model.cond[1].notches, NOTCH_L5_TONES):
        reached = scenarios.signed(state.freq) * scenarios.FS / 2 ** 32
        print(f"  L5 notch at {reached / 1e6:+.4f} MHz, tone at {hertz / 1e6:+.4f} MHz")
        require(abs(reached - hertz) < 2e5, "an L5 notch is not on its tone at the end")
    require(model.cond[1].read(0x060) == 3, "both L5 notches detect their tones")
    require(all(notch.freq == 0 for notch in model.cond[0].notches),
            "the L1 notches stay off")
    reference = notch_l5(plan.windows, enabled=False).model()
    for channel in plan.channels:
        with_notch = [words[20] & 0xFFFF for words in scenarios.tracking_words(model, channel.number)]
        without = [words[20] & 0xFFFF
                   for words in scenarios.tracking_words(reference, channel.number)]
        require(with_notch, f"channel {channel.number} has tracking records")
        print(f"  channel {channel.number} C/N0 with the notches "
              + " ".join(f"{value / 100:.1f}" for value in with_notch) + " dB-Hz, without "
              + " ".join(f"{value / 100:.1f}" for value in without))
        gain = (sum(with_notch) / len(with_notch) - sum(without) / len(without)) / 100
        require(gain >= 1.0, f"channel {channel.number} gains {gain:.1f} dB from the notches")


# MISSED TIME MARK
def mark_missed(windows):
    """PPS pulses as in top_pps_marks. At the second pulse a train of 24 edges, one a window,
    comes while every write channel of the host memory is stalled, so the event staging fills
    and later edges find the timebase's event still waiting."""
    plan = scenarios.one_channel(windows)
    plan.config.update({"pps 20000": "3000 25000", "marks": 1, "mark_train 1": 24})
    return plan


SCENARIOS = {"data_search": data_search, "notch_l5": notch_l5,
             "mark_missed": mark_missed}

TESTS = {name: [(name, {})] for name in SCENARIOS}


if __name__ == "__main__":
    scenarios.SCENARIOS.update(SCENARIOS)
    scenarios.TESTS.update(TESTS)
    scenarios.main()
