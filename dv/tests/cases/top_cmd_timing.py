#!/usr/bin/env python3
import numpy as np
import top_aiding as aiding
import top_handover as handover
import top_scenarios as scenarios
from top_scenarios import FS, MS, START, Channel, Plan, acq, block, codes, loop_bank, records, \
    require, short_code, signal

# Each test has two runs with the same commands at the same windows. The second run adds load
# (other channels, or write responses held long), and the records and events of the probe
# channel must stay those of the first run. A command that would be another channel's in the
# second run is a NOP in the first, so every command keeps its ring index.
#
# The host holds its register port while it drains the rings, every 4,096 cycles (512 windows),
# and a drain takes longer with more records. Commands whose timing is compared are posted
# DRAIN_PHASE windows after a drain starts, where no drain runs in either run.
DRAIN_WINDOWS = 512
DRAIN_PHASE = 200
B_HELD = 20000  # cycles from a record burst's last beat to its write response, held runs


def channel_mask(numbers):
    return sum(1 << number for number in numbers)


def clear_of_drains(window):
    return window - window % DRAIN_WINDOWS + DRAIN_PHASE


def channel_of(words):
    return (words[0] >> 8) & 0x7F


def opcode_of(words):
    return words[0] & 0xFF


def events(model, code=None, channel=None):
    return [record.words for record in model.records
            if record.record_class == records.CLASS_EVENT
            and (code is None or record.words[0] >> 16 & 0xFF == code)
            and (channel is None or record.channel == channel)]


def quiet_others(plan, loaded, others):
    """The commands of the other channels after the setup writes are NOPs in the run without
    them."""
    if loaded:
        return
    for command in plan.commands:
        words = command.words
        if channel_of(words) in others and opcode_of(words) == block.OP_COMMIT:
            command.words = block.nop()


ALIGN = 2


def memory_channel(number, code, chips, rate, start=START, present=True, doppler=700.0,
                   raw=True):
    """A channel on memory code number code, run at rate (2^-32 chip per sample) from window
    start. The signal's chip 0 comes ALIGN samples before the start, where the model's prompt of
    the first period peaks at a quarter chip per sample."""
    channel = Channel(number, prn=1, doppler=doppler, cn0=52.0, raw=raw, loop="dll",
                      present=present)
    channel.source.chips = np.asarray(chips, dtype=np.uint8)
    freq = channel.source.carrier_freq
    hertz = (freq - 1.0 if freq >= 0.5 else freq) * FS
    channel.source.code_rate = rate / 2 ** 32 * (1 + hertz / signal.L1_CARRIER)
    channel.source.code_phase = -(start - ALIGN) * channel.source.code_rate
    channel.lane.update(codes.memory_lane_words(code, len(chips)))
    channel.lane[0x0A] = rate
    channel.composer[0x02] = rate
    interval = len(chips) * 2 ** 32 / rate / FS
    channel.loop = loop_bank("dll", 10.0, 10.0, 2.0, costas=False, t=interval)
    return channel


# CODE_LOAD UNDER LANE READS
# Code memory bank 0 holds words 0 to 2,047, so memory codes 0 to 5. The load writes code 2
# (10,230 chips, 320 words). In the second run 14 channels run codes 0, 1, 3, 4 and 5, loaded at
# setup and started at START, at just under half a chip per sample, so each asks for a word of
# bank 0 about every 530 cycles, and an acquisition search on code 0 starts 40 windows ahead of
# the load, so its replica reads bank 0 during the load. Channel 0 (the probe) is started by an untimed COMMIT right
# behind the load and gets an AIDING behind that. Channel 8 starts later on the loaded code with
# a timed COMMIT, so its records show the words in code memory.
LOAD_CODE = 2
LOAD_CHIPS = 10230
LOAD_RATE = 1 << 30  # a quarter chip per sample, a period of 40,920 windows
LOAD_HOST = 0x3000_0000
BUSY_CODES = (0, 1, 3, 4, 5)
BUSY_CHIPS = 1023
BUSY_RATE = 0x7C00_0000
LOAD_AT = clear_of_drains(1800)
SEARCH = acq.SearchCommand(code_num=0, memory=True, first_bin=-500, bin_step=500, bins=3, blocks=1)
SEARCH_AT = LOAD_AT - 40  # its replica load reads a word of code 0 about every 34 cycles
CHECKER_START = LOAD_AT + 3000
PROBE = 0
CHECKER = 8


def code_chips(number, length):
    return np.random.default_rng([0xC0DE, number]).integers(0, 2, length, dtype=np.uint8)


def host_address(code):
    return LOAD_HOST + 0x1000 * code


def code_load_command(code, count):
    return block.raw_command(block.OP_CODE_LOAD, 0, 0, [320 * code, count, 0, host_address(code),
                                                      0])


class ProbeBlock(block.Block):
    """The model of the block, where an AIDING of the probe may come closer to its start than the
    usual margin. It follows the probe's untimed start in the ring, so the decoder presents it a
    few windows after the lane took the COMMIT at W, and a memory-code start is at W + 64."""

    def _check_margins(self, total):
        self.aid_windows = [(channel, window) for channel, window in self.aid_windows
                            if channel != PROBE]
        super()._check_margins(total)


class ProbePlan(Plan):
    def model(self, num_lanes=2):
        original = block.Block
        block.Block = ProbeBlock
        try:
            return super().model(num_lanes)
        finally:
            block.Block = original


def code_load_timing(windows, loaded):
    chips = code_chips(LOAD_CODE, LOAD_CHIPS)
    probe = memory_channel(PROBE, LOAD_CODE, chips, LOAD_RATE, present=False)
    aiding.aided(probe, round(LOAD_CHIPS * 2 ** 32 / LOAD_RATE))
    checker = memory_channel(CHECKER, LOAD_CODE, chips, LOAD_RATE, start=CHECKER_START,
                             doppler=-1100.0)
    others = []
    for number in range(16):
        if number in (PROBE, CHECKER):
            continue
        code = BUSY_CODES[len(others) % len(BUSY_CODES)]
        others.append(memory_channel(number, code, code_chips(code, BUSY_CHIPS), BUSY_RATE,
                                     present=False, doppler=-2500.0 + 300.0 * number,
                                     raw=False))
    plan = ProbePlan(windows, [probe, checker] + others)
    plan.commands = [command for command in plan.commands
                     if opcode_of(command.words) != block.OP_COMMIT
                     or channel_of(command.words) not in (PROBE, CHECKER)]

    # the other channels' codes are loaded at setup, in both runs
    memory = {}
    for index, code in enumerate(BUSY_CODES):
        words = codes.chips_to_words(code_chips(code, BUSY_CHIPS))
        plan.commands.insert(index, block.Command(0, code_load_command(code, len(words))))
        memory.update({host_address(code) + 4 * offset: word for offset, word in enumerate(words)})
    load = codes.chips_to_words(chips)
    memory.update({host_address(LOAD_CODE) + 4 * offset: word for offset, word in enumerate(load)})
    plan.code_memory = memory
    plan.config.update({f"host_word {address}": f"{word:08x}" for address, word in memory.items()})

    # a search on code 0 reads bank 0 while the load runs, and is a NOP without the others
    plan.command(SEARCH_AT, scenarios.acq_start_command(SEARCH) if loaded else block.nop())
    plan.command(LOAD_AT, code_load_command(LOAD_CODE, len(load)))
    plan.command(LOAD_AT, block.commit(PROBE, timed=False))
    plan.command(LOAD_AT, aiding.entry(probe, LOAD_AT + 3000))
    plan.command(LOAD_AT + 1500, block.commit(CHECKER, not_before=CHECKER_START))
    quiet_others(plan, loaded, {channel.number for channel in others})
    plan.units = block.ALL_UNITS
    plan.check_registers = True
    plan.loaded = loaded
    plan.config.update(probe_config(loaded, PROBE))
    plan.config.update({f"expect_overflow {k}": 0 for k in range(5)})
    plan.checks = [check_code_load]
    return plan


def probe_config(loaded, probe):
    config = {"free_channel": probe, "axil_fixed": 1}
    if loaded:
        config.update({"compare": 1, "compare_run_events": 1 << probe})
    return config


def prompt_margin(words):
    early, prompt, late = (abs(complex(scenarios.signed(words[index]),
                                       scenarios.signed(words[index + 1])))
                           for index in (10, 12, 14))
    return prompt / max(early, late)


def check_code_load(plan, model):
    loaded = events(model, block.EV_CODE_LOADED)
    require(len(loaded) == len(BUSY_CODES) + 1 and loaded[-1][4:6] == [320 * LOAD_CODE, 320],
            "a CODE_LOADED event for every load, the last for the 320 words of code 2")
    rejects = events(model, block.EV_CMD_REJECT)
    require([(words[0] >> 8 & 0x7F, words[1]) for words in rejects]
            == [(PROBE, block.REJ_NOT_RUNNING)],
            f"the AIDING behind the start finds the probe not yet running, rejects {rejects}")
    searches = [r for r in model.records if r.record_class == records.CLASS_ACQUISITION]
    require(bool(searches) == plan.loaded, "the search on code 0 runs in the loaded run alone")
    rows = scenarios.tracking_words(model, CHECKER)
    margins = [prompt_margin(words) for words in rows]
    print("  channel 8 on the loaded code, prompt over the larger of early and late: "
          + " ".join(f"{value:.1f}" for value in margins))
    require(len(rows) >= 2 and min(margins) > 1.5, "channel 8 tracks the loaded code")
    require(len(scenarios.tracking_words(model, PROBE)) >= 2, "the probe has tracking records")

    # the same run without the load gives channel 8 other records
    unloaded = code_load_timing(plan.windows, plan.loaded)
    unloaded.commands = [command for command in unloaded.commands
                         if command.window != LOAD_AT
                         or opcode_of(command.words) != block.OP_CODE_LOAD]
    require(scenarios.tracking_words(unloaded.model(), CHECKER) != rows,
            "the loaded words change the records of channel 8")


# IMMEDIATE STOP BEHIND HELD EVENTS
# Write responses are held 20,000 cycles, so eight record bursts take 2,500 windows. In the second
# run channels 1 to 7 start at START on a code period of 8,192 windows (64 chips at 2^25) and are
# stopped after their first item, and 300 windows after that item every one of channels 9 to 15
# gets four immediate stops. Their STOP_DONE events and the START_DONE events of 1 to 7 then
# wait in the context store, more of them than a queue shared by all channels would hold. Channel
# 0 (the probe) then gets an immediate stop and a timed start. Its START_DONE comes 20,000
# windows later, when its own STOP_DONE has long left the store in either run.
CTX_CHIPS = 64
CTX_RATE = 1 << 25
CTX_PERIOD = 8192
CTX_PROBE_RATE = 1 << 26  # the probe's period is 4,096 windows
STARTED = tuple(range(1, 8))
STOPPED = tuple(range(9, 16))
STOP_ROUNDS = 4
FLOOD_AT = START + CTX_PERIOD + 300
PROBE_START = FLOOD_AT + 20000


def ctx_channel(number, rate, present=True, raw=False):
    channel = Channel(number, prn=number + 1, doppler=1510.0, replica_doppler=1500.0, cn0=52.0,
                      raw=raw, loop="dll", present=present)
    return short_code(channel, CTX_CHIPS, rate)


def ctx_event_room(windows, loaded):
    probe = ctx_channel(PROBE, CTX_PROBE_RATE, raw=True)
    others = [ctx_channel(number, CTX_RATE, present=False) for number in STARTED + STOPPED]
    plan = Plan(windows, [probe] + others)
    plan.commands = [command for command in plan.commands
                     if opcode_of(command.words) != block.OP_COMMIT
                     or channel_of(command.words) in STARTED]
    for number in STARTED:
        plan.command(START + CTX_PERIOD + 1000, block.commit(number, enable=False))
    for _ in range(STOP_ROUNDS):
        for number in STOPPED:
            plan.command(FLOOD_AT, block.commit(number, enable=False))
    plan.command(FLOOD_AT, block.commit(PROBE, enable=False))
    plan.command(FLOOD_AT, block.commit(PROBE, not_before=PROBE_START))
    quiet_others(plan, loaded, set(STARTED + STOPPED))
    plan.units = block.ALL_UNITS
    plan.check_registers = True
    plan.loaded = loaded
    plan.config.update({f"expect_overflow {k}": 0 for k in range(5)})
    # The third and fourth stop of a channel may find its two places in the store taken by the
    # events of the first two, and a BUSY reject then stands for its STOP_DONE.
    if loaded:
        plan.config.update({"compare": 1, "busy_stops": channel_mask(STOPPED), "stops_kept": 2})
    plan.checks = [check_ctx_event_room]
    return plan


def check_ctx_event_room(plan, model):
    require(not events(model, block.EV_CMD_REJECT), "every command is accepted")
    probe = [(words[0] >> 16 & 0xFF, words[2] | words[3] << 32)
             for words in events(model, channel=PROBE)]
    require(probe[0] == (block.EV_STOP_DONE, 0) and probe[1][0] == block.EV_START_DONE
            and len(probe) == 2, f"the probe's events are its immediate stop and its start, "
            f"got {probe}")
    require(probe[1][1] > PROBE_START, "the probe starts at its not-before time")
    made = len(events(model))
    others = [words for words in events(model) if words[0] >> 8 & 0x7F in STARTED + STOPPED]
    print(f"  {made} events made, {len(others)} of the other channels, probe events {probe}")
    if plan.loaded:
        require(len(others) == 2 * len(STARTED) + STOP_ROUNDS * len(STOPPED),
                "a START_DONE and a STOP_DONE of each started channel and a STOP_DONE of each "
                "immediate stop")


# REJECTS BEHIND A HELD EVENT PATH
# Thirty commands with an unknown opcode or a channel that is not built, all with channel field
# 20, so their CMD_REJECT events come from one source in ring order, and right behind them an
# untimed COMMIT that starts channel 0. Write responses come at once in the first run and are held
# 20,000 cycles in the second. The COMMIT's take window sets the probe's start window, and thirty
# events fit in the command event queue, so the decoder presents it in the same cycle in both
# runs.
REJECTS = 30
REJECT_CHANNEL = 20
REJECT_AT = clear_of_drains(2000)


def reject_commands():
    out = []
    for index in range(REJECTS):
        if index % 2:
            out.append(block.commit(REJECT_CHANNEL, not_before=0))
        else:
            out.append(block.raw_command(0xFF, REJECT_CHANNEL))
    return out


def cmd_event_flood(windows, held):
    probe = ctx_channel(PROBE, CTX_PROBE_RATE, raw=True)
    plan = Plan(windows, [probe])
    plan.commands = [command for command in plan.commands
                     if opcode_of(command.words) != block.OP_COMMIT]
    first = len(plan.commands)
    for words in reject_commands():
        plan.command(REJECT_AT, words)
    plan.command(REJECT_AT, block.commit(PROBE, timed=False))
    require(first + REJECTS < plan_slots(), "the rejects fit in one pass of the command ring")
    plan.units = block.ALL_UNITS
    plan.check_registers = True
    plan.held = held
    plan.config.update(probe_config(held, PROBE))
    plan.config["b_delay"] = B_HELD if held else 0
    plan.config.update({f"expect_overflow {k}": 0 for k in range(5)})
    plan.first_reject = first
    plan.checks = [check_cmd_event_flood]
    return plan


def plan_slots():
    return block.Block(num_lanes=1).command_slots


def check_cmd_event_flood(plan, model):
    rejects = events(model, block.EV_CMD_REJECT, REJECT_CHANNEL)
    reasons = [words[1] for words in rejects]
    indices = [words[4] for words in rejects]
    require(reasons == [block.REJ_OPCODE, block.REJ_CHANNEL] * (REJECTS // 2)
            and indices == list(range(plan.first_reject, plan.first_reject + REJECTS)),
            "thirty rejects in ring order, OPCODE and CHANNEL in turn")
    require(len(events(model, block.EV_CMD_REJECT)) == REJECTS, "no other reject")
    started = events(model, block.EV_START_DONE, PROBE)
    require(len(started) == 1 and len(scenarios.tracking_words(model, PROBE)) >= 3,
            "the probe starts and has three tracking records or more")


# REJECTS PAST THE COMMAND EVENT QUEUE
# Sixty-four rejects of the same kind, twice what the command event queue holds, then the untimed
# COMMIT of the probe and a timed COMMIT of channel 8 (the checker). With write responses held
# 20,000 cycles, eight event bursts are in flight and the queue is full long before the last
# reject, so the decoder waits for room and presents the probe's COMMIT later than in the run
# with free responses. The probe is therefore compared with neither the model nor the other run.
# The checker's not-before time lies 16,000 windows after the rejects, past any wait that the
# held event path can cause, so its records and events are those of the model in both runs.
WAIT_REJECTS = 64
COMMAND_EVENTS = 32  # command event queue
EVENT_ROOM = COMMAND_EVENTS + 8 + 2 + 1  # queue, bursts in flight, staging, merge
CHECKER_LEAD = 16000
CHECKER_RATE = 1 << 27  # 2,048 windows a period


def reject_stream(count):
    return [block.commit(REJECT_CHANNEL, not_before=0) if index % 2
            else block.raw_command(0xFF, REJECT_CHANNEL) for index in range(count)]


def cmd_event_wait(windows, held):
    probe = ctx_channel(PROBE, CTX_PROBE_RATE, raw=True)
    checker_start = REJECT_AT + CHECKER_LEAD
    checker = short_code(Channel(CHECKER, prn=9, doppler=-820.0, replica_doppler=-800.0,
                                 cn0=52.0, raw=True, loop="dll"),
                         CTX_CHIPS, CHECKER_RATE, start=checker_start)
    plan = Plan(windows, [probe, checker])
    plan.commands = [command for command in plan.commands
                     if opcode_of(command.words) != block.OP_COMMIT]
    first = len(plan.commands)
    for words in reject_stream(WAIT_REJECTS):
        plan.command(REJECT_AT, words)
    plan.command(REJECT_AT, block.commit(PROBE, timed=False))
    plan.command(REJECT_AT, block.commit(CHECKER, not_before=checker_start))
    require(first + WAIT_REJECTS < plan_slots(), "the rejects fit in one pass of the command ring")
    plan.units = block.ALL_UNITS
    plan.check_registers = True
    plan.held = held
    plan.checker_start = checker_start
    plan.first_reject = first
    plan.config.update({"free_channel": PROBE, "b_delay": B_HELD if held else 0})
    plan.config.update({f"expect_overflow {k}": 0 for k in range(5)})
    if held:
        plan.config.update({"compare": 1, "touched_mask": 1 << PROBE})
    plan.checks = [check_cmd_event_wait]
    return plan


def check_cmd_event_wait(plan, model):
    rejects = events(model, block.EV_CMD_REJECT)
    require([(words[0] >> 8 & 0x7F, words[1], words[4]) for words in rejects]
            == [(REJECT_CHANNEL, block.REJ_OPCODE if index % 2 == 0 else block.REJ_CHANNEL,
                 plan.first_reject + index) for index in range(WAIT_REJECTS)],
            "a reject for each of the sixty-four commands, in ring order, and no other")
    require(len(events(model, block.EV_START_DONE, PROBE)) == 1, "the probe starts")
    started = [words[2] | words[3] << 32 for words in events(model, block.EV_START_DONE, CHECKER)]
    require(started == [plan.checker_start + 2048] and
            len(scenarios.tracking_words(model, CHECKER)) >= 3,
            f"the checker starts at its not-before time and has three records, got {started}")

    # more rejects than the block can hold, and a wait of one response delay per eight of the
    # rest that ends well before the checker's start
    rounds = -(-(WAIT_REJECTS + 1 - EVENT_ROOM) // 8)
    require(WAIT_REJECTS > EVENT_ROOM and 2 * rounds * B_HELD // 8 < CHECKER_LEAD,
            f"{WAIT_REJECTS} rejects make the decoder wait up to {rounds} response delays, "
            f"which end before the checker's start")


# HAND-OVER BEHIND A HELD EVENT PATH
# Channel 0 hands over to channel 9 at its second epoch W, because a source must have completed its
# start. In the second run write responses are
# held 20,000 cycles and channels 2 to 7 and 11 to 15 start with their first item 1,000 windows
# before W, so their START_DONE events and records hold the event path when the hand-over's event
# is made. A second HANDOVER, from channel 1 to channel 10, is posted 300 windows after W, when
# the first hand-over has ended. Its not-before time is never reached.
HO_SOURCES = (0, 1)
HO_TARGETS = (9, 10)
HO_OTHERS = (2, 3, 4, 5, 6, 7, 11, 12, 13, 14, 15)
HO_AHEAD = 1000  # windows from the other channels' first items to W
HO_SECOND = 300  # windows from W to the second HANDOVER
HO_END = 14000  # windows from W to the end of the span


def handover_channels():
    source = Channel(0, prn=2, doppler=1230.0, cn0=52.0, raw=True, loop="dll", code_doppler=True)
    second = Channel(1, prn=3, doppler=-700.0, cn0=50.0, loop="dll", code_doppler=True)
    target = handover.l5_twin(source, 9)
    spare = handover.l5_twin(second, 10)
    spare.present = False
    others = [short_code(Channel(number, prn=number + 1, doppler=1510.0, replica_doppler=1500.0,
                                 cn0=50.0, loop="dll", present=False), CTX_CHIPS, CTX_RATE)
              for number in HO_OTHERS]
    return [source, second, target, spare] + others


def handover_epochs(windows):
    """The first two epochs of channel 0, from a run without the hand-over, which cannot move
    them."""
    plan = handover.two_band_plan(windows, handover_channels()[:4])
    return plan.model().epoch_windows[0][:2]


def handover_event_wait(windows, held):
    channels = handover_channels()
    plan = handover.two_band_plan(windows, channels)
    first, transfer = handover_epochs(windows)
    plan.commands = [command for command in plan.commands
                     if opcode_of(command.words) != block.OP_COMMIT
                     or channel_of(command.words) in HO_SOURCES]
    for number in HO_OTHERS:
        plan.command(transfer - HO_AHEAD - CTX_PERIOD - 4000,
                     block.commit(number, not_before=transfer - HO_AHEAD - CTX_PERIOD))
    plan.command(first + MS // 4, block.handover(0, 9, 0, handover.offset_word()))
    plan.command(transfer + HO_SECOND, block.handover(1, 10, 1 << 40, 0))
    quiet_others(plan, held, set(HO_OTHERS))
    plan.held = held
    plan.transfer = transfer
    plan.config["b_delay"] = B_HELD if held else 0
    plan.config.update({f"expect_overflow {k}": 0 for k in range(5)})
    if held:
        plan.config.update({"compare": 1,
                            "compare_run_events": channel_mask(HO_SOURCES + HO_TARGETS)})
    plan.checks = [check_handover_event_wait]
    return plan


def check_handover_event_wait(plan, model):
    require(not events(model, block.EV_CMD_REJECT), "both HANDOVER commands are accepted")
    outcomes = [(words[1], words[2] | words[3] << 32, words[4], words[5])
                for words in events(model, block.EV_HANDOVER)]
    require(outcomes == [(block.HO_TRANSFERRED, plan.transfer, 0, 9)],
            f"one transfer from channel 0 to 9 at W = {plan.transfer}, got {outcomes}")
    require(model.armed is not None and model.armed["source"] == 1,
            "the second hand-over is armed at the end")
    if plan.held:
        first = [words[2] | words[3] << 32 for words in events(model, block.EV_START_DONE)
                 if words[0] >> 8 & 0x7F in HO_OTHERS]
        require(len(first) == len(HO_OTHERS)
                and all(0 < plan.transfer - time <= HO_AHEAD + 64 for time in first),
                f"the other channels' first items come just before W, at {sorted(first)}")


SCENARIOS = {
    "code_load_timing_alone": lambda windows: code_load_timing(windows, False),
    "code_load_timing_loaded": lambda windows: code_load_timing(windows, True),
    "ctx_event_room_alone": lambda windows: ctx_event_room(windows, False),
    "ctx_event_room_loaded": lambda windows: ctx_event_room(windows, True),
    "cmd_event_flood_free": lambda windows: cmd_event_flood(windows, False),
    "cmd_event_flood_held": lambda windows: cmd_event_flood(windows, True),
    "cmd_event_wait_free": lambda windows: cmd_event_wait(windows, False),
    "cmd_event_wait_held": lambda windows: cmd_event_wait(windows, True),
    "handover_event_wait_free": lambda windows: handover_event_wait(windows, False),
    "handover_event_wait_held": lambda windows: handover_event_wait(windows, True),
}

TESTS = {name: [(f"{name}_{first}", {}), (f"{name}_{second}", {})]
         for name, first, second in (("code_load_timing", "alone", "loaded"),
                                     ("ctx_event_room", "alone", "loaded"),
                                     ("cmd_event_flood", "free", "held"),
                                     ("cmd_event_wait", "free", "held"),
                                     ("handover_event_wait", "free", "held"))}


def same_channels(numbers):
    def check(models):
        for number in numbers:
            scenarios.check_same_channel(models[0], models[1], number)
    return check


RUN_CHECKS = {
    "code_load_timing": [same_channels([PROBE, CHECKER])],
    "ctx_event_room": [same_channels([PROBE])],
    "cmd_event_flood": [same_channels([PROBE])],
    "cmd_event_wait": [same_channels([CHECKER])],
    "handover_event_wait": [same_channels(HO_SOURCES)],
}


if __name__ == "__main__":
    scenarios.SCENARIOS.update(SCENARIOS)
    scenarios.TESTS.update(TESTS)
    scenarios.RUN_CHECKS.update(RUN_CHECKS)
    scenarios.main()
