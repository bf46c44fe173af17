#!/usr/bin/env python3
import functools
import math
from fractions import Fraction

import numpy as np
import top_scenarios as scenarios
from top_scenarios import FS, MS, START, Channel, Plan, block, records, require, signal
from yfmodel.composer import AID_DROP, AidEntry

LIGHT = 299792458.0
PERIOD_4MS = 4092  # C/A chips repeated four times, a 4 ms code period


def wavelength(band):
    return LIGHT / (signal.L1_CARRIER if band == 0 else signal.L5_CARRIER)


def aid_words(band, period=MS):
    """Composer words AID_SCALE, AID_ACC_SCALE and PERIOD of a band."""
    lam = wavelength(band)
    return {0x09: round(2 ** 55 / (lam * FS)), 0x0A: round(2 ** 74 / (lam * FS * FS)),
            0x0B: period}


def aided(channel, period=MS):
    channel.composer.update(aid_words(channel.band, period))
    return channel


def doppler_at(channel, time):
    """Carrier Doppler of the channel's signal in Hz at the sample of window time."""
    source = channel.source
    return FS * (source.carrier_freq + (time - 1) * source.carrier_rate)


def entry(channel, stamp, error_hz=0.0):
    """AIDING for the channel's true range rate and acceleration at the stamp."""
    lam = wavelength(channel.band)
    rate_hz = channel.source.carrier_rate * FS * FS
    range_rate = round(-(doppler_at(channel, stamp) + error_hz) * lam * 1024)
    range_accel = round(-rate_hz * lam * 65536)
    return block.aiding(channel.number, range_rate, range_accel, stamp)


def epochs(model, channel):
    return model.epoch_windows.get(channel, [])


def dump_flags(model, channel):
    """Header dump flags of the channel's raw dump records, in epoch order."""
    return [record.words[0] >> 16 for record in model.records
            if record.record_class == records.CLASS_RAW_DUMP and record.channel == channel]


SET_B = 1 << 6  # header bit 22


def updates(model, channel):
    return [(window, update) for number, window, update in model.updates if number == channel]


def check_continuity(model, channel):
    """At the first activation the recomposed set A carrier and code words equal the unaided
    words of the same item, and only the rate word changes."""
    written = updates(model, channel)
    for index in range(1, len(written)):
        first, second = written[index - 1][1], written[index][1]
        if first.target == second.target and first.set_a[1] != second.set_a[1]:
            require(first.set_a[0] == second.set_a[0] and first.set_a[2] == second.set_a[2],
                    f"channel {channel}: words step at the first activation")
            return
    require(False, f"channel {channel}: no first activation seen")


# SCENARIOS


def aiding_epoch(windows):
    """Entries stamped exactly at an epoch, one window after and one window before, and a late
    entry stamped before the epoch of the latest item. The stamps come from the epochs of a run
    without them, which they cannot move."""
    channels = [aided(Channel(0, prn=1, doppler=510.0, doppler_rate=100.0, code_bias_samples=3.0,
                              cn0=50.0, raw=True, loop="dll")),
                aided(Channel(1, prn=7, doppler=-1200.0, doppler_rate=-300.0,
                              code_bias_samples=1.0, cn0=50.0, raw=True, loop="dll",
                              code_doppler=True))]
    plan = Plan(windows, channels)
    first = START + MS
    for channel in channels:
        plan.command(first + 10000 + 100 * channel.number, entry(channel, first + 20000))

    def refine(stamp_of, channel, post):
        model = plan.model()
        stamp = stamp_of(epochs(model, channel.number))
        plan.command(post, entry(channel, stamp))
        return stamp

    stamps = {}
    stamps[0] = refine(lambda e: e[1], channels[0], first + 40000)
    stamps[1] = refine(lambda e: e[1] + 1, channels[1], first + 40100)
    stamps[2] = refine(lambda e: e[2] - 1, channels[1], first + MS + 40100)

    # stamped before the latest composed epoch, so it is late and loads one epoch on
    third = epochs(plan.model(), 0)[2]
    plan.command(third + 20000, entry(channels[0], third - 30000))
    stamps[3] = third - 30000
    plan.stamps = stamps
    plan.checks = [check_epoch]
    plan.check_registers = True
    plan.units = block.ALL_UNITS
    return plan


def check_epoch(plan, model):
    flags = {channel: dump_flags(model, channel) for channel in (0, 1)}
    times = {channel: epochs(model, channel) for channel in (0, 1)}
    require(times[0][1] == plan.stamps[0], "channel 0 entry not at epoch 2")
    require(times[1][1] + 1 == plan.stamps[1] and times[1][2] - 1 == plan.stamps[2],
            "channel 1 entries moved their epochs")
    print("  set B per dump: " + ", ".join(
        f"{channel} " + "".join("B" if value & SET_B else "-" for value in flags[channel])
        for channel in (0, 1)))
    # the load at epoch k shows on dump k + 1
    require(flags[0][2] & SET_B, "channel 0: entry stamped at the epoch time not loaded as set B")
    require(not flags[1][2] & SET_B, "channel 1: entry stamped after the epoch loaded as set B")
    require(flags[1][3] & SET_B, "channel 1: entry stamped before the epoch not loaded as set B")
    for channel in (0, 1):
        check_continuity(model, channel)
    late = [row for row in model.composer.aid_log if row[3]]
    require(len(late) == 1 and late[0][0] == 0 and model.composer.counters.late == 1,
            "the entry stamped before its arrival's latest epoch is the one late entry")


def ahead_channels():
    channels = scenarios.all_channels(1).channels
    for channel in channels:
        aided(channel)
    return channels


def aiding_ahead(windows, loaded):
    """Entries stamped 0.5 ms ahead of epochs 2 to 4 and posted 0.1 ms before their stamps, on
    channel 0 alone or with every channel running and aided in the same windows."""
    channels = ahead_channels()
    plan = Plan(windows, channels)
    if not loaded:
        plan.commands = [command for command in plan.commands
                         if (command.words[0] >> 8) & 0x7F == 0]
    running = channels if loaded else channels[:1]
    nominal = START + MS
    for period in range(1, 4):
        for channel in running:
            stamp = nominal + period * MS - MS // 2
            plan.command(stamp - MS // 10 + 8 * channel.number,
                         entry(channel, stamp + 8 * channel.number))
    plan.units = block.ALL_UNITS
    plan.check_registers = True
    return plan


def aiding_periods(windows):
    """A 4 ms code (C/A four times) with an entry every 2 ms, each posted 0.4 ms ahead. Every entry
    must take effect at the first epoch at or after its stamp: its rate word is the one loaded."""
    channel = Channel(0, prn=3, doppler=800.0, doppler_rate=200.0, code_bias_samples=2.0, cn0=50.0,
                      raw=True, loop="dll", code_doppler=True)
    channel.lane[0x00] = (channel.lane[0x00] & ~0x3FFF) | PERIOD_4MS
    aided(channel, 4 * MS)
    plan = Plan(windows, [channel])
    first = START + 4 * MS
    stamp = first + MS // 2
    # the acceleration differs per entry, so the rate word tells which entry was loaded
    plan.entries = []
    while stamp + MS < windows:
        words = entry(channel, stamp)
        words[2] = (words[2] + 16 * len(plan.entries)) & 0xFFFFFFFF
        plan.command(stamp - 30000, words)
        plan.entries.append(stamp)
        stamp += 2 * MS
    plan.units = block.ALL_UNITS
    plan.check_registers = True
    plan.checks = [check_periods]
    return plan


def check_periods(plan, model):
    counters = model.composer.counters
    require(counters.order == counters.full == counters.not_running == 0, "an entry was rejected")
    require(counters.taken == len(plan.entries), "entries taken")
    rates = {}
    for channel, arrival, answer, late, recomposed in model.composer.aid_log:
        require(not late, f"entry taken at {arrival} counted late")
    slot = model.lanes[0].slots[0]
    loads = [(window + 1, rate) for window, freq, rate, step in slot.nco_log[1:]
             if freq is not None]
    entries = [words for command in plan.commands for words in [command.words]
               if words[0] & 0xFF == block.OP_AIDING]
    for words in entries:
        stamp = words[4] | words[5] << 32
        bank = model.composer.banks[0][model.gen[0]]
        rates[stamp] = model.composer._doppler(AidEntry(words[1], words[2], stamp, 0), bank,
                                               0)[1] & 0xFFFFFFFF
    checked = 0
    for time, rate in loads:
        due = [stamp for stamp in plan.entries if stamp <= time]
        if not due:
            continue
        require(rate == rates[due[-1]],
                f"epoch {time} loaded rate {rate:#x}, expected the entry stamped {due[-1]}")
        checked += 1
    require(checked >= 2, "fewer than two aided epochs")
    print(f"  {len(plan.entries)} entries, {checked} aided epochs, each loading its newest entry")


def aiding_garbage(windows, garbage):
    """All 16 channels, channel 5 aided normally in both runs. In the second run channel 2 gets
    garbage: extreme rates, out-of-order and crowded stamps, a full queue, far-future stamps and
    an entry before its first item."""
    channels = scenarios.all_channels(1).channels
    for channel in channels:
        aided(channel)
    target = channels[2]
    target.composer[0x04] = scenarios.signed_word(-scenarios.carrier_word(20000.0))
    target.composer[0x05] = scenarios.carrier_word(20000.0)
    plan = Plan(windows, channels)
    first = START + MS
    for period in range(1, 4):
        stamp = first + period * MS - 30000
        plan.command(stamp - 8000, entry(channels[5], stamp))
    if garbage:
        most, least = 0x7FFFFFFF, 0x80000000
        for offset, words in enumerate([
                block.aiding(2, most, most, first + 10000),
                block.aiding(2, least, least, first + 20000),
                block.aiding(2, 0, 0, first + 20030),
                block.aiding(2, 0, 0, first),
                block.aiding(2, most, least, first + 10 ** 9),
                block.aiding(2, least, most, first + 2 * 10 ** 9),
                block.aiding(2, 12345, -777 & 0xFFFFFFFF, 1 << 40),
                block.aiding(2, 1, 1, 1 << 41)]):
            plan.command(first + 5000 + 1000 * offset, words)
        plan.command(2000, block.aiding(2, 1, 1, 5000))
    plan.units = block.ALL_UNITS
    plan.check_registers = True
    if garbage:
        plan.checks = [check_garbage]
    return plan


def check_garbage(plan, model):
    counters = model.composer.counters
    print(f"  aiding counters: {counters}")
    # The entry posted before the first item is taken, because the lane runs the channel from its
    # start window. At every later take it is the newest entry that arrived more than
    # PERIOD + 128 windows before, so the drop removes nothing, and the queue holds it with the
    # two entries after E1 and the first far-future one when the last three commands find it full.
    require(counters.order == 2 and counters.full == 3 and counters.not_running == 0,
            "garbage rejects")
    rows = [record.words for record in model.records
            if record.record_class == records.CLASS_TRACKING and record.channel == 2]
    require(any(words[0] >> 27 & 1 for words in rows), "garbage channel never saturates a word")


def aiding_accel(windows):
    """A 500 Hz/s Doppler ramp aided every millisecond with its acceleration, on L1 and L5.
    The set A carrier words must follow the aiding Doppler with the residue carried: their sum,
    times 2^16, stays within 2^16 of the exact sum of the 48-bit terms."""
    channels = [aided(Channel(0, prn=9, doppler=1500.0, doppler_rate=500.0, cn0=50.0, raw=True,
                              loop="dll", code_doppler=True)),
                aided(Channel(8, prn=1, band=1, doppler=-900.0, doppler_rate=-380.0, cn0=50.0,
                              raw=True, loop="dll", code_doppler=True))]
    plan = Plan(windows, channels)
    for channel in channels:
        for period in range(1, int(windows / MS)):
            stamp = START + period * MS + 25000
            if stamp + MS // 2 < windows:
                plan.command(stamp - 15000 + 16 * channel.number, entry(channel, stamp))
    plan.units = block.ALL_UNITS
    plan.check_registers = True
    plan.checks = [check_accel]
    return plan


def ideal_doppler(words, bank, predicted):
    """The aiding term of one entry at P, written here from the composer table on its own."""
    range_rate = words[1] - (1 << 32) if words[1] >> 31 else words[1]
    accel = words[2] - (1 << 32) if words[2] >> 31 else words[2]
    stamp = words[4] | words[5] << 32
    start = math.floor(Fraction(-range_rate * bank[0x09], 1 << 17))
    rate = max(-(1 << 31), min((1 << 31) - 1, math.floor(Fraction(-accel * bank[0x0A], 1 << 26))))
    elapsed = max(-(1 << 31), min((1 << 31) - 1, predicted - stamp))
    return start + math.floor(Fraction(rate * elapsed, 1 << 16)), rate


def check_accel(plan, model):
    for channel in plan.channels:
        bank = channel.composer
        entries = sorted((words[4] | words[5] << 32, words) for command in plan.commands
                         for words in [command.words]
                         if words[0] & 0xFF == block.OP_AIDING
                         and (words[0] >> 8) & 0x7F == channel.number)
        rows = [record.words for record in model.records
                if record.record_class == records.CLASS_TRACKING
                and record.channel == channel.number]
        written = {}
        for window, update in updates(model, channel.number):
            written[update.target] = update
        reference = None
        exact = words_sum = 0
        steps = 0
        for row in rows:
            epoch = row[2] | row[3] << 32
            predicted = epoch + bank[0x0B]
            seq = row[1] & 0xFFFF
            due = [words for stamp, words in entries if predicted - stamp > 64]
            update = written.get((seq + 1) & 0xFFFF)
            if not due or update is None:
                continue
            doppler, rate = ideal_doppler(due[-1], bank, predicted)
            if reference is None:
                reference = doppler
                base = scenarios.signed(update.set_a[0]) << 16
                words_sum = exact = 0
                continue
            require(update.set_a[1] == rate & 0xFFFFFFFF,
                    f"channel {channel.number} epoch {epoch}: rate word")
            exact += base + doppler - reference
            words_sum += scenarios.signed(update.set_a[0]) << 16
            require(abs(words_sum - exact) < 1 << 16,
                    f"channel {channel.number} epoch {epoch}: carrier words drift from the "
                    f"aiding Doppler by {(words_sum - exact) / 65536:.3f} units")
            steps += 1
        require(steps >= 3, f"channel {channel.number}: fewer than three aided items")
        print(f"  channel {channel.number}: {steps} aided items, words within one unit of the "
              f"exact aiding sum")


# AIDING UNDER LOAD
# Channel 0 runs a 64-chip code at 2^26 per sample (4,096 windows a period) from window 4,000,
# with N = M = 1. Four entries are posted 3,500 windows after its first epoch E1 and a fifth
# 800 windows after E2, when the drop makes room for it. In the loaded run the other 15 channels
# start 5 to 33 windows earlier on the same code period, so their items and records come just
# before channel 0's, and write responses are held for 4,000 cycles in both runs.
DROP_CHIPS = 64
DROP_RATE = 1 << 26
DROP_PERIOD = 4096
DROP_START = 4000
DROP_FIRST = 3500  # four entries, windows after E1
DROP_STAMPS = (-500, 100, 1300, 2500)  # windows after E2
DROP_FIFTH = 800  # the fifth entry, windows after E2
DROP_FIFTH_STAMP = 3500


def drop_channels():
    channels = []
    for number in range(16):
        channel = Channel(number, prn=number + 1, doppler=300.0 + 150.0 * number, doppler_rate=80.0,
                          replica_doppler=300.0 + 150.0 * number, cn0=50.0, raw=True, loop="dll")
        scenarios.short_code(channel, DROP_CHIPS, DROP_RATE, start=DROP_START)
        aided(channel, DROP_PERIOD)
        channels.append(channel)
    return channels


def drop_entry(channel, stamp, index):
    """An entry whose range rate is off by 8 Hz more than the one before and whose acceleration
    tells it apart in the rate word, so the records show which entry is set A."""
    words = entry(channel, stamp, 8.0 * index)
    words[2] = (words[2] + 64 * index) & 0xFFFFFFFF
    return words


def load_plan(windows, loaded):
    """Channel 0 from window 4,000, and in the loaded run the other 15 channels too, without
    entries."""
    channels = drop_channels()
    plan = Plan(windows, channels)
    plan.commands = [command for command in plan.commands
                     if command.words[0] & 0xFF != block.OP_COMMIT]
    running = channels if loaded else channels[:1]
    if not loaded:
        plan.commands = [command for command in plan.commands
                         if (command.words[0] >> 8) & 0x7F == 0]
    for channel in running:
        lead = 0 if channel.number == 0 else 3 + 2 * channel.number
        plan.command(0, block.commit(channel.number, not_before=DROP_START - lead))
    plan.units = block.ALL_UNITS
    plan.loaded = loaded
    return plan


def aiding_drop(windows, loaded):
    plan = load_plan(windows, loaded)
    channels = plan.channels

    # the epochs come from the run without entries, which the entries cannot move
    times = epochs(plan.model(), 0)
    first, second = times[0], times[1]
    target = channels[0]
    plan.entries = []
    for index, offset in enumerate(DROP_STAMPS):
        plan.command(first + DROP_FIRST, drop_entry(target, second + offset, index))
        plan.entries.append(second + offset)
    plan.command(second + DROP_FIFTH, drop_entry(target, second + DROP_FIFTH_STAMP,
                                                 len(DROP_STAMPS)))
    plan.entries.append(second + DROP_FIFTH_STAMP)
    plan.trim = expect_drop_registers
    plan.checks = [check_drop]
    return plan


def expect_drop_registers(plan, model):
    """Counters that do not depend on the load. Whether an entry needs a recomposition depends on
    whether the composer had reached the channel's item when it took the command, so
    AID_RECOMPOSED is checked in the run of channel 0 alone."""
    registers = model.register_values()
    kept = [block.REG_AID_TAKEN, block.REG_AID_LATE, block.REG_AID_ORDER, block.REG_AID_FULL,
            block.REG_AID_NOT_RUNNING]
    if not plan.loaded:
        kept.append(block.REG_AID_RECOMPOSED)
    for address in kept:
        plan.config[f"expect_reg {address}"] = registers[address]
    return {}


def check_drop(plan, model):
    times = epochs(model, 0)
    counters = model.composer.counters
    print(f"  channel 0 epochs {times[:4]}, aiding counters {counters}")
    # The four entries arrived less than PERIOD + 128 windows before the fifth, so its take drops
    # none of them and finds the queue full.
    require(counters.taken == 4 and counters.full == 1
            and counters.order == counters.not_running == 0,
            "the fifth entry is refused with AID_FULL")
    fifth = [queue for channel, arrival, period, queue in model.composer.drop_log
             if channel == 0 and arrival > times[1]]
    require(len(fifth) == 1 and len(fifth[0]) == 4,
            "four entries are queued when the fifth is taken")
    queue = model.composer.state[0].queue
    require([entry.stamp for entry in queue] == plan.entries[:4],
            "the take of the fifth entry drops none of the four")

    # the refused entry leaves the records as a run without it
    refused = aiding_drop(plan.windows, plan.loaded)
    refused.commands = [command for command in refused.commands
                        if command.words[0] & 0xFF != block.OP_AIDING or command.window < times[1]]
    require(scenarios.tracking_words(model, 0) == scenarios.tracking_words(refused.model(), 0),
            "the refused fifth entry leaves every record of channel 0 as it was")


# AIDING UNDER LOAD AGAINST A RUN ALONE
# The scenarios below run the channels of aiding_drop. In the loaded run channel 0's items wait
# at the composer behind those of the 15 others, and we take them to be composed between
# LOAD_SURE windows after their epoch and the next epoch. The model of the loaded run composes
# channel 0's items LOAD_SURE windows after their epochs, and the generator checks that its
# answers, counters and records of channel 0 stay those of the run alone at any delay in that
# span. AID_RECOMPOSED is the one counter that follows the delay, so it is read as a span in
# the loaded run, and that span leaves out the count of the run alone, which shows that the
# loaded run took some commands before channel 0's item.
LOAD_SURE = 400
LOAD_LAST = DROP_PERIOD - 200
LOAD_AFTER = 300  # windows from an epoch to a command that the loaded run takes before the item

AID_REGISTERS = (block.REG_AID_TAKEN, block.REG_AID_LATE, block.REG_AID_ORDER,
                 block.REG_AID_FULL, block.REG_AID_NOT_RUNNING)


def delayed(plan, delay):
    plan.compose_delay = {0: delay} if delay else {}
    return plan.model()


def aid_rows(model):
    return [(arrival, answer) for channel, arrival, answer, _, _ in model.composer.aid_log
            if channel == 0]


def aid_counts(model):
    registers = model.register_values()
    return [registers[address] for address in AID_REGISTERS]


def expect_load_registers(plan, model):
    registers = model.register_values()
    for address in AID_REGISTERS:
        plan.config[f"expect_reg {address}"] = registers[address]
    recomposed = registers[block.REG_AID_RECOMPOSED]
    if plan.loaded:
        lowest = delayed(plan, LOAD_LAST).register_values()[block.REG_AID_RECOMPOSED]
        plan.compose_delay = {0: LOAD_SURE}
        plan.config[f"expect_reg_range {block.REG_AID_RECOMPOSED}"] = f"{lowest} {recomposed}"
    else:
        plan.config[f"expect_reg {block.REG_AID_RECOMPOSED}"] = recomposed
    return {}


def check_delays(plan, model):
    """Channel 0's answers, counters and records at LOAD_SURE equal those with the item composed
    at its epoch and just before the next one."""
    rows, counts = aid_rows(model), aid_counts(model)
    for delay in (0, LOAD_LAST):
        other = delayed(plan, delay)
        scenarios.check_same_channel(model, other, 0)
        require(aid_rows(other) == rows and aid_counts(other) == counts,
                f"channel 0's answers or counters change with the composition {delay} windows "
                f"after its epochs")
    plan.compose_delay = {0: LOAD_SURE}


def loaded(scenario):
    """The loaded run of a scenario, whose model composes channel 0's items late."""
    def build(windows):
        plan = scenario(windows, True)
        plan.compose_delay = {0: LOAD_SURE}
        plan.checks = getattr(plan, "checks", []) + [check_delays]
        return plan
    return build


def check_load_pair(alone, loaded_model):
    scenarios.check_same_channel(alone, loaded_model, 0)
    require(aid_rows(alone) == aid_rows(loaded_model),
            "channel 0's answers differ between the runs")
    require(aid_counts(alone) == aid_counts(loaded_model),
            "channel 0's counters differ between the runs")
    first = alone.composer.counters.recomposed
    second = loaded_model.composer.counters.recomposed
    print(f"  AID_RECOMPOSED {first} alone, at most {second} loaded")
    require(second < first, "the loaded run takes no command of channel 0 before its item")


def base_epochs(plan):
    """Epochs and start windows of channel 0 in the run without entries, which the entries
    cannot move."""
    model = plan.model()
    starts = [window + block.FIRST_WINDOW_TIME for window in model.lanes[0].slots[0].start_phases]
    return epochs(model, 0), starts


def post(plan, arrival, words):
    """A command whose arrival in the model is the given window."""
    plan.command(arrival - block.COMMAND_DELAY, words)


def aiding_activity(windows, loaded_run):
    """Channel 0 starts at T and is stopped so that E4 is its final epoch. Its commands arrive
    before T, between T and E1, LOAD_AFTER windows after E1 and E3, and LOAD_AFTER windows after
    E4. The stop is posted after E2, because the channel is busy until its first item is
    composed, which can be close to E2 in the loaded run."""
    plan = load_plan(windows, loaded_run)
    target = plan.channels[0]
    plan.command(DROP_START + 2 * DROP_PERIOD + 1500, block.commit(0, enable=False))
    times, starts = base_epochs(plan)
    start = starts[0]
    plan.arrivals = [start - 1500, start + 1500, times[0] + LOAD_AFTER, times[2] + LOAD_AFTER,
                     times[3] + LOAD_AFTER]
    # the later entries are stamped after the cut-off of the item before, so the first activation
    # takes the entry before E1, whose Doppler the later words then follow
    stamps = [start - 1000, times[0] - 1000, times[1] + 500, times[3] + 500, times[3] + 2000]
    for index, (arrival, stamp) in enumerate(zip(plan.arrivals, stamps)):
        post(plan, arrival, drop_entry(target, stamp, index))
    plan.trim = expect_load_registers
    plan.checks = [check_activity]
    return plan


def check_activity(plan, model):
    flags = dump_flags(model, 0)
    require(len(flags) == 4 and flags[3] & 0x4, "E4 is the final epoch of channel 0")
    answers = [answer for arrival, answer in aid_rows(model)]
    ok, refused = block.AID_OK, block.REJ_NOT_RUNNING
    require(answers == [refused, ok, ok, ok, refused],
            f"answers {answers}: not running before the start and after the final epoch")
    rows = [row for row in model.composer.aid_log if row[0] == 0]
    require(rows[1][3], "the entry taken before the first item is late at its composition")

    # the entries that the former activity refused change the records
    for index in (1, 2):
        refused_plan = aiding_activity(plan.windows, plan.loaded)
        arrival = plan.arrivals[index]
        refused_plan.commands = [command for command in refused_plan.commands
                                 if command.window != arrival - block.COMMAND_DELAY]
        require(scenarios.tracking_words(model, 0)
                != scenarios.tracking_words(refused_plan.model(), 0),
                f"the entry taken at {arrival} changes no record of channel 0")


def aiding_wait_drop(windows, loaded_run):
    """Entries w and x taken 2,500 windows after E1 and E2, then y 100 windows after E3 stamped
    50 windows after it, and z 300 windows after E3. At z's take, y's stamp and arrival are both
    more than 128 windows old, so a drop by those two ages alone would remove w and x, and x is
    set A of the item of E3, which waits behind the other channels in the loaded run."""
    plan = load_plan(windows, loaded_run)
    target = plan.channels[0]
    times, _ = base_epochs(plan)
    plan.arrivals = [times[0] + 2500, times[1] + 2500, times[2] + 100, times[2] + LOAD_AFTER]
    stamps = [times[0] + 2000, times[1] + 2000, times[2] + 50, times[2] + 2000]
    for index, (arrival, stamp) in enumerate(zip(plan.arrivals, stamps)):
        post(plan, arrival, drop_entry(target, stamp, index))
    plan.stamps = stamps
    plan.trim = expect_load_registers
    plan.checks = [check_wait_drop]
    return plan


def check_wait_drop(plan, model):
    times = epochs(model, 0)
    answers = [answer for arrival, answer in aid_rows(model)]
    require(answers == [block.AID_OK] * 4, f"answers {answers}: every entry is taken")
    take = [queue for channel, arrival, period, queue in model.composer.drop_log
            if channel == 0 and arrival == plan.arrivals[3]]
    require(len(take) == 1, "the take of z")
    queue = take[0]
    former = [index for index, (stamp, arrival) in enumerate(queue)
              if stamp < plan.arrivals[3] - AID_DROP and arrival < plan.arrivals[3] - AID_DROP]
    require([stamp for stamp, arrival in queue] == plan.stamps[:3] and former and former[-1] == 2,
            "at z's take y is old by stamp and arrival, behind w and x")

    # x is set A of the item of E3, so a composition without it gives another record
    third = next(row for row in scenarios.tracking_words(model, 0)
                 if (row[2] | row[3] << 32) == times[2])
    without = aiding_wait_drop(plan.windows, plan.loaded)
    without.commands = [command for command in without.commands
                        if command.window != plan.arrivals[1] - block.COMMAND_DELAY]
    other = next(row for row in scenarios.tracking_words(without.model(), 0)
                 if (row[2] | row[3] << 32) == times[2])
    require(third[23] != other[23], "x changes the set A carrier word of the record of E3")


# Random streams: channel 0 starts at T, is stopped after E2 or E3 and restarted four code periods
# after its final epoch, and gets commands with random stamps, spacing and count. Each stream
# also has a command before each start, one between each start and its first epoch, one
# LOAD_AFTER windows or less after each first epoch and after the final epoch, and a burst of five
# over two code periods. A command comes at most once into the span in which the loaded run's
# composer drains an epoch's records (GROUP_BUSY windows from the other channels' epochs), and
# none into the span before a COMMIT, because a command that waits for that drain holds back the
# next one and so moves its arrival.
RANDOM_SEEDS = (1, 2, 3)
RANDOM_GAP = 500
GROUP_BUSY = 2600
RANDOM_MARGIN = 160  # windows between a command and an epoch or start of channel 0
RANDOM_TRIES = 20
COMMIT_AFTER = 3000  # windows from an epoch to a COMMIT


def random_commands(rng, times, starts, final, commits, windows):
    """Arrival and stamp of every command of one stream."""
    running = [time for time in times if time < final]
    second = [time for time in times if time > starts[1]]
    spans = [(starts[0] - 2500, starts[0] - 300), (starts[0] + 300, times[0] - RANDOM_MARGIN),
             (times[0] + 150, times[0] + LOAD_AFTER), (final + 150, final + LOAD_AFTER),
             (starts[1] - 2500, starts[1] - 300), (starts[1] + 300, second[0] - RANDOM_MARGIN),
             (second[0] + 150, second[0] + LOAD_AFTER)]
    arrivals = [int(rng.integers(low, high)) for low, high in spans]
    first = running[int(rng.integers(0, len(running) - 1))]
    burst = [first + 2700, first + 3400, first + DROP_PERIOD + 300, first + DROP_PERIOD + 2700,
             first + DROP_PERIOD + 3400]
    burst = [arrival + int(rng.integers(-100, 100)) for arrival in burst]
    arrivals += burst
    arrivals += [int(value) for value in rng.integers(2000, windows - 1500,
                                                       int(rng.integers(3, 7)))]

    # keep the commands clear of channel 0's epochs and starts, the commits, and each other
    groups = [times[0] - 40 + DROP_PERIOD * step for step in range(windows // DROP_PERIOD + 1)]
    kept = []
    for arrival in sorted(arrivals):
        if any(abs(arrival - time) < RANDOM_MARGIN for time in times + starts):
            continue
        if any(-GROUP_BUSY < arrival - window < 200 for window in commits):
            continue
        if kept and arrival - kept[-1] < RANDOM_GAP:
            continue
        busy = [group for group in groups if group <= arrival < group + GROUP_BUSY]
        if busy and kept and busy[0] <= kept[-1]:
            continue
        kept.append(arrival)

    # stamps ahead, late, or crowded behind the one before, and the burst's at one lead
    stamps = []
    lead = int(rng.integers(300, 1500))
    for arrival in kept:
        kind = rng.integers(0, 4)
        if arrival in burst:
            stamp = arrival + lead + int(rng.integers(0, 20))
        elif kind == 0 and stamps:
            stamp = stamps[-1] + int(rng.integers(-100, 80))
        elif kind == 1:
            stamp = arrival - int(rng.integers(200, 3000))
        else:
            stamp = arrival + int(rng.integers(200, 1500))
        stamps.append(max(stamp, 1))
    return kept, stamps


@functools.lru_cache(maxsize=None)
def random_stream(windows, seed):
    """The COMMIT and AIDING commands of channel 0 of one stream, as (window, words)."""
    rng = np.random.default_rng(seed)
    base = load_plan(windows, False)
    target = base.channels[0]

    # The stop waits until the first item is surely composed, the restart until the final one
    # is, so that neither finds the channel busy in the loaded run.
    stop = int(rng.integers(2, 4))
    restart = DROP_START + (stop + 4) * DROP_PERIOD
    commits = [DROP_START + stop * DROP_PERIOD + COMMIT_AFTER,
               DROP_START + (stop + 3) * DROP_PERIOD + COMMIT_AFTER]
    base.command(commits[0], block.commit(0, enable=False))
    base.command(commits[1], block.commit(0, not_before=restart))
    times, starts = base_epochs(base)
    flags = dump_flags(base.model(), 0)
    final = next(time for time, value in zip(times, flags) if value & 0x4)
    setup = [(command.window, command.words) for command in base.commands
             if command.window in commits]

    # A stream is drawn again until it has the outcomes that the test is about, and until its
    # answers, counters and records stay those of composition at the epoch at any delay of the
    # loaded run (AID_LATE can follow the delay, see below).
    for _ in range(RANDOM_TRIES):
        plan = load_plan(windows, False)
        for window, words in setup:
            plan.command(window, words)
        arrivals, stamps = random_commands(rng, times, starts, final, commits, windows)
        errors = rng.uniform(-30.0, 30.0, len(arrivals))
        for index, (arrival, stamp) in enumerate(zip(arrivals, stamps)):
            words = entry(target, stamp, float(errors[index]))
            words[2] = (words[2] + 64 * index) & 0xFFFFFFFF
            post(plan, arrival, words)

        # leave out a command that the model finds too near a cut-off or a drop
        for _ in range(len(arrivals)):
            try:
                model = plan.model()
                break
            except AssertionError as error:
                text = str(error)
                if "AIDING of channel 0 at " not in text:
                    raise
                window = int(text.split(" at ")[1].split()[0])
                plan.commands = [command for command in plan.commands
                                 if command.window != window - block.COMMAND_DELAY
                                 or command.words[0] & 0xFF != block.OP_AIDING]
        if covered(model) and same_at_delays(plan, model):
            break
    return tuple((command.window, tuple(command.words)) for command in plan.commands
                 if command.window > 0)


def same_at_delays(plan, model):
    rows, counts = aid_rows(model), aid_counts(model)
    same = True
    for delay in (LOAD_SURE, LOAD_LAST):
        other = delayed(plan, delay)
        same = same and aid_rows(other) == rows and aid_counts(other) == counts \
            and scenarios.tracking_words(other, 0) == scenarios.tracking_words(model, 0)
    plan.compose_delay = {}
    return same


def aiding_random(windows, loaded_run, seed):
    plan = load_plan(windows, loaded_run)
    for window, words in random_stream(windows, seed):
        plan.command(window, list(words))
    plan.trim = expect_load_registers
    plan.checks = [check_random]
    return plan


def covered(model):
    counters = model.composer.counters
    return (counters.not_running >= 3 and counters.full >= 1 and counters.order >= 1
            and counters.late >= 1 and counters.taken >= 6)


def check_random(plan, model):
    counters = model.composer.counters
    rows = [row for row in model.composer.aid_log if row[0] == 0]
    print(f"  {len(rows)} commands, aiding counters {counters}")
    require(covered(model), "the stream meets a stopped channel, a full queue, an out-of-order "
            "stamp and a late entry, and takes six entries or more")

SCENARIOS = {
    "aiding_drop_alone": lambda windows: aiding_drop(windows, False),
    "aiding_drop_loaded": lambda windows: aiding_drop(windows, True),
    "aiding_epoch": aiding_epoch,
    "aiding_ahead_alone": lambda windows: aiding_ahead(windows, False),
    "aiding_ahead_loaded": lambda windows: aiding_ahead(windows, True),
    "aiding_periods": aiding_periods,
    "aiding_garbage_base": lambda windows: aiding_garbage(windows, False),
    "aiding_garbage": lambda windows: aiding_garbage(windows, True),
    "aiding_accel": aiding_accel,
    "aiding_activity_alone": lambda windows: aiding_activity(windows, False),
    "aiding_activity_loaded": loaded(aiding_activity),
    "aiding_wait_drop_alone": lambda windows: aiding_wait_drop(windows, False),
    "aiding_wait_drop_loaded": loaded(aiding_wait_drop),
}
for number in RANDOM_SEEDS:
    SCENARIOS[f"aiding_random_{number}_alone"] = \
        lambda windows, seed=number: aiding_random(windows, False, seed)
    SCENARIOS[f"aiding_random_{number}_loaded"] = \
        loaded(lambda windows, loaded_run, seed=number: aiding_random(windows, loaded_run, seed))

TESTS = {
    "aiding_epoch": [("aiding_epoch", {})],
    "aiding_ahead": [("aiding_ahead_alone", {}), ("aiding_ahead_loaded", {"compare": 1})],
    "aiding_periods": [("aiding_periods", {})],
    "aiding_garbage": [("aiding_garbage_base", {}),
                       ("aiding_garbage", {"touched_mask": 1 << 2})],
    "aiding_accel": [("aiding_accel", {})],
    "aiding_drop": [("aiding_drop_alone", {}), ("aiding_drop_loaded", {"compare": 1})],
    "aiding_activity": [("aiding_activity_alone", {}),
                        ("aiding_activity_loaded", {"compare": 1})],
    "aiding_wait_drop": [("aiding_wait_drop_alone", {}),
                         ("aiding_wait_drop_loaded", {"compare": 1})],
    "aiding_random_load": [run for number in RANDOM_SEEDS
                           for run in ((f"aiding_random_{number}_alone", {}),
                                       (f"aiding_random_{number}_loaded", {"compare": 1}))],
}

RUN_CHECKS = {
    "aiding_drop": [lambda models: scenarios.check_same_channel(models[0], models[1], 0)],
    "aiding_ahead": [lambda models: scenarios.check_same_channel(models[0], models[1], 0)],
    "aiding_garbage": [lambda models: [scenarios.check_same_channel(models[0], models[1], channel)
                                       for channel in range(16) if channel != 2]],
    "aiding_activity": [lambda models: check_load_pair(models[0], models[1])],
    "aiding_wait_drop": [lambda models: check_load_pair(models[0], models[1])],
    "aiding_random_load": [lambda models: [check_load_pair(models[pair], models[pair + 1])
                                           for pair in range(0, len(models), 2)]],
}


if __name__ == "__main__":
    scenarios.SCENARIOS.update(SCENARIOS)
    scenarios.TESTS.update(TESTS)
    scenarios.RUN_CHECKS.update(RUN_CHECKS)
    scenarios.main()
