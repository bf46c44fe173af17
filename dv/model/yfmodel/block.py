import heapq
import os
import pathlib
from dataclasses import dataclass, field

import numpy as np

from . import records
from .composer import DONE_COMMIT, DONE_START, DONE_STOP, Composer
from .cond import Cond
from .integ import Integ
from .lane import COMMIT_ENABLE, COMMIT_RELOAD_FILTER, COMMIT_RELOAD_LOOP, FLAG_START, Lane, \
    sample_rails
from .loop import Loop

MASK32 = 0xFFFFFFFF

# COMMANDS
OP_NOP = 0x00
OP_CFG_WRITE = 0x01
OP_COMMIT = 0x02
OP_HANDOVER = 0x03
OP_AIDING = 0x04
OP_ACQ_START = 0x05
OP_CODE_LOAD = 0x06
OP_LATCH = 0x07
OP_RESTART = 0x08

EV_CMD_REJECT = 0x01
EV_COMMIT_DONE = 0x02
EV_START_DONE = 0x03
EV_STOP_DONE = 0x04
EV_LOCK = 0x05
EV_ISOLATED = 0x06
EV_CODE_LOADED = 0x08

REJ_OPCODE = 0x01
REJ_CHANNEL = 0x02
REJ_BUSY = 0x03
REJ_PARAM = 0x04
REJ_NOT_BUILT = 0x05
REJ_RANGE = 0x06
REJ_NOT_RUNNING = 0x0C

DONE_EVENT = {DONE_COMMIT: EV_COMMIT_DONE, DONE_START: EV_START_DONE, DONE_STOP: EV_STOP_DONE}

# Windows from the host's doorbell to the lane taking the command. The block leaves this free,
# so a scenario keeps every command well away from the epochs and completions it could meet.
COMMAND_DELAY = 4
COMMAND_MARGIN = 64
END_MARGIN = 4

# A RESTART must also miss the channel's item in the engine, which holds it for up to
# 16 * 1,024 + 32 cycles (about 2,050 windows) in a build of at most 16 channels.
RESTART_MARGIN = 4096

# The receiver time counts the window in progress, so stream sample n is played in the window
# of receiver time n + 1.
FIRST_WINDOW_TIME = 1

CODE_WORDS = 20480
PARAM_WORDS = {0: 0x0D, 1: 0x05, 2: 0x10, 3: 0x09, 4: 0x16}  # listed words per parameter unit

FILTER_PROGRAM = pathlib.Path(__file__).resolve().parents[3] / "rtl" / "kf" / "filter.kasm"


def nop():
    return [OP_NOP] + [0] * 7


def cfg_write(channel, addr, data):
    words = [OP_CFG_WRITE | (channel & 0x7F) << 8 | (len(data) & 7) << 16, addr & 0xFFFF]
    words += [value & MASK32 for value in data]
    return words + [0] * (8 - len(words))


def cfg_writes(channel, unit, bank_words):
    """CFG_WRITE commands for a dict of word to data of one unit, in runs of up to six."""
    out = []
    addrs = sorted(bank_words)
    run = []
    for addr in addrs:
        if run and (addr != run[-1] + 1 or len(run) == 6):
            out.append(cfg_write(channel, unit << 8 | run[0], [bank_words[a] for a in run]))
            run = []
        run.append(addr)
    if run:
        out.append(cfg_write(channel, unit << 8 | run[0], [bank_words[a] for a in run]))
    return out


def restart(channel):
    return raw_command(OP_RESTART, channel)


def commit(channel, enable=True, reload_nco=False, reload_loop=False, reload_filter=False,
           timed=True, not_before=0):
    argument = int(enable) | int(reload_nco) << 1 | int(reload_loop) << 2 \
        | int(reload_filter) << 3 | int(timed) << 4
    return [OP_COMMIT | (channel & 0x7F) << 8 | argument << 16, 0,
            not_before & MASK32, not_before >> 32 & MASK32, 0, 0, 0, 0]


def raw_command(opcode, channel=0, argument=0, words=()):
    out = [(opcode & 0xFF) | (channel & 0x7F) << 8 | (argument & 0xFFFF) << 16]
    out += [value & MASK32 for value in words]
    return out + [0] * (8 - len(out))


# CHANNEL FILTER


@dataclass
class FilterResult:
    kalman: bool
    isolated: bool
    new_isolation: bool
    fail: int
    fail_run: int
    phase_step: int
    freq_step: int
    state: list  # binary32 words, A first
    diag: list
    reload: bool


class FilterEngine:
    """Kalman engine at the item level: the instruction-set simulator runs the filter program
    once per update item, and the engine keeps each channel's state words and reload rule."""

    STATE_WORDS = 32
    PRM_WORDS = 32

    def __init__(self, channels, program=FILTER_PROGRAM):
        self.isa = None  # loaded at the first update, so that a RESTART alone needs no program
        self.path = program
        self.program = None
        self.state = [[0] * self.STATE_WORDS for _ in range(channels)]
        self.seen = [False] * channels
        self.last_gen = [0] * channels
        self.restart = [False] * channels

    def update(self, item, bank_words, reload_filter):
        channel = item.channel
        reload = bool(item.dflags & FLAG_START) or not self.seen[channel] \
            or (reload_filter and item.gen != self.last_gen[channel]) or self.restart[channel]
        self.seen[channel] = True
        self.last_gen[channel] = item.gen
        self.restart[channel] = False
        if self.program is None:
            from . import kf_isa
            self.isa = kf_isa
            self.program = kf_isa.load(self.path)
        inputs = self.isa.input_words(item.sums[2:8], item.samples, item.periods, reload)
        prm = [bank_words.get(word, 0) for word in range(self.PRM_WORDS)]
        out, self.state[channel] = self.isa.run(self.program, inputs, prm, self.state[channel])
        fields = self.isa.result(out)
        return FilterResult(True, bool(fields["isolated"]), bool(fields["new_isolation"]),
                            fields["fail"], fields["fail_run"], fields["phase_step"],
                            fields["freq_step"], fields["state"], fields["diag"], reload)


# SCENARIO


@dataclass
class Command:
    window: int  # window at which the host rings the doorbell
    words: list


@dataclass
class Scenario:
    l1: np.ndarray
    l5: np.ndarray
    commands: list = field(default_factory=list)
    cond_writes: dict = field(default_factory=lambda: {0: [], 1: []})  # band to (offset, data)
    loop_events: bool = True
    code_memory: dict = field(default_factory=dict)  # host byte address to 32-bit word


@dataclass
class Record:
    record_class: int
    channel: int
    words: list
    mask: list  # care bits per word
    time: int = 0  # model's window of the record, for ordering only


def full_mask(count):
    return [MASK32] * count


class Block:
    """Transaction-level model of the whole block: commands, conditioning, lanes, extended
    integration, loop unit, composer and records."""

    def __init__(self, num_lanes=2, acc_width=24, max_m=5, command_slots=256):
        self.num_lanes = num_lanes
        self.command_slots = command_slots  # the testbench's command ring
        self.channels = 8 * num_lanes
        self.acc_width = acc_width
        self.max_m = max_m
        self.integ = Integ(acc_width, self.channels, max_m)
        self.loop = Loop(self.channels)
        self.composer = Composer(self.channels)
        self.filter_banks = [[{}, {}] for _ in range(self.channels)]
        self.engine = None  # built at the first use, so scalar runs need no filter program
        self.gen = [0] * self.channels
        self.running = [False] * self.channels
        self.busy = [False] * self.channels
        self.reload_loop = [False] * self.channels
        self.reload_filter = [False] * self.channels
        self.records = []
        self.trace = []  # (channel, item, result, composed) of every update item
        self.filter_trace = []  # (channel, item, filtered, bank words) of every Kalman item
        self.code_memory = {}
        self.busy_windows = {}  # channel to windows at which its staging changes
        self.epoch_windows = {}  # channel to epoch windows
        self.command_windows = []  # (channel, window) of commands that read the staging
        self.restart_windows = []  # (channel, window) of executed RESTART commands

    # RECORDS

    def _record(self, record_class, channel, words, time, mask=None):
        self.records.append(Record(record_class, channel, words, mask or full_mask(len(words)),
                                   time))

    def _event(self, code, channel, argument, time, data0=0, data1=0, free_time=False):
        words = records.event(code, channel, 0, argument, time, data0, data1)
        mask = full_mask(8)
        mask[0] &= ~(1 << 15)  # event_t carries no generation bit
        if free_time:
            mask[2] = mask[3] = 0
        self._record(records.CLASS_EVENT, channel, words, time, mask)

    # COMMANDS

    def _param_ok(self, addr, data):
        unit, word = addr >> 8, addr & 0xFF
        if unit not in PARAM_WORDS or word >= PARAM_WORDS[unit]:
            return False
        if unit == 0 and word == 0x00:
            length = data & 0x3FFF
            return 1 <= length <= 10230
        if unit == 0 and word == 0x07:
            n, m, sec_len = data & 0x1F, (data >> 5) & 7, (data >> 8) & 0x7F
            period, block, sec = (data >> 15) & 0x1F, (data >> 20) & 7, (data >> 23) & 0x7F
            return (1 <= n <= 20 and 1 <= m <= self.max_m and 1 <= sec_len <= 100
                    and period < n and block < m and sec < sec_len)
        if unit == 1 and word == 0x00:
            return 1 <= (data >> 8) & 0x7F <= 100
        return True

    def _reject(self, index, words, reason, window):
        self._event(EV_CMD_REJECT, (words[0] >> 8) & 0x7F, reason, window,
                    index % self.command_slots, words[0] & 0xFF, free_time=True)

    def execute(self, index, words, window):
        opcode = words[0] & 0xFF
        channel = (words[0] >> 8) & 0x7F
        argument = words[0] >> 16
        if opcode > OP_RESTART:
            return self._reject(index, words, REJ_OPCODE, window)
        checked = [channel] if opcode in (OP_CFG_WRITE, OP_COMMIT, OP_HANDOVER, OP_AIDING,
                                          OP_RESTART) else []
        if opcode == OP_HANDOVER:
            checked.append(words[1] & 0x7F)
        if any(value >= self.channels for value in checked):
            return self._reject(index, words, REJ_CHANNEL, window)
        if opcode in (OP_HANDOVER, OP_ACQ_START, OP_LATCH):
            return self._reject(index, words, REJ_NOT_BUILT, window)
        if opcode == OP_AIDING:
            if not self.running[channel]:
                return self._reject(index, words, REJ_NOT_RUNNING, window)
            raise NotImplementedError("the block model has no aiding queue yet")
        if opcode == OP_CFG_WRITE:
            return self._cfg_write(index, words, channel, argument & 7, window)
        if opcode == OP_COMMIT:
            return self._commit(index, words, channel, argument, window)
        if opcode == OP_CODE_LOAD:
            return self._code_load(index, words, window)
        if opcode == OP_RESTART:
            self.restart_windows.append((channel, window))
            self._filter_engine().restart[channel] = True
        return None

    def _cfg_write(self, index, words, channel, count, window):
        first = words[1] & 0xFFFF
        data = words[2:2 + count]
        if count == 0 or count > 6 or not all(
                self._param_ok((first + offset) & 0xFFFF, value)
                for offset, value in enumerate(data)):
            return self._reject(index, words, REJ_PARAM, window)
        self.command_windows.append((channel, window))
        if self.busy[channel]:
            return self._reject(index, words, REJ_BUSY, window)
        bank = self.gen[channel] ^ 1
        lane, slot = divmod(channel, 8)
        for offset, value in enumerate(data):
            addr = (first + offset) & 0xFFFF
            unit, word = addr >> 8, addr & 0xFF
            if unit == 0:
                self.lanes[lane].write_param(slot, bank, word, value)
            elif unit == 1:
                self.integ.write_param(channel, bank, word, value)
            elif unit == 2:
                self.loop.write_param(channel, bank, word, value)
            elif unit == 3:
                self.composer.write_param(channel, bank, word, value)
            elif unit == 4:
                self.filter_banks[channel][bank][word] = value & MASK32
        return None

    def _commit(self, index, words, channel, argument, window):
        self.command_windows.append((channel, window))
        if self.busy[channel]:
            return self._reject(index, words, REJ_BUSY, window)
        flags = argument & 0x1F
        enable = bool(flags & COMMIT_ENABLE)
        if not enable and not self.running[channel]:
            self._event(EV_STOP_DONE, channel, 0, 0)
            return None
        self.busy[channel] = True
        self.reload_loop[channel] = bool(flags & COMMIT_RELOAD_LOOP)
        self.reload_filter[channel] = bool(flags & COMMIT_RELOAD_FILTER)
        not_before = words[2] | words[3] << 32
        lane, slot = divmod(channel, 8)
        self.lanes[lane].commit(slot, flags, not_before)
        return None

    def _code_load(self, index, words, window):
        first, count = words[1] & 0x7FFF, words[2]
        address = words[4] | words[5] << 32
        if count == 0 or first + count > CODE_WORDS or address & 15:
            return self._reject(index, words, REJ_RANGE, window)
        for offset in range(count):
            value = self.code_memory.get(address + 4 * offset, 0)
            for lane in self.lanes:
                lane.write_memory(first + offset, value)
        self._event(EV_CODE_LOADED, 0, 0, window, first, count, free_time=True)
        return None

    # ITEMS

    def _dump(self, lane_index, dump):
        channel = 8 * lane_index + dump.slot
        epoch = dump.epoch_time
        self.epoch_windows.setdefault(channel, []).append(epoch)
        if self.integ.raw_enabled(channel, dump.gen):
            self._record(records.CLASS_RAW_DUMP, channel, records.raw_dump(channel, dump), epoch)
        item = self.integ.dump(channel, dump)
        result = None
        if item.kind == 1:
            result = self.loop.update(item, reload_loop=self.reload_loop[channel])
            if result.lock_changed and self.loop_events:
                argument = result.closure | int(result.pll_lock) << 2 | int(result.fll_lock) << 3
                self._event(EV_LOCK, channel, argument, epoch,
                            result.cn0 | result.lock_metric << 16, result.freq_err)
        filtered = None
        bank = self.filter_banks[channel][item.gen]
        if item.kind == 1 and bank.get(0x00, 0) & 1:
            filtered = self._filter_engine().update(item, bank, self.reload_filter[channel])
            if filtered.new_isolation:
                self._event(EV_ISOLATED, channel, filtered.fail_run, epoch)
        composed = self.composer.item(item, result, filtered)
        if item.kind == 1:
            self._record(records.CLASS_TRACKING, channel,
                         records.tracking(item, result, composed.words, composed.sat, filtered),
                         epoch)
            self.trace.append((channel, item, result, composed))
            if filtered is not None:
                self.filter_trace.append((channel, item, filtered, dict(bank)))
        if composed.pending is not None:
            self._push(epoch + 1, "update", (lane_index, dump.slot, composed.pending))
        if composed.done is not None:
            self._push(epoch + 1, "done", (channel, composed.done, epoch))

    def _filter_engine(self):
        if self.engine is None:
            self.engine = FilterEngine(self.channels)
        return self.engine

    def _done(self, channel, kind, epoch):
        self.busy[channel] = False
        self.gen[channel] ^= 1
        self.running[channel] = kind != DONE_STOP
        self.busy_windows.setdefault(channel, []).append(epoch)
        self._event(DONE_EVENT[kind], channel, 0, epoch)

    # RUN

    def _push(self, window, kind, payload):
        self.order += 1
        heapq.heappush(self.events, (window, self.order, kind, payload))

    def run(self, scenario):
        """Run a scenario over its whole sample stream, and return the records."""
        self.loop_events = scenario.loop_events
        self.code_memory = dict(scenario.code_memory)
        total = len(scenario.l1)
        streams = []
        self.cond = []
        for band, raw in enumerate((scenario.l1, scenario.l5)):
            cond = Cond()
            for offset, data in scenario.cond_writes.get(band, []):
                cond.write(offset, data)
            self.cond.append(cond)
            streams.append(cond.stream(raw))
        self.lanes = [Lane(self.acc_width, FIRST_WINDOW_TIME, streams[0][:0], streams[1][:0])
                      for _ in range(self.num_lanes)]

        # every lane sees the same samples, so the lanes share one narrow copy of the rails
        rails = tuple(tuple(rail.astype(np.int8) for rail in sample_rails(stream))
                      for stream in streams)
        for lane in self.lanes:
            lane.rails = rails
            lane.windows = total
        self.events = []
        self.order = 0
        for index, command in enumerate(scenario.commands):
            window = command.window + COMMAND_DELAY if command.window > 0 else 0
            self._push(window, "command", (index, command.words))

        now = 0
        while now < total:
            while self.events and self.events[0][0] <= now:
                window, _, kind, payload = heapq.heappop(self.events)
                if kind == "command":
                    self.execute(payload[0], payload[1], now)
                elif kind == "update":
                    lane_index, slot, update = payload
                    self.lanes[lane_index].update(slot, update)
                else:
                    self._done(*payload)
            limit = total
            if self.events:
                limit = min(limit, self.events[0][0])
            for lane in self.lanes:
                lane.now = now
                for slot in lane.slots:
                    slot.begin(now)
            stop = limit
            for lane in self.lanes:
                for slot in lane.slots:
                    wake = slot.next_wake(now)
                    if wake is not None and now < wake < stop:
                        stop = wake
            found = []
            for lane_index, lane in enumerate(self.lanes):
                for dump in lane.advance(stop):
                    found.append((lane_index, dump))
            for lane_index, dump in sorted(found, key=lambda pair: (pair[0], pair[1].slot)):
                self._dump(lane_index, dump)
            now = stop
        self.total = total
        self._check_margins(total)
        return self.records

    def _check_margins(self, total):
        """Outcomes that depend on the block's latency are left out of a scenario: a command
        near its channel's epoch or completion, and an epoch near the end of the stream."""
        for channel, epochs in self.epoch_windows.items():
            for epoch in epochs:
                assert not total - END_MARGIN <= epoch <= total, \
                    f"channel {channel} epoch {epoch} too close to the stream end {total}"
        for lane_index, lane in enumerate(self.lanes):
            for slot in lane.slots:
                wake = slot.next_wake(total)
                if wake is not None:
                    assert wake > total + END_MARGIN, \
                        f"channel {8 * lane_index + slot.index} epoch at {wake} near the end"
        for channel, window in self.command_windows:
            for epoch in self.epoch_windows.get(channel, []) + self.busy_windows.get(channel, []):
                assert abs(epoch - window) > COMMAND_MARGIN, \
                    f"command to channel {channel} at {window} near its epoch {epoch}"
        for channel, window in self.restart_windows:
            for epoch in self.epoch_windows.get(channel, []):
                assert not -COMMAND_MARGIN <= window - epoch <= RESTART_MARGIN, \
                    f"RESTART of channel {channel} at {window} near its epoch {epoch}"

    # OUTPUT

    def by_class(self):
        out = {record_class: {} for record_class in range(5)}
        for record in self.records:
            out[record.record_class].setdefault(record.channel, []).append(record)
        return out


def write_expected(path, recs):
    """One record a line: channel, word count, the words, then the care mask of each word."""
    with open(path, "w") as out:
        for record in recs:
            words = " ".join(f"{value & MASK32:08x}" for value in record.words)
            masks = " ".join(f"{value & MASK32:08x}" for value in record.mask)
            out.write(f"{record.channel} {len(record.words)} {words} {masks}\n")


def write_all(out_dir, block):
    os.makedirs(out_dir, exist_ok=True)
    for record_class in range(5):
        recs = [record for record in block.records if record.record_class == record_class]
        recs.sort(key=lambda record: (record.channel, record.time))
        write_expected(os.path.join(out_dir, f"expect_{record_class}.txt"), recs)
