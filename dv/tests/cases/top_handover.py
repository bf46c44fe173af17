#!/usr/bin/env python3
import top_scenarios as scenarios
from top_scenarios import MS, START, Channel, Plan, block, codes, records, require, signal

L5_RATIO = signal.L5_CARRIER / signal.L1_CARRIER  # 115/154
OFFSET_CHIPS = 0.25  # L5 code ahead of ten times the L1 code, in L5 chips


def l5_twin(source, number, offset=OFFSET_CHIPS):
    """The L5 channel of the source's satellite (PRN 1 to 4, the L5 codes of the model): its code is ten times the L1 code phase plus
    the offset, and its carrier is the L1 Doppler scaled to L5. It is configured and not
    started."""
    twin = Channel(number, prn=source.prn, band=1, doppler=0.0, cn0=50.0, raw=True, loop="dll",
                   code_doppler=True)
    twin.source.code_phase = 10 * source.source.code_phase + offset
    twin.source.code_rate = 10 * source.source.code_rate
    # the L1 source holds its replica word as a fraction of a cycle, unsigned
    freq = source.source.carrier_freq
    twin.source.carrier_freq = (freq - 1.0 if freq >= 0.5 else freq) * L5_RATIO
    twin.source.carrier_rate = source.source.carrier_rate * L5_RATIO
    twin.source.carrier_phase = 0.3
    twin.idle = True
    return twin


def two_band_plan(windows, channels):
    """Channels marked idle are configured and left stopped."""
    plan = Plan(windows, channels)
    idle = {channel.number for channel in channels if getattr(channel, "idle", False)}
    plan.commands = [command for command in plan.commands
                     if command.words[0] & 0xFF != block.OP_COMMIT
                     or (command.words[0] >> 8) & 0x7F not in idle]
    plan.units = block.ALL_UNITS
    plan.check_registers = True
    return plan


def offset_word(chips=OFFSET_CHIPS):
    return round(chips * 65536)


def handover(windows):
    """Channel 0 hands over to channel 9 on L5, then channel 1's hand-over is disarmed by its
    reconfiguration. Every reject of the hand-over unit is made around them."""
    source = Channel(0, prn=2, doppler=1230.0, cn0=52.0, raw=True, loop="dll", code_doppler=True,
                     periods=2)
    other = Channel(1, prn=8, doppler=-700.0, cn0=50.0, loop="dll", code_doppler=True)
    busy = Channel(4, prn=13, doppler=300.0, cn0=50.0, loop="dll", code_doppler=True)
    target = l5_twin(source, 9)
    # the target's secondary index starts at 3 plus the source's period in its block
    target.lane[0x07] = codes.frame_word(1, 1, sec_len=10, sec=3)
    spare = Channel(10, prn=4, band=1, doppler=-520.0, loop="dll", code_doppler=True,
                    present=False)
    spare.idle = True
    late = Channel(11, prn=3, band=1, doppler=100.0, loop="dll", code_doppler=True, present=False)
    late.idle = True
    plan = two_band_plan(windows, [source, other, busy, target, spare, late])
    first = START + MS
    second = START + 2 * MS
    third = START + 3 * MS
    fifth = START + 5 * MS

    # the transfer, at the first epoch of channel 0 at or after the not-before time
    plan.command(first + 20000, block.handover(0, 9, second + 30000, offset_word()))

    # disarmed by a reconfiguration of the source
    plan.command(third + 20000, block.handover(1, 10, fifth + 10 * MS, 0))
    plan.command(third + 21000, block.handover(0, 10, third, 0))  # HO_ARMED
    for words in other.commands():
        plan.command(third + 24000, words)
    plan.command(third + 30000, block.commit(1, not_before=third + 30000))

    # rejects with nothing armed
    plan.command(fifth + 5000, block.handover(0, 10, 0, 0x8000))  # RANGE
    plan.command(fifth + 5100, block.handover(3, 10, 0, 0))  # HO_SOURCE, stopped
    plan.command(fifth + 5200, block.handover(0, 9, 0, 0))  # HO_TARGET, running
    plan.command(fifth + 5300, block.handover(0, 0, 0, 0))  # HO_TARGET, the source
    plan.command(fifth + 5400, block.handover(0, 40, 0, 0))  # CHANNEL
    plan.command(fifth + 5500, block.commit(11, not_before=fifth + 60000))
    plan.command(fifth + 5600, block.handover(0, 11, 0, 0))  # HO_TARGET, busy
    # the reconfiguration needs a written bank, or the context store rejects it as incomplete
    for words in busy.commands():
        plan.command(fifth + 5650, words)
    plan.command(fifth + 5700, block.commit(4, not_before=fifth + 60000))
    plan.command(fifth + 5800, block.handover(4, 10, 0, 0))  # HO_SOURCE, busy
    plan.expected_rejects = {block.REJ_HO_ARMED: 1, block.REJ_RANGE: 1, block.REJ_HO_SOURCE: 2,
                             block.REJ_HO_TARGET: 3, block.REJ_CHANNEL: 1}
    plan.target = (0, 9)
    plan.outcomes = [0, 1]
    plan.checks = [check_rejects, check_events, check_target, check_secondary]
    return plan


def handover_stop(windows):
    """Channel 0 stops while its hand-over is armed, so the hand-over is disarmed and channel 9
    released. A HANDOVER from the stopped channel is rejected, and channel 2 then hands over to
    channel 9."""
    stopped = Channel(0, prn=5, doppler=1230.0, cn0=50.0, loop="dll", code_doppler=True)
    source = Channel(2, prn=3, doppler=-2050.0, cn0=52.0, raw=True, loop="dll",
                     code_doppler=True)
    target = l5_twin(source, 9, offset=0.4)
    plan = two_band_plan(windows, [stopped, source, target])
    first = START + MS
    third = START + 3 * MS
    plan.command(first + 20000, block.handover(0, 9, third + 10 * MS, offset_word(0.4)))
    plan.command(first + 30000, block.commit(0, enable=False, not_before=first + 30000))
    plan.command(third + 15000, block.handover(0, 9, 0, offset_word(0.4)))  # HO_SOURCE
    plan.command(third + 20000, block.handover(2, 9, third + 30000, offset_word(0.4)))
    plan.expected_rejects = {block.REJ_HO_SOURCE: 1}
    plan.target = (2, 9)
    plan.outcomes = [1, 0]
    plan.checks = [check_rejects, check_events, check_target]
    return plan


def check_rejects(plan, model):
    seen = {}
    for record in model.records:
        if record.record_class == records.CLASS_EVENT \
                and record.words[0] >> 16 & 0xFF == block.EV_CMD_REJECT:
            seen[record.words[1]] = seen.get(record.words[1], 0) + 1
    require(seen == plan.expected_rejects, f"rejects {seen}, planned {plan.expected_rejects}")


def check_events(plan, model):
    events = [record.words for record in model.records
              if record.record_class == records.CLASS_EVENT
              and record.words[0] >> 16 & 0xFF == block.EV_HANDOVER]
    outcomes = [words[1] for words in events]
    print(f"  hand-over events: {outcomes} (0 transferred, 1 disarmed)")
    require(outcomes == plan.outcomes and model.ho_transfers == 1 and model.ho_disarms == 1,
            f"hand-over outcomes {outcomes}, planned {plan.outcomes}")
    source, target = plan.target
    transfer = events[plan.outcomes.index(0)]
    require(transfer[4:6] == [source, target], "transfer event names source and target")
    starts = [record.words for record in model.records
              if record.record_class == records.CLASS_EVENT and record.channel == target
              and record.words[0] >> 16 & 0xFF == block.EV_START_DONE]
    require(len(starts) == 1, "the target completes its start once")


def check_target(plan, model):
    """The target correlates at the code phase handed over: its prompt stands out of the
    early, late and noise sums on every dump. The source's own code error, ten times larger in
    L5 chips, sets how well early and late balance."""
    source, target = plan.target
    dumps = [record.words for record in model.records
             if record.record_class == records.CLASS_RAW_DUMP and record.channel == target]
    require(len(dumps) >= 2, "target has fewer than two dumps")
    transfer = [record.words for record in model.records
                if record.record_class == records.CLASS_EVENT
                and record.words[0] >> 16 & 0xFF == block.EV_HANDOVER
                and record.words[1] == 0][0][2]

    def power(words, tap):
        i, q = scenarios.signed(words[4 + 2 * tap]), scenarios.signed(words[5 + 2 * tap])
        return (i * i + q * q) ** 0.5

    for words in dumps:
        early, prompt, late, noise = (power(words, tap) for tap in (1, 2, 3, 5))
        print(f"  target dump at {words[2]}: E {early:.0f} P {prompt:.0f} L {late:.0f} "
              f"noise {noise:.0f}")
        require(prompt > 4 * noise and prompt > early and prompt > late,
                "target prompt does not stand out")
    epoch = transfer - 1
    channel = next(channel for channel in plan.channels if channel.number == source)
    signal_chips = channel.source.code_phase + epoch * channel.source.code_rate
    replica = next(dump.code_frac for dump in model.dumps[source] if dump.epoch_time == transfer)
    error = (replica / 2 ** 32 - signal_chips + 511.5) % 1023 - 511.5
    print(f"  source code error at the transfer {error:+.4f} chip, {10 * error:+.3f} L5 chip")
    require(abs(10 * error) < 0.5, "source code error too large for a hand-over")
    first = dumps[0][2] | dumps[0][3] << 32
    require(first > transfer + MS // 2, "target epoch too soon after the transfer")


def check_secondary(plan, model):
    """The target's first period has secondary index 3 plus the source's period at the transfer,
    which the scenario puts at 1."""
    source, target = plan.target
    transfer = [record.words for record in model.records
                if record.record_class == records.CLASS_EVENT
                and record.words[0] >> 16 & 0xFF == block.EV_HANDOVER
                and record.words[1] == 0][0][2]
    dumps = [record.words for record in model.records
             if record.record_class == records.CLASS_RAW_DUMP and record.channel == source]
    period = next(words[1] >> 16 & 0x1F for words in dumps if words[2] > transfer)
    first = [record.words for record in model.records
             if record.record_class == records.CLASS_RAW_DUMP and record.channel == target][0]
    print(f"  source period after the transfer {period}, target's first secondary index "
          f"{first[1] >> 24 & 0x7F}")
    require(period == 1 and first[1] >> 24 & 0x7F == 4, "target secondary index")


SCENARIOS = {"handover": handover, "handover_stop": handover_stop}
TESTS = {"handover": [("handover", {})], "handover_stop": [("handover_stop", {})]}


if __name__ == "__main__":
    scenarios.SCENARIOS.update(SCENARIOS)
    scenarios.TESTS.update(TESTS)
    scenarios.main()
