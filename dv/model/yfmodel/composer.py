import copy
from dataclasses import dataclass, field

from .lane import FLAG_FINAL, FLAG_START, Update

DONE_COMMIT = 0
DONE_START = 1
DONE_STOP = 2

AID_WINDOW = 64  # prediction error of the epoch time, windows
AID_DROP = 128  # age of the stamp, and of the arrival beyond PERIOD, for a take to drop behind it
FK_BITS = 50  # width of the sum of filter frequency steps
AID_DEPTH = 4

AID_OK = 0
AID_NOT_RUNNING = 0x0C
AID_ORDER = 0x07
AID_FULL = 0x08


def signed32(value):
    value &= 0xFFFFFFFF
    return value - (1 << 32) if value >> 31 else value


def sat32(value):
    return max(-(1 << 31), min((1 << 31) - 1, value))


def clamp_signed(value, bits):
    return max(-(1 << (bits - 1)), min((1 << (bits - 1)) - 1, value))


@dataclass
class AidEntry:
    rate: int  # rr, signed, 2^-10 m/s
    accel: int  # acc, signed, 2^-16 m/s^2
    stamp: int
    arrival: int
    counted: bool = False  # seen by a composition, which decided whether it is late
    log: list = None  # its row of the aiding log


@dataclass
class AidCounters:
    taken: int = 0
    late: int = 0
    recomposed: int = 0
    order: int = 0
    full: int = 0
    not_running: int = 0


@dataclass
class ComposerState:
    base_car: int = 0  # Bc, 2^-48
    base_code: int = 0  # Bk, 2^-48
    loop_car: int = 0  # Lc
    loop_code: int = 0  # Lk
    residue_car: int = 0
    residue_code: int = 0
    filter_car: int = 0  # Fk, 2^-48
    kalman: bool = False  # kal
    gen: int = 0
    active: bool = False
    cn0: int = 0
    queue: list = field(default_factory=list)  # Q, AidEntry in stamp order
    ref: int = 0  # Dr, 2^-48
    aided: bool = False
    predicted: int = 0  # P
    epoch: int = 0  # E


@dataclass
class Composed:
    pending: Update  # None for a final item
    sat: bool
    done: int  # DONE_* or None
    words: tuple = (0, 0, 0, 0)  # set A as composed, also for a final item
    set_b: tuple = None  # set B words when set B has an entry


class Composer:
    """NCO word composer of every channel, one item in, the pending update for its next epoch out.
    Each channel keeps the state its latest item found, so that an aiding entry can recompose
    that item."""

    def __init__(self, channels=128):
        self.banks = [[{}, {}] for _ in range(channels)]
        self.state = [ComposerState() for _ in range(channels)]
        self.latest = [None] * channels  # (state found, item, result, filtered)
        self.counters = AidCounters()
        self.aid_log = []  # [channel, arrival, answer, late, recomposed] of every AIDING
        # (channel, arrival, PERIOD, [(stamp, arrival) of Q]) at every take of a running channel
        self.drop_log = []
        # the commit that made the bank's generation reloads the NCO or the loop
        self.recapture = [[False, False] for _ in range(channels)]
        self.kalman_bank = [[False, False] for _ in range(channels)]  # filter CTRL[0]

    def write_param(self, channel, bank, addr, data):
        self.banks[channel][bank][addr & 0xFF] = data & 0xFFFFFFFF

    def item(self, item, result=None, filtered=None):
        """Compose an item from the entries that arrived by its epoch. Entries that arrived after
        the epoch and are visible to it then recompose it, and the item's pending update is the
        recomposition's, while its record keeps the composition's words."""
        channel = item.channel
        state = self.state[channel]
        # a recomposition takes Q as it is then, so the state it starts from keeps none
        queue, state.queue = state.queue, []
        self.latest[channel] = (copy.deepcopy(state), item, result, filtered)
        state.queue = queue
        composed = self._compose(state, item, result, filtered)
        if any(entry.arrival > state.epoch and state.predicted - entry.arrival > AID_WINDOW
               for entry in state.queue):
            composed.pending = self._recompose(channel)
        return composed

    def _recompose(self, channel):
        found, item, result, filtered = self.latest[channel]
        recomposed = copy.deepcopy(found)
        recomposed.queue = list(self.state[channel].queue)
        pending = self._compose(recomposed, item, result, filtered, every=True).pending
        self.state[channel] = recomposed
        return pending

    # AIDING

    def aiding(self, channel, rate, accel, stamp, arrival, running, period):
        """An AIDING command taken at receiver time arrival, with the lane's running flag of the
        channel's slot and the PERIOD that its generation bit selects then: the answer, and the
        pending update of a recomposition or None."""
        state = self.state[channel]
        counters = self.counters

        # drop the entries older than the newest one that is old by stamp and by arrival, for a
        # running channel only
        if running:
            self.drop_log.append((channel, arrival, period,
                                  [(entry.stamp, entry.arrival) for entry in state.queue]))
            old = [index for index, entry in enumerate(state.queue)
                   if entry.stamp < arrival - AID_DROP
                   and entry.arrival < arrival - period - AID_DROP]
            if old:
                state.queue = state.queue[old[-1]:]

        # checks
        if not running:
            counters.not_running += 1
            self.aid_log.append([channel, arrival, AID_NOT_RUNNING, False, False])
            return AID_NOT_RUNNING, None
        if state.queue and stamp <= state.queue[-1].stamp + AID_WINDOW:
            counters.order += 1
            self.aid_log.append([channel, arrival, AID_ORDER, False, False])
            return AID_ORDER, None
        if len(state.queue) >= AID_DEPTH:
            counters.full += 1
            self.aid_log.append([channel, arrival, AID_FULL, False, False])
            return AID_FULL, None

        # append, and recompose the latest item when it is of the present run and the entry is
        # visible to it
        recompose = state.active and state.predicted - arrival > AID_WINDOW
        row = [channel, arrival, AID_OK, False, recompose]
        self.aid_log.append(row)
        entry = AidEntry(rate, accel, stamp, arrival, log=row)
        counters.taken += 1
        state.queue.append(entry)
        if not recompose:
            return AID_OK, None
        counters.recomposed += 1
        return AID_OK, self._recompose(channel)

    @staticmethod
    def _seen(entry, predicted, epoch, every):
        return predicted - entry.arrival > AID_WINDOW and (every or entry.arrival <= epoch)

    def _select(self, queue, predicted, epoch, every):
        seen = [index for index, entry in enumerate(queue)
                if self._seen(entry, predicted, epoch, every)]
        set_a = None
        for index in seen:
            if predicted - queue[index].stamp > AID_WINDOW:
                set_a = index
        if set_a is None:
            return None, None
        set_b = set_a + 1 if set_a + 1 in seen else None
        return set_a, set_b

    @staticmethod
    def _doppler(entry, words, predicted):
        aid_scale, acc_scale = words.get(0x09, 0), words.get(0x0A, 0)
        start = (-signed32(entry.rate) * aid_scale) >> 17
        rate = sat32((-signed32(entry.accel) * acc_scale) >> 26)
        elapsed = clamp_signed(predicted - entry.stamp, 32)
        return start + ((rate * elapsed) >> 16), rate

    # COMPOSITION

    def _compose(self, state, item, result, filtered, every=False):
        """A composition, or with every set a recomposition, which sees the entries that arrived
        after the epoch too."""
        words = self.banks[item.channel][item.gen]

        def word(addr):
            return words.get(addr, 0)

        ctrl = word(0x00)
        car_if, code_nom = signed32(word(0x01)), signed32(word(0x02))
        ratio = word(0x03)

        # completion
        start = bool(item.dflags & FLAG_START) or not state.active
        reconfigure = state.active and item.gen != state.gen
        capture = start or (reconfigure and self.recapture[item.channel][item.gen])

        # loop outputs
        if capture:
            state.loop_car = state.loop_code = state.filter_car = 0
            state.kalman = False
        kalman = item.kind == 1 and filtered is not None and filtered.kalman
        filter_car = state.filter_car
        if kalman:
            filter_car += signed32(filtered.freq_step)
            state.loop_code = 0
        elif item.kind == 1:
            if state.kalman:
                filter_car += (state.loop_car - result.car_corr) * (1 << 16)
            state.loop_car, state.loop_code = result.car_corr, result.code_corr
        if self.kalman_bank[item.channel][item.gen]:
            state.loop_code = 0
        state.filter_car = clamp_signed(filter_car, FK_BITS)
        filter_sat = state.filter_car != filter_car
        if item.kind == 1:
            state.kalman = kalman
            state.cn0 = result.cn0 & 0xFFFF
        elif start:
            state.cn0 = 0

        # aiding
        predicted = item.epoch_time + word(0x0B)
        index_a, index_b = self._select(state.queue, predicted, item.epoch_time, every)
        entry_a = state.queue[index_a] if index_a is not None else None
        entry_b = state.queue[index_b] if index_b is not None else None
        doppler_a = doppler_b = 0
        rate_a = rate_b = 0
        if entry_a is not None:
            doppler_a, rate_a = self._doppler(entry_a, words, predicted)
            if capture or not state.aided:
                state.ref = doppler_a
            doppler_a -= state.ref
        if entry_b is not None:
            doppler_b, rate_b = self._doppler(entry_b, words, predicted)
            doppler_b -= state.ref
        state.aided = entry_a is not None

        # late count, at the first composition that sees the entry
        for entry in state.queue:
            if not entry.counted and self._seen(entry, predicted, item.epoch_time, every):
                entry.counted = True
                if entry.stamp <= item.epoch_time:
                    self.counters.late += 1
                    if entry.log is not None:
                        entry.log[3] = True

        # code Doppler
        def code_doppler(aid):
            total = aid + (state.loop_car << 16) + state.filter_car if ctrl & 1 else aid
            return (sat32(total >> 8) * ratio) >> 24

        code_a = code_doppler(doppler_a)
        code_b = code_doppler(doppler_b)

        # capture
        if capture:
            state.base_car = (signed32(item.car_freq) - car_if) * (1 << 16)
            state.base_code = (signed32(item.code_rate) - code_nom) * (1 << 16)
            state.residue_car = state.residue_code = 0

        # sums, saturation and residue
        def words_of(aid, code_aid):
            total_car = (car_if << 16) + aid + state.base_car + (state.loop_car << 16) \
                + state.filter_car + state.residue_car
            total_code = (code_nom << 16) + code_aid + state.base_code \
                + (state.loop_code << 16) + state.residue_code
            car = self._word(total_car, signed32(word(0x04)), signed32(word(0x05)))
            code = self._word(total_code, signed32(word(0x06)), signed32(word(0x07)))
            return car, code

        (car_word, residue_car, car_sat), (code_word, residue_code, code_sat) = \
            words_of(doppler_a, code_a)
        sat = car_sat or code_sat or filter_sat
        phase_step = filtered.phase_step & 0xFFFFFFFF if kalman else 0
        set_a = (car_word & 0xFFFFFFFF, rate_a & 0xFFFFFFFF if entry_a else word(0x08),
                 code_word & 0xFFFFFFFF, phase_step)
        set_b = None
        if entry_b is not None:
            (car_b, _, car_b_sat), (code_b_word, _, code_b_sat) = words_of(doppler_b, code_b)
            sat = sat or car_b_sat or code_b_sat
            set_b = (car_b & 0xFFFFFFFF, rate_b & 0xFFFFFFFF, code_b_word & 0xFFFFFFFF,
                     phase_step)
        state.residue_car, state.residue_code = residue_car, residue_code

        # write-back
        final = bool(item.dflags & FLAG_FINAL)
        state.gen = item.gen
        state.active = not final
        state.predicted = predicted
        state.epoch = item.epoch_time
        if final:
            state.queue = []

        done = None
        if final:
            done = DONE_STOP
        elif start:
            done = DONE_START
        elif reconfigure:
            done = DONE_COMMIT
        pending = None
        if not final:
            pending = Update(item.gen, (item.seq + 1) & 0xFFFF, set_a,
                             set_b or (0, 0, 0, 0), set_b is not None,
                             entry_b.stamp if entry_b is not None else 0, state.cn0)
        return Composed(pending, sat, done, set_a, set_b)

    @staticmethod
    def _word(total, low, high):
        if total < low * (1 << 16):
            return low, 0, True
        if total >= (high + 1) * (1 << 16):
            return high, 0, True
        return total >> 16, total & 0xFFFF, False
