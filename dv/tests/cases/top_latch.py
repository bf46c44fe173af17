#!/usr/bin/env python3
import top_aiding as aiding
import top_scenarios as scenarios
from top_scenarios import MS, START, Channel, Plan, block, records, require

MASK64 = (1 << 64) - 1


def latch_plan(windows, channels, starts=None):
    """A plan whose channels start at their own windows (starts maps a channel to its window,
    None leaves it stopped)."""
    plan = Plan(windows, channels)
    starts = starts or {}
    kept = []
    for command in plan.commands:
        channel = (command.words[0] >> 8) & 0x7F
        if command.words[0] & 0xFF == block.OP_COMMIT and channel in starts:
            if starts[channel] is not None:
                kept.append(block.Command(0, block.commit(channel, not_before=starts[channel])))
            continue
        kept.append(command)
    plan.commands = kept
    plan.units = block.ALL_UNITS
    plan.check_registers = True
    return plan


def measurements(model, channel=None):
    return [record.words for record in model.records
            if record.record_class == records.CLASS_MEASUREMENT
            and (channel is None or record.channel == channel)]


def raw_dumps(model, channel):
    return [record.words for record in model.records
            if record.record_class == records.CLASS_RAW_DUMP and record.channel == channel]


def time_of(words):
    return words[2] | words[3] << 32


# PHASE INVARIANT
# The carrier phase at a latch is summed here from the words each load put into the NCO, with a
# closed form for the sum of the frequency words under a rate, apart from the lane model's
# sample loop.


def floor_sum(count, first, step, divisor):
    """Sum of floor((first + step * j) / divisor) for j from 0 to count - 1."""
    if count <= 0:
        return 0
    if step < 0:
        first, step = first + step * (count - 1), -step
    total = 0
    while True:
        quotient, first = divmod(first, divisor)
        total += quotient * count
        quotient, step = divmod(step, divisor)
        total += quotient * count * (count - 1) // 2
        last = first + step * count
        if last < divisor:
            return total
        count, first = last // divisor, last % divisor
        divisor, step = step, divisor


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def nco_at(slot, index):
    """Phase and frequency word before the sample of stream index, from the slot's loads since
    its latest start."""
    log = slot.nco_log
    first = max(position for position, row in enumerate(log)
                if row[3] is None and row[0] <= index)
    phase = slot.start_phases[log[first][0]]
    loads = [row for row in log[first:] if row[0] <= index]
    for number, (window, word, rate, step) in enumerate(loads):
        end = loads[number + 1][0] if number + 1 < len(loads) else index
        if step is not None:
            phase += signed(step, 32)
        value = signed(word, 32) << 32
        rate = signed(rate, 32)
        count = end - window
        assert abs(value) < 1 << 62 and abs(value + rate * count) < 1 << 62, "frequency wraps"
        phase += floor_sum(count, value, rate, 1 << 32)
        freq = (value + rate * count) >> 32
    return phase & MASK64, freq & 0xFFFFFFFF


def check_phase(plan, model, quiet=False):
    """Every measurement record's phase and frequency word against the sum of the NCO's
    increments since the channel's start."""
    count = 0
    for time, channel, state in model.measurements:
        slot = model.lanes[channel // 8].slots[channel % 8]
        phase, freq = nco_at(slot, time - 1)
        require(phase == state["phase"] and freq == state["freq"],
                f"channel {channel} latch at {time}: phase {state['phase']:#x} word "
                f"{state['freq']:#x}, the sum of increments gives {phase:#x} and {freq:#x}")
        count += 1
    require(count > 0, "no measurement records")
    if not quiet:
        print(f"  {count} measurement records hold the exact sum of their NCO increments")
    return count


# SCENARIOS


def latch_epoch(windows):
    """Latches exactly at epochs: channel 0's second epoch, channel 1's flip with reload NCO and
    channel 8's fourth epoch under a 0.25 ms schedule that a PPS pulse joins at every other
    latch, and a disable command that ends the schedule."""
    channels = [Channel(0, prn=1, doppler=510.0, code_bias_samples=3.0, cn0=50.0, raw=True,
                        loop="dll"),
                Channel(1, prn=7, doppler=-1200.0, cn0=50.0, raw=True, loop="dll",
                        code_doppler=True),
                Channel(8, prn=2, band=1, doppler=700.0, cn0=50.0, raw=True, loop="dll",
                        code_doppler=True)]
    plan = latch_plan(windows, channels, {1: START + 300, 8: START + 600})
    reconfigured = dict(channels[1].lane)
    reconfigured[0x08] = scenarios.carrier_word(-1190.0)
    plan.reload_word = reconfigured[0x08]
    for unit, words in ((0, reconfigured), (1, channels[1].integ), (2, channels[1].loop),
                        (3, channels[1].composer)):
        for command in block.cfg_writes(1, unit, words):
            plan.command(START + MS + 20000, command)
    plan.command(START + MS + 25000, block.commit(1, reload_nco=True, reload_loop=True,
                                                  not_before=START + MS + 25000))
    model = plan.model()
    epoch0, epoch1, epoch8 = (model.epoch_windows[number] for number in (0, 1, 8))
    period = MS // 4
    first = epoch8[3] - 2 * period
    plan.command(epoch0[1] - 20000, block.latch(True, epoch0[1], 0))
    plan.command(epoch1[2] - 20000, block.latch(True, epoch1[2], 0))
    plan.command(first - 20000, block.latch(True, first, period))
    plan.command(epoch8[3] + period + period // 2, block.latch(False, 0, 0))
    plan.reg_writes = [(block.REG_PPS_WIDTH, 10), (block.REG_PPS_PERIOD, 2 * period),
                       (block.REG_PPS_CMP_LO, first + period), (block.REG_PPS_CMP_HI, 0),
                       (block.REG_PPS_CTRL, 1), (block.REG_LATCH_CTRL, 1)]
    plan.epochs = (epoch0[1], epoch1[2], epoch8[3])
    plan.checks = [check_epoch_latch, check_phase]
    return plan


def check_epoch_latch(plan, model):
    """At a latch on an epoch the record shows chip 0, the dump's chip fraction, the dump's phase
    plus the loaded step, and the loaded frequency word."""
    for channel, epoch in zip((0, 1, 8), plan.epochs):
        found = [words for words in measurements(model, channel) if time_of(words) == epoch]
        require(len(found) == 1, f"channel {channel}: no record at its epoch {epoch}")
        words = found[0]
        dump = next(row for row in raw_dumps(model, channel) if time_of(row) == epoch)
        next_dump = next(row for row in raw_dumps(model, channel) if time_of(row) > epoch)
        require(words[1] == 0 and words[4] == next(
            record.words[8] for record in model.records
            if record.record_class == records.CLASS_TRACKING and record.channel == channel
            and time_of(record.words) == epoch), f"channel {channel}: chip at the epoch")
        require(words[0] >> 15 & 1 == next_dump[0] >> 15 & 1,
                f"channel {channel}: generation at the epoch is the next dump's")
        tracking = next(record.words for record in model.records
                        if record.record_class == records.CLASS_TRACKING
                        and record.channel == channel and time_of(record.words) == epoch)
        require(words[5:7] == tracking[6:8], f"channel {channel}: phase at the epoch is the "
                "dump's, with no step in scalar mode")
        if dump[0] >> 17 & 1:
            loaded = plan.reload_word
        else:
            loaded = next(update for number, window, update in model.updates
                          if number == channel and window < epoch
                          and update.target == (words[1] + (dump[1] & 0xFFFF)) & 0xFFFF)
            loaded = loaded.set_b[0] if next_dump[0] >> 22 & 1 else loaded.set_a[0]
        require(words[7] == loaded, f"channel {channel}: frequency word at the epoch")
        print(f"  channel {channel} latch at its epoch {epoch}: chip {words[1]}, "
              f"fraction {words[4]:#010x}, word {words[7]:#010x}, gen {words[0] >> 15 & 1}, "
              f"flags {words[0] >> 16 & 0xF:#x}{', after a flip' if dump[0] >> 17 & 1 else ''}")
    flags = {}
    for words in measurements(model):
        flags.setdefault(time_of(words), words[0] >> 16 & 0xF)
    both = sum(1 for value in flags.values() if value == block.TRIGGER_COMMAND | block.TRIGGER_PPS)
    pps = sum(1 for value in flags.values() if value == block.TRIGGER_PPS)
    print(f"  {len(flags)} latches, {both} with command and PPS, {pps} with PPS alone")
    require(both >= 2 and pps >= 1, "PPS latches with and without the command")


def latch_start_stop(windows):
    """Command latches at the start window of channel 9, at the last sample of channel 3 before
    its final epoch, and at the final epoch of channel 4, with PPS latches every 0.1 ms."""
    channels = [Channel(0, prn=1, doppler=510.0, cn0=50.0, loop="dll"),
                Channel(3, prn=4, doppler=900.0, cn0=50.0, raw=True, loop="dll",
                        code_doppler=True),
                Channel(4, prn=6, doppler=-300.0, cn0=50.0, raw=True, loop="dll",
                        code_doppler=True),
                Channel(9, prn=3, band=1, doppler=-400.0, cn0=50.0, raw=True, loop="dll",
                        code_doppler=True)]
    start9 = START + 2 * MS + 37000
    plan = latch_plan(windows, channels, {4: START + 40000, 9: None})
    plan.command(START + MS + 20000, block.commit(9, not_before=start9))
    plan.command(START + MS + 30000, block.commit(3, enable=False, not_before=START + MS + 30000))
    plan.command(START + 2 * MS + 60000, block.commit(4, enable=False,
                                                      not_before=START + 2 * MS + 60000))
    model = plan.model()
    final3 = model.epoch_windows[3][-1]
    final4 = model.epoch_windows[4][-1]
    plan.command(start9 - 20000, block.latch(True, start9, 0))
    plan.command(final3 - 20000, block.latch(True, final3 - 1, 0))
    plan.command(final4 - 20000, block.latch(True, final4, 0))
    plan.reg_writes = [(block.REG_PPS_WIDTH, 100), (block.REG_PPS_PERIOD, 7500),
                       (block.REG_PPS_CMP_LO, 1000), (block.REG_PPS_CMP_HI, 0),
                       (block.REG_PPS_CTRL, 1), (block.REG_LATCH_CTRL, 1)]
    plan.times = dict(start9=start9, final3=final3, final4=final4)
    plan.checks = [check_start_stop, check_phase]
    return plan


def check_start_stop(plan, model):
    times = plan.times
    start = [words for words in measurements(model, 9) if time_of(words) == times["start9"]]
    require(len(start) == 1, "no record of channel 9 at its start window")
    bank = plan.channels[3].lane
    words = start[0]
    require(words[1] == 0 and words[4] == bank[0x0B] and words[6] == 0 and words[8] == 0
            and words[5] == bank[0x0C], "channel 9 start values")
    last3 = [time_of(words) for words in measurements(model, 3)]
    require(last3 and last3[-1] == times["final3"] - 1, "channel 3's last record")
    last4 = [time_of(words) for words in measurements(model, 4)]
    require(times["final4"] not in last4, "channel 4 recorded at its final epoch")
    others = [words for words in measurements(model) if time_of(words) == times["final4"]]
    require(others, "no record of the other channels at channel 4's final epoch")
    print(f"  channel 9 start, channel 3 last sample and channel 4 final epoch as specified, "
          f"{len(measurements(model))} records")


def latch_phase(windows, period=2000):
    """An aided channel with a frequency rate, a channel in Kalman mode with phase steps and an
    L5 channel reconfigured with reload NCO, latched every period windows."""
    ramp = aiding.aided(Channel(0, prn=9, doppler=1500.0, doppler_rate=500.0, cn0=50.0,
                                loop="dll", code_doppler=True))
    kalman = scenarios.kalman_channel(1)
    l5 = Channel(8, prn=4, band=1, doppler=-900.0, cn0=50.0, loop="fll2", bn_fll=20.0,
                 code_doppler=True, code_aided=True)
    l5.lane[0x0C] = 0x12345678
    plan = latch_plan(windows, [ramp, kalman, l5])
    for epoch in range(1, int(windows / MS)):
        stamp = START + epoch * MS + 25000
        if stamp + MS // 2 < windows:
            plan.command(stamp - 15000, aiding.entry(ramp, stamp))
    reconfigured = dict(l5.lane)
    reconfigured[0x08] = scenarios.carrier_word(-905.0)
    reconfigured[0x09] = 1 << 20
    l5.composer[0x08] = 1 << 20
    for unit, words in ((0, reconfigured), (1, l5.integ), (2, l5.loop), (3, l5.composer)):
        for command in block.cfg_writes(8, unit, words):
            plan.command(START + MS + 20000, command)
    plan.command(START + MS + 25000, block.commit(8, reload_nco=True, reload_loop=True,
                                                  not_before=START + MS + 25000))
    plan.command(1000, block.latch(True, 2000, period))
    plan.checks = [check_phase]
    return plan


SCENARIOS = {"latch_epoch": latch_epoch, "latch_start_stop": latch_start_stop,
             "latch_phase": latch_phase}
TESTS = {"latch_epoch": [("latch_epoch", {})], "latch_start_stop": [("latch_start_stop", {})],
         "latch_phase": [("latch_phase", {})]}


if __name__ == "__main__":
    scenarios.SCENARIOS.update(SCENARIOS)
    scenarios.TESTS.update(TESTS)
    scenarios.main()
