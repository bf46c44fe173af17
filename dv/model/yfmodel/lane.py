import dataclasses
import heapq
import os
from dataclasses import dataclass, field

import numpy as np

from . import codes

MASK32 = (1 << 32) - 1
MASK64 = (1 << 64) - 1
NOISE_PERIOD = (1 << 15) - 1
NO_CHIP = 2

COS_TABLE = np.array([3, 1, -1, -3, -3, -1, 1, 3], dtype=np.int64)
SIN_TABLE = np.array([1, 3, 3, 1, -1, -3, -3, -1], dtype=np.int64)
CHIP_VALUE = np.array([1, -1, 0], dtype=np.int64)  # chip bit 0, chip bit 1, no chip

TAP_NAMES = ("ve", "e", "p", "l", "vl")

# dump flag bits, dump_flags_t packing
FLAG_LOADED = 1 << 10
FLAG_STEPPED = 1 << 9
FLAG_START = 1 << 8
FLAG_FLIP = 1 << 7
FLAG_FINAL = 1 << 6
FLAG_LATE = 1 << 5
FLAG_DROPPED = 1 << 4
FLAG_SAT = 1 << 3
FLAG_SET_B = 1 << 2
FLAG_BLOCK_END = 1 << 1
FLAG_INTERVAL_END = 1 << 0

# load report (valid, first, seq) as the slot stores it after a clear, and as a dump shows no load
CLEAR_REPORT = (False, True, 0)
NO_REPORT = (False, False, 0)

# commit flag bits
COMMIT_ENABLE = 1 << 0
COMMIT_RELOAD_NCO = 1 << 1
COMMIT_RELOAD_LOOP = 1 << 2
COMMIT_RELOAD_FILTER = 1 << 3
COMMIT_TIMED = 1 << 4

START_DELAY = 8  # windows from taking a start to the earliest start window
START_DELAY_MEM = 64  # the same for a memory code, which reads three code-memory words first


def _noise_table():
    out = np.zeros(NOISE_PERIOD, dtype=np.uint8)
    state = 0x7FFF
    for step in range(NOISE_PERIOD):
        out[step] = (state >> 14) & 1
        feedback = ((state >> 14) ^ (state >> 13)) & 1
        state = ((state << 1) | feedback) & 0x7FFF
    return out


NOISE_OUT = _noise_table()
NOISE_VALUE = 1 - 2 * NOISE_OUT.astype(np.int64)


def sext(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


_NIBBLE = np.arange(16, dtype=np.int64)
RAIL_I = np.tile(np.where(_NIBBLE > 7, _NIBBLE - 16, _NIBBLE), 16)  # by tdata byte
RAIL_Q = np.repeat(np.where(_NIBBLE > 7, _NIBBLE - 16, _NIBBLE), 16)


def sample_rails(tdata):
    """I and Q of tdata bytes ([3:0] I, [7:4] Q, two's complement)."""
    tdata = np.asarray(tdata)
    if tdata.dtype != np.uint8:
        tdata = (np.asarray(tdata, dtype=np.int64) & 0xFF).astype(np.uint8)
    return RAIL_I[tdata], RAIL_Q[tdata]


# SLOT CONFIG


@dataclass(frozen=True)
class SlotConfig:
    code_len: int
    code_num: int
    mem_src: bool
    boc: bool
    band: int
    g1: tuple
    g2: tuple
    taps: tuple
    blk_len: int
    int_len: int
    sec_len: int
    period0: int
    block0: int
    sec0: int
    car_freq: int
    car_rate: int
    code_rate: int
    code_frac: int
    car_phase: int

    @classmethod
    def from_bank(cls, bank):
        word = [bank.get(addr, 0) for addr in range(13)]
        code, taps_a, taps_b, frame = word[0], word[5], word[6], word[7]
        return cls(
            code_len=code & 0x3FFF,
            code_num=(code >> 14) & 0x3F,
            mem_src=bool((code >> 20) & 1),
            boc=bool((code >> 21) & 1),
            band=(code >> 22) & 1,
            g1=(word[1] & 0x3FFF, (word[1] >> 14) & 0xF, word[2] & 0x3FFF, (word[2] >> 14) & 0x3FFF),
            g2=(word[3] & 0x3FFF, (word[3] >> 14) & 0xF, word[4] & 0x3FFF, (word[4] >> 14) & 0x3FFF),
            taps=(sext(taps_a, 10), sext(taps_a >> 10, 10), sext(taps_a >> 20, 10),
                  sext(taps_b, 10), sext(taps_b >> 10, 10)),
            blk_len=frame & 0x1F,
            int_len=(frame >> 5) & 7,
            sec_len=(frame >> 8) & 0x7F,
            period0=(frame >> 15) & 0x1F,
            block0=(frame >> 20) & 7,
            sec0=(frame >> 23) & 0x7F,
            car_freq=word[8] & MASK32,
            car_rate=word[9] & MASK32,
            code_rate=word[10] & MASK32,
            code_frac=word[11] & MASK32,
            car_phase=word[12] & MASK32,
        )


# DUMP AND UPDATE RECORDS


@dataclass
class Dump:
    slot: int
    gen: int
    seq: int
    epoch_time: int
    samples: int
    period: int
    block: int
    sec: int
    flags: int
    car_freq: int
    code_rate: int
    car_phase: int
    code_frac: int
    sums: list  # VE, E, P, L, VL, noise as (i, q)
    load: tuple = (False, False, 0)  # load report of the interval: valid, first, seq

    def line(self):
        sums = " ".join(f"{value & MASK32:08x}" for pair in self.sums for value in pair)
        return (f"D {self.slot} {self.gen} {self.seq:x} {self.epoch_time:x} {self.samples:x} "
                f"{self.period:x} {self.block:x} {self.sec:x} {self.flags:03x} {self.car_freq:08x} "
                f"{self.code_rate:08x} {self.car_phase:016x} {self.code_frac:08x} {sums}")


@dataclass
class Update:
    gen: int
    target: int
    set_a: tuple  # car_freq, car_rate, code_rate, phase_step
    set_b: tuple = (0, 0, 0, 0)
    b_valid: bool = False
    b_stamp: int = 0
    cn0: int = 0  # for the measurement latch


@dataclass
class Commit:
    flags: int
    not_before: int
    taken: int  # window before which the lane took it

    @property
    def enable(self):
        return bool(self.flags & COMMIT_ENABLE)


# SLOT


@dataclass
class Slot:
    index: int
    lane: "Lane"
    banks: list = field(default_factory=lambda: [{}, {}])
    gen: int = 0
    running: bool = False
    start_at: int = None
    late_count: int = 0
    drop_count: int = 0
    cn0: int = 0

    def __post_init__(self):
        self.late_log = []
        self.nco_log = []  # (window, frequency word or None, rate, phase step) of each load
        self.start_phases = {}  # start window to the phase fraction it loaded
        self.handover = None  # target values of a hand-over start
        self.pending = None
        self.commit = None
        self.flip = None
        self.epoch_due = None
        self.reported_load = 0
        self.load_report = CLEAR_REPORT  # first load since the last clear

    # COMMANDS

    def write_param(self, bank, addr, data):
        self.banks[bank][addr & 0xFF] = data & MASK32

    def take_commit(self, commit):
        if self.running:
            self.commit = commit
        elif commit.enable and self.start_at is None:
            self.gen ^= 1
            # The lane takes the commit while the receiver time still shows the window before.
            delay = START_DELAY_MEM if (self.banks[self.gen].get(0, 0) >> 20) & 1 else START_DELAY
            earliest = commit.taken - 1 + delay
            start = earliest
            if commit.flags & COMMIT_TIMED:
                start = max(earliest, commit.not_before - self.lane.time_base)
            self.start_at = start

    def write_update(self, update):
        self.pending = update

    # CODE

    def _code(self, cfg):
        return self.lane.code_chips(cfg)

    def _extended_code(self):
        """History, current period and the head of the next period, NO_CHIP for none."""
        upcoming = self.code
        if self.flip is not None and self.flip.enable:
            upcoming = self._code(self.next_cfg)
        head = np.resize(upcoming, 2)
        return np.concatenate((self.history, self.code, head))

    # START AND EPOCH

    def begin(self, window):
        if self.start_at == window:
            self._start(window)
        if self.epoch_due == window:
            self._epoch(window)
            self.epoch_due = None

    def start_handover(self, window, values):
        """A hand-over start at window, with the words that the hand-over unit derived."""
        self.gen ^= 1
        self.start_at = window
        self.handover = values

    def _start(self, window):
        cfg = SlotConfig.from_bank(self.banks[self.gen])
        if self.handover is not None:
            cfg = dataclasses.replace(cfg, **self.handover)
            self.handover = None
        self.start_at = None
        self.running = True
        self.cfg = cfg
        self.code = self._code(cfg)
        self.history = np.full(2, NO_CHIP, dtype=np.uint8)
        self.phase = cfg.car_phase
        self.freq = cfg.car_freq << 32  # frequency word and its fraction
        self.rate = cfg.car_rate
        self.code_rate = cfg.code_rate
        self.chip = 0
        self.frac = cfg.code_frac
        self.noise = 0
        self.period, self.block, self.sec = cfg.period0, cfg.block0, cfg.sec0
        self.seq = 0
        self.cn0 = 0
        self.nco_log.append((window, cfg.car_freq, cfg.car_rate, None))
        self.start_phases[window] = cfg.car_phase
        self.first_epoch = True
        self.next_flags = FLAG_START
        self.pending = None
        self.commit = None
        self.flip = None
        self.load_report = CLEAR_REPORT
        self._clear_period()

    def drop(self, dump):
        """The dump buffer refused this slot's latest dump. An interval-end dump that was not a
        flip then leaves the load report as the dump carried it."""
        self.drop_count += 1
        if dump.flags & FLAG_INTERVAL_END and not dump.flags & FLAG_FLIP:
            self.load_report = dump.load

    def _clear_period(self):
        self.acc = [0] * 12
        self.samples = 0
        self.sat = False

    def _load_words(self, words):
        car_freq, car_rate, code_rate, phase_step = words
        self.freq = (car_freq & MASK32) << 32
        self.rate = car_rate & MASK32
        self.code_rate = code_rate & MASK32
        self.phase = (self.phase + sext(phase_step, 32)) & MASK64

    def _targets_epoch(self, pending):
        """0 when the update targets the current epoch, 1 when a later one, None to discard."""
        if pending is None or pending.gen != self.gen:
            return None
        ahead = (pending.target - self.seq) & 0xFFFF
        if ahead == 0:
            return 0
        return 1 if ahead < 0x8000 else None

    def _load_flags(self):
        """loaded and stepped of the epoch that ends the current period. A stop loads nothing,
        and a flip with reload NCO loads the bank's words in place of the set."""
        flip = self.flip
        if flip is not None and (not flip.enable or flip.flags & COMMIT_RELOAD_NCO):
            return 0
        if self._targets_epoch(self.pending) != 0:
            return 0
        pending = self.pending
        use_b = pending.b_valid and self.lane.time_base + self.epoch_due >= pending.b_stamp
        words = pending.set_b if use_b else pending.set_a
        return FLAG_LOADED | (FLAG_STEPPED if words[3] & MASK32 else 0)

    def _epoch(self, window):
        epoch_time = self.lane.time_base + window
        reported = self.reported_load
        pending, self.pending = self.pending, None
        target = self._targets_epoch(pending)
        match = target == 0
        if target == 1:
            self.pending = pending

        flip, self.flip = self.flip, None
        loads = match and not (flip is not None
                               and (not flip.enable or flip.flags & COMMIT_RELOAD_NCO))
        # The dump that ends here already carries the outcome, so an update may not arrive
        # between the dump and the load in the model.
        assert loads == bool(reported & FLAG_LOADED), \
            f"slot {self.index} load at {window} differs from its dump"
        if flip is not None and not flip.enable:
            self.gen ^= 1
            self.running = False
            self.pending = None
            return

        next_flags = 0
        if flip is not None and flip.flags & COMMIT_RELOAD_NCO:
            new = self.next_cfg
            self.freq = new.car_freq << 32
            self.rate = new.car_rate
            self.code_rate = new.code_rate
            self.nco_log.append((window, new.car_freq, new.car_rate, 0))
        elif match:
            use_b = pending.b_valid and epoch_time >= pending.b_stamp
            words = pending.set_b if use_b else pending.set_a
            self._load_words(words)
            self.cn0 = pending.cn0 & 0xFFFF
            self.nco_log.append((window, words[0] & MASK32, words[1] & MASK32, words[3]))
            if use_b:
                next_flags |= FLAG_SET_B
        elif not self.first_epoch:
            self.late_count += 1
            self.late_log.append(window)
            next_flags |= FLAG_LATE
        self.first_epoch = False

        self.history = np.concatenate((self.history, self.code))[-2:]
        if flip is not None:
            self.gen ^= 1
            self.cfg = self.next_cfg
            self.code = self._code(self.cfg)
            self.first_epoch = True
            self.pending = None
            self.period, self.block = 0, 0
            self.sec = (self.sec + 1) % self.cfg.sec_len
        else:
            cfg = self.cfg
            self.period += 1
            if self.period >= cfg.blk_len:
                self.period = 0
                self.block += 1
                if self.block >= cfg.int_len:
                    self.block = 0
            self.sec = (self.sec + 1) % cfg.sec_len

        commit = self.commit
        last = self.period == self.cfg.blk_len - 1 and self.block == self.cfg.int_len - 1
        if commit is not None and last:
            timed = commit.flags & COMMIT_TIMED
            if not timed or epoch_time >= commit.not_before:
                self.flip = commit
                self.commit = None
                self.next_cfg = SlotConfig.from_bank(self.banks[self.gen ^ 1])

        self.next_flags = next_flags
        self._clear_period()

    def snapshot(self):
        """Code and carrier state before the sample of the current window."""
        return dict(chip=self.chip, frac=self.frac, phase=self.phase, freq=self.freq >> 32,
                    cn0=self.cn0, gen=self.gen)

    # SAMPLES

    def samples_to_wrap(self):
        if self.code_rate == 0:
            return None
        need = ((self.cfg.code_len - self.chip) << 32) - self.frac
        return -(-need // self.code_rate)

    def next_wake(self, now):
        if self.start_at is not None and not self.running:
            return self.start_at
        if self.running and self.epoch_due is None:
            count = self.samples_to_wrap()
            if count is not None:
                return now + count
        return None

    def run(self, start, stop):
        """Process windows start to stop-1, return the dump if the period ends at stop."""
        if not self.running or stop <= start:
            return None
        count = stop - start
        wrap = self.samples_to_wrap()
        assert wrap is None or count <= wrap
        self._process(start, count)
        if wrap is not None and count == wrap:
            return self._dump(stop)
        return None

    def _process(self, start, count):
        cfg = self.cfg
        lane = self.lane
        index = np.arange(count, dtype=np.uint64)

        # carrier
        freq = np.uint64(self.freq) + index * np.uint64(sext(self.rate, 32) & MASK64)
        word = (freq >> np.uint64(32)).astype(np.uint32).view(np.int32).astype(np.int64)
        steps = np.cumsum(word)
        offsets = np.concatenate((np.zeros(1, dtype=np.int64), steps[:-1]))
        phase = np.uint64(self.phase) + offsets.astype(np.uint64)
        table = ((phase >> np.uint64(29)) & np.uint64(7)).astype(np.int64)
        cos, sin = COS_TABLE[table], SIN_TABLE[table]

        # wipe-off
        rail_i, rail_q = lane.rails[cfg.band]
        xi = rail_i[start:start + count]
        xq = rail_q[start:start + count]
        wi = xi * cos + xq * sin
        wq = xq * cos - xi * sin

        # code phase
        position = self.frac + index.astype(np.int64) * self.code_rate
        chip = self.chip + (position >> 32)
        top = (position & MASK32) >> 24
        extended = self._extended_code()
        values = []
        for offset in cfg.taps:
            u = top + offset
            value = CHIP_VALUE[extended[chip + (u >> 8) + 2]]
            if cfg.boc:
                value = value * (1 - 2 * ((u >> 7) & 1))
            values.append(value)
        noise = NOISE_VALUE[(self.noise + chip - self.chip) % NOISE_PERIOD]
        values.append(values[2] * noise)

        # accumulate
        for tap, value in enumerate(values):
            for rail, wiped in enumerate((wi, wq)):
                slot = 2 * tap + rail
                self.acc[slot], saturated = lane.accumulate(self.acc[slot], value * wiped)
                self.sat |= saturated

        # advance
        self.phase = (self.phase + int(steps[-1])) & MASK64
        self.freq = (self.freq + count * sext(self.rate, 32)) & MASK64
        end = self.frac + count * self.code_rate
        advanced = end >> 32
        self.frac = end & MASK32
        self.chip += advanced
        self.noise = (self.noise + advanced) % NOISE_PERIOD
        self.samples += count

    # The model drains its dump buffer at once, so no dump is dropped. With a full buffer the lane
    # drops an ordinary dump and counts it, but it keeps a final dump and delivers it after the
    # buffered one, so the model's final dump is right in both cases.
    def _dump(self, stop):
        self.chip = 0
        self.seq = (self.seq + 1) & 0xFFFF
        self.epoch_due = stop
        cfg = self.cfg
        flags = self.next_flags
        if self.flip is not None:
            flags |= FLAG_FLIP
            if not self.flip.enable:
                flags |= FLAG_FINAL
        if self.sat:
            flags |= FLAG_SAT
        if self.period == cfg.blk_len - 1:
            flags |= FLAG_BLOCK_END
            if self.block == cfg.int_len - 1:
                flags |= FLAG_INTERVAL_END
        sums = [(self.acc[2 * tap], self.acc[2 * tap + 1]) for tap in range(6)]
        self.reported_load = self._load_flags()
        flags |= self.reported_load

        # load report, kept in the slot and so repeated whether or not a dump is dropped
        # While no set is loaded, the stored first bit says that no epoch has passed since the
        # clear. The clear at an interval end assumes delivery, and drop() undoes it.
        valid, first, seq = self.load_report
        if not valid and self.reported_load & FLAG_LOADED:
            valid, seq = True, self.seq
        report = (True, first, seq) if valid else NO_REPORT
        self.load_report = CLEAR_REPORT if flags & (FLAG_FLIP | FLAG_INTERVAL_END) else report
        return Dump(
            slot=self.index,
            gen=self.gen,
            seq=self.seq,
            epoch_time=self.lane.time_base + stop,
            samples=self.samples & 0xFFFFF,
            period=self.period,
            block=self.block,
            sec=self.sec,
            flags=flags,
            car_freq=self.freq >> 32,
            code_rate=self.code_rate,
            car_phase=self.phase,
            code_frac=self.frac,
            sums=sums,
            load=report,
        )


# LANE


class Lane:
    def __init__(self, acc_width, time_base, l1, l5, memory=None):
        self.acc_width = acc_width
        self.acc_max = (1 << (acc_width - 1)) - 1
        self.acc_min = -(1 << (acc_width - 1))
        self.time_base = time_base
        self.rails = (sample_rails(l1), sample_rails(l5))
        self.windows = len(l1)
        self.memory = dict(memory or {})
        self.slots = [Slot(index, self) for index in range(8)]
        self.now = 0
        self._code_cache = {}

    def code_chips(self, cfg):
        if cfg.mem_src:
            key = ("memory", cfg.code_num, cfg.code_len)
        else:
            key = ("gold", cfg.g1, cfg.g2, cfg.code_len)
        if key not in self._code_cache:
            if cfg.mem_src:
                chips = codes.memory_chips(self.memory, cfg.code_num, cfg.code_len)
            else:
                chips = codes.gold_chips(cfg.g1, cfg.g2, cfg.code_len)
            self._code_cache[key] = chips.astype(np.uint8)
        return self._code_cache[key]

    def accumulate(self, acc, values):
        totals = acc + np.cumsum(values)
        if totals.size == 0:
            return acc, False
        low, high = self.acc_min, self.acc_max
        outside = (totals < low) | (totals > high)
        if not outside.any():
            return int(totals[-1]), False
        first = int(np.argmax(outside))
        total = min(max(int(totals[first]), low), high)
        for value in values[first + 1:].tolist():
            total = min(max(total + value, low), high)
        return total, True

    # EVENTS, APPLIED BEFORE WINDOW self.now

    def write_memory(self, addr, data):
        self.memory[addr] = data & MASK32
        self._code_cache.clear()

    def write_param(self, slot, bank, addr, data):
        self.slots[slot].write_param(bank, addr, data)

    def commit(self, slot, flags, not_before):
        self.slots[slot].take_commit(Commit(flags, not_before, self.now))

    def update(self, slot, update):
        self.slots[slot].write_update(update)

    # TIME

    def advance(self, limit):
        """Run from self.now towards limit, stopping at the first start or epoch."""
        for slot in self.slots:
            slot.begin(self.now)
        stop = limit
        for slot in self.slots:
            wake = slot.next_wake(self.now)
            if wake is not None and self.now < wake < stop:
                stop = wake
        dumps = []
        for slot in self.slots:
            dump = slot.run(self.now, stop)
            if dump is not None:
                dumps.append(dump)
        self.now = stop
        return dumps


# CASE RUNNER


class LaneRun:
    """Drives a lane model from an event list, the way the lane testbench drives the lane."""

    def __init__(self, acc_width, time_base, l1, l5):
        self.acc_width = acc_width
        self.time_base = time_base
        self.l1 = np.asarray(l1, dtype=np.uint8)
        self.l5 = np.asarray(l5, dtype=np.uint8)
        self.memory = {}
        self.events = []  # (window, order, line, action)
        self.order = 0
        self.dumps = []
        self.on_dump = None
        self.lane = None

    # STIMULUS

    def write_memory(self, addr, data):
        self.memory[addr] = data & MASK32

    def _push(self, window, line, action):
        if self.lane is not None:
            assert window >= self.lane.now, "event scheduled in the past"
        self.order += 1
        heapq.heappush(self.events, (window, self.order, line, action))

    def param(self, window, slot, bank, addr, data):
        line = f"P {window:x} {slot} {bank} {addr:x} {data & MASK32:x}"
        self._push(window, line, lambda lane: lane.write_param(slot, bank, addr, data))

    def params(self, window, slot, bank, words):
        for addr in sorted(words):
            self.param(window, slot, bank, addr, words[addr])

    def commit(self, window, slot, flags, not_before=0):
        line = f"C {window:x} {slot} {flags:x} {not_before:x}"
        self._push(window, line, lambda lane: lane.commit(slot, flags, not_before))

    def update(self, window, slot, update):
        a, b = update.set_a, update.set_b
        words = " ".join(f"{value & MASK32:x}" for value in (*a, *b))
        line = (f"U {window:x} {slot} {update.gen} {update.target & 0xFFFF:x} {words} "
                f"{int(update.b_valid)} {update.b_stamp:x}")
        self._push(window, line, lambda lane: lane.update(slot, update))

    # RUN

    def run(self, windows):
        """Run the model over the whole sample stream, then cut the case at or after `windows`
        where no slot is within two windows of an epoch, so the end of the stream never
        meets a dump."""
        self.lane = lane = Lane(self.acc_width, self.time_base, self.l1, self.l5, self.memory)
        total = len(self.l1)
        applied = []
        while lane.now < total:
            while self.events and self.events[0][0] == lane.now:
                event = heapq.heappop(self.events)
                event[3](lane)
                applied.append(event)
            limit = total
            if self.events:
                limit = min(limit, self.events[0][0])
            for dump in lane.advance(limit):
                self.dumps.append(dump)
                if self.on_dump is not None:
                    self.on_dump(self, dump)
        applied.extend(self.events)
        self.applied = sorted(applied)

        self._check_margins()
        busy = set()
        for dump in self.dumps:
            epoch = dump.epoch_time - self.time_base
            busy.update(range(epoch - 2, epoch + 3))
        end = windows
        while end in busy:
            end += 1
        assert end <= total, "sample stream too short for the case end"
        self.end = end
        return end

    def _check_margins(self):
        """Commits and updates must not land within two windows of their slot's epoch, where the
        outcome would depend on pipeline timing that the case does not mean to test."""
        epochs = {}
        for dump in self.dumps:
            epochs.setdefault(dump.slot, set()).add(dump.epoch_time - self.time_base)
        for window, _, line, _ in self.applied:
            fields = line.split()
            if fields[0] in ("C", "U"):
                near = epochs.get(int(fields[2]), set()) & set(range(window - 2, window + 3))
                assert not near, f"event too close to an epoch: {line}"

    def late_counts(self):
        return [sum(1 for window in slot.late_log if window < self.end) for slot in self.lane.slots]

    # FILES

    def write(self, out_dir, comment=""):
        os.makedirs(out_dir, exist_ok=True)
        end = self.end
        by_window = {}
        for window, _, line, _ in self.applied:
            if window < end:
                by_window.setdefault(window, []).append(line)
        with open(os.path.join(out_dir, "stim.txt"), "w") as stim:
            if comment:
                stim.write(f"# {comment}\n")
            stim.write(f"T {self.time_base:x}\n")
            for addr in sorted(self.memory):
                stim.write(f"M {addr:x} {self.memory[addr]:x}\n")
            for window in range(end):
                for line in by_window.get(window, ()):
                    stim.write(line + "\n")
                stim.write(f"S {window:x} {int(self.l1[window]):02x} {int(self.l5[window]):02x}\n")
        dumps = [dump for dump in self.dumps if dump.epoch_time - self.time_base < end]
        dumps.sort(key=lambda dump: (dump.epoch_time, dump.slot))
        with open(os.path.join(out_dir, "expect.txt"), "w") as expect:
            if comment:
                expect.write(f"# {comment}\n")
            for dump in dumps:
                expect.write(dump.line() + "\n")
            for slot, late in enumerate(self.late_counts()):
                expect.write(f"L {slot} {late:x} {self.lane.slots[slot].drop_count:x}\n")
        return dumps
