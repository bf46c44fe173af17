import heapq
import os
import pathlib
from dataclasses import dataclass, field

import numpy as np

from . import acq, records
from .composer import AID_DROP, AID_OK, AID_WINDOW, DONE_COMMIT, DONE_START, DONE_STOP, Composer
from .cond import Cond
from .integ import Integ
from .lane import COMMIT_ENABLE, COMMIT_RELOAD_FILTER, COMMIT_RELOAD_LOOP, COMMIT_RELOAD_NCO, \
    FLAG_FLIP, FLAG_START, Lane, SlotConfig, sample_rails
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
EV_HANDOVER = 0x09
EV_ACQ_ABORTED = 0x0B

HO_TRANSFERRED = 0
HO_DISARMED = 1
HO_REFUSED = 2
HO_RATE_LIMIT = 71582788  # highest source code rate, 2^32/60 rounded down

REJ_OPCODE = 0x01
REJ_CHANNEL = 0x02
REJ_BUSY = 0x03
REJ_PARAM = 0x04
REJ_NOT_BUILT = 0x05
REJ_RANGE = 0x06
REJ_HO_ARMED = 0x09
REJ_HO_SOURCE = 0x0A
REJ_HO_TARGET = 0x0B
REJ_NOT_RUNNING = 0x0C
REJ_ACQ_BUSY = 0x0D
REJ_INCOMPLETE = 0x0E
REJ_SHORT_CODE = 0x0F
REJ_MODE = 0x10
REJ_NONFINITE = 0x11

# units behind AIDING, HANDOVER and LATCH that the RTL has; the others answer NOT_BUILT
ALL_UNITS = frozenset({"aiding", "handover", "latch"})
BUILT_UNITS = ALL_UNITS
UNIT_OF = {OP_AIDING: "aiding", OP_HANDOVER: "handover", OP_LATCH: "latch"}

# The block leaves free how many windows pass between an ACQ_START's doorbell and the first
# captured window, so the model gives the record for every first window in this span. It
# starts a little before the doorbell, because the testbench rings it once the window's sample
# is sent, which may still wait in the input FIFO.
ACQ_SPAN = 400
ACQ_EARLY = 16
ACQ_TIE = 0.98  # cells this close to the peak may win in the engine's integers
ACQ_REGS = 0xB000

# An abort in the capture drains once the replica is loaded, about 800 cycles after the command.
# One in the search drains within 4 * 4,096 + 16 cycles, and the engine stays busy until its
# event is taken. The model counts the engine busy for these many windows after the abort.
ACQ_PHASE_CAPTURE = 1
ACQ_PHASE_SEARCH = 2
ACQ_DRAIN = {ACQ_PHASE_CAPTURE: 128, ACQ_PHASE_SEARCH: 2100}

DONE_EVENT = {DONE_COMMIT: EV_COMMIT_DONE, DONE_START: EV_START_DONE, DONE_STOP: EV_STOP_DONE}

# Windows from the host's doorbell to the lane taking the command. The block leaves this free,
# so a scenario keeps every command well away from the epochs and completions it could meet.
COMMAND_DELAY = 4
COMMAND_MARGIN = 64
END_MARGIN = 4

# The composer answers AIDING exactly 128 cycles, 16 windows, after the decoder presents it, and
# the decoder presents the next command no sooner ("Aiding" with the composer's parameters).
AID_ANSWER = 16

# A RESTART must also miss the channel's item in the engine, which holds it for up to
# 16 * 1,024 + 32 cycles (about 2,050 windows) in a build of at most 16 channels.
RESTART_MARGIN = 4096

# An aiding arrival stays this far from the cut-off P - 64 of every composition of its channel,
# and a latch this far from the command that schedules it. Latches of one run stay LATCH_GAP
# apart, so the array has drained the last one and none is skipped.
AID_MARGIN = 32
LATCH_MARGIN = 64
LATCH_GAP = 64

# trigger flags of a measurement record
TRIGGER_COMMAND = 1 << 0
TRIGGER_NOW = 1 << 1
TRIGGER_PPS = 1 << 2
TRIGGER_MARK = 1 << 3

# register addresses the model follows
REG_HO_RATIO = 0x4020
REG_HO_IF_SOURCE = 0x4024
REG_HO_IF_TARGET = 0x4028
REG_HO_TRANSFERS = 0x4030
REG_HO_DISARMS = 0x4034
REG_HO_REJECT_RANGE = 0x4038
REG_HO_REJECT_SOURCE = 0x403C
REG_HO_REJECT_TARGET = 0x4040
REG_CTX_REJECT_INCOMPLETE = 0x9014
REG_CTX_REJECT_SHORT_CODE = 0x9018
REG_CTX_REJECT_MODE = 0x901C
REG_CTX_REJECT_NONFINITE = 0x9020
REG_CTRL = 0x0008
REG_PPS_CTRL = 0x1010
REG_PPS_CMP_LO = 0x1014
REG_PPS_CMP_HI = 0x1018
REG_PPS_WIDTH = 0x101C
REG_PPS_PERIOD = 0x1020
REG_LATCH_CTRL = 0x1040
REG_LATCH_COUNT = 0x1048
REG_LATCH_OVERRUN = 0x104C
REG_AID_TAKEN = 0x8010
REG_AID_LATE = 0x8014
REG_AID_RECOMPOSED = 0x8018
REG_AID_ORDER = 0x801C
REG_AID_FULL = 0x8020
REG_AID_NOT_RUNNING = 0x8024

# The receiver time counts the window in progress, so stream sample n is played in the window
# of receiver time n + 1.
FIRST_WINDOW_TIME = 1

CODE_WORDS = 20480
PARAM_WORDS = {0: 0x0D, 1: 0x05, 2: 0x10, 3: 0x0C, 4: 0x16}  # listed words per parameter unit

# words a COMMIT needs written in the bank it activates, per unit, and the filter's in Kalman mode
REQUIRED_WORDS = {0: 0x0D, 1: 0x05, 2: 0x10, 3: 0x09}
KALMAN_WORDS = 0x16
FLOAT_WORDS = range(0x04, 0x16)  # binary32 filter words that must be finite
SHORT_CODE = 8  # shortest code that a flip switches from or to
SHORT_MEMORY_FLIP = 22  # shortest code that flips to a memory code

# thread input words of the load report
STEP_LOADED_WORD = 9
SET_LOADED_WORD = 10
LOAD_AGE_WORD = 11
ONE_F32 = 0x3F800000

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


def aiding(channel, range_rate, range_accel, stamp):
    """AIDING: range rate in 2^-10 m/s, acceleration in 2^-16 m/s^2, receiver-time stamp."""
    return raw_command(OP_AIDING, channel, 0, [range_rate, range_accel, 0,
                                              stamp & MASK32, stamp >> 32 & MASK32])


def handover(source, target, not_before, offset, code_4ms=False):
    """HANDOVER from source to target, offset in 2^-16 chip of the target code."""
    return raw_command(OP_HANDOVER, source, 0, [target & 0x7F | int(code_4ms) << 8,
                                                not_before & MASK32, not_before >> 32 & MASK32,
                                                offset & 0xFFFF])


def latch(enable, first, period):
    return raw_command(OP_LATCH, 0, int(enable), [0, first & MASK32, first >> 32 & MASK32,
                                                  period & MASK32])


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
        inputs[STEP_LOADED_WORD] = ONE_F32 if item.step_loaded else 0
        inputs[SET_LOADED_WORD] = ONE_F32 if item.set_loaded else 0
        inputs[LOAD_AGE_WORD] = self.isa.f32_bits(item.load_age)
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
    acq_writes: list = field(default_factory=list)  # (offset, data) in the acquisition window
    reg_writes: list = field(default_factory=list)  # (address, data) before the first window
    acq_aborts: list = field(default_factory=list)  # receiver times of ACQ_CTRL[0] writes
    # channel to the windows from each of its epochs to the composition of its item, which
    # stands for other channels' items ahead of it at the composer
    compose_delay: dict = field(default_factory=dict)
    # With answer_time set, the decoder presents a command no sooner than it has answered the one
    # before: an AIDING aid_answer windows after its presentation, and any command command_cost
    # windows after it. The doorbell delay command_delay stays free.
    answer_time: bool = False
    command_delay: int = COMMAND_DELAY
    command_cost: int = 0
    aid_answer: int = AID_ANSWER
    drop_margin: int = AID_MARGIN  # windows between an entry's drop age and the boundary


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

    def __init__(self, num_lanes=2, acc_width=24, max_m=5, command_slots=256, units=None):
        self.units = BUILT_UNITS if units is None else frozenset(units)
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
        # reload flags of the commit that made each bank's generation
        self.reload_loop = [[False, False] for _ in range(self.channels)]
        self.reload_filter = [[False, False] for _ in range(self.channels)]
        self.written = [[set(), set()] for _ in range(self.channels)]  # (unit, word) per bank
        self.reject_counts = {REJ_INCOMPLETE: 0, REJ_SHORT_CODE: 0, REJ_MODE: 0,
                              REJ_NONFINITE: 0}
        self.ho_rejects = {REJ_RANGE: 0, REJ_HO_SOURCE: 0, REJ_HO_TARGET: 0}
        self.records = []
        self.trace = []  # (channel, item, result, composed) of every update item
        self.filter_trace = []  # (channel, item, filtered, bank words) of every Kalman item
        self.code_memory = {}
        self.busy_windows = {}  # channel to windows at which its staging changes
        self.epoch_windows = {}  # channel to epoch windows
        self.dumps = {}  # channel to its lane dumps
        self.command_windows = []  # (channel, window) of commands that read the staging
        self.acq_number = 0
        self.acq_searches = []  # (search number, command, doorbell window, busy until)
        self.acq_regs = {}
        self.acq_abort_times = []
        self.acq_aborted = set()  # search numbers that end without a record
        self.restart_windows = []  # (channel, window) of executed RESTART commands
        self.aid_windows = []  # (channel, window) of accepted or rejected AIDING commands
        self.compositions = {}  # channel to the predicted epoch time of each composition
        self.registers = {REG_HO_RATIO: round(115 / 154 * 2 ** 32), REG_HO_IF_SOURCE: 0,
                          REG_HO_IF_TARGET: 0, REG_PPS_CTRL: 0, REG_PPS_CMP_LO: 0,
                          REG_PPS_CMP_HI: 0, REG_PPS_WIDTH: 7500000, REG_PPS_PERIOD: 75000000,
                          REG_LATCH_CTRL: 0, REG_CTRL: 3}  # the testbench enables both bands
        self.updates = []  # (channel, window, pending update) of every lane write
        self.armed = None  # the armed hand-over
        self.transfer_due = None
        self.ho_transfers = self.ho_disarms = 0
        self.latch_schedule = 0  # number of the command schedule in force
        self.latch_due = {}  # latch time to trigger flags
        self.latch_times = []  # (latch time, window of the command or 0)
        self.latch_count = 0
        self.measurements = []  # (latch time, channel, snapshot) of every measurement record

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
        if unit == 0 and word in (0x01, 0x03):
            return (data >> 14) & 0xF <= 14
        if unit == 0 and word == 0x07:
            n, m, sec_len = data & 0x1F, (data >> 5) & 7, (data >> 8) & 0x7F
            period, block, sec = (data >> 15) & 0x1F, (data >> 20) & 7, (data >> 23) & 0x7F
            return (1 <= n <= 20 and 1 <= m <= self.max_m and 1 <= sec_len <= 100
                    and period < n and block < m and sec < sec_len)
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
        if UNIT_OF.get(opcode, "built") not in self.units | {"built"}:
            return self._reject(index, words, REJ_NOT_BUILT, window)
        if opcode == OP_ACQ_START:
            return self._acq_start(index, words, window)
        if opcode == OP_AIDING:
            return self._aiding(index, words, channel, window)
        if opcode == OP_HANDOVER:
            return self._handover(index, words, channel, window)
        if opcode == OP_LATCH:
            return self._latch(index, words, argument, window)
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

    def _acq_start(self, index, words, window):
        first_bin = words[2] - (1 << 32) if words[2] >> 31 else words[2]
        command = acq.SearchCommand(words[1] & 0x3F, bool(words[1] >> 6 & 1),
                                    bool(words[1] >> 7 & 1), words[1] >> 8 & 3, first_bin,
                                    words[3], words[4], words[5])
        if acq.check_command(command):
            return self._reject(index, words, REJ_RANGE, window)
        # setup commands run at window 0, before the testbench writes CTRL
        bands = self.registers[REG_CTRL] if window > 0 else 0
        if not bands & 1:
            return self._reject(index, words, REJ_NOT_RUNNING, window)
        if self.acq_searches and window <= self.acq_searches[-1][3]:
            return self._reject(index, words, REJ_ACQ_BUSY, window)
        # busy until the record, at most the span, the capture and the search later
        capture = -(-acq.DECIMATION_MODULUS * acq.FRAME * command.blocks // acq.DECIMATION_STEP)
        search = acq.FRAME * (command.bins * command.blocks + 4) // 8
        self.acq_number = (self.acq_number + 1) & 0xFFFF
        busy = window + ACQ_SPAN + capture + search
        abort = self._acq_abort(window, capture, search, busy)
        if abort is not None:
            time, phase = abort
            self._event(EV_ACQ_ABORTED, 0, self.acq_number, time, phase, free_time=True)
            self.acq_aborted.add(self.acq_number)
            busy = time + ACQ_DRAIN[phase]
        self.acq_searches.append((self.acq_number, command, window, busy))
        return None

    def _acq_abort(self, window, capture, search, busy):
        """Time and phase of the first abort of a search accepted at window, or None. The first
        captured window lies in the span that the records allow, so an abort must fall in the
        capture for every first window of the span, or in the search for every one."""
        doorbell = window - COMMAND_DELAY
        earliest = doorbell - ACQ_EARLY
        for time in sorted(self.acq_abort_times):
            if time <= window + FIRST_WINDOW_TIME or time > busy:
                continue
            if time < earliest + capture:
                return time, ACQ_PHASE_CAPTURE
            assert earliest + ACQ_SPAN + capture <= time < earliest + capture + search // 2, \
                f"abort at {time} too near the end of the capture or of the search"
            return time, ACQ_PHASE_SEARCH
        return None

    def _acq_records(self, stream):
        """Records of every search, one for each first captured window of the span and each
        cell near enough to the peak to win."""
        regs = dict(self.acq_regs)
        scale = acq.Scale.from_word(regs.get(0x010, acq.SCALE_RESET))
        generators = acq.Generators(regs.get(0x020, 0), regs.get(0x024, 0), regs.get(0x028, 0),
                                    regs.get(0x02C, 0))
        memory = dict(self.lanes[0].memory) if self.lanes else {}
        rail_i, rail_q = sample_rails(stream)
        mask = full_mask(16)
        mask[0] = 0x0003FFFF  # flags 18 and 19 come from the pipelines' integers
        mask[4] = mask[7] = mask[8] = 0
        for number, command, window, _ in self.acq_searches:
            if number in self.acq_aborted:
                continue
            doorbell = window - COMMAND_DELAY
            for first in range(doorbell - ACQ_EARLY, doorbell - ACQ_EARLY + ACQ_SPAN):
                start = first - FIRST_WINDOW_TIME
                cap_i, cap_q, saturated, used = acq.capture(rail_i[start:], rail_q[start:],
                                                            command.blocks, scale.capture)
                result = acq.search(cap_i, cap_q, command, scale, generators, memory)
                words = acq.record_words(result, number, first, saturated)
                limit = ACQ_TIE * result.peak
                cells = np.argwhere(result.totals >= limit)
                for bin_index, code_phase in cells:
                    variant = list(words)
                    variant[5] = int(code_phase)
                    variant[6] = command.bin_hertz(int(bin_index)) & MASK32
                    self._record(records.CLASS_ACQUISITION, 0, variant, first, list(mask))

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
            self.written[channel][bank].add((unit, word))
            if unit == 0 and word == 0x09:
                self.written[channel][bank].add((3, 0x08))
            if unit == 0:
                self.lanes[lane].write_param(slot, bank, word, value)
                if word == 0x09:
                    # the lane's carrier rate is the composer's CAR_RATE too
                    self.composer.write_param(channel, bank, 0x08, value)
            elif unit == 1:
                self.integ.write_param(channel, bank, word, value)
            elif unit == 2:
                self.loop.write_param(channel, bank, word, value)
            elif unit == 3:
                self.composer.write_param(channel, bank, word, value)
            elif unit == 4:
                self.filter_banks[channel][bank][word] = value & MASK32
                if word == 0x00:
                    self.composer.kalman_bank[channel][bank] = bool(value & 1)
        return None

    def _bank_field(self, channel, bank, unit, word):
        lane, slot = divmod(channel, 8)
        banks = {0: self.lanes[lane].slots[slot].banks, 1: self.integ.banks[channel],
                 2: self.loop.banks[channel], 3: self.composer.banks[channel],
                 4: self.filter_banks[channel]}[unit]
        return banks[bank].get(word, 0)

    def _bank_check(self, channel, flags):
        """Reject reason of the context store's bank checks for a COMMIT with enable set, or 0."""
        return self._bank_rules(channel, flags) or self._nonfinite(channel, self.gen[channel] ^ 1)

    def _bank_rules(self, channel, flags):
        active = self.gen[channel]
        bank = active ^ 1
        reason = self._incomplete_or_mode(channel, bank)
        if reason == REJ_INCOMPLETE or not self.running[channel]:
            return reason

        old_length = self._bank_field(channel, active, 0, 0x00) & 0x3FFF
        new_code = self._bank_field(channel, bank, 0, 0x00)
        new_length, new_memory = new_code & 0x3FFF, new_code >> 20 & 1
        if min(old_length, new_length) < SHORT_CODE or new_memory and old_length < SHORT_MEMORY_FLIP:
            return REJ_SHORT_CODE
        if reason:
            return reason

        # reloads of a Kalman channel
        kalman = any(self._bank_field(channel, which, 4, 0x00) & 1 for which in (active, bank))
        reload = flags & (COMMIT_RELOAD_NCO | COMMIT_RELOAD_LOOP)
        if kalman and reload and not flags & COMMIT_RELOAD_FILTER:
            return REJ_MODE

        # into Kalman mode from scalar mode
        entry = (self._bank_field(channel, bank, 4, 0x00) & 1
                 and not self._bank_field(channel, active, 4, 0x00) & 1)
        if entry and (not flags & COMMIT_RELOAD_FILTER
                      or flags & COMMIT_RELOAD_LOOP and not flags & COMMIT_RELOAD_NCO):
            return REJ_MODE
        return 0

    def _incomplete_or_mode(self, channel, bank):
        """INCOMPLETE or MODE of one bank on its own, or 0."""
        written = self.written[channel][bank]
        kalman = self._bank_field(channel, bank, 4, 0x00) & 1
        needed = [(unit, word) for unit, count in REQUIRED_WORDS.items() for word in range(count)]
        if kalman:
            needed += [(4, word) for word in range(KALMAN_WORDS)]
        if not all(entry in written for entry in needed):
            return REJ_INCOMPLETE

        data = self._bank_field(channel, bank, 1, 0x00) & 1
        frame = self._bank_field(channel, bank, 0, 0x07)
        periods, blocks = frame & 0x1F, frame >> 5 & 7
        costas = self._bank_field(channel, bank, 2, 0x00) & 1
        aided = self._bank_field(channel, bank, 3, 0x00) & 1
        if data and periods == 1 and (blocks > 1 or not costas) or kalman and not aided:
            return REJ_MODE
        return 0

    def _nonfinite(self, channel, bank):
        """NONFINITE of a bank in Kalman mode with an infinity or a NaN in a filter word, or 0."""
        if not self._bank_field(channel, bank, 4, 0x00) & 1:
            return 0
        for word in FLOAT_WORDS:
            if self._bank_field(channel, bank, 4, word) >> 23 & 0xFF == 0xFF:
                return REJ_NONFINITE
        return 0

    def _commit(self, index, words, channel, argument, window):
        self.command_windows.append((channel, window))
        if self.busy[channel]:
            return self._reject(index, words, REJ_BUSY, window)
        flags = argument & 0x1F
        enable = bool(flags & COMMIT_ENABLE)
        reason = self._bank_check(channel, flags) if enable else 0
        if reason:
            self.reject_counts[reason] += 1
            return self._reject(index, words, reason, window)
        if not enable and not self.running[channel]:
            self._event(EV_STOP_DONE, channel, 0, 0)
            return None
        self.busy[channel] = True
        bank = self.gen[channel] ^ 1
        self.reload_loop[channel][bank] = bool(flags & COMMIT_RELOAD_LOOP)
        self.reload_filter[channel][bank] = bool(flags & COMMIT_RELOAD_FILTER)
        self.composer.recapture[channel][bank] = \
            bool(flags & (COMMIT_RELOAD_NCO | COMMIT_RELOAD_LOOP))
        not_before = words[2] | words[3] << 32
        lane, slot = divmod(channel, 8)
        self.lanes[lane].commit(slot, flags, not_before)
        return None

    def _aiding(self, index, words, channel, window):
        self.aid_windows.append((channel, window))
        stamp = words[4] | words[5] << 32
        slot = self.lanes[channel // 8].slots[channel % 8]
        period = self.composer.banks[channel][slot.gen].get(0x0B, 0)
        answer, pending = self.composer.aiding(channel, words[1], words[2], stamp, window,
                                               slot.running, period)
        if answer != AID_OK:
            return self._reject(index, words, answer, window)
        if pending is not None:
            lane, slot = divmod(channel, 8)
            self.lanes[lane].update(slot, pending)
            self.updates.append((channel, window, pending))
        return None

    def _handover(self, index, words, source, window):
        target = words[1] & 0x7F
        if self.armed is not None:
            return self._reject(index, words, REJ_HO_ARMED, window)
        if words[4] & 0x8000:
            self.ho_rejects[REJ_RANGE] += 1
            return self._reject(index, words, REJ_RANGE, window)
        self.command_windows += [(source, window), (target, window)]
        source_l5 = self._bank_field(source, self.gen[source], 0, 0x00) >> 22 & 1
        if not self.running[source] or self.busy[source] or source_l5:
            self.ho_rejects[REJ_HO_SOURCE] += 1
            return self._reject(index, words, REJ_HO_SOURCE, window)
        target_bank = self.gen[target] ^ 1
        target_code = self._bank_field(target, target_bank, 0, 0x00)
        target_l5, target_memory = target_code >> 22 & 1, target_code >> 20 & 1
        if self.running[target] or self.busy[target] or not target_l5 or target_memory \
                or self._incomplete_or_mode(target, target_bank) \
                or self._nonfinite(target, target_bank):
            self.ho_rejects[REJ_HO_TARGET] += 1
            return self._reject(index, words, REJ_HO_TARGET, window)
        self.busy[target] = True
        self.reload_loop[target][target_bank] = self.reload_filter[target][target_bank] = False
        self.composer.recapture[target][target_bank] = False
        self.armed = dict(source=source, target=target, armed_at=window,
                          not_before=words[2] | words[3] << 32, offset=words[4] & 0x7FFF,
                          periods=4 if words[1] >> 8 & 1 else 1)
        return None

    def _handover_epoch(self, dump, channel, epoch, window):
        """The armed hand-over at an epoch of its source: disarm, transfer or wait."""
        armed = self.armed
        if armed is None or armed["source"] != channel:
            return
        if dump.flags & FLAG_FLIP:
            self.armed = None
            self.ho_disarms += 1
            self.busy[armed["target"]] = False
            self.busy_windows.setdefault(armed["target"], []).append(epoch)
            self._event(EV_HANDOVER, channel, HO_DISARMED, epoch, channel, armed["target"])
        elif epoch >= armed["not_before"] and epoch >= armed["armed_at"] + 8:
            self.armed = None
            self.transfer_due = (armed, window, epoch)
            self._push(window, "wake", None)

    def _transfer(self):
        """Target words from the source's values for its first sample after the epoch."""
        armed, window, epoch = self.transfer_due
        self.transfer_due = None
        source, target = armed["source"], armed["target"]
        slot = self.lanes[source // 8].slots[source % 8]
        if slot.code_rate > HO_RATE_LIMIT:
            self.ho_rejects[REJ_RANGE] += 1
            self.busy[target] = False
            self.busy_windows.setdefault(target, []).append(epoch)
            self._event(EV_HANDOVER, source, HO_REFUSED, epoch, source, target)
            return
        frac, rate, freq = slot.frac, slot.code_rate, slot.freq >> 32
        period, block, blocks = slot.period, slot.block, slot.cfg.blk_len
        target_slot = self.lanes[target // 8].slots[target % 8]
        bank = SlotConfig.from_bank(target_slot.banks[target_slot.gen ^ 1])
        offset = (freq - self.registers[REG_HO_IF_SOURCE]) & MASK32
        offset = offset - (1 << 32) if offset >> 31 else offset
        values = dict(
            code_frac=(10 * (frac + 2 * rate) + (armed["offset"] << 16)) & MASK32,
            code_rate=10 * rate & MASK32,
            car_freq=(self.registers[REG_HO_IF_TARGET]
                      + ((offset * self.registers[REG_HO_RATIO]) >> 32)) & MASK32,
            sec0=(bank.sec0 + (block * blocks + period) * armed["periods"]) % bank.sec_len)
        target_slot.start_handover(window + 2, values)
        self.ho_transfers += 1
        self._event(EV_HANDOVER, source, HO_TRANSFERRED, epoch, source, target)

    def _latch(self, index, words, argument, window):
        if (words[0] >> 8) & 0xFF or argument >> 1:
            return self._reject(index, words, REJ_PARAM, window)
        self.latch_schedule += 1
        if argument & 1:
            first = words[2] | words[3] << 32
            self._push_latch(first, words[4], self.latch_schedule, window)
        return None

    def _push_latch(self, time, period, schedule, window):
        # the sample of window T is stream sample T - 1
        self._push(time - FIRST_WINDOW_TIME, "latch", (time, period, schedule, window))

    def _latch_event(self, time, period, schedule, window):
        if schedule != self.latch_schedule:
            return
        self.latch_due[time] = self.latch_due.get(time, 0) | TRIGGER_COMMAND
        self.latch_times.append((time, window))
        if period:
            self._push_latch(time + period, period, schedule, window)

    def _pps_latches(self, total):
        regs = self.registers
        if not (regs[REG_LATCH_CTRL] & 1 and regs[REG_PPS_CTRL] & 1 and regs[REG_PPS_WIDTH]):
            return
        time = regs[REG_PPS_CMP_LO] | regs[REG_PPS_CMP_HI] << 32
        while time <= total:
            self._push(time - FIRST_WINDOW_TIME, "pps", time)
            if not regs[REG_PPS_PERIOD]:
                break
            time += regs[REG_PPS_PERIOD]

    def _take_latch(self, window):
        """Measurement records of every slot that processes the sample of the latch window."""
        time = window + FIRST_WINDOW_TIME
        flags = self.latch_due.pop(time)
        self.latch_count += 1
        for lane_index, lane in enumerate(self.lanes):
            for slot in lane.slots:
                if not slot.running:
                    continue
                channel = 8 * lane_index + slot.index
                state = slot.snapshot()
                self.measurements.append((time, channel, state))
                self._record(records.CLASS_MEASUREMENT, channel,
                             records.measurement(channel, state, flags, time), time)

    def register_values(self):
        """Counters at the end of a run, for the registers of the units built."""
        out = {}
        counters = self.composer.counters
        if "aiding" in self.units:
            out.update({REG_AID_TAKEN: counters.taken, REG_AID_LATE: counters.late,
                        REG_AID_RECOMPOSED: counters.recomposed, REG_AID_ORDER: counters.order,
                        REG_AID_FULL: counters.full, REG_AID_NOT_RUNNING: counters.not_running})
        if "handover" in self.units:
            out.update({REG_HO_TRANSFERS: self.ho_transfers, REG_HO_DISARMS: self.ho_disarms,
                        REG_HO_REJECT_RANGE: self.ho_rejects[REJ_RANGE],
                        REG_HO_REJECT_SOURCE: self.ho_rejects[REJ_HO_SOURCE],
                        REG_HO_REJECT_TARGET: self.ho_rejects[REJ_HO_TARGET]})
        out.update({REG_CTX_REJECT_INCOMPLETE: self.reject_counts[REJ_INCOMPLETE],
                    REG_CTX_REJECT_SHORT_CODE: self.reject_counts[REJ_SHORT_CODE],
                    REG_CTX_REJECT_MODE: self.reject_counts[REJ_MODE],
                    REG_CTX_REJECT_NONFINITE: self.reject_counts[REJ_NONFINITE]})
        if "latch" in self.units:
            out.update({REG_LATCH_COUNT: self.latch_count, REG_LATCH_OVERRUN: 0})
        return out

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
        self.dumps.setdefault(channel, []).append(dump)
        if self.integ.raw_enabled(channel, dump.gen):
            self._record(records.CLASS_RAW_DUMP, channel, records.raw_dump(channel, dump), epoch)
        item = self.integ.dump(channel, dump)
        result = None
        bank = self.filter_banks[channel][item.gen]
        if item.kind == 1:
            result = self.loop.update(item, reload_loop=self.reload_loop[channel][item.gen],
                                      kalman=bool(bank.get(0x00, 0) & 1))
            if result.lock_changed and self.loop_events:
                argument = result.closure | int(result.pll_lock) << 2 | int(result.fll_lock) << 3
                self._event(EV_LOCK, channel, argument, epoch,
                            result.cn0 | result.lock_metric << 16, result.freq_err)
        filtered = None
        if item.kind == 1 and bank.get(0x00, 0) & 1:
            filtered = self._filter_engine().update(item, bank,
                                                    self.reload_filter[channel][item.gen])
            if filtered.new_isolation:
                self._event(EV_ISOLATED, channel, filtered.fail_run, epoch)
        self._handover_epoch(dump, channel, epoch, epoch - FIRST_WINDOW_TIME)
        delay = self.compose_delay.get(channel, 0)
        if delay:
            self._push(epoch + delay, "compose",
                       (lane_index, dump, item, result, filtered, bank))
        else:
            self._compose(lane_index, dump, item, result, filtered, bank)

    def _compose(self, lane_index, dump, item, result, filtered, bank):
        channel = 8 * lane_index + dump.slot
        epoch = dump.epoch_time
        composed = self.composer.item(item, result, filtered)
        self.compositions.setdefault(channel, []).append(self.composer.state[channel].predicted)
        if item.kind == 1:
            self._record(records.CLASS_TRACKING, channel,
                         records.tracking(item, result, composed.words, composed.sat, filtered),
                         epoch)
            self.trace.append((channel, item, result, composed))
            if filtered is not None:
                self.filter_trace.append((channel, item, filtered, dict(bank)))
        window = max(epoch, self.now) + 1
        if composed.pending is not None:
            self._push(window, "update", (lane_index, dump.slot, composed.pending))
        if composed.done is not None:
            self._push(window, "done", (channel, composed.done, epoch))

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
        for offset, data in scenario.acq_writes:
            self.acq_regs[offset] = data
        self.acq_abort_times = list(scenario.acq_aborts)
        for address, data in scenario.reg_writes:
            if address in self.registers:
                self.registers[address] = data & MASK32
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
        self.drop_margin = scenario.drop_margin
        answered = 0
        for index, command in enumerate(scenario.commands):
            window = command.window + scenario.command_delay if command.window > 0 else 0
            if scenario.answer_time and window > 0:
                window = max(window, answered)
                answered = window + scenario.command_cost
                if command.words[0] & 0xFF == OP_AIDING:
                    answered += scenario.aid_answer
            self._push(window, "command", (index, command.words))
        if "latch" in self.units:
            self._pps_latches(total)

        self.compose_delay = dict(scenario.compose_delay)
        now = 0
        while now < total:
            self.now = now
            while self.events and self.events[0][0] <= now:
                window, _, kind, payload = heapq.heappop(self.events)
                if kind == "command":
                    self.execute(payload[0], payload[1], now)
                elif kind == "update":
                    lane_index, slot, update = payload
                    self.lanes[lane_index].update(slot, update)
                    self.updates.append((8 * lane_index + slot, now, update))
                elif kind == "done":
                    self._done(*payload)
                elif kind == "compose":
                    self._compose(*payload)
                elif kind == "latch":
                    self._latch_event(*payload)
                elif kind == "pps":
                    self.latch_due[payload] = self.latch_due.get(payload, 0) | TRIGGER_PPS
                    self.latch_times.append((payload, 0))
            limit = total
            if self.events:
                limit = min(limit, self.events[0][0])
            for lane in self.lanes:
                lane.now = now
                for slot in lane.slots:
                    slot.begin(now)
            if self.transfer_due is not None and self.transfer_due[1] == now:
                self._transfer()
            if now + FIRST_WINDOW_TIME in self.latch_due:
                self._take_latch(now)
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

        # items that still wait at the composer when the stream ends
        for _, _, kind, payload in sorted(self.events, key=lambda event: event[:2]):
            if kind == "compose":
                self._compose(*payload)
        self.total = total
        self._check_margins(total)
        if self.acq_searches:
            self._acq_records(streams[0])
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
        for channel, window in self.aid_windows:
            for epoch in self.epoch_windows.get(channel, []):
                assert abs(epoch - window) > COMMAND_MARGIN, \
                    f"AIDING of channel {channel} at {window} near its epoch {epoch}"
            for predicted in self.compositions.get(channel, []):
                assert abs(predicted - AID_WINDOW - window) > AID_MARGIN, \
                    f"AIDING of channel {channel} at {window} near the cut-off of {predicted}"
        for lane_index, lane in enumerate(self.lanes):
            for slot in lane.slots:
                channel = 8 * lane_index + slot.index
                for start in slot.start_phases:
                    for aided, window in self.aid_windows:
                        assert aided != channel or abs(window - start) > COMMAND_MARGIN, \
                            f"AIDING of channel {channel} at {window} near its start {start}"
        for channel, window, period, queue in self.composer.drop_log:
            for stamp, arrival in queue:
                stamp_age = window - AID_DROP - stamp
                arrival_age = window - period - AID_DROP - arrival
                old = min(stamp_age, arrival_age) > self.drop_margin
                young = min(stamp_age, arrival_age) < -self.drop_margin
                assert old or young, f"AIDING of channel {channel} at {window} near the " \
                    f"drop of the entry stamped {stamp} and taken at {arrival}"
        times = sorted(self.latch_times)
        for time, window in times:
            assert window == 0 or time - window > LATCH_MARGIN, \
                f"latch at {time} scheduled at {window}, too close"
            assert time < total, f"latch at {time} at the end of the stream"
        for (first, _), (second, _) in zip(times, times[1:]):
            assert second == first or second - first >= LATCH_GAP, \
                f"latches at {first} and {second} too close for the array to drain"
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
