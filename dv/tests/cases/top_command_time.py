#!/usr/bin/env python3
import top_aiding as aiding
import top_scenarios as scenarios
from top_aiding import DROP_PERIOD, DROP_START, drop_entry, entry, epochs
from top_scenarios import Plan, block, records, require
from yfmodel.composer import AID_DROP, AID_FULL

# COMMANDS BEHIND A WAIT
# The channels of top_aiding_drop, each on a 64-chip code at 4,096 windows a period. Channel C
# runs from DROP_START in both runs of a test, channel X is never started, and in the loaded run
# the other channels start so that their epochs come 100 to 128 windows before the commands under
# test, with write responses held for 4,000 cycles. The decoder presents a command only after the
# one before it has been answered, an AIDING 128 cycles after its presentation, so the models of
# these tests run with the answer time and check their outcomes for a range of doorbell delays
# and decoder costs per command.
C = 0
X = 15
Y = 1
LEAD = 98  # others' epochs LEAD + 2j windows before the commands under test
TIMINGS = ((1, 0), (4, 0), (4, 2), (6, 1))  # doorbell delay and decoder cost, windows
# windows that a decoder waiting for the composer's output or the event path was seen to add
WAIT_AIDING = 1104
WAIT_COMMIT = 888


def channel_plan(windows, starts, loaded=False, channels=None):
    """The channels of starts (channel to start window) configured and started, every channel's
    signal in the streams, and commands presented after the answer of the one before."""
    channels = aiding.drop_channels() if channels is None else channels
    plan = Plan(windows, channels)
    plan.commands = [command for command in plan.commands
                     if command.words[0] & 0xFF != block.OP_COMMIT
                     and (command.words[0] >> 8) & 0x7F in starts]
    for channel, start in sorted(starts.items()):
        plan.command(0, block.commit(channel, not_before=start))
    plan.units = block.ALL_UNITS
    plan.command_timing = {"answer_time": True}
    plan.config["steady_posts"] = 1
    plan.loaded = loaded
    return plan


def base_times(windows):
    """Epochs of C alone, which no command of these tests can move before the one checked."""
    return epochs(channel_plan(windows, {C: DROP_START}).model(), C)


def others(before, periods, channels):
    """Start windows whose epoch after the given periods falls LEAD + 2j windows before the
    window before."""
    return {number: before - periods * DROP_PERIOD - LEAD - 2 * index
            for index, number in enumerate(channels, start=1)}


def rewrite_bank(plan, window, carrier):
    """C's inactive bank rewritten at window with every word of its start, but for the lane's
    carrier word."""
    target = plan.channels[C]
    lane = dict(target.lane)
    lane[0x08] = carrier
    for unit, words in ((0, lane), (1, target.integ), (2, target.loop), (3, target.composer)):
        for command in block.cfg_writes(C, unit, words):
            plan.command(window, command)


def answers(model, channel):
    return [(arrival, answer) for number, arrival, answer, _, _ in model.composer.aid_log
            if number == channel]


def rejects(model, channel):
    """CMD_REJECT events of a channel as the testbench compares them, without time and ring
    index."""
    return [(record.words[0], record.words[1], record.words[5]) for record in model.records
            if record.record_class == records.CLASS_EVENT and record.channel == channel
            and (record.words[0] >> 16) & 0xFF == block.EV_CMD_REJECT]


def events(model, channel, code):
    return [record.words[2] | record.words[3] << 32 for record in model.records
            if record.record_class == records.CLASS_EVENT and record.channel == channel
            and (record.words[0] >> 16) & 0xFF == code]


def outcome(model, channels):
    """What the tests compare of each channel: answers without the arrival, rejects, tracking
    and raw dump records, and the aiding counters."""
    out = []
    for channel in channels:
        out.append(([answer for _, answer in answers(model, channel)], rejects(model, channel),
                    scenarios.tracking_words(model, channel),
                    [record.words for record in model.records
                     if record.record_class == records.CLASS_RAW_DUMP
                     and record.channel == channel]))
    return out, aiding.aid_counts(model)


def timed(plan, delay, cost):
    saved = plan.command_timing
    plan.command_timing = dict(saved, command_delay=delay, command_cost=cost)
    try:
        return plan.model()
    finally:
        plan.command_timing = saved


def check_timings(plan, model, channels):
    """The outcome does not depend on the doorbell delay and the decoder's cost per command."""
    expected = outcome(model, channels)
    for delay, cost in TIMINGS:
        require(outcome(timed(plan, delay, cost), channels) == expected,
                f"the outcome changes with a doorbell delay of {delay} and a cost of {cost} "
                f"windows per command")


def expect_registers(plan, model):
    """Every aiding counter. In the loaded run of top_aiding_answer_time the count of
    recompositions may lack Y's, whose command can come before its item is composed."""
    registers = model.register_values()
    for address in aiding.AID_REGISTERS:
        plan.config[f"expect_reg {address}"] = registers[address]
    recomposed = registers[block.REG_AID_RECOMPOSED]
    lowest = getattr(plan, "recomposed_low", recomposed)
    if lowest == recomposed:
        plan.config[f"expect_reg {block.REG_AID_RECOMPOSED}"] = recomposed
    else:
        plan.config[f"expect_reg_range {block.REG_AID_RECOMPOSED}"] = f"{lowest} {recomposed}"
    return {}


def pair_config(plan, channels):
    plan.trim = expect_registers
    plan.config.update({f"expect_overflow {k}": 0 for k in range(5)})
    if plan.loaded:
        plan.config["compare_events"] = sum(1 << channel for channel in channels)


# SCENARIOS


def cmd_after_aiding(windows, loaded, wait=0):
    """Four entries of C 300 windows after E1, then 4,170 windows later an AIDING for X and
    behind it one for C, which finds the queue full because no entry arrived PERIOD + 128
    windows before it. The pair follows the other channels' epochs by 100 to 126 windows."""
    times = base_times(windows)
    first = times[0] + 300
    pair = first + 4170
    starts = {C: DROP_START}
    if loaded:
        starts.update(others(pair, 1, range(1, 15)))
    plan = channel_plan(windows, starts, loaded)
    target = plan.channels[C]
    plan.stamps = [times[0] + 200, times[0] + 300, times[1] + 1000, times[1] + 2000]
    for index, stamp in enumerate(plan.stamps):
        plan.command(first, drop_entry(target, stamp, index))
    plan.command(pair + wait, entry(plan.channels[X], pair + 1000))
    plan.command(pair + wait, drop_entry(target, times[1] + 3000, len(plan.stamps)))
    plan.checks = [check_cmd_after_aiding]
    pair_config(plan, (C, X))
    return plan


def check_cmd_after_aiding(plan, model):
    ok = block.AID_OK
    got = [answer for _, answer in answers(model, C)]
    require(got == [ok, ok, ok, ok, AID_FULL], f"answers of C {got}")
    require([answer for _, answer in answers(model, X)] == [block.REJ_NOT_RUNNING],
            "X is refused as not running")
    fifth = answers(model, C)[4][0]
    take = [queue for channel, arrival, period, queue in model.composer.drop_log
            if channel == C and arrival == fifth]
    require(len(take) == 1 and [stamp for stamp, _ in take[0]] == plan.stamps,
            "the four entries are queued when the fifth is taken")
    youngest = fifth - DROP_PERIOD - AID_DROP - max(arrival for _, arrival in take[0][:2])
    print(f"  fifth entry taken at {fifth}, the second entry {-youngest} windows short of "
          f"PERIOD + 128 windows old")
    check_timings(plan, model, (C, X))

    # a wait of WAIT_AIDING windows makes room for the fifth entry, which changes C's records
    late = cmd_after_aiding(plan.windows, plan.loaded, WAIT_AIDING).model()
    require([answer for _, answer in answers(late, C)][4] == block.AID_OK,
            f"the fifth entry is taken when it waits {WAIT_AIDING} windows")
    require(scenarios.tracking_words(late, C) != scenarios.tracking_words(model, C),
            "the fifth entry taken changes C's records")


def commit_after_aiding(windows, loaded, wait=0):
    """C's inactive bank rewritten 2,000 windows after E1, and 200 windows before E2 an AIDING
    for X and behind it an untimed COMMIT for C, which the lane takes before E2, so E2 decides
    the flip at E3. The pair follows the other channels' second epochs by 100 to 126 windows."""
    times = base_times(windows)
    pair = times[1] - 200
    starts = {C: DROP_START}
    if loaded:
        starts.update(others(pair, 2, range(1, 15)))
    plan = channel_plan(windows, starts, loaded)
    rewrite_bank(plan, times[0] + 2000, 0x00124000)
    plan.command(pair + wait, entry(plan.channels[X], pair + 1000))
    plan.command(pair + wait, block.commit(C, timed=False))
    plan.times = times
    plan.checks = [check_commit]
    pair_config(plan, (C, X))
    return plan


def flip_epoch(model, channel):
    times = epochs(model, channel)
    flips = [time for time, flags in zip(times, aiding.dump_flags(model, channel))
             if flags & 0x2]
    return flips[0] if flips else None


def check_commit(plan, model):
    times = plan.times
    flip = flip_epoch(model, C)
    done = events(model, C, block.EV_COMMIT_DONE)
    print(f"  C's epochs {times[:4]}, flip at {flip}, COMMIT_DONE at {done}")
    require(flip == times[2] and done == [times[3]],
            "the commit taken before E2 flips at E3 and completes at E4")
    check_timings(plan, model, (C, X))
    builder = SCENARIOS[plan.name]
    late = builder(plan.windows, plan.loaded, WAIT_COMMIT)
    later = late.model()
    require(flip_epoch(later, C) == times[3],
            "the commit taken after E2 flips at E4")
    require(scenarios.tracking_words(later, C) != scenarios.tracking_words(model, C),
            "the later flip changes C's records")


PAIR_REJECTS = 2
BURST_REJECTS = 12
BURST_AFTER = 100  # the burst, windows after the other channels' second epochs


def decoder_reject(index):
    """A command that the decoder rejects: an unknown opcode and a channel not built, in turn."""
    if index % 2:
        return block.raw_command(0x42, 0x7E)
    return block.cfg_write(100, 0x0008, [0])


def cmd_after_reject(windows, loaded, wait=0):
    """C's inactive bank rewritten 2,000 windows after E1, and 200 windows before E2 two commands
    that the decoder rejects and behind them an untimed COMMIT for C. In the loaded run the 15
    other channels start so that their START_DONE events and first records come 100 to 128
    windows before. A burst of twelve rejects follows the other channels' second epochs, when in
    the loaded run the event path is backed up again."""
    times = base_times(windows)
    pair = times[1] - 200
    starts = {C: DROP_START}
    if loaded:
        starts.update(others(pair, 1, range(1, 16)))
    plan = channel_plan(windows, starts, loaded)
    rewrite_bank(plan, times[0] + 2000, 0x00124000)
    for index in range(PAIR_REJECTS):
        plan.command(pair + wait, decoder_reject(index))
    plan.command(pair + wait, block.commit(C, timed=False))
    burst = pair + DROP_PERIOD + BURST_AFTER
    for index in range(BURST_REJECTS):
        plan.command(burst, decoder_reject(index))
    plan.times = times
    plan.checks = [check_commit, check_decoder_rejects]
    pair_config(plan, (C,))
    return plan


def check_decoder_rejects(plan, model):
    reasons = [record.words[1] for record in model.records
               if record.record_class == records.CLASS_EVENT
               and (record.words[0] >> 16) & 0xFF == block.EV_CMD_REJECT]
    half = (PAIR_REJECTS + BURST_REJECTS) // 2
    require(sorted(reasons) == [block.REJ_OPCODE] * half + [block.REJ_CHANNEL] * half,
            f"the decoder's rejects {reasons}")


# STOPS BESIDE A START
# C starts alone, and in the loaded run each of the 15 other channels, never started, gets three
# immediate stops 150 windows before C's first epoch E1, so their events wait behind write
# responses held 4,000 cycles when C's START_DONE is made. C's PLL lock detector locks at its
# first item, which adds a LOCK event at E1, and a stop posted after E1 ends C at E3. In the run
# alone the stops are NOPs.
FLOOD_LEAD = 150  # windows from the stops to E1
FLOOD_ROUNDS = 3
FLOODED = tuple(range(1, 16))
STOP_AFTER = 2000  # C's stop, windows after E1
B_DELAY = 4000  # cycles from a burst's last beat to its response
BURSTS_OUT = 8
FIRST_LOCK = 0x8000 | 1 << 16 | 10 << 24  # threshold -32,768, lock after one item


def stop_flood_start(windows, loaded):
    times = base_times(windows)
    channels = aiding.drop_channels()
    channels[C].loop[0x0D] = FIRST_LOCK
    plan = channel_plan(windows, {C: DROP_START}, loaded, channels)
    flood = times[0] - FLOOD_LEAD
    for _ in range(FLOOD_ROUNDS):
        for number in FLOODED:
            plan.command(flood, block.commit(number, enable=False) if loaded else block.nop())
    plan.command(times[0] + STOP_AFTER, block.commit(C, enable=False))
    plan.times = times
    if loaded:
        plan.config.update({"busy_stops": sum(1 << number for number in FLOODED),
                            "stops_kept": 2})
    plan.checks = [check_stop_flood]
    pair_config(plan, (C,))
    return plan


def channel_events(model, channel):
    return [((record.words[0] >> 16) & 0xFF, record.words[1],
             record.words[2] | record.words[3] << 32) for record in model.records
            if record.record_class == records.CLASS_EVENT and record.channel == channel]


def check_stop_flood(plan, model):
    times = plan.times
    got = sorted((code, time) for code, _, time in channel_events(model, C))
    print(f"  C's epochs {times[:3]}, its events {got}")
    require(got == [(block.EV_START_DONE, times[0]), (block.EV_STOP_DONE, times[2]),
                    (block.EV_LOCK, times[0])],
            "C has a START_DONE and a LOCK at E1 and its STOP_DONE at E3")
    stops = sorted((channel, code, time) for channel in FLOODED
                   for code, _, time in channel_events(model, channel))
    expected = sorted(FLOODED * FLOOD_ROUNDS) if plan.loaded else []
    require(stops == [(channel, block.EV_STOP_DONE, 0) for channel in expected],
            f"a STOP_DONE of time 0 for every stop and no other event, got {len(stops)} events")
    require(FLOOD_LEAD * 8 < B_DELAY,
            f"no write response returns between the stops and E1, so at most {BURSTS_OUT} of "
            f"their events have left when C's START_DONE is made")
    check_timings(plan, model, (C,))


CHAIN_BEFORE = 600  # the chain, windows before E3
EARLY = 4400  # C's first three entries, windows before the chain
Y_AFTER = 80  # windows from Y's epoch to the chain


def aiding_answer_time(windows, loaded, aid_answer=None):
    """Entries e1, e2 and e3 of C 4,400 windows before the chain, which is an AIDING for Y and
    two for C (c1 and c2). Y's epoch is 80 windows before the chain, behind the other channels'
    epochs in the loaded run, so its item is in flight. The queue holds e1, e2, e3 and c1 when
    c2 is taken. e2 arrived long before, and its stamp is 128 windows old at c2 exactly when c2
    arrives more than 28 windows after the chain, which two answers of 128 cycles guarantee. The
    drop then removes e1 and c2 is taken, and it is set A at E3."""
    times = base_times(windows)
    chain = times[2] - CHAIN_BEFORE
    early = chain - EARLY
    starts = {C: DROP_START, Y: chain - Y_AFTER - 3 * DROP_PERIOD}
    if loaded:
        starts.update({number: chain - 3 * DROP_PERIOD - LEAD - 2 * number
                       for number in range(2, 16)})
    plan = channel_plan(windows, starts, loaded)
    target = plan.channels[C]
    plan.stamps = [chain - 4500, chain - 100, chain + 100, chain + 200, chain + 300]
    for index, stamp in enumerate(plan.stamps[:3]):
        plan.command(early, drop_entry(target, stamp, index))
    plan.command(chain, entry(plan.channels[Y], chain + 500))
    for index, stamp in enumerate(plan.stamps[3:], start=3):
        plan.command(chain, drop_entry(target, stamp, index))
    plan.chain = chain
    plan.times = times
    # The take of c1 is 12 windows before the boundary and that of c2 4 after, with the default
    # doorbell delay, so the model's margin around the drop is cut to 4 windows and the outcome
    # is checked over the range of delays and costs instead.
    plan.command_timing = {"answer_time": True, "drop_margin": 4}
    if aid_answer is not None:
        plan.command_timing["aid_answer"] = aid_answer
    plan.checks = [check_answer_time]
    if loaded:
        plan.recomposed_low = recomposed_late_y(plan)
    pair_config(plan, (C, Y))
    return plan


def recomposed_late_y(plan):
    """AID_RECOMPOSED with Y's item composed after its command."""
    plan.compose_delay = {Y: 200}
    try:
        return plan.model().register_values()[block.REG_AID_RECOMPOSED]
    finally:
        plan.compose_delay = {}


def check_answer_time(plan, model):
    ok = block.AID_OK
    got = answers(model, C)
    require([answer for _, answer in got] == [ok] * 5, f"answers of C {got}")
    second = got[4][0]
    take = [queue for channel, arrival, period, queue in model.composer.drop_log
            if channel == C and arrival == second]
    require(len(take) == 1 and [stamp for stamp, _ in take[0]] == plan.stamps[:4],
            "e1, e2, e3 and c1 are queued when c2 is taken")
    require([entry.stamp for entry in model.composer.state[C].queue] == plan.stamps[1:],
            "the take of c2 drops e1 alone")
    print(f"  c1 taken at {got[3][0]}, c2 at {second}, e2's stamp {plan.stamps[1]} is "
          f"{second - AID_DROP - plan.stamps[1]} windows past 128 windows old")
    check_timings(plan, model, (C, Y))

    # Y's records and answers do not depend on when its item is composed
    for delay in (200, 3000):
        plan.compose_delay = {Y: delay}
        other = plan.model()
        plan.compose_delay = {}
        scenarios.check_same_channel(model, other, Y)
        require(answers(other, Y) == answers(model, Y) and rejects(other, Y) == rejects(model, Y),
                f"Y's answers change with its item composed {delay} windows after its epoch")

    # an answer of 64 cycles leaves c2 out, and a chain that comes after E3 changes C's records
    fast = aiding_answer_time(plan.windows, plan.loaded, aid_answer=8)
    fast.checks = []
    quick = fast.model()
    require([answer for _, answer in answers(quick, C)][4] == AID_FULL
            and scenarios.tracking_words(quick, C) != scenarios.tracking_words(model, C),
            "c2 is refused, and C's records change, when the composer answers in 64 cycles")
    late = aiding_answer_time(plan.windows, plan.loaded)
    late.commands = [block.Command(command.window + (700 if command.window == plan.chain else 0),
                                   command.words) for command in late.commands]
    later = late.model()
    require(scenarios.tracking_words(later, C) != scenarios.tracking_words(model, C),
            "the chain moved past E3 changes C's records")


def named(name, builder):
    def build(windows, loaded, *args, **options):
        plan = builder(windows, loaded, *args, **options)
        plan.name = name
        return plan
    return build


SCENARIOS = {
    "cmd_after_aiding": named("cmd_after_aiding", cmd_after_aiding),
    "commit_after_aiding": named("commit_after_aiding", commit_after_aiding),
    "cmd_after_reject": named("cmd_after_reject", cmd_after_reject),
    "aiding_answer_time": named("aiding_answer_time", aiding_answer_time),
    "stop_flood_start": named("stop_flood_start", stop_flood_start),
}
RUNS = {}
for test_name in SCENARIOS:
    RUNS[f"{test_name}_alone"] = lambda windows, name=test_name: SCENARIOS[name](windows, False)
    RUNS[f"{test_name}_loaded"] = lambda windows, name=test_name: SCENARIOS[name](windows, True)

TESTS = {name: [(f"{name}_alone", {}), (f"{name}_loaded", {"compare": 1})] for name in SCENARIOS}

PAIR_CHANNELS = {"cmd_after_aiding": (C, X), "commit_after_aiding": (C, X),
                 "cmd_after_reject": (C,), "aiding_answer_time": (C, Y),
                 "stop_flood_start": (C,)}


def check_pair(models, channels):
    """What the testbench compares between the runs, on the models."""
    alone, loaded_model = models
    for channel in channels:
        if channel != X:
            scenarios.check_same_channel(alone, loaded_model, channel)
        require(rejects(alone, channel) == rejects(loaded_model, channel),
                f"channel {channel}'s rejects differ between the runs")
        require([answer for _, answer in answers(alone, channel)]
                == [answer for _, answer in answers(loaded_model, channel)],
                f"channel {channel}'s answers differ between the runs")


RUN_CHECKS = {name: [lambda models, channels=channels: check_pair(models, channels)]
              for name, channels in PAIR_CHANNELS.items()}
RUN_CHECKS["stop_flood_start"].append(
    lambda models: require(channel_events(models[0], C) == channel_events(models[1], C),
                           "C's events differ between the runs"))


if __name__ == "__main__":
    scenarios.SCENARIOS.update(RUNS)
    scenarios.TESTS.update(TESTS)
    scenarios.RUN_CHECKS.update(RUN_CHECKS)
    scenarios.main()
