#!/usr/bin/env python3
import top_commit as commit
import top_scenarios as scenarios
from top_cmd_timing import channel_mask
from top_scenarios import Plan, block, records, require

# Floods of commands whose events meet a held write channel of the memory. No event may be lost,
# however long awready or wready is held, so each test expects every event of the model and a
# RING_OVERFLOW of 0 on every ring. The context store keeps two event places per channel, so an
# immediate stop beyond a channel's second waiting event may be refused with BUSY (busy_stops).
FLOOD_AT = 400  # window at which the flood is posted
HOLD_LEAD = 16  # windows from the start of the first hold to the flood
REJECT_FIELD = 20  # channel field of the rejected commands, not built in two lanes
CHANNELS = 16
REG_CMD_HEAD = 0x054


def reject(index):
    """An unknown opcode and a COMMIT to a channel that is not built, in turn."""
    if index % 2:
        return block.commit(REJECT_FIELD, not_before=0)
    return block.raw_command(0xD0, REJECT_FIELD)


def event_counts(model):
    counts = {}
    for record in model.records:
        if record.record_class == records.CLASS_EVENT:
            key = (record.words[0] >> 16 & 0xFF, record.words[1] & 0xFFFF)
            counts[key] = counts.get(key, 0) + 1
    return counts


def hold_plan(windows, floods):
    """No channel runs, and every command of the flood is posted at FLOOD_AT."""
    plan = Plan(windows, [])
    for words in floods:
        plan.command(FLOOD_AT, words)
    plan.units = block.ALL_UNITS
    plan.check_registers = True
    plan.config.update({f"expect_overflow {k}": 0 for k in range(5)})
    return plan


# IMMEDIATE STOPS UNDER HELD AWREADY
# Four immediate stops of each stopped channel, one round of all 16 channels after another,
# under an awready hold that lasts until CMD_HEAD is read at the end of the flood. The first two
# stops of a channel find its places free, so they must be accepted.
STOP_ROUNDS = 4
STOPS_HOLD = 12000  # cycles
STOPS_READ = 1200  # windows after the flood


def hold_stops(windows):
    floods = [block.commit(channel, enable=False)
              for _ in range(STOP_ROUNDS) for channel in range(CHANNELS)]
    plan = hold_plan(windows, floods)
    require(STOPS_READ < STOPS_HOLD // 8 - HOLD_LEAD, "CMD_HEAD is read inside the hold")
    require(windows > FLOOD_AT + STOPS_HOLD // 8, "the hold ends inside the span")
    plan.config.update({
        "aw_hold": f"{FLOOD_AT - HOLD_LEAD} {STOPS_HOLD}",
        "busy_stops": channel_mask(range(CHANNELS)),
        "stops_kept": 2,
        f"expect_reg_at {FLOOD_AT + STOPS_READ}": f"{REG_CMD_HEAD} {len(plan.commands)}",
    })
    plan.checks = [check_hold_stops]
    return plan


def check_hold_stops(plan, model):
    counts = event_counts(model)
    require(counts == {(block.EV_STOP_DONE, 0): STOP_ROUNDS * CHANNELS},
            f"a STOP_DONE for each of the 64 stops, got {counts}")
    times = {record.words[2] | record.words[3] << 32 for record in model.records
             if record.record_class == records.CLASS_EVENT}
    require(times == {0}, "every STOP_DONE has time 0")


# MIXED FLOOD
# Forty rejects, then sixty commands that take turns as a reject, an immediate stop of one of five
# channels (four each) and a CFG_WRITE to a stopped channel, which has no event. A first hold
# catches the forty, which are more than the command event queue holds, so the decoder must wait
# for it. A second hold starts right after the first ends and catches the rest.
FIRST_REJECTS = 40
MIXED = 20  # turns of reject, stop and write
STOP_CHANNELS = (3, 6, 9, 12, 15)
FIRST_HOLD = 4000  # cycles
SECOND_GAP = 6  # windows from the end of the first hold to the second
SECOND_HOLD = 12000


def mixed_commands():
    out = [reject(index) for index in range(FIRST_REJECTS)]
    for index in range(MIXED):
        out.append(reject(FIRST_REJECTS + index))
        out.append(block.commit(STOP_CHANNELS[index % len(STOP_CHANNELS)], enable=False))
        out.append(block.cfg_write(index % CHANNELS, 0x0008, [scenarios.carrier_word(100.0)]))
    return out


def hold_mixed(windows, ready):
    plan = hold_plan(windows, mixed_commands())
    first = FLOOD_AT - HOLD_LEAD
    second = first + FIRST_HOLD // 8 + SECOND_GAP
    require(windows > second + SECOND_HOLD // 8, "both holds end inside the span")
    plan.config.update({
        f"{ready}_hold {first}": FIRST_HOLD,
        f"{ready}_hold {second}": SECOND_HOLD,
        "busy_stops": channel_mask(STOP_CHANNELS),
        "stops_kept": 2,
    })
    plan.checks = [check_hold_mixed]
    return plan


def check_hold_mixed(plan, model):
    counts = event_counts(model)
    rejects = FIRST_REJECTS + MIXED
    require(counts == {(block.EV_CMD_REJECT, block.REJ_OPCODE): rejects // 2,
                       (block.EV_CMD_REJECT, block.REJ_CHANNEL): rejects // 2,
                       (block.EV_STOP_DONE, 0): MIXED},
            f"60 rejects and 20 STOP_DONE events, got {counts}")


# A SCENARIO UNDER PERIODIC HOLDS
# The records and events of top_commit_rate with awready held 3,000 cycles in every 8,000 from the
# players' start. The third hold starts with two immediate stops of each channel that the scenario
# leaves stopped and forty rejects, so that the context store's queue holds 24 events and the
# command event queue fills while the scenario's own events wait. The holds are shorter than a
# code period, so every channel's pending update still reaches its lane before the next epoch.
EVERY_PERIOD = 8000  # cycles
EVERY_HELD = 3000
BURST_AT = 2 * EVERY_PERIOD // 8  # window at which a hold starts
BURST_STOPPED = (3, 4, 5, 6, 7, 8, 10, 11, 12, 13, 14, 15)
BURST_REJECTS = 40


def hold_commit_rate(windows):
    plan = commit.commit_rate(windows)
    for _ in range(2):
        for channel in BURST_STOPPED:
            plan.command(BURST_AT, block.commit(channel, enable=False))
    for index in range(BURST_REJECTS):
        plan.command(BURST_AT, reject(index))
    plan.config.update({"aw_hold_every": f"{EVERY_PERIOD} {EVERY_HELD}"})
    plan.config.update({f"expect_overflow {k}": 0 for k in range(5)})
    plan.checks = [check_hold_commit_rate]
    return plan


def check_hold_commit_rate(plan, model):
    counts = event_counts(model)
    require(counts.get((block.EV_CMD_REJECT, block.REJ_OPCODE)) == BURST_REJECTS // 2
            and counts.get((block.EV_CMD_REJECT, block.REJ_CHANNEL)) == BURST_REJECTS // 2
            and counts.get((block.EV_STOP_DONE, 0)) == 2 * len(BURST_STOPPED),
            f"the burst's rejects and stops, got {counts}")
    require(counts.get((block.EV_START_DONE, 0)) == 3 and counts.get((block.EV_COMMIT_DONE, 0)) == 1
            and counts.get((block.EV_HANDOVER, block.HO_DISARMED)) == 1,
            f"three starts, a reconfiguration and a disarmed hand-over, got {counts}")
    burst = set(BURST_STOPPED) | {REJECT_FIELD}
    plain = commit.commit_rate(plan.windows).model()
    require([(r.record_class, r.words) for r in plain.records]
            == [(r.record_class, r.words) for r in model.records
                if r.record_class != records.CLASS_EVENT or r.channel not in burst],
            "the burst changes no other record of top_commit_rate")


SCENARIOS = {
    "hold_stops": hold_stops,
    "hold_mixed": lambda windows: hold_mixed(windows, "aw"),
    "hold_wready": lambda windows: hold_mixed(windows, "w"),
    "hold_commit_rate": hold_commit_rate,
}

TESTS = {name: [(name, {})] for name in SCENARIOS}


if __name__ == "__main__":
    scenarios.SCENARIOS.update(SCENARIOS)
    scenarios.TESTS.update(TESTS)
    scenarios.main()
