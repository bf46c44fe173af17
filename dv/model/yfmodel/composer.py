from dataclasses import dataclass

from .lane import FLAG_FINAL, FLAG_START, Update

DONE_COMMIT = 0
DONE_START = 1
DONE_STOP = 2


def signed32(value):
    value &= 0xFFFFFFFF
    return value - (1 << 32) if value >> 31 else value


def sat32(value):
    return max(-(1 << 31), min((1 << 31) - 1, value))


def fits(value, bits):
    return -(1 << (bits - 1)) <= value < 1 << (bits - 1)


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


@dataclass
class Composed:
    pending: Update  # None for a final item
    sat: bool
    done: int  # DONE_* or None
    words: tuple = (0, 0, 0, 0)  # set A as composed, also for a final item


class Composer:
    """NCO word composer of every channel, one item in, the pending update for its next epoch out."""

    def __init__(self, channels=128):
        self.banks = [[{}, {}] for _ in range(channels)]
        self.state = [ComposerState() for _ in range(channels)]

    def write_param(self, channel, bank, addr, data):
        self.banks[channel][bank][addr & 0xFF] = data & 0xFFFFFFFF

    def item(self, item, result=None, filtered=None):
        words = self.banks[item.channel][item.gen]

        def word(addr):
            return words.get(addr, 0)

        ctrl = word(0x00)
        car_if, code_nom = signed32(word(0x01)), signed32(word(0x02))
        ratio = word(0x03)
        state = self.state[item.channel]

        # completion
        start = bool(item.dflags & FLAG_START) or not state.active
        reconfigure = state.active and item.gen != state.gen
        capture = start or (reconfigure and bool(ctrl & 2))

        # loop outputs and aiding
        if capture:
            state.loop_car = state.loop_code = state.filter_car = 0
            state.kalman = False
        kalman = item.kind == 1 and filtered is not None and filtered.kalman
        if kalman:
            state.filter_car += signed32(filtered.freq_step)
        elif item.kind == 1:
            if state.kalman:
                state.filter_car += (state.loop_car - result.car_corr) * (1 << 16)
            state.loop_car, state.loop_code = result.car_corr, result.code_corr
        if item.kind == 1:
            state.kalman = kalman
        assert fits(state.filter_car, 50), f"channel {item.channel} Fk out of its 50 bits"
        doppler = 0

        # code Doppler
        carrier_aid = doppler + (state.loop_car << 16) + state.filter_car if ctrl & 1 else doppler
        code_doppler = (sat32(carrier_aid >> 8) * ratio) >> 24

        # capture
        if capture:
            state.base_car = (signed32(item.car_freq) - car_if) * (1 << 16) - doppler
            state.base_code = (signed32(item.code_rate) - code_nom) * (1 << 16) - code_doppler
            state.residue_car = state.residue_code = 0

        # sums
        total_car = (car_if << 16) + doppler + state.base_car + (state.loop_car << 16) \
            + state.filter_car + state.residue_car
        total_code = (code_nom << 16) + code_doppler + state.base_code + (state.loop_code << 16) \
            + state.residue_code

        # saturation and residue
        car_word, state.residue_car, car_sat = self._word(
            total_car, signed32(word(0x04)), signed32(word(0x05)))
        code_word, state.residue_code, code_sat = self._word(
            total_code, signed32(word(0x06)), signed32(word(0x07)))

        # write-back
        final = bool(item.dflags & FLAG_FINAL)
        state.gen = item.gen
        state.active = not final

        done = None
        if final:
            done = DONE_STOP
        elif start:
            done = DONE_START
        elif reconfigure:
            done = DONE_COMMIT
        phase_step = filtered.phase_step & 0xFFFFFFFF if kalman else 0
        set_a = (car_word & 0xFFFFFFFF, word(0x08), code_word & 0xFFFFFFFF, phase_step)
        pending = None
        if not final:
            pending = Update(item.gen, (item.seq + 1) & 0xFFFF, set_a)
        return Composed(pending, car_sat or code_sat, done, set_a)

    @staticmethod
    def _word(total, low, high):
        if total < low * (1 << 16):
            return low, 0, True
        if total >= (high + 1) * (1 << 16):
            return high, 0, True
        return total >> 16, total & 0xFFFF, False
