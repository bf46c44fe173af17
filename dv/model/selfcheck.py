#!/usr/bin/env python3
import argparse
import math
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import lane_cases  # noqa: E402
from yfmodel import block, codes, composer, integ, kalman, lane, loop, records, signal  # noqa: E402

MASK32 = lane.MASK32
MASK64 = lane.MASK64

results = []


def check(passed, name):
    results.append((bool(passed), name))


# CODES


def check_codes():
    ca = [codes.ca_code(prn) for prn in range(1, 33)]
    for prn, chips in enumerate(ca, start=1):
        check(codes.first_chips_octal(chips) == codes.CA_FIRST_CHIPS_OCTAL[prn - 1],
              f"C/A PRN {prn} first ten chips")

    # Gold bounds: every periodic cross-correlation and off-peak autocorrelation is -65, -1 or 63
    allowed = {-65, -1, 63}
    for first in range(32):
        for second in range(first, 32):
            values = codes.periodic_cross_correlation(ca[first], ca[second])
            if first == second:
                check(values[0] == 1023, f"C/A PRN {first + 1} autocorrelation peak")
                values = values[1:]
            check(set(np.unique(values).tolist()) <= allowed,
                  f"C/A PRN {first + 1} x {second + 1} Gold bound")

    # L5: XA short cycle and balance of the typed-in XB states
    xa = codes.lfsr_sequence(codes.L5_XA_MASK, 13, 0x1FFF, codes.L5_XA_RELOAD, codes.L5_LENGTH)
    check(np.array_equal(xa[8190:], xa[:2040]), "L5 XA reload after 8,190 chips")
    free = codes.lfsr_sequence(codes.L5_XA_MASK, 13, 0x1FFF, 0, 8191 * 2)
    check(np.array_equal(free[:8191], free[8191:]) and free[:8191].sum() == 4096,
          "L5 XA maximal length without reload")
    for component, table in (("I", codes.L5_XB_INIT_I), ("Q", codes.L5_XB_INIT_Q)):
        for prn in table:
            chips = codes.l5_code(prn, component)
            ones = int(chips.sum())
            check(4900 < ones < 5330, f"L5 {component} PRN {prn} balance")
    cross = codes.periodic_cross_correlation(codes.l5_code(1, "I"), codes.l5_code(1, "Q"))
    check(np.abs(cross).max() < 500, "L5 I and Q PRN 1 cross-correlation")

    # secondary codes and memory packing
    check(len(codes.NH10) == 10 and len(codes.NH20) == 20 and len(codes.CS25) == 25,
          "secondary code lengths")
    chips = codes.e1_like_code(4)
    memory = {320 * 7 + index: value for index, value in enumerate(codes.chips_to_words(chips))}
    check(np.array_equal(codes.memory_chips(memory, 7, len(chips)), chips), "memory code packing")
    check(not np.array_equal(codes.e1_like_code(4), codes.e1_like_code(5)), "memory codes differ")


# LANE NCO INVARIANTS


def lane_words(run, slot):
    """Start words of a slot from the events of its first start."""
    bank = {}
    for _, _, line, _ in run.applied:
        fields = line.split()
        if fields[0] == "P" and int(fields[2]) == slot:
            bank[int(fields[4], 16)] = int(fields[5], 16)
    return bank


def check_nco(run, name):
    """Replay every slot's NCOs per sample with Python integers and compare every dump: the
    accumulated phase must equal the start phase plus the exact sum of all frequency words
    and loaded phase steps."""
    for slot in range(8):
        bank = lane_words(run, slot)
        updates = {}
        for _, _, line, _ in run.applied:
            fields = line.split()
            if fields[0] == "U" and int(fields[2]) == slot:
                updates[int(fields[4], 16)] = [int(value, 16) for value in fields[5:15]]
        code_len = bank[0x00] & 0x3FFF
        freq = bank[0x08] << 32
        rate = lane.sext(bank[0x09], 32)
        code_rate = bank[0x0A]
        frac = bank[0x0B]
        phase = bank[0x0C]
        dumps = [dump for dump in run.dumps if dump.slot == slot]
        good = bool(dumps)
        for index, dump in enumerate(dumps):
            count = dump.samples
            for _ in range(count):
                phase = (phase + lane.sext(freq >> 32, 32)) & MASK64
                freq = (freq + rate) & MASK64
            total = frac + count * code_rate
            minimal = frac + (count - 1) * code_rate < (code_len << 32) <= total
            good &= minimal and dump.car_phase == phase and dump.car_freq == freq >> 32
            good &= dump.code_frac == total - (code_len << 32) and dump.code_rate == code_rate
            frac = total & MASK32
            following = dumps[index + 1] if index + 1 < len(dumps) else None
            words = updates.get(dump.seq)
            if following is None or words is None or following.flags & lane.FLAG_LATE:
                continue
            use_b = bool(following.flags & lane.FLAG_SET_B)
            car_freq, car_rate, new_code_rate, step = words[4:8] if use_b else words[0:4]
            freq = car_freq << 32
            rate = lane.sext(car_rate, 32)
            code_rate = new_code_rate
            phase = (phase + lane.sext(step, 32)) & MASK64
        check(good, f"{name} slot {slot} NCO replay over {len(dumps)} dumps")


# CORRELATION PEAK


def check_peak():
    """Prompt taps at offsets around a noiseless signal: the prompt power peaks at the true
    code phase, early and late are symmetric, and the 3-level carrier table agrees with a
    float64 correlation of the same samples."""
    prn = 3
    code_len = 255
    chips = codes.gold_chips(*codes.ca_generators(prn), code_len)
    code_rate = lane_cases.word(0.2371)  # not a simple fraction, so every tap offset shows
    car_freq = lane_cases.word(0.0123)
    offsets = [-96, -64, -32, 0, 32, 64, 96, 0]
    start = 16
    plans = {}
    for slot, offset in enumerate(offsets):
        plans[slot] = lane_cases.Plan(codes.ca_lane_words(prn, code_len), chips, code_rate,
                                      car_freq, taps=(-256, -128, offset, 128, 256),
                                      code_frac=0x3A5C_1234)
    source = plans[0].source(start, amplitude=5.0, phase_error=0.3)
    windows = 3 * 1076 + 200
    l1 = signal.band_stream([source], windows + 64, 0.0, 1.0)
    run = lane.LaneRun(24, 0, l1, np.zeros_like(l1))
    lane_cases.start_all(run, plans, {slot: start for slot in plans})
    run.run(windows)
    dumps = [dump for dump in run.dumps if dump.seq == 2]
    check(len(dumps) == 8, "peak case dumps")
    if len(dumps) != 8:
        return
    dumps.sort(key=lambda dump: dump.slot)
    power = [dump.sums[2][0] ** 2 + dump.sums[2][1] ** 2 for dump in dumps]
    check(int(np.argmax(power[:7])) == 3, "prompt power peaks at the true code phase")
    check(power[2] < power[3] > power[4] and power[1] < power[2] and power[5] < power[4],
          "prompt power falls off on both sides")
    early = dumps[3].sums[1][0] ** 2 + dumps[3].sums[1][1] ** 2
    late = dumps[3].sums[3][0] ** 2 + dumps[3].sums[3][1] ** 2
    check(abs(early - late) < 0.02 * (early + late), "early and late powers symmetric")

    # float64 correlation over the same period with an exact carrier and code replica
    end = dumps[3].epoch_time - run.time_base
    begin = end - dumps[3].samples
    n = np.arange(begin, end, dtype=np.float64)
    received = l1.astype(np.int64)
    rail_i, rail_q = lane.sample_rails(received[begin:end])
    samples = rail_i + 1j * rail_q
    replica_phase = source.carrier_phase - 0.3 + n * source.carrier_freq
    replica_code = signal.code_samples(source, begin, end - begin)
    exact = np.sum(samples * np.exp(-2j * np.pi * replica_phase) * replica_code)
    model = complex(*dumps[3].sums[2])
    gain = abs(model) / abs(exact)
    angle = abs(np.angle(model / exact))
    check(2.9 < gain < 3.4, f"prompt magnitude against float64 ({gain:.3f})")
    check(angle < 0.1, f"prompt phase against float64 ({angle:.3f} rad)")
    check(dumps[7].sums == dumps[3].sums, "identical slots give identical dumps")


# DOWNSTREAM UNITS


def check_integ(run):
    """Without a secondary code or saturation, an update item holds the exact sum of the dumps
    of its interval, and every dump gives one item."""
    unit = integ.Integ(24, 8)
    pending = {}
    items = 0
    good = True
    updates = 0
    for dump in sorted(run.dumps, key=lambda dump: (dump.epoch_time, dump.slot)):
        item = unit.dump(dump.slot, dump)
        items += 1
        sums = pending.setdefault(dump.slot, [0] * 12)
        if dump.period == 0 and dump.block == 0:
            sums[:] = [0] * 12
        for index, value in enumerate(value for pair in dump.sums for value in pair):
            sums[index] += value
        if item.kind == 1:
            updates += 1
            good &= item.sums == sums and not item.sum_sat
            sums[:] = [0] * 12
        else:
            good &= item.sums == [0] * 12
    check(items == len(run.dumps) and updates > 8 and good, f"integration sums over {updates} intervals")


def check_cordic():
    rng = np.random.default_rng(3)
    worst_angle = 0.0
    worst_gain = 0.0
    for _ in range(2000):
        x, y = (int(value) for value in rng.integers(-(1 << 28), 1 << 28, 2))
        if x == 0 and y == 0:
            continue
        angle, magnitude = loop.cordic(x, y)
        exact = np.arctan2(y, x) / (2 * np.pi)
        error = (angle / 2 ** 32 - exact + 0.5) % 1.0 - 0.5
        worst_angle = max(worst_angle, abs(error))
        worst_gain = max(worst_gain, abs(magnitude / np.hypot(x, y) - 1.646760258))
    check(worst_angle < 1e-5, f"CORDIC angle against atan2 ({worst_angle:.2e} cycle)")
    check(worst_gain < 1e-4, f"CORDIC magnitude gain ({worst_gain:.2e})")


def check_composer_rate():
    """Between captures the 32-bit words add up to the 48-bit values within one word LSB."""
    unit = composer.Composer(1)
    car_if = 0x1234567
    for bank in (0, 1):
        unit.write_param(0, bank, 0x01, car_if)
        unit.write_param(0, bank, 0x04, 0x80000000)
        unit.write_param(0, bank, 0x05, 0x7FFFFFFF)
        unit.write_param(0, bank, 0x06, 0x80000000)
        unit.write_param(0, bank, 0x07, 0x7FFFFFFF)
    rng = np.random.default_rng(4)
    start_word = 0x1300000
    item = integ.Item(channel=0, gen=1, kind=0, dflags=lane.FLAG_START, seq=1, epoch_time=0,
                      period=0, block=0, sec=0, car_freq=start_word, code_rate=0x80000000,
                      car_phase=0, code_frac=0)
    unit.item(item)
    base = (start_word - car_if) << 16
    words = 0
    ideal = 0
    worst = 0
    for seq in range(2, 500):
        correction = int(rng.integers(-(1 << 20), 1 << 20))
        item = integ.Item(channel=0, gen=1, kind=1, dflags=0, seq=seq, epoch_time=0, period=0,
                          block=0, sec=0, car_freq=0, code_rate=0, car_phase=0, code_frac=0)
        composed = unit.item(item, loop.LoopResult(car_corr=correction, code_corr=0))
        words += composer.signed32(composed.pending.set_a[0]) << 16
        ideal += (car_if << 16) + base + (correction << 16)
        worst = max(worst, abs(words - ideal))
    check(worst < 1 << 16, "composer words keep the exact mean rate")


def check_loop_against_ref():
    """Our loop model against the loop designer's own, written apart from the same tables."""
    import random

    from yfmodel import loop_ref

    rng = random.Random(5)
    ours = loop.Loop(4)
    theirs = loop_ref.LoopUnit()
    for channel in range(4):
        for bank in (0, 1):
            words = [rng.randint(0, 0xFFFF) & ~0x0F00 | rng.randint(0, 6) << 8]
            words += [rng.randint(0, 1 << rng.randint(0, 31)) for _ in range(15)]
            words[0x0A] = rng.randint(0, 0xFFFFFFFF)
            words[0x0B] = rng.randint(0, 2000) | rng.randint(0, 0x8000) << 16
            words[0x0D] = rng.randint(0, 0xFFFF) | rng.randint(0, 5) << 16 | rng.randint(0, 5) << 24
            words[0x0E] = rng.randint(0, 3000) | rng.randint(0, 5) << 16 | rng.randint(0, 5) << 24
            for index, value in enumerate(words):
                ours.write_param(channel, bank, index, value)
                theirs.write_param(channel, bank, index, value)

    def value(bits):
        magnitude = rng.randint(4, bits)
        return rng.randint(-(1 << magnitude), 1 << magnitude)

    fields = ("phase_err", "freq_err", "code_err", "car_corr", "code_corr", "closure", "pll_lock",
              "fll_lock", "cn0", "false_k", "false_atten", "lock_changed")
    differing = 0
    for _ in range(3000):
        channel = rng.randint(0, 3)
        gen = rng.randint(0, 1) if rng.random() < 0.1 else 0
        start = int(rng.random() < 0.03)
        reload_loop = int(rng.random() < 0.5)
        bits = rng.choice([10, 20, 30, 38])
        p, e, l, n = [(value(bits), value(bits)) for _ in range(4)]
        cross, dot = (0, 0) if rng.random() < 0.05 else (value(bits), value(bits))
        item = integ.Item(channel=channel, gen=gen, kind=1, dflags=start << 8, seq=0,
                          epoch_time=0, period=0, block=0, sec=0, car_freq=0, code_rate=0,
                          car_phase=0, code_frac=0, fll_cross=cross, fll_dot=dot,
                          sums=[0, 0, *e, *p, *l, 0, 0, *n])
        mine = ours.update(item, reload_loop)
        other, _, _ = theirs.update(loop_ref.Item(channel=channel, gen=gen, start=start, p=p, e=e,
                                                  l=l, n=n, cross=cross, dot=dot), reload_loop)
        same = all(int(getattr(mine, name)) == int(getattr(other, name)) for name in fields)
        same &= mine.lock_metric == other.lock_metric & 0xFFFF
        differing += not same
    check(differing == 0, f"loop model against the loop designer's model ({differing} of 3000 differ)")


# LOAD REPORTS AND START WINDOWS


def check_step_loaded():
    """The dump that ends an epoch reports whether a set of its generation was loaded there, and
    an update item carries the report of its interval's first dump. The expected flags come from
    the update schedule alone: an update written for epoch k is loaded there unless it is the
    first epoch after a start or a flip, or the flip is a stop."""
    code_len = 31
    frames = {0: (1, 1), 1: (2, 2), 2: (1, 1)}
    plans = {slot: lane_cases.Plan(codes.ca_lane_words(slot + 1, code_len),
                                   codes.gold_chips(*codes.ca_generators(slot + 1), code_len),
                                   lane_cases.word(0.5), lane_cases.word(0.001 * slot),
                                   frame=(n, m, 1, 0, 0, 0))
             for slot, (n, m) in frames.items()}
    windows = 40 * 62 + 200
    l1 = signal.band_stream([], windows + 64, 1.0, 1.0)
    run = lane.LaneRun(24, 0x100, l1, np.zeros_like(l1))
    starts = {slot: 10 + 3 * slot for slot in plans}
    lane_cases.start_all(run, plans, starts)
    skipped = {0: {5, 6, 11}, 1: {5, 9, 14}, 2: {7}}
    written = {slot: set() for slot in plans}
    flip_seq = {}

    # slot 2 is reconfigured in mid-run, and its flip dump writes no update
    run.params(700, 2, 0, plans[2].words())
    run.commit(701, 2, lane.COMMIT_ENABLE)

    def updater(run, dump):
        if dump.flags & lane.FLAG_FLIP:
            flip_seq[dump.slot] = dump.seq
            return
        target = (dump.seq + 1) & 0xFFFF
        if target in skipped[dump.slot]:
            return
        written[dump.slot].add((dump.gen, target))
        step = 0 if target % 4 == 0 else 0x100 * target  # some loads without a phase step
        words = (plans[dump.slot].car_freq, 0, plans[dump.slot].code_rate, step)
        run.update(dump.epoch_time - run.time_base + 5, dump.slot,
                   lane.Update(dump.gen, target, words))

    run.on_dump = updater
    run.run(windows)
    for slot in plans:
        dumps = [dump for dump in run.dumps if dump.slot == slot]
        seen = [(bool(dump.flags & getattr(lane, "FLAG_LOADED", 0)),
                 bool(dump.flags & getattr(lane, "FLAG_STEPPED", 0))) for dump in dumps]
        expected = []
        for dump in dumps:
            after_flip = slot in flip_seq and dump.seq == flip_seq[slot] + 1
            load = dump.seq > 1 and not after_flip and (dump.gen, dump.seq) in written[slot]
            expected.append((load, load and dump.seq % 4 != 0))
        check(len(dumps) > 30 and seen == expected,
              f"slot {slot} dumps report the loads of {sum(load for load, _ in expected)} of "
              f"{len(dumps)} epochs and their phase steps")
    check(flip_seq.get(2) is not None, "slot 2 flips")

    # Slot 1 has intervals of four dumps, the first with seq 4j + 1. Every dump repeats the
    # interval's first load up to its own epoch, and the update item takes the last dump's.
    def first_load(seq):
        begin = seq - (seq - 1) % 4
        for epoch in range(begin, seq + 1):
            if epoch > 1 and any((gen, epoch) in written[1] for gen in (0, 1)):
                return (True, epoch == begin, epoch)
        return (False, False, 0)

    dumps = [dump for dump in run.dumps if dump.slot == 1]
    reports = [getattr(dump, "load", None) for dump in dumps]
    expected = [first_load(dump.seq) for dump in dumps]
    check(reports == expected, f"slot 1 dumps repeat the interval's first load ({len(dumps)} dumps)")
    unit = integ.Integ(24, 8)
    items = [unit.dump(dump.slot, dump) for dump in dumps]
    updates = [item for item in items if item.kind == 1]
    fields = [(getattr(item, "step_loaded", None), getattr(item, "set_loaded", None),
               getattr(item, "load_age", None)) for item in updates]
    expected = []
    for item in updates:
        valid, first, seq = first_load(item.seq)
        expected.append((valid and first, valid, item.seq - seq if valid else 0))
    check(len(updates) > 8 and fields == expected and not all(flags[0] for flags in expected)
          and any(flags[1] and not flags[0] for flags in expected),
          f"update items carry the interval-end dump's load report over {len(updates)} intervals")
    epochs = [(item.step_loaded, item.set_loaded, item.load_age) for item in items if item.kind == 0]
    check(epochs and not any(any(flags) for flags in epochs), "epoch items carry no load report")


def check_report_drops():
    """A dropped interval-end dump leaves the slot's load report in place, so the next delivered
    dump names the first load since the last delivered interval end, and first is set only for a
    load at the first epoch after that end. A dropped dump writes no update, as in the block, so
    the epoch after it is late. The expected reports come from the written updates alone."""
    code_len = 31
    frames = {0: (1, 1), 1: (2, 2)}
    plans = {slot: lane_cases.Plan(codes.ca_lane_words(slot + 1, code_len),
                                   codes.gold_chips(*codes.ca_generators(slot + 1), code_len),
                                   lane_cases.word(0.5), lane_cases.word(0.001 * slot),
                                   frame=(n, m, 1, 0, 0, 0))
             for slot, (n, m) in frames.items()}
    # Slot 0 at K = 1 loses one interval end and then two in a row. Slot 1 at K = 4 loses ends
    # after loads at the first, second and no epoch of their intervals, and a middle dump.
    drops = {0: {8, 14, 15, 22}, 1: {8, 14, 16, 24, 26, 28}}
    skipped = {0: {22, 23}, 1: {13, 21, 22, 23, 24, 25}}
    windows = 34 * 62 + 200
    l1 = signal.band_stream([], windows + 64, 1.0, 1.0)
    run = lane.LaneRun(24, 0x100, l1, np.zeros_like(l1))
    lane_cases.start_all(run, plans, {slot: 10 + 3 * slot for slot in plans})
    written = {slot: set() for slot in plans}

    def updater(run, dump):
        if dump.seq in drops[dump.slot]:
            run.lane.slots[dump.slot].drop(dump)
            return
        target = (dump.seq + 1) & 0xFFFF
        if target in skipped[dump.slot]:
            return
        written[dump.slot].add(target)
        words = (plans[dump.slot].car_freq, 0, plans[dump.slot].code_rate, 0x100 * target)
        run.update(dump.epoch_time - run.time_base + 5, dump.slot,
                   lane.Update(dump.gen, target, words))

    run.on_dump = updater
    run.run(windows)
    for slot, (n, m) in frames.items():
        periods = n * m
        unit = integ.Integ(24, 8)
        since = 0
        seen, expected, fields, wanted = [], [], [], []
        for dump in (dump for dump in run.dumps if dump.slot == slot):
            loads = [epoch for epoch in range(since + 1, dump.seq + 1)
                     if epoch > 1 and epoch in written[slot]]
            report = (True, loads[0] == since + 1, loads[0]) if loads else (False, False, 0)
            end = dump.seq % periods == 0
            if dump.seq in drops[slot]:
                continue
            seen.append(getattr(dump, "load", None))
            expected.append(report)
            item = unit.dump(slot, dump)
            if end:
                since = dump.seq
                fields.append((item.step_loaded, item.set_loaded, item.load_age))
                wanted.append((report[0] and report[1], report[0],
                               dump.seq - report[2] if report[0] else 0))
        ages = [age for _, _, age in wanted]
        check(len(seen) > 20 and seen == expected,
              f"slot {slot} at K = {periods} keeps its load report over dropped interval ends")
        late_first = any(not flags[0] and flags[1] for flags in wanted)
        check(fields == wanted and max(ages) > periods and (periods == 1 or late_first),
              f"slot {slot} at K = {periods}: update items after dropped interval ends count the "
              f"load age back into the lost interval (largest {max(ages)})")


def check_memory_start():
    """A start waits 64 windows for a memory code and 8 for a Gold code, counted from the window
    before the one in which the lane takes the commit, and a timed start waits for the later of
    that and its time."""
    run = lane.LaneRun(24, 0x40, np.zeros(2000, dtype=np.uint8), np.zeros(2000, dtype=np.uint8))
    chips = codes.e1_like_code(3)[:200]
    memory = lane_cases.memory_plan(run, 3, chips, lane_cases.word(0.5), 0.0, boc=False)
    gold = lane_cases.Plan(codes.ca_lane_words(1, 63),
                           codes.gold_chips(*codes.ca_generators(1), 63),
                           lane_cases.word(0.5), 0)
    cases = {0: (memory, 100, 0), 1: (gold, 100, 0), 2: (memory, 100, 0x40 + 130),
             3: (memory, 100, 0x40 + 180), 4: (gold, 100, 0x40 + 104)}
    for slot, (plan, window, not_before) in cases.items():
        run.params(window - 20, slot, 1, plan.words())
        flags = lane.COMMIT_ENABLE | (lane.COMMIT_TIMED if not_before else 0)
        run.commit(window, slot, flags, not_before)
    run.run(1000)
    expected = {0: 99 + 64, 1: 99 + 8, 2: 99 + 64, 3: 180, 4: 107}
    for slot, start in expected.items():
        seen = sorted(run.lane.slots[slot].start_phases)
        check(seen == [start], f"slot {slot} starts at window {start} (model {seen})")


# CHANNEL FILTER CORRECTIONS


# binary32 values, as the bank holds them
FILTER_TS = kalman.float32(1.0 / 75e6)
FILTER_BETA = kalman.float32(1.0 / 1540.0)


def filter_bank(changes=None):
    """Filter bank values, with changes keyed by word number."""
    values = {kalman.CTRL: 1, kalman.SHAPE: 0, kalman.ISO_COUNT: 0, kalman.DATA: 0,
              kalman.TS: FILTER_TS, kalman.CAR_FREQ: 1575.42e6, kalman.BETA: FILTER_BETA,
              kalman.H0: 1e-21, kalman.HM2: 1e-24, kalman.Q_RATE: 0.1, kalman.Q_AMP: 1e-6,
              kalman.Q_CODE: 1e-6, kalman.R20: 0.5, kalman.GATE: 0.0, kalman.E_OFFSET: 0.5,
              kalman.L_OFFSET: -0.5, kalman.A_INIT: 0.5}
    for index, variance in enumerate((0.01, 0.01, 0.01, 4.0, 1.0)):
        values[kalman.P0_A + index] = variance
    values.update(changes or {})
    return kalman.param_values(kalman.param_words(values))


def stored_filter(x, dphase, dfreq):
    model = kalman.ChannelFilter()
    model.x = np.array(x, dtype=np.float64)
    model.p = np.diag([0.01, 0.01, 0.01, 4.0, 1.0])
    model.dphase, model.dfreq = dphase, dfreq
    model.valid = True
    return model


def predicted(x, t, phase_applied, freq_applied, lag):
    """Steps 2 and 3 of the filter update written out for one state, without matrices, with the
    corrections applied lag before the interval end."""
    amp, tau, phase, freq, rate = x
    return [amp,
            tau + FILTER_BETA * (freq * t + rate * t * t / 2.0) - FILTER_BETA * freq_applied * lag,
            phase + freq * t + rate * t * t / 2.0 - phase_applied - freq_applied * lag,
            freq + rate * t - freq_applied,
            rate]


def nearest(value):
    return int(np.rint(value))


def check_filter_corrections():
    """With a gate of 0 every scalar update fails, so the result is the predicted state, and the
    corrections that the update subtracts show directly. Each row of the load-report table is
    worked out here from the stored corrections, with the load time counted in code periods."""
    x = [0.5, 0.01, 0.1, 2.0, 0.5]
    dphase, dfreq = 0.05, 3.0
    sums = [1000, -200, 3000, 400, 900, -100]
    prm = filter_bank()
    period = 75000 * FILTER_TS
    # name, (step_loaded, set_loaded, load_age), K, samples, phase, frequency, periods from the
    # load to the interval end, carried
    cases = (
        ("first epoch, K = 4", (1, 1, 3), 4, 300000, dphase, dfreq, 3, 0.0),
        ("third epoch, K = 4", (0, 1, 1), 4, 300000, 0.0, dfreq, 1, 0.0),
        ("last epoch, K = 4", (0, 1, 0), 4, 300000, 0.0, dfreq, 0, 0.0),
        ("no load, K = 4", (0, 0, 0), 4, 300000, 0.0, 0.0, 0, dfreq),
        ("first epoch, K = 1", (1, 1, 0), 1, 75000, dphase, dfreq, 0, 0.0),
        ("no load, K = 1", (0, 0, 0), 1, 75000, 0.0, 0.0, 0, dfreq),
        ("first dump dropped, K = 4", (1, 1, 3), 3, 225000, dphase, dfreq, 3, 0.0),
        ("first two dumps dropped, K = 4", (1, 1, 3), 2, 150000, dphase, dfreq, 3, 0.0),
        ("age above K", (0, 1, 5), 3, 225000, 0.0, dfreq, 5, 0.0),
        ("interval end dropped, K = 1", (1, 1, 1), 1, 75000, dphase, dfreq, 1, 0.0),
        ("two interval ends dropped, K = 1", (1, 1, 2), 1, 75000, dphase, dfreq, 2, 0.0),
        ("interval end dropped, K = 4", (1, 1, 7), 4, 300000, dphase, dfreq, 7, 0.0),
        ("interval end dropped, K = 100", (1, 1, 199), 100, 7500000, dphase, dfreq, 199, 0.0),
    )
    for name, report, periods, samples, phase_applied, freq_applied, age, carried in cases:
        model = stored_filter(x, dphase, dfreq)
        t = samples * FILTER_TS
        try:
            result = model.update(prm, sums, samples, periods, False, kalman.LoadReport(*report))
        except (TypeError, AttributeError) as error:
            check(False, f"filter load report, {name}: {error}")
            continue
        expected = predicted(x, t, phase_applied, freq_applied, age * period)
        good = result.fail == 0x3F and np.allclose(result.state, expected, rtol=0, atol=1e-12)
        check(good, f"filter load report, {name}: predicted state")

        # step 7 from the predicted state, which no scalar update changed
        load_time = t / periods
        phase_error = expected[2] + expected[3] * load_time + expected[4] * load_time ** 2 / 2
        freq_error = expected[3] + expected[4] * load_time
        phase_step = nearest(phase_error * 2.0 ** 32)
        freq_step = nearest((freq_error - carried) * FILTER_TS * 2.0 ** 48)
        kept = freq_step * 2.0 ** -48 / FILTER_TS + carried
        check(result.phase_step == phase_step and result.freq_step == freq_step
              and abs(model.dfreq - kept) < 1e-9,
              f"filter load report, {name}: steps {phase_step} and {freq_step}")

    # after a start every correction is zero whatever the report
    model = stored_filter(x, dphase, dfreq)
    try:
        result = model.update(prm, sums, 75000, 1, True, kalman.LoadReport(0, 0, 0))
        expected = predicted([0.5, 0, 0, 0, 0], 75000 * FILTER_TS, 0.0, 0.0, 0.0)
        check(np.allclose(result.state, expected, rtol=0, atol=1e-15),
              "filter start ignores the load report")
    except (TypeError, AttributeError) as error:
        check(False, f"filter start ignores the load report: {error}")


def check_filter_non_finite():
    """A NaN or an infinity in x, P or the bank makes every scalar update fail here, and a failing
    update leaves x and P at their predicted values, written out below from the spec's Phi and Q.
    A positive infinity in P or S would pass the gate test, so the infinities here are negative."""
    x = [0.5, 0.01, 0.1, 2.0, 0.5]
    sums = [1000, -200, 3000, 400, 900, -100]
    samples = 75000
    t = samples * FILTER_TS
    # rows of the transition as the spec writes it, column to factor, with no zero entries
    phi = {0: {0: 1.0}, 1: {1: 1.0, 3: FILTER_BETA * t, 4: FILTER_BETA * t * t / 2},
           2: {2: 1.0, 3: t, 4: t * t / 2}, 3: {3: 1.0, 4: t}, 4: {4: 1.0}}
    cases = {
        "NaN amplitude": ([math.nan] + x[1:], {}, None),
        "infinite frequency error": (x[:3] + [math.inf, 0.5], {}, None),
        "NaN in P": (x, {}, (3, math.nan)),
        "an infinity in P": (x, {}, (0, -math.inf)),
        "NaN gate": (x, {kalman.GATE: math.nan}, None),
        "infinite gate": (x, {kalman.GATE: -math.inf}, None),
        "NaN R20": (x, {kalman.R20: math.nan}, None),
    }
    for name, (state, changes, poison) in cases.items():
        prm = filter_bank({kalman.GATE: 1e30, **changes})
        model = stored_filter(state, 0.0, 0.0)
        if poison is not None:
            model.p[poison[0], poison[0]] = poison[1]
        before = model.p.tolist()
        try:
            with np.errstate(invalid="ignore", over="ignore"):
                result = model.update(prm, sums, samples, 1, False)
        except (ValueError, OverflowError) as error:
            check(False, f"filter with {name}: {error}")
            continue

        x_expected = [sum(factor * state[k] for k, factor in phi[row].items()) for row in range(5)]
        fc, qa = prm[kalman.CAR_FREQ], prm[kalman.Q_RATE]
        qb = fc * fc * prm[kalman.H0] / 2
        qd = 2 * math.pi ** 2 * fc * fc * prm[kalman.HM2]
        q_phase = qb * t + qd * t ** 3 / 3 + qa * t ** 5 / 20
        q_diag = [prm[kalman.Q_AMP] * t, FILTER_BETA ** 2 * q_phase + prm[kalman.Q_CODE] * t,
                  q_phase, qd * t + qa * t ** 3 / 3, qa * t]
        p_diag = [sum(first * before[j][k] * second for j, first in phi[row].items()
                      for k, second in phi[row].items()) + q_diag[row] for row in range(5)]
        same_x = np.allclose(result.state, x_expected, rtol=1e-12, atol=1e-15, equal_nan=True)
        same_p = np.allclose(result.diag, p_diag, rtol=1e-12, atol=1e-15, equal_nan=True)
        check(result.fail == 0x3F and same_x and same_p,
              f"filter with {name}: every scalar update fails, x and P stay predicted")


# EXTENDED INTEGRATION RULES


def integ_dump(seq, period, block, flags, prompt=(0, 0), samples=75000):
    sums = [(0, 0), (0, 0), prompt, (0, 0), (0, 0), (0, 0)]
    return lane.Dump(slot=0, gen=1, seq=seq, epoch_time=1000 * seq, samples=samples,
                     period=period, block=block, sec=0, flags=flags, car_freq=0, code_rate=0,
                     car_phase=0, code_frac=0, sums=sums)


def check_integ_rules():
    """FLL pairs across a stepped load, the load fields of update items and the clamps of
    the transition search, each against sums worked out here from the dump values."""
    loaded = getattr(lane, "FLAG_LOADED", 0)
    stepped = getattr(lane, "FLAG_STEPPED", 0)
    end = lane.FLAG_BLOCK_END | lane.FLAG_INTERVAL_END
    shift = 24 - 16

    # pilot at N = M = 1: each item holds the one pair that ends at its dump
    rng = np.random.default_rng(9)
    unit = integ.Integ(24, 8)
    prompts = [tuple(int(value) for value in rng.integers(-30000, 30000, 2)) for _ in range(24)]
    marks = [index % 3 == 1 for index in range(24)]  # loads with a phase step
    good = stepped != 0
    for index, (prompt, mark) in enumerate(zip(prompts, marks)):
        flags = end | (lane.FLAG_START if index == 0 else 0) | (loaded | stepped if mark else 0)
        item = unit.dump(0, integ_dump(index + 1, 0, 0, flags,
                                       (prompt[0] << shift, prompt[1] << shift)))
        cross = dot = 0
        if index > 0 and not marks[index - 1]:
            (q_i, q_q), (p_i, p_q) = prompts[index - 1], prompt
            cross, dot = q_i * p_q - q_q * p_i, q_i * p_i + q_q * p_q
        good &= item.fll_cross == cross and item.fll_dot == dot
    check(good, "no FLL pair spans a load with a phase step")

    # N = 2, M = 1: the update item takes the interval-end dump's load report, also when the
    # dump of the load was dropped, and counts the age from its own epoch
    unit = integ.Integ(24, 8)
    sequence = [(1, 0, lane.FLAG_START, (True, True, 1)), (2, 1, end, (True, True, 1)),
                (3, 0, 0, (False, False, 0)), (4, 1, end, (True, False, 4)),
                (6, 1, end | lane.FLAG_DROPPED, (True, True, 5)), (7, 0, 0, (True, True, 7)),
                (8, 1, end, (True, True, 7)), (9, 0, 0, (False, False, 0)),
                (10, 1, end, (False, False, 0)), (300, 1, end, (True, False, 100)),
                (1000, 1, end, (True, False, 300)), (2, 1, end, (True, True, 0xFFFF))]
    items = []
    for seq, period, flags, report in sequence:
        dump = integ_dump(seq, period, 0, flags)
        dump.load = report
        items.append(unit.dump(0, dump))
    fields = [(getattr(item, "step_loaded", None), getattr(item, "set_loaded", None),
               getattr(item, "load_age", None)) for item in items if item.kind == 1]
    check(fields == [(True, True, 1), (False, True, 0), (True, True, 1), (True, True, 1),
                     (False, False, 0), (False, True, 200), (False, True, 511), (True, True, 3)],
          f"load fields of update items, with dropped dumps, a clamp and a wrap ({fields})")

    # data channel, M = 2, blocks of many periods at ACC_WIDTH 20 (sums of 27 bits)
    top = (1 << 19) - 1
    cases = (("addition", 100, top, top), ("sign rule", 64, -(1 << 19), -(1 << 19)),
             ("no clamp", 60, top, top))
    for name, periods, first, second in cases:
        unit = integ.Integ(20, 8)
        unit.write_param(0, 1, 0x00, 1)
        unit.write_param(0, 1, 0x01, 0)
        seq = 0
        for block, value in enumerate((first, second)):
            for period in range(periods):
                seq += 1
                flags = lane.FLAG_START if seq == 1 else 0
                if period == periods - 1:
                    flags |= lane.FLAG_BLOCK_END | (lane.FLAG_INTERVAL_END if block == 1 else 0)
                item = unit.dump(0, integ_dump(seq, 0 if period == 0 else 1 + period % 30,
                                               block, flags, (value, 0)))
        total = periods * (first + second)
        limit = (1 << 26) - 1
        expected_sum = min(abs(total), limit)
        clamps = abs(total) > limit
        check(item.kind == 1 and item.sums[4] == expected_sum and item.sum_sat == clamps,
              f"transition search clamp by {name} sets the saturation flag: {clamps}")


# COMMAND CHECKS


def full_banks(code_word, rate=1 << 31, data=0, periods=1, blocks=1, costas=0, aided=0,
               kalman_mode=None):
    """Every parameter word of one channel by unit, zero where the value does not matter."""
    lane_words = {word: 0 for word in range(0x0D)}
    lane_words.update({0x00: code_word, 0x07: codes.frame_word(periods, blocks), 0x0A: rate})
    banks = {0: lane_words, 1: {word: 0 for word in range(5)},
             2: {word: 0 for word in range(0x10)}, 3: {word: 0 for word in range(0x0C)}}
    banks[1][0x00] = data
    banks[2][0x00] = costas
    banks[3].update({0x00: aided, 0x04: 1 << 31, 0x05: (1 << 31) - 1, 0x06: 1 << 31,
                     0x07: (1 << 31) - 1})
    if kalman_mode is not None:
        banks[4] = {word: 0 for word in range(kalman_mode)}
        banks[4][0x00] = 1
    return banks


def bank_commands(channel, banks):
    return [words for unit, bank in banks.items() for words in block.cfg_writes(channel, unit, bank)]


def reject_events(model):
    """(channel, reason, opcode) of every CMD_REJECT record, in command order."""
    out = []
    for record in model.records:
        words = record.words
        if record.record_class == records.CLASS_EVENT and words[0] >> 16 & 0xFF == block.EV_CMD_REJECT:
            out.append((words[4], words[0] >> 8 & 0x7F, words[1] & 0xFFFF, words[5]))
    return [entry[1:] for entry in sorted(out)]


def check_command_rejects():
    """COMMIT bank checks, hand-over band and rate checks and their counters in a short block run
    on a zero signal. The expected reasons and counts are set by hand from the specification."""
    gold = codes.code_word(1023)
    l5 = codes.code_word(1023, band=1)
    slow = lane_cases.word(0.02)  # 40 chips in 2,000 windows
    commands = []

    def at(window, words):
        commands.append(block.Command(window, words))

    banks = {
        0: None,
        1: full_banks(gold),
        2: full_banks(gold, aided=1, kalman_mode=1),
        3: full_banks(gold, data=1, periods=1, blocks=2, costas=1),
        4: full_banks(gold, data=1, periods=1, blocks=1, costas=0),
        5: full_banks(gold, aided=0, kalman_mode=0x16),
        6: full_banks(gold),
        7: full_banks(codes.code_word(21), rate=slow),
        8: full_banks(gold),
        10: full_banks(gold),
        12: full_banks(l5),
        13: full_banks(l5),
    }
    del banks[1][2][0x0F]  # one loop word missing
    for channel, channel_banks in banks.items():
        for words in bank_commands(channel, channel_banks or {}):
            at(100, words)
    for channel in (0, 1, 2, 3, 4, 5, 6, 7, 8, 12):
        at(200, block.commit(channel, not_before=1000))
    at(200, block.commit(9, enable=False))

    # running channels flip to codes that are too short, or fine
    memory = codes.code_word(1000, code_num=3, memory=True)
    for channel, code_word in ((6, codes.code_word(5)), (7, memory), (8, memory)):
        for words in bank_commands(channel, full_banks(code_word)):
            at(6000, words)
        at(6100, block.commit(channel, not_before=0))

    # hand-overs: wrong target band, unwritten target, source on L5, offset, then a fast source
    at(6200, block.handover(6, 10, 0, 0))
    at(6210, block.handover(6, 11, 0, 0))
    at(6220, block.handover(12, 13, 0, 0))
    at(6230, block.handover(6, 13, 0, 0x8000))
    at(6240, block.handover(6, 13, 8000, 0))

    windows = 12000
    zeros = np.zeros(windows, dtype=np.uint8)
    model = block.Block(num_lanes=2)
    try:
        model.run(block.Scenario(zeros, zeros, commands))
    except (AssertionError, ValueError) as error:
        check(False, f"command check run: {error}")
        return

    commit, handover = block.OP_COMMIT, block.OP_HANDOVER
    expected = [(0, block.REJ_INCOMPLETE, commit), (1, block.REJ_INCOMPLETE, commit),
                (2, block.REJ_INCOMPLETE, commit), (3, block.REJ_MODE, commit),
                (4, block.REJ_MODE, commit), (5, block.REJ_MODE, commit),
                (6, block.REJ_SHORT_CODE, commit), (7, block.REJ_SHORT_CODE, commit),
                (6, block.REJ_HO_TARGET, handover), (6, block.REJ_HO_TARGET, handover),
                (12, block.REJ_HO_SOURCE, handover), (6, block.REJ_RANGE, handover)]
    seen = reject_events(model)
    check(seen == expected, f"COMMIT and HANDOVER rejects ({seen})")

    # channel 6 has epochs at 1,000 + 2,046 k, and the first at or after 8,000 is refused
    events = [record.words for record in model.records if record.record_class == records.CLASS_EVENT
              and record.words[0] >> 16 & 0xFF == block.EV_HANDOVER]
    check([(words[1], words[2], words[4], words[5]) for words in events] == [(2, 9184, 6, 13)],
          f"hand-over refused for the source's code rate ({events})")
    stops = [record.words for record in model.records if record.record_class == records.CLASS_EVENT
             and record.words[0] >> 16 & 0xFF == block.EV_STOP_DONE]
    check([words[0] >> 8 & 0x7F for words in stops] == [9], "a stop to a stopped channel is not checked")
    done = {record.words[0] >> 8 & 0x7F for record in model.records
            if record.record_class == records.CLASS_EVENT
            and record.words[0] >> 16 & 0xFF == getattr(block, "EV_COMMIT_DONE", -1)}
    check(done == {8}, f"a flip to a memory code from a long code completes ({sorted(done)})")

    values = model.register_values()
    counters = {name: values.get(getattr(block, name, -1)) for name in (
        "REG_CTX_REJECT_INCOMPLETE", "REG_CTX_REJECT_SHORT_CODE", "REG_CTX_REJECT_MODE",
        "REG_HO_REJECT_RANGE", "REG_HO_REJECT_SOURCE", "REG_HO_REJECT_TARGET")}
    check(list(counters.values()) == [3, 2, 3, 2, 1, 2], f"reject counters ({counters})")


def check_bank_rules():
    """Memory-code flips, reloads of Kalman channels and the target's bank checks of a hand-over.
    The expected reasons and counts are set by hand from the bank check rules."""
    commands = []

    def at(window, words):
        commands.append(block.Command(window, words))

    gold = codes.code_word(1023)
    l5 = codes.code_word(1023, band=1)
    memory = codes.code_word(100, code_num=3, memory=True)
    kalman = dict(aided=1, kalman_mode=0x16)
    slow = lane_cases.word(0.02)  # epochs every 1,100 and 800 windows for 22 and 16 chips

    # first banks
    first = {
        0: full_banks(codes.code_word(22), rate=slow),
        1: full_banks(codes.code_word(16, code_num=3, memory=True), rate=slow),
        2: full_banks(codes.code_word(16), rate=slow),
        3: full_banks(gold),
        4: full_banks(gold),
        5: full_banks(gold, **kalman),
        6: full_banks(gold),
        7: full_banks(codes.code_word(20), rate=lane_cases.word(0.01)),
        8: full_banks(codes.code_word(1023, code_num=3, memory=True, band=1)),
        9: full_banks(l5),
        10: full_banks(l5, data=1, periods=1, blocks=2, costas=1),
        11: full_banks(l5, aided=0, kalman_mode=0x16),
        12: full_banks(l5),
    }
    del first[9][2][0x0F]
    for channel, banks in first.items():
        for words in bank_commands(channel, banks):
            at(100, words)
    for channel in range(8):
        at(200, block.commit(channel, not_before=1000))

    # second banks of the running channels
    second = {0: full_banks(memory), 1: full_banks(memory), 2: full_banks(codes.code_word(100)),
              3: full_banks(gold, **kalman), 4: full_banks(gold, **kalman), 5: full_banks(gold),
              6: full_banks(gold, **kalman)}
    for channel, banks in second.items():
        for words in bank_commands(channel, banks):
            at(4000, words)
    for channel in (0, 1, 2):
        at(4100, block.commit(channel, not_before=0))
    at(4100, block.commit(3, reload_loop=True, not_before=0))
    at(4100, block.commit(4, reload_nco=True, not_before=0))
    at(4100, block.commit(5, reload_nco=True, not_before=0))
    at(4100, block.commit(6, reload_nco=True, reload_loop=True, reload_filter=True, not_before=0))

    # hand-overs from channel 7, only the last target is fit to start
    for offset, target in enumerate((8, 9, 10, 11, 12)):
        at(4200 + 10 * offset, block.handover(7, target, 0, 0))

    windows = 12100
    zeros = np.zeros(windows, dtype=np.uint8)
    model = block.Block(num_lanes=2)
    try:
        model.run(block.Scenario(zeros, zeros, commands))
    except (AssertionError, ValueError) as error:
        check(False, f"bank rule run: {error}")
        return

    seen = reject_events(model)
    done = sorted(record.words[0] >> 8 & 0x7F for record in model.records
                  if record.record_class == records.CLASS_EVENT
                  and record.words[0] >> 16 & 0xFF == block.EV_COMMIT_DONE)
    commit_rejects = [entry for entry in seen if entry[2] == block.OP_COMMIT]
    handover_rejects = [entry[1] for entry in seen if entry[2] == block.OP_HANDOVER]

    short = [entry for entry in commit_rejects if entry[0] in (0, 1, 2)]
    check(short == [(1, block.REJ_SHORT_CODE, block.OP_COMMIT)] and {0, 2} <= set(done),
          f"a flip to a memory code needs 22 chips of the old code, of any source ({short}, {done})")
    reloads = [entry for entry in commit_rejects if entry[0] in (3, 4, 5, 6)]
    check(reloads == [(channel, block.REJ_MODE, block.OP_COMMIT) for channel in (3, 4, 5)]
          and 6 in done, f"a reload of a Kalman bank must reload the filter ({reloads}, {done})")
    check(handover_rejects[:1] == [block.REJ_HO_TARGET],
          f"a hand-over target with a memory code is rejected ({handover_rejects})")
    check(handover_rejects[1:] == [block.REJ_HO_TARGET] * 3,
          f"a hand-over target that fails INCOMPLETE or MODE is rejected ({handover_rejects})")

    events = [record.words for record in model.records if record.record_class == records.CLASS_EVENT
              and record.words[0] >> 16 & 0xFF == block.EV_HANDOVER]
    check([(words[1], words[5]) for words in events] == [(block.HO_TRANSFERRED, 12)],
          f"the hand-over to a fit target transfers ({events})")
    values = model.register_values()
    counters = [values[register] for register in (
        block.REG_CTX_REJECT_INCOMPLETE, block.REG_CTX_REJECT_SHORT_CODE, block.REG_CTX_REJECT_MODE,
        block.REG_HO_REJECT_TARGET)]
    check(counters == [0, 1, 3, 4], f"bank rule counters ({counters})")


def check_acq_band():
    """ACQ_START with the L1 band disabled is rejected after the range check."""
    windows = 600
    zeros = np.zeros(windows, dtype=np.uint8)
    good = block.raw_command(block.OP_ACQ_START, 0, 0, [1, 0, 500, 5, 1])
    wide = block.raw_command(block.OP_ACQ_START, 0, 0, [1, 0, 500, 5, 11])
    model = block.Block(num_lanes=2)
    scenario = block.Scenario(zeros, zeros, [block.Command(100, good), block.Command(200, wide)])
    scenario.reg_writes = [(0x0008, 2)]
    try:
        model.run(scenario)
    except (AssertionError, ValueError) as error:
        check(False, f"ACQ_START with the L1 band disabled: {error}")
        return
    seen = [reason for _, reason, _ in reject_events(model)]
    expected = [getattr(block, "REJ_NOT_RUNNING", 0x0C), block.REJ_RANGE]
    check(seen == expected, f"ACQ_START with the L1 band disabled ({seen})")


def check_acq_abort():
    """An abort in the capture and one in the search end their searches without a record, each
    with an ACQ_ABORTED event that names the search and the phase."""
    windows = 80000
    zeros = np.zeros(windows, dtype=np.uint8)
    command = block.raw_command(block.OP_ACQ_START, 0, 0, [1, 0, 500, 5, 1])
    scenario = block.Scenario(zeros, zeros, [block.Command(100, command),
                                             block.Command(2000, command)])
    # the second search captures from about window 2,000 for 75,000 windows, then searches
    scenario.acq_aborts = [1000, 78000]
    model = block.Block(num_lanes=2)
    try:
        model.run(scenario)
    except (AssertionError, ValueError) as error:
        check(False, f"acquisition aborts: {error}")
        return
    code = getattr(block, "EV_ACQ_ABORTED", 0x0B)
    events = [(record.words[1], record.words[2], record.words[4]) for record in model.records
              if record.record_class == records.CLASS_EVENT and record.words[0] >> 16 & 0xFF == code]
    found = [record for record in model.records
             if record.record_class == records.CLASS_ACQUISITION]
    check(events == [(1, 1000, 1), (2, 78000, 2)] and not found and not reject_events(model),
          f"acquisition aborts in the capture and in the search ({events}, {len(found)} records)")


def check_cfg_write_range():
    """CFG_WRITE past the end of a unit's table or with a generator longer than 14 stages is
    rejected with PARAM, and the last word of each table is accepted."""
    zeros = np.zeros(400, dtype=np.uint8)
    cases = [((1 << 8) | 0x05, 0, True), ((1 << 8) | 0x04, 0, False),
             ((3 << 8) | 0x0C, 0, True), ((3 << 8) | 0x0B, 0, False),
             ((4 << 8) | 0x16, 0, True), ((4 << 8) | 0x15, 0, False),
             ((2 << 8) | 0x10, 0, True), ((2 << 8) | 0x0F, 0, False),
             (0x0D, 0, True), (0x0C, 0, False),
             (0x01, codes.gen_ctrl_word(0x204, 15), True), (0x03, codes.gen_ctrl_word(0x3A6, 14), False)]
    commands = [block.Command(100 + 10 * index, block.cfg_write(index, addr, [data]))
                for index, (addr, data, _) in enumerate(cases)]
    model = block.Block(num_lanes=2)
    model.run(block.Scenario(zeros, zeros, commands))
    seen = reject_events(model)
    expected = [(index, block.REJ_PARAM, block.OP_CFG_WRITE)
                for index, (_, _, rejected) in enumerate(cases) if rejected]
    check(seen == expected, f"CFG_WRITE range rejects ({seen})")


# COMPOSER FILTER SUM


def check_composer_fk():
    """The sum of filter frequency steps saturates at the signed 50-bit range and marks the
    pending update. The base term is set against Fk so that no word saturates."""
    limit = (1 << 49) - 1
    cases = (
        ("Kalman step past the top", limit - 1000, 0, True, 5000, None, limit, True),
        ("Kalman step inside", limit - 10000, 0, True, 5000, None, limit - 5000, False),
        ("leaving Kalman mode past the bottom", -limit + (1 << 47), -(1 << 31), True, None,
         (1 << 31) - 1, -limit - 1, True),
    )
    for name, start, loop_car, was_kalman, step, car_corr, expected_fk, expected_sat in cases:
        unit = composer.Composer(1)
        for word, value in ((0x04, 1 << 31), (0x05, (1 << 31) - 1), (0x06, 1 << 31),
                            (0x07, (1 << 31) - 1)):
            unit.write_param(0, 1, word, value)
        state = unit.state[0]
        state.active, state.gen, state.kalman = True, 1, was_kalman
        state.loop_car = loop_car
        state.filter_car = start
        state.base_car = -start
        item = integ.Item(channel=0, gen=1, kind=1, dflags=0, seq=5, epoch_time=100000, period=0,
                          block=0, sec=0, car_freq=0, code_rate=0, car_phase=0, code_frac=0)
        if step is not None:
            filtered = type("Filtered", (), dict(kalman=True, freq_step=step, phase_step=0))()
            result = loop.LoopResult(car_corr=0, code_corr=0)
        else:
            filtered = None
            result = loop.LoopResult(car_corr=car_corr, code_corr=0)
        try:
            composed = unit.item(item, result, filtered)
        except AssertionError as error:
            check(False, f"composer Fk, {name}: {error}")
            continue
        check(state.filter_car == expected_fk and composed.sat == expected_sat,
              f"composer Fk, {name}: {expected_fk}, saturated {expected_sat}")


# MAIN


def main():
    parser = argparse.ArgumentParser(description="Check the reference model against itself.")
    parser.add_argument("--out", help="folder for a result file, one line per check")
    args = parser.parse_args()

    check_codes()
    for name in ("ca_prn", "rate", "aid_stamp"):
        run, _ = lane_cases.CASES[name](24)
        check_nco(run, name)
    check_peak()
    check_integ(lane_cases.CASES["framing"](24)[0])
    check_cordic()
    check_composer_rate()
    check_loop_against_ref()
    check_step_loaded()
    check_report_drops()
    check_memory_start()
    check_filter_corrections()
    check_integ_rules()
    check_command_rejects()
    check_bank_rules()
    check_composer_fk()
    check_acq_band()
    check_acq_abort()
    check_cfg_write_range()
    check_filter_non_finite()

    failed = [name for passed, name in results if not passed]
    for name in failed:
        print(f"ERROR {name}")
    if args.out:
        pathlib.Path(args.out).mkdir(parents=True, exist_ok=True)
        with open(pathlib.Path(args.out) / "selfcheck.txt", "w") as result:
            for passed, name in results:
                result.write(f"{'PASS' if passed else 'FAIL'} {name}\n")
    if failed:
        print(f"YF_TB FAIL errors={len(failed)} checks={len(results)}")
        sys.exit(1)
    print(f"YF_TB PASS checks={len(results)}")


if __name__ == "__main__":
    main()
