#!/usr/bin/env python3
import top_scenarios as scenarios
from top_scenarios import START, Channel, Plan, block, records, require, short_code

# Every channel runs a 64-chip cut of its Gold code at 2^27 per sample, a code period of 2,048
# windows, so that the starts, flips and hand-overs fit a short span.
CHIPS = 64
RATE_WORD = 1 << 27
CAR_RATE = 327951  # 100 Hz/s in 2^-64 cycle per sample per sample


def events(model, code, channel=None):
    return [record.words for record in model.records
            if record.record_class == records.CLASS_EVENT and record.words[0] >> 16 & 0xFF == code
            and (channel is None or record.channel == channel)]


def short_channel(number, band=0, periods=1, loop="dll", **options):
    settings = dict(prn=number + 1 if band == 0 else 1 + number % 4, band=band, doppler=1510.0,
                    replica_doppler=1500.0, cn0=52.0, raw=True, loop=loop, periods=periods)
    settings.update(options)
    channel = Channel(number, **settings)
    return short_code(channel, CHIPS, RATE_WORD, loop=loop, periods=periods)


def bank_commands(channel):
    out = channel.commands()
    if channel.filter is not None and not any(words[1] >> 8 == 4 for words in out):
        out += block.cfg_writes(channel.number, 4, channel.filter)
    return out


# CARRIER RATE THROUGH THE LANE
# Channel 0 starts at setup and channel 2 at run time, each from a bank whose composer CAR_RATE
# was never written and whose lane CAR_RATE was. Channel 9 is an L5 hand-over target configured the
# same way: its hand-over from channel 1 is armed, and disarmed by a reconfiguration of channel 1.
RATE_START = 3500  # channel 2's writes
HO_ARM = 3000
HO_FLIP = 4000


def rate_through_lane(channel):
    """Write the carrier rate in the lane's bank only."""
    channel.lane[0x09] = CAR_RATE
    del channel.composer[0x08]
    return channel


def commit_rate(windows):
    first = short_channel(0, doppler=510.0, replica_doppler=500.0)
    source = short_channel(1, doppler=-820.0, replica_doppler=-800.0)
    late = short_channel(2, doppler=1210.0, replica_doppler=1200.0)
    target = short_channel(9, band=1, doppler=0.0, replica_doppler=0.0, present=False)
    for channel in (first, late, target):
        rate_through_lane(channel)
    plan = Plan(windows, [first, source, late, target])
    plan.commands = [command for command in plan.commands
                     if command.words[0] & 0xFF != block.OP_COMMIT
                     or (command.words[0] >> 8) & 0x7F in (0, 1)]
    plan.commands = [command for command in plan.commands
                     if (command.words[0] >> 8) & 0x7F != 2]
    for words in late.commands():
        plan.command(RATE_START, words)
    plan.command(RATE_START + 500, block.commit(2, not_before=RATE_START + 1000))

    # hand-over armed far ahead, then disarmed by the source's flip
    plan.command(HO_ARM, block.handover(1, 9, 1 << 40, 0))
    for words in source.commands():
        plan.command(HO_ARM + 200, words)
    plan.command(HO_ARM + 500, block.commit(1, not_before=HO_FLIP))
    plan.units = block.ALL_UNITS
    plan.check_registers = True
    plan.checks = [check_commit_rate]
    return plan


class LaneRateBlock(block.Block):
    """The rule that the block was seen to follow: a write of the lane's CAR_RATE does not count
    as a write of the composer's in the record of written words."""

    def _cfg_write(self, index, words, channel, count, window):
        bank = self.gen[channel] ^ 1
        before = (3, 0x08) in self.written[channel][bank]
        reject = super()._cfg_write(index, words, channel, count, window)
        first = words[1] & 0xFFFF
        if not before and not any(first + offset == 0x0308 for offset in range(count)):
            self.written[channel][bank].discard((3, 0x08))
        return reject


def check_commit_rate(plan, model):
    rejects = events(model, block.EV_CMD_REJECT)
    require(not rejects, f"rejects {[(w[0] >> 8 & 0x7F, w[1] & 0xFFFF) for w in rejects]}")
    for number in (0, 2):
        require(len(events(model, block.EV_START_DONE, number)) == 1,
                f"channel {number} starts from a bank whose rate came through the lane")
        rates = [update.set_a[1] for channel, _, update in model.updates if channel == number]
        require(len(rates) >= 2 and set(rates) == {CAR_RATE},
                f"channel {number}: the rate word of every set A is the lane's CAR_RATE")
    disarmed = events(model, block.EV_HANDOVER, 1)
    require(len(disarmed) == 1 and disarmed[0][1] & 0xFFFF == block.HO_DISARMED,
            "the hand-over to channel 9 is armed and then disarmed by the source's flip")

    # the same commands where the lane's write does not count for the composer's word
    original = block.Block
    block.Block = LaneRateBlock
    try:
        seen = commit_rate(plan.windows).model()
    finally:
        block.Block = original
    found = sorted((w[0] >> 8 & 0x7F, w[1] & 0xFFFF) for w in events(seen, block.EV_CMD_REJECT))
    print(f"  with the composer's word missing from the written words: rejects {found}")
    require(found == [(0, block.REJ_INCOMPLETE), (1, block.REJ_HO_TARGET),
                      (2, block.REJ_INCOMPLETE)],
            "the scenario tells the two records of written words apart")


# RELOAD FLAGS OF A GENERATION
# Each channel is reconfigured by C1, whose flip completes at the first epoch of the next
# interval, and stopped by C2, which is taken after that completion and before the interval end
# that brings the first update item of C1's generation. Channels 0 and 1 are scalar at N = 4, and
# 8 and 9 are in Kalman mode at N = 2 on a period of 4,096 windows, because the engine can hold an
# item for about 2,050 windows. Both make intervals of 8,192 windows. The Kalman channels decide
# their flip at the epoch of C1's completion, so their stop comes an interval later, after the
# span. The reload flags of C1 and C2 are opposite on each channel.
C1_WRITE = 10000
C1_POST = 11000
C1_NOT_BEFORE = 12000
C2_POST = 21700
C2_NOT_BEFORE = 21000
RELOAD_CASES = {  # channel to (Kalman, C1 flags, C2 flags)
    0: (False, dict(), dict(reload_nco=True, reload_loop=True)),
    1: (False, dict(reload_loop=True), dict()),
    8: (True, dict(), dict(reload_nco=True, reload_loop=True, reload_filter=True)),
    9: (True, dict(reload_loop=True, reload_filter=True), dict()),
}


def reload_channel(number, kalman):
    if kalman:
        channel = scenarios.kalman_channel(number, periods=2, raw=True)
        return short_code(channel, CHIPS, RATE_WORD // 2, loop="pull_in", periods=2)
    return short_channel(number, periods=4, loop="pull_in", bn_pll=10.0)


class LatestFlagsBlock(block.Block):
    """The rule that the block was seen to follow: every generation takes the reload flags of the
    channel's latest accepted commit."""

    def _commit(self, index, words, channel, argument, window):
        reject = super()._commit(index, words, channel, argument, window)
        bank = self.gen[channel] ^ 1
        if self.busy[channel]:
            for flags in (self.reload_loop[channel], self.reload_filter[channel],
                          self.composer.recapture[channel]):
                flags[bank ^ 1] = flags[bank]
        return reject


def reload_generation(windows):
    channels = [reload_channel(number, kalman) for number, (kalman, _, _) in RELOAD_CASES.items()]
    plan = Plan(windows, channels)
    for channel in channels:
        _, first_flags, second_flags = RELOAD_CASES[channel.number]
        for words in bank_commands(channel):
            plan.command(C1_WRITE, words)
        plan.command(C1_POST, block.commit(channel.number, not_before=C1_NOT_BEFORE,
                                           **first_flags))
        plan.command(C2_POST, block.commit(channel.number, enable=False,
                                          not_before=C2_NOT_BEFORE, **second_flags))
    plan.checks = [check_reload_generation]
    return plan


def first_items(model, channel):
    """The first update item of C1's generation, and its tracking record."""
    trace = [(item, composed) for number, item, _, composed in model.trace if number == channel]
    gens = [item.gen for item, _ in trace]
    index = next(i for i in range(1, len(gens)) if gens[i] != gens[0])
    rows = scenarios.tracking_words(model, channel)
    return trace[index][0], rows[index]


def check_reload_generation(plan, model):
    second = C2_POST
    original = block.Block
    block.Block = LatestFlagsBlock
    try:
        latest = reload_generation(plan.windows)
        latest.checks = []
        seen = latest.model()
    finally:
        block.Block = original
    for number, (kalman, first_flags, second_flags) in RELOAD_CASES.items():
        done = [words[2] | words[3] << 32 for words in events(model, block.EV_COMMIT_DONE, number)]
        require(len(done) == 1 and done[0] + block.COMMAND_MARGIN < second,
                f"channel {number}: C1 completes before C2 is posted")
        require(not events(model, block.EV_CMD_REJECT, number), f"channel {number}: C2 taken")
        item, row = first_items(model, number)
        require(item.epoch_time > second + block.COMMAND_MARGIN,
                f"channel {number}: the first update item of C1's generation follows C2")
        _, other = first_items(seen, number)
        require(row != other, f"channel {number}: the record of the first update item of C1's "
                              f"generation does not tell C1's flags from C2's")
        if kalman:
            starts = [(item.gen, filtered.reload) for channel, item, filtered, _
                      in model.filter_trace if channel == number]
            gens = [gen for gen, _ in starts]
            flipped = gens.index(gens[-1])
            require(starts[flipped][1] == bool(first_flags.get("reload_filter")),
                    f"channel {number}: the filter start follows C1's reload filter")
        print(f"  channel {number}: C1 {first_flags or 'no reload'}, C2 stop {second_flags}, "
              f"first item of C1's generation at {item.epoch_time}: car_corr "
              f"{scenarios.signed(row[21])} (with C2's flags {scenarios.signed(other[21])})")


SCENARIOS = {
    "commit_rate": commit_rate,
    "reload_generation": reload_generation,
}

TESTS = {name: [(name, {})] for name in SCENARIOS}


if __name__ == "__main__":
    scenarios.SCENARIOS.update(SCENARIOS)
    scenarios.TESTS.update(TESTS)
    scenarios.main()
