#!/usr/bin/env python3
import numpy as np
import top_scenarios as scenarios
from top_scenarios import MS, START, Channel, Plan, block, codes, loop_bank, records, require
from yfmodel import lane  # noqa: E402

MASK32 = (1 << 32) - 1
MASK64 = (1 << 64) - 1
FLAG_DROPPED = lane.FLAG_DROPPED
REG_LATE_COUNT = 0x4004  # of the channel in CHANNEL_SELECT, reset 0
REG_DROP_COUNT = 0x4008
REG_SCHED_LATE = 0x6000
REG_SCHED_MERGED = 0x6004
REG_KF_UPDATES = 0xA000
REG_KF_FAILS = 0xA004
REG_KF_ISOLATIONS = 0xA008
REG_KF_DIAG = 0xA010  # DIAG_A to DIAG_RATE, of the channel in DIAG_CHANNEL, reset 0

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


# COMMAND REJECTS
# Channel 0 tracks while the rejected commands are executed, and its records are compared as in
# every test. Reasons as in the interface specification, "Records".
REJ_PARAM = 0x04
REJ_NOT_RUNNING = 0x0C
REJ_INCOMPLETE = 0x0E
REJ_SHORT_CODE = 0x0F
REJ_MODE = 0x10


def reject_events(model):
    """Channel and reason of every CMD_REJECT event, in command order."""
    events = [record for record in model.records if record.record_class == records.CLASS_EVENT
              and record.words[0] >> 16 & 0xFF == block.EV_CMD_REJECT]
    events.sort(key=lambda record: record.words[4])
    return [(record.words[0] >> 8 & 0x7F, record.words[1] & 0xFFFF) for record in events]


def check_rejects(expected):
    def check(plan, model):
        found = reject_events(model)
        print("  rejects (channel, reason): " + ", ".join(f"({c}, 0x{r:02x})" for c, r in found))
        require(found == expected, f"rejects {found}, expected {expected}")
    return check


def errors_param(windows):
    """CFG_WRITE of extended-integration words 5 and 15, of composer words 12 and 15, and of a run
    of three words that ends past the integration table."""
    plan = scenarios.one_channel(windows)
    checks = [block.cfg_write(1, 0x0105, [0]), block.cfg_write(1, 0x010F, [0]),
              block.cfg_write(1, 0x030C, [0]), block.cfg_write(1, 0x030F, [0]),
              block.cfg_write(1, 0x0103, [0, 0, 0])]
    for offset, words in enumerate(checks):
        plan.command(MS // 2 + 8 * offset, words)
    plan.checks = [check_rejects([(1, REJ_PARAM)] * len(checks))]
    return plan


def bank_commands(channel, skip=()):
    out = []
    for unit, words in ((0, channel.lane), (1, channel.integ), (2, channel.loop),
                        (3, channel.composer), (4, channel.filter)):
        if words is not None and unit not in skip:
            out += block.cfg_writes(channel.number, unit, words)
    return out


def errors_commit(windows):
    """COMMIT rejects of the context store beside a running channel: a start of a bank never
    written, a start whose loop bank was never written, a data channel with N = 1 and M = 2, a
    Kalman channel without carrier-aided code, and a reconfiguration of channel 0 to a code of
    four chips."""
    plan = scenarios.one_channel(windows)
    first = MS // 2
    plan.command(first, block.commit(2, not_before=0))

    no_loop = Channel(3, prn=11, doppler=200.0, cn0=45.0, loop="dll")
    for words in bank_commands(no_loop, skip=(2,)):
        plan.command(first + 100, words)
    plan.command(first + 200, block.commit(3, not_before=0))

    data = Channel(4, prn=12, doppler=200.0, cn0=45.0, loop="dll", bits=True)
    data.lane[0x07] = codes.frame_word(1, 2)
    for words in bank_commands(data):
        plan.command(first + 300, words)
    plan.command(first + 400, block.commit(4, not_before=0))

    kalman = scenarios.kalman_channel(12, present=False)
    kalman.composer[0x00] = 0
    for words in bank_commands(kalman):
        plan.command(first + 500, words)
    plan.command(first + 600, block.commit(12, not_before=0))

    short = Channel(0, prn=1, doppler=510.0, cn0=50.0, raw=True, loop="dll")
    short.lane[0x00] = codes.code_word(4)
    for words in bank_commands(short):
        plan.command(MS + 10000, words)
    plan.command(MS + 11000, block.commit(0, reload_nco=True, not_before=0))

    plan.checks = [check_rejects([(2, REJ_INCOMPLETE), (3, REJ_INCOMPLETE), (4, REJ_MODE),
                                  (12, REJ_MODE), (0, REJ_SHORT_CODE)])]
    return plan


# NON-FINITE FILTER WORDS
# Binary32 patterns with an exponent of all ones, and the filter words they go into.
REJ_NONFINITE = 0x11
PLUS_INFINITY = 0x7F800000
MINUS_INFINITY = 0xFF800000
QUIET_NAN = 0x7FC00000
SIGNED_NAN = 0xFF800001  # signalling, sign set
FILTER_TS = 0x04
FILTER_GATE = 0x0D
FILTER_E_OFFSET = 0x0E
FILTER_L_OFFSET = 0x0F
FILTER_P0_RATE = 0x15


def nonfinite_bank(number, word, value, **options):
    channel = scenarios.kalman_channel(number, present=False, **options)
    channel.filter[word] = value
    return channel


def errors_nonfinite(windows, rejects=True):
    """COMMIT rejects for infinite and NaN filter words beside a scalar channel and a Kalman
    channel that track. Channels 2 to 5 are refused for +inf in E_OFFSET, -inf in L_OFFSET and a
    NaN in each end word of the range. Channel 2 starts once E_OFFSET is rewritten. Channel 6
    starts in scalar mode with +inf in E_OFFSET, channel 7 fails MODE before NONFINITE, the
    hand-over to channel 14 is refused for its L5 bank, and the running Kalman channel 1 is
    refused a reconfiguration with -inf in GATE and tracks on."""
    base = scenarios.one_channel(windows)
    tracked = scenarios.kalman_channel(1, prn=7)
    plan = Plan(windows, base.channels + [tracked])
    plan.units = block.ALL_UNITS
    if not rejects:
        return plan
    first = MS // 2
    refused = [nonfinite_bank(2, FILTER_E_OFFSET, PLUS_INFINITY),
               nonfinite_bank(3, FILTER_L_OFFSET, MINUS_INFINITY),
               nonfinite_bank(4, FILTER_P0_RATE, QUIET_NAN),
               nonfinite_bank(5, FILTER_TS, SIGNED_NAN)]
    scalar = nonfinite_bank(6, FILTER_E_OFFSET, PLUS_INFINITY, kalman=False)
    mode = nonfinite_bank(7, FILTER_L_OFFSET, QUIET_NAN)
    mode.composer[0x00] = 0
    for offset, channel in enumerate(refused + [scalar, mode]):
        for words in bank_commands(channel):
            plan.command(first + 100 * offset, words)
        plan.command(first + 100 * offset + 50, block.commit(channel.number,
                                                             not_before=first + 2000))

    rewrite = first + 1000
    finite = scenarios.filter_bank(True)[FILTER_E_OFFSET]
    plan.command(rewrite, block.cfg_write(2, 4 << 8 | FILTER_E_OFFSET, [finite]))
    plan.command(rewrite + 50, block.commit(2, not_before=rewrite + 2000))

    reconfigure = MS + 30000
    target = nonfinite_bank(14, FILTER_E_OFFSET, PLUS_INFINITY, prn=1, band=1)
    for words in bank_commands(target):
        plan.command(reconfigure - 2000, words)
    plan.command(reconfigure - 1000, block.handover(0, 14, 0, 0))

    tracked_bank = dict(tracked.filter)
    tracked.filter[FILTER_GATE] = MINUS_INFINITY
    for words in bank_commands(tracked):
        plan.command(reconfigure, words)
    tracked.filter = tracked_bank
    plan.command(reconfigure + 100, block.commit(1, not_before=reconfigure + 2000))

    plan.check_registers = True
    plan.checks = [check_rejects([(2, REJ_NONFINITE), (3, REJ_NONFINITE), (4, REJ_NONFINITE),
                                  (5, REJ_NONFINITE), (7, REJ_MODE), (0, REJ_HO_TARGET),
                                  (1, REJ_NONFINITE)]),
                   check_nonfinite]
    return plan


def check_nonfinite(plan, model):
    started = sorted(record.channel for record in model.records
                     if record.record_class == records.CLASS_EVENT
                     and record.words[0] >> 16 & 0xFF == block.EV_START_DONE)
    tracking = sorted({record.channel for record in model.records
                       if record.record_class == records.CLASS_TRACKING})
    print(f"  started {started}, tracking records of {tracking}, "
          f"CTX_REJECT_NONFINITE {model.reject_counts[REJ_NONFINITE]}")
    require(started == [0, 1, 2, 6] and tracking == [0, 1, 2, 6],
            "channels 0 and 1 run, 2 starts after its rewrite and 6 in scalar mode")
    require(model.reject_counts[REJ_NONFINITE] == 5, "five NONFINITE rejects counted")
    require(not any(scenarios.kalman_record(words) for words in scenarios.tracking_words(model, 6)),
            "channel 6 runs in scalar mode")
    reference = errors_nonfinite(plan.windows, rejects=False).model()
    for number in (0, 1):
        scenarios.check_same_channel(reference, model, number)


ACQ_CTRL = 0x014
EV_ACQ_ABORTED = 0x0B
REJ_HO_SOURCE = 0x0A
REJ_HO_TARGET = 0x0B
HO_REFUSED = 2  # EV_HANDOVER argument of a hand-over refused for the source's code rate
HO_RATE_LIMIT = 71582788  # largest source code rate word of a transfer, 2^32/60


def errors_handover(windows):
    """HANDOVER rejects for the bands: a source on L5, a target whose inactive bank is on L1 and a
    target whose bank was never written. Then a hand-over from a source whose code rate word is
    above the limit, which is armed and refused at the transfer epoch."""
    fast = Channel(1, prn=7, doppler=900.0, cn0=45.0, loop="dll", present=False)
    # the composer's base rate is the NCO's word after each update, so both are set well above
    # the limit, where no DLL correction brings them back
    fast.lane[0x0A] = HO_RATE_LIMIT + (1 << 20)
    fast.composer[0x02] = HO_RATE_LIMIT + (1 << 20)
    l5_source = Channel(6, prn=1, band=1, doppler=300.0, code_bias_samples=4.0, cn0=50.0,
                        loop="dll", code_doppler=True)
    l5_target = Channel(7, prn=2, band=1, doppler=0.0, cn0=50.0, loop="dll", present=False)
    l1_target = Channel(5, prn=9, doppler=0.0, cn0=45.0, loop="dll", present=False)
    base = scenarios.one_channel(windows)
    plan = Plan(windows, base.channels + [fast, l5_source])
    plan.units = block.ALL_UNITS
    window = MS + MS // 3
    for channel in (l5_target, l1_target):
        for words in bank_commands(channel):
            plan.command(window - 2000, words)
    checks = [block.handover(6, 7, 0, 0), block.handover(0, 5, 0, 0), block.handover(0, 2, 0, 0),
              block.handover(1, 7, 0, 0)]
    for offset, words in enumerate(checks):
        plan.command(window + 8 * offset, words)
    plan.checks = [check_rejects([(6, REJ_HO_SOURCE), (0, REJ_HO_TARGET), (0, REJ_HO_TARGET)]),
                   check_refused]
    return plan


def check_refused(plan, model):
    events = [record.words for record in model.records
              if record.record_class == records.CLASS_EVENT
              and record.words[0] >> 16 & 0xFF == block.EV_HANDOVER]
    print("  hand-over events (source, argument, target): "
          + ", ".join(f"({w[0] >> 8 & 0x7F}, {w[1] & 0xFFFF}, {w[5]})" for w in events))
    require([(w[0] >> 8 & 0x7F, w[1] & 0xFFFF, w[5]) for w in events] == [(1, HO_REFUSED, 7)],
            "the hand-over from the fast source is refused for its code rate")


def errors_acq(windows):
    """ACQ_START executed before the testbench enables the bands, then a search aborted in its
    capture by a write of ACQ_CTRL, and a search after the abort that runs to its record."""
    plan = scenarios.acquisition_plan(windows)
    plan.commands = [command for command in plan.commands
                     if command.words[0] & 0xFF != block.OP_ACQ_START]
    search = scenarios.acq_start_command(scenarios.ACQ_SEARCH)
    plan.command(0, search)
    plan.command(scenarios.ACQ_DOORBELL, search)
    abort = scenarios.ACQ_DOORBELL + 20000
    plan.timed_writes = [(abort, block.ACQ_REGS + ACQ_CTRL, 1)]
    plan.config[f"write_at {abort}"] = f"{block.ACQ_REGS + ACQ_CTRL} 1"
    plan.command(abort + 20000, search)
    plan.checks = [check_rejects([(0, REJ_NOT_RUNNING)]), check_aborted]
    plan.trim = mask_abort_time
    return plan


def aborted_events(model):
    return [record for record in model.records if record.record_class == records.CLASS_EVENT
            and record.words[0] >> 16 & 0xFF == EV_ACQ_ABORTED]


def mask_abort_time(plan, model):
    """The abort's time is that of the register write, which the testbench makes once a window
    has been played, so only its window is known and the time words are not compared."""
    for record in aborted_events(model):
        record.mask[2] = record.mask[3] = 0
    return {}


def check_aborted(plan, model):
    events = aborted_events(model)
    searches = [record.words for record in model.records
                if record.record_class == records.CLASS_ACQUISITION]
    print(f"  ACQ_ABORTED events {[(w.words[1] & 0xFFFF, w.words[4]) for w in events]}, "
          f"records of searches {sorted({w[1] & 0xFFFF for w in searches})}")
    require([(w.words[1] & 0xFFFF, w.words[4]) for w in events] == [(1, 1)],
            "one ACQ_ABORTED event for search 1 in its capture")
    require({w[1] & 0xFFFF for w in searches} == {2}, "search 2 runs to its record")

# RESET UNDER TRAFFIC
# The first run of each test is cut by a reset at the transfer named by reset_on (1 a record
# burst, 2 a command read, 3 a Kalman update, 0 a window), and nothing of it is checked. The
# second run starts from that reset with a register write and a stream beat in its first cycle,
# and every record of it is compared with the model's run from reset.
RESET_ANY, RESET_BURST, RESET_FETCH, RESET_FILTER = range(4)


def nop_train(windows):
    plan = scenarios.one_channel(windows)
    for index in range(24):
        plan.command(MS // 2 + 4 * index, block.nop())
    return plan


def acq_search(windows):
    return scenarios.acquisition_plan(windows)


def acq_reset_window():
    """A window in the middle of the search, after the capture."""
    used = -(-scenarios.acq.DECIMATION_MODULUS * scenarios.acq.FRAME * scenarios.ACQ_SEARCH.blocks
             // scenarios.acq.DECIMATION_STEP)
    first = scenarios.ACQ_DOORBELL + scenarios.ACQ_NOMINAL_DELAY
    search = scenarios.acq.FRAME * (scenarios.ACQ_SEARCH.bins * scenarios.ACQ_SEARCH.blocks + 4) // 8
    return first + used + search // 16


def kalman_one(windows):
    return Plan(windows, [scenarios.kalman_channel(0)])


RESET_TESTS = {
    "reset_burst": [("one_channel", {"reset_at": MS + 100, "reset_on": RESET_BURST}),
                    ("one_channel", {"first_cycle_access": 1})],
    "reset_fetch": [("nop_train", {"reset_at": MS // 2, "reset_on": RESET_FETCH}),
                    ("nop_train", {"first_cycle_access": 1})],
    "reset_acq": [("acq_search", {"reset_at": acq_reset_window(), "reset_on": RESET_ANY}),
                  ("acq_search", {"first_cycle_access": 1})],
    "reset_filter": [("kalman_one", {"reset_at": MS + 100, "reset_on": RESET_FILTER}),
                     ("kalman_one", {"first_cycle_access": 1})],
}


# KALMAN PHASE STEPS
# Channel 0 is a Kalman channel at 1 ms codes. The testbench can hold the composer's ready to the
# scheduler (hold_update, windows from and to), and the model then delays the channel's sets to the
# end of the hold, in their order. It can also hold one lane's dump output to the collector
# (hold_dumps, lane and windows from and to).


class HeldPlan(Plan):
    """A plan whose model delays the sets of one channel that fall in a hold of the composer, and
    drops the dumps that drops names by channel and epoch number. In a hold of a lane's dump
    output, each slot's buffer takes the first dump of the span, later dumps of the span are
    dropped, and the buffered dump's set and completion wait for the span's end."""

    hold = None  # (channel, first window, last window)
    drops = frozenset()
    dump_holds = ()  # (lane, first window, last window)

    def model(self, num_lanes=2):
        if self.hold is None and not self.drops and not self.dump_holds:
            return super().model(num_lanes)
        channel, first, last = self.hold or (None, 0, -1)
        drops = self.drops
        dump_holds = self.dump_holds

        def held_span(lane_index, window):
            for index, (lane_held, start, end) in enumerate(dump_holds):
                if lane_held == lane_index and start <= window <= end:
                    return index
            return None

        class HeldBlock(block.Block):
            release = None

            def _push(self, window, kind, payload):
                if self.release is not None and kind in ("update", "done"):
                    window = max(window, self.release)
                lane_index, slot = (payload[0], payload[1]) if kind == "update" else (None, None)
                held = (kind == "update" and 8 * lane_index + slot == channel) or \
                       (kind == "done" and payload[0] == channel)
                if held and first <= window <= last:
                    window = last + 1
                super()._push(window, kind, payload)

            # A dropped dump gives no item and no record. The lane counts it and flags the next
            # dump that it delivers, and its load report stays in the slot.
            def _dump(self, lane_index, dump):
                number = 8 * lane_index + dump.slot
                flagged = self.__dict__.setdefault("drop_flag", set())
                buffered = self.__dict__.setdefault("buffered", set())
                span = held_span(lane_index, dump.epoch_time - block.FIRST_WINDOW_TIME)
                full = span is not None and (number, span) in buffered
                if (number, dump.seq) in drops or (full and not dump.flags & lane.FLAG_FINAL):
                    self.lanes[lane_index].slots[dump.slot].drop(dump)
                    self.epoch_windows.setdefault(number, []).append(dump.epoch_time)
                    self.dumps.setdefault(number, []).append(dump)
                    flagged.add(number)
                    return
                if number in flagged:
                    dump.flags |= FLAG_DROPPED
                    flagged.discard(number)
                if span is not None:
                    buffered.add((number, span))
                    self.release = dump_holds[span][2] + 1
                try:
                    super()._dump(lane_index, dump)
                finally:
                    self.release = None

        original = block.Block
        block.Block = HeldBlock
        try:
            return super().model(num_lanes)
        finally:
            block.Block = original


def kalman_keep(windows):
    """Channel 0 is reconfigured without reloads, so the filter, the NCO and the loop carry over
    the flip. A reload of the NCO or the loop on a Kalman channel must also reload the filter."""
    channel = scenarios.kalman_channel(0)
    plan = Plan(windows, [scenarios.kalman_channel(0)])
    for words in bank_commands(channel):
        plan.command(MS + 17000, words)
    plan.command(MS + 18000, block.commit(0, not_before=MS + 19000))
    plan.checks = [check_kalman_keep]
    return plan


def step_loaded(model, channel):
    """The step_loaded flag of each update item of the channel that reached the filter."""
    items = [item for number, item, _, _ in model.filter_trace if number == channel]
    require(all(hasattr(item, "step_loaded") for item in items),
            "the model's update items carry step_loaded")
    flags = [item.step_loaded for item in items]
    print("  step_loaded per update: " + "".join("1" if flag else "0" for flag in flags))
    return flags


def filter_starts(model, channel):
    return [(item.gen, filtered.reload) for number, item, filtered, _ in model.filter_trace
            if number == channel]


def check_kalman_keep(plan, model):
    starts = filter_starts(model, 0)
    print("  generation and filter start per update: "
          + " ".join(f"{gen}{'R' if reload else '-'}" for gen, reload in starts))
    gens = [gen for gen, _ in starts]
    require(len(set(gens)) == 2 and gens[-1] != gens[0], "channel 0 flipped")
    require([reload for _, reload in starts] == [True] + [False] * (len(starts) - 1),
            "the filter starts once and carries over the flip")
    loaded = step_loaded(model, 0)
    first_new = gens.index(gens[-1])
    require(not loaded[first_new] and loaded[first_new + 1],
            "step_loaded is clear at the first update of the new generation and set after it")
    require(load_fields(model, 0)[first_new] == (False, False, 0),
            "the first interval of the new generation has no load at one period per interval")
    errors = [abs(scenarios.prompt_phase(words)) for words in scenarios.tracking_words(model, 0)]
    print("  prompt phase error, cycles: " + " ".join(f"{value:.3f}" for value in errors))
    require(max(errors[-2:]) < 0.1, "the carrier stays locked after the flip")


def kalman_late(windows):
    """Channel 0 at N = 2 has its first update held at the composer past its load epoch, so the
    set is loaded late and the next update finds step_loaded clear."""
    channel = scenarios.kalman_channel(0)
    channel.lane[0x07] = codes.frame_word(2, 1)
    channel.loop = loop_bank("pull_in", 10.0, 10.0, 2.0, costas=False, t=2e-3)
    plan = HeldPlan(windows, [channel])
    first, last = START + 2 * MS - 60, START + 3 * MS + 10000
    plan.hold = (0, first, last)
    plan.config["hold_update"] = f"{first} {last}"
    plan.checks = [check_kalman_late]
    return plan


def check_kalman_late(plan, model):
    late = model.lanes[0].slots[0].late_count
    starts = filter_starts(model, 0)
    print(f"  late loads of channel 0: {late}, updates: {len(starts)}")
    require(late == 1, "one set of channel 0 is loaded late")
    require(len(starts) >= 3, "updates after the late one")
    require(step_loaded(model, 0)[1:3] == [False, True],
            "step_loaded is clear after the late set and set after the next one")
    require(load_fields(model, 0)[1:3] == [(False, True, 0), (True, True, 1)],
            "after the late set the interval's first load is at its last epoch")
    flags = [words[0] >> 16 for words in scenarios.tracking_words(model, 0)]
    print("  tracking record flags: " + " ".join(f"{value:04x}" for value in flags))
    check_phase_sum(plan, model, 0)

    # These drops run in the model alone: the held interval's first dump, which leaves its
    # interval without a load, a later first dump whose set was loaded, and the interval-end dump
    # 10, whose interval loaded its set at epoch 9. Item 12 then reports that load, three periods
    # back.
    dropped = kalman_late(plan.windows + 8 * MS)
    dropped.drops = frozenset({(0, 3), (0, 7), (0, 10)})
    result = dropped.model()
    drops = result.lanes[0].slots[0].drop_count
    fields = load_fields(result, 0)
    print(f"  with dumps 3, 7 and 10 dropped: {drops} drops, late loads "
          f"{result.lanes[0].slots[0].late_count}")
    require(drops == 3, "the model drops dumps 3, 7 and 10 of channel 0")
    require([item.seq for _, item, _, _ in result.filter_trace][1:6] == [4, 6, 8, 12, 14],
            "the lost interval end gives no item")
    require(fields[1:6] == [(False, False, 0), (True, True, 1), (True, True, 1), (True, True, 3),
                            (True, True, 1)],
            "the interval with a late set and a dropped first dump has no load, a dropped first "
            "dump keeps its load in the report, and a dropped interval end keeps it into the next "
            "interval")
    require([item.periods for _, item, _, _ in result.filter_trace][1:6] == [1, 2, 1, 2, 2],
            "dropped dumps leave their periods out of the items")
    scenarios.check_float64(result)
    check_phase_sum(dropped, result, 0)


# DROPPED DUMPS
# Channel 0 runs on a 255-chip cut of its code (about 0.25 ms a period) at N = 2, so that the
# spans fit a short run. The testbench holds lane 0's dump output over two spans of two epochs
# each, placed half a period from the epochs. The slot's buffer takes the first dump of a span and
# the lane drops the second, and the buffered dump leaves at the span's end, after the epoch its
# set was meant for. So every span gives one drop and two late epochs, the second because the
# dropped dump gave no set.
DROP_CHIPS = 255
DROP_SPANS = ((4, 5), (9, 10))  # buffered and dropped epoch numbers
HOLD_MARGIN = 2000  # windows between a span edge and an epoch
RELEASE_MARGIN = 4000  # windows from a span's end to the next epoch, for the buffered item


def drop_period(channel):
    """Windows per code period of the channel's replica."""
    return DROP_CHIPS * 2 ** 32 / channel.lane[0x0A]


def kalman_drop(windows):
    """Lane 0's dump output is held so that the first dump of the interval of epochs 5 and 6 and
    the interval end 10 are dropped, both after a buffered dump whose set comes too late."""
    channel = scenarios.kalman_channel(0, raw=True)
    generators = codes.ca_generators(channel.prn)
    channel.source.chips = codes.gold_chips(*generators, DROP_CHIPS)
    channel.lane[0x00] = codes.code_word(DROP_CHIPS)
    channel.lane[0x07] = codes.frame_word(2, 1)
    period = drop_period(channel)
    channel.loop = loop_bank("pull_in", 10.0, 10.0, 2.0, costas=False, t=2 * period / scenarios.FS)
    plan = HeldPlan(windows, [channel])
    plan.dump_holds = tuple((0, round(START + (buffered - 0.5) * period),
                             round(START + (dropped + 0.5) * period))
                            for buffered, dropped in DROP_SPANS)
    for index, (lane_held, first, last) in enumerate(plan.dump_holds):
        plan.config[f"hold_dumps {index}"] = f"{lane_held} {first} {last}"
    plan.checks = [check_kalman_drop]
    plan.trim = expect_drop_registers
    return plan


def check_kalman_drop(plan, model):
    slot = model.lanes[0].slots[0]
    epochs = {dump.seq: dump.epoch_time - block.FIRST_WINDOW_TIME for dump in model.dumps[0]}
    for (_, first, last), (buffered, dropped) in zip(plan.dump_holds, DROP_SPANS):
        inside = sorted(seq for seq, window in epochs.items() if first <= window <= last)
        print(f"  dump hold {first} to {last}: epochs {inside}")
        require(inside == [buffered, dropped], f"the span from {first} holds epochs {buffered} "
                                               f"and {dropped}")
        require(all(abs(window - edge) >= HOLD_MARGIN for window in epochs.values()
                    for edge in (first, last)), "an epoch near the edge of a dump hold")
        require(epochs[dropped + 1] - last >= RELEASE_MARGIN,
                f"epoch {dropped + 1} too close to the end of the hold")
    late = set(slot.late_log)
    late_seqs = sorted(seq for seq, window in epochs.items() if window in late)
    print(f"  drops {slot.drop_count}, late epochs {late_seqs}")
    require(slot.drop_count == len(DROP_SPANS), "one drop in each dump hold")
    require(late_seqs == [5, 6, 10, 11], "the dropped epoch and the next one are late")
    flags = {dump.seq: dump.flags for dump in model.dumps[0]}
    require(all(flags[dropped + 1] & FLAG_DROPPED and flags[dropped + 1] & lane.FLAG_LATE
                for _, dropped in DROP_SPANS),
            "the dump after each drop is flagged dropped and late")
    items = [(item.seq, item.periods) for number, item, _, _ in model.filter_trace if number == 0]
    print("  update items (epoch, periods): " + " ".join(f"{seq}/{periods}"
                                                         for seq, periods in items))
    require([seq for seq, _ in items][:5] == [2, 4, 6, 8, 12],
            "the dropped interval end gives no item")
    require([periods for _, periods in items][:5] == [2, 2, 1, 2, 2],
            "the dropped first dump leaves its period out of its item")
    fields = load_fields(model, 0)
    require(fields[2] == (False, False, 0),
            "the interval whose first dump was dropped loads no set, since both epochs are late")
    require(fields[3][:2] == (True, True) and fields[4] == (True, True, 3),
            "the dropped interval end keeps the load of epoch 9 in the report of item 12")
    check_phase_sum(plan, model, 0)


def expect_drop_registers(plan, model):
    """The lane's counters of channel 0 and the engine's counters and covariance diagonal, which
    the testbench reads after the last sample."""
    slot = model.lanes[0].slots[0]
    # Each item of channel 0 comes at least RELEASE_MARGIN windows after the one before, so the
    # scheduler never holds one.
    plan.config.update({f"expect_reg {REG_LATE_COUNT}": slot.late_count,
                        f"expect_reg {REG_DROP_COUNT}": slot.drop_count,
                        f"expect_reg {REG_SCHED_LATE}": 0, f"expect_reg {REG_SCHED_MERGED}": 0})
    results = [filtered for number, _, filtered, _ in model.filter_trace if number == 0]
    fails = sum(bin(filtered.fail).count("1") for filtered in results)
    plan.config.update({f"expect_reg {REG_KF_UPDATES}": len(results),
                        f"expect_reg {REG_KF_FAILS}": fails,
                        f"expect_reg {REG_KF_ISOLATIONS}": 0})
    for index, word in enumerate(results[-1].diag):
        plan.config[f"expect_reg {REG_KF_DIAG + 4 * index}"] = word
    return {}


def load_fields(model, channel):
    """step_loaded, set_loaded and load_age of each update item of the channel in the filter."""
    fields = [(item.step_loaded, item.set_loaded, item.load_age)
              for number, item, _, _ in model.filter_trace if number == channel]
    print("  load fields per update: " + " ".join(
        f"{int(step)}{int(loaded)}{age}" for step, loaded, age in fields))
    return fields


def check_phase_sum(plan, model, channel):
    """Every dump's accumulated carrier phase and frequency word against a replay from the start
    words: the phase is the start phase plus the exact sum of the frequency word of every sample
    and of the phase steps of the sets loaded, and each set is found among the lane writes by the
    loaded and set_b flags of the dumps."""
    words = next(ch for ch in plan.channels if ch.number == channel).lane
    dumps = model.dumps[channel]
    writes = [(window, update) for number, window, update in model.updates if number == channel]
    phase = words.get(0x0C, 0)
    freq = words.get(0x08, 0) << 32
    rate = lane.sext(words.get(0x09, 0), 32)
    good = True
    for index, dump in enumerate(dumps):
        count = np.arange(dump.samples, dtype=np.uint64)
        values = np.uint64(freq) + count * np.uint64(rate & MASK64)
        phase = (phase + int((values >> np.uint64(32)).astype(np.uint32).view(np.int32)
                             .astype(np.int64).sum())) & MASK64
        freq = (freq + dump.samples * rate) & MASK64
        good &= dump.car_phase == phase and dump.car_freq == freq >> 32
        if not dump.flags & lane.FLAG_LOADED:
            continue
        epoch = dump.epoch_time - block.FIRST_WINDOW_TIME
        update = [write for window, write in writes if write.target == dump.seq
                  and write.gen == dump.gen and window < epoch][-1]
        following = dumps[index + 1] if index + 1 < len(dumps) else None
        use_b = following is not None and following.flags & lane.FLAG_SET_B
        car_freq, car_rate, _, step = update.set_b if use_b else update.set_a
        freq = (car_freq & MASK32) << 32
        rate = lane.sext(car_rate, 32)
        phase = (phase + lane.sext(step, 32)) & MASK64
    loads = sum(1 for dump in dumps if dump.flags & lane.FLAG_LOADED)
    print(f"  carrier phase replay of channel {channel}: {len(dumps)} dumps, {loads} loads")
    require(good and loads > 0, f"channel {channel} accumulated carrier phase is the exact sum "
                                "of its NCO increments")


# ACQUISITION AT RUN TIME
# The testbench takes the search's record from the ring, checks it against the model's record for
# the capture window it names, and starts channel 10 from it: carrier and code rate words of the
# record's Doppler bin, and a timed start at the next period of the satellite's code that begins
# at least ACQ_LEAD windows after the capture. The model runs channel 10 once for each start that a
# capture window of the span can give, and the testbench loads the records of the start it takes.
ACQ_CHANNEL = 10
ACQ_LEAD = 87656  # capture, search and 6,000 windows for the commands


def acq_start_window(capture, code_phase):
    """The host's start rule: the middle of the windows of the captured sample in which a code
    period begins, moved on by whole periods."""
    offset = (2 * code_phase + 1) * scenarios.acq.DECIMATION_MODULUS \
        // (2 * scenarios.acq.DECIMATION_STEP)
    start = capture - block.FIRST_WINDOW_TIME + offset
    while start < capture + ACQ_LEAD:
        start += MS
    return start


def channel_only(plan, number):
    """The plan's streams with only the commands of one channel."""
    plan.commands = [command for command in plan.commands
                     if command.words[0] & 0xFF in (block.OP_CFG_WRITE, block.OP_COMMIT)
                     and command.words[0] >> 8 & 0x7F == number]
    return plan


def acquisition_runtime(windows):
    plan = scenarios.acquisition_plan(windows)
    search = scenarios.ACQ_SEARCH
    satellite = plan.channels[-1]
    setup = Channel(ACQ_CHANNEL, prn=scenarios.ACQ_PRN, doppler=scenarios.ACQ_DOPPLER,
                    replica_doppler=0.0, cn0=48.0, loop="dll", code_doppler=True, raw=True)
    plan.acq_setup = bank_commands(setup)
    plan.acq_bins = []
    for index in range(search.bins):
        hertz = search.first_bin + index * search.bin_step
        probe = Channel(ACQ_CHANNEL, prn=scenarios.ACQ_PRN, doppler=scenarios.ACQ_DOPPLER,
                        replica_doppler=float(hertz), loop="dll", code_doppler=True)
        plan.acq_bins.append((hertz, probe.lane[0x08], probe.lane[0x0A]))
    plan.config.update({"acq_channel": ACQ_CHANNEL,
                        "acq_rule": f"{scenarios.acq.DECIMATION_MODULUS} "
                                    f"{scenarios.acq.DECIMATION_STEP} {MS} {ACQ_LEAD}"})
    for hertz, car, code in plan.acq_bins:
        plan.config[f"acq_bin {scenarios.signed_word(hertz)}"] = f"{car} {code}"
    plan.trim = write_acq_variants
    plan.checks = [check_acq_variants]
    require(satellite.number == ACQ_CHANNEL, "the acquired satellite is channel 10")
    return plan


def write_acq_variants(plan, model):
    """The setup commands, and channel 10's records for every start the span's records give."""
    out = plan.out_dir
    with open(f"{out}/acq_cmds_{plan.run}.txt", "w") as handle:
        for words in plan.acq_setup:
            handle.write(" ".join(f"{word & 0xFFFFFFFF:08x}" for word in words) + "\n")
    starts = {}
    for record in model.records:
        if record.record_class != records.CLASS_ACQUISITION:
            continue
        hertz = scenarios.signed(record.words[6])
        starts.setdefault((acq_start_window(record.words[2], record.words[5]), hertz), 0)
    plan.variants = {}
    for start, hertz in sorted(starts):
        variant = channel_only(scenarios.acquisition_plan(plan.windows, float(hertz), start),
                               ACQ_CHANNEL)
        result = variant.model()
        plan.variants[start, hertz] = result
        for record_class in (records.CLASS_TRACKING, records.CLASS_RAW_DUMP, records.CLASS_EVENT):
            recs = sorted((r for r in result.records if r.record_class == record_class
                           and r.channel == ACQ_CHANNEL), key=lambda r: r.time)
            block.write_expected(f"{out}/expect_{plan.run}_{record_class}_{start}_{hertz}.txt",
                                 recs)
    print(f"  {len(starts)} starts of channel {ACQ_CHANNEL} from the span's records: "
          f"{min(starts)[0]} to {max(starts)[0]}")
    return {}


def check_acq_variants(plan, model):
    reference = [words[20] & 0xFFFF for words in scenarios.tracking_words(model, 9)]
    require(reference, "channel 9 has tracking records")
    for (start, hertz), result in sorted(plan.variants.items()):
        rows = scenarios.tracking_words(result, ACQ_CHANNEL)
        require(len(rows) >= 2, f"channel {ACQ_CHANNEL} tracks from start {start}")
        cn0 = [words[20] & 0xFFFF for words in rows]
        code = [scenarios.signed(words[18]) / 2 ** 14 for words in rows]
        require(min(cn0) > min(reference) - 600 and max(abs(value) for value in code) < 0.5,
                f"channel {ACQ_CHANNEL} from start {start} tracks within 6 dB of channel 9")


SCENARIOS = {"data_search": data_search, "notch_l5": notch_l5,
             "mark_missed": mark_missed,
             "errors_param": errors_param, "errors_commit": errors_commit,
             "errors_nonfinite": errors_nonfinite,
             "errors_acq": errors_acq, "errors_handover": errors_handover, "nop_train": nop_train, "acq_search": acq_search,
             "kalman_one": kalman_one, "kalman_keep": kalman_keep,
             "kalman_late": kalman_late, "kalman_drop": kalman_drop,
             "acquisition_runtime": acquisition_runtime}

TESTS = {name: [(name, {})] for name in SCENARIOS}
TESTS.update(RESET_TESTS)


def write_run(out_dir, run, plan, model, extra):
    """Tell the plan where its run goes, for the variants of the acquisition run."""
    plan.out_dir, plan.run = out_dir, run
    return WRITE_RUN(out_dir, run, plan, model, extra)


WRITE_RUN = scenarios.write_run

if __name__ == "__main__":
    scenarios.write_run = write_run
    scenarios.SCENARIOS.update(SCENARIOS)
    scenarios.TESTS.update(TESTS)
    scenarios.main()
