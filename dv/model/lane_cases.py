#!/usr/bin/env python3
import argparse
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

from yfmodel import codes, signal  # noqa: E402
from yfmodel.lane import (COMMIT_ENABLE, COMMIT_RELOAD_NCO, COMMIT_TIMED, FLAG_FINAL,  # noqa: E402
                          FLAG_FLIP, FLAG_SET_B, LaneRun, MASK32, Update)

CASES = {}
SCALE = float(1 << 32)


def case(function):
    CASES[function.__name__] = function
    return function


def word(value):
    """Fraction of a cycle or chip per sample as a 32-bit word."""
    return int(round(value * SCALE)) & MASK32


# SLOT PLAN


class Plan:
    """Lane words of one slot and the matching signal."""

    def __init__(self, code_words, chips, code_rate, car_freq, taps=(-256, -128, 0, 128, 256),
                 frame=(1, 1, 1, 0, 0, 0), car_rate=0, code_frac=0, car_phase=0):
        self.code_words = dict(code_words)
        self.chips = chips
        self.code_rate = code_rate
        self.car_freq = car_freq
        self.car_rate = car_rate
        self.code_frac = code_frac
        self.car_phase = car_phase
        self.taps = taps
        self.frame = frame

    def words(self):
        taps_a, taps_b = codes.taps_words(*self.taps)
        words = dict(self.code_words)
        words.update({
            0x05: taps_a,
            0x06: taps_b,
            0x07: codes.frame_word(*self.frame),
            0x08: self.car_freq & MASK32,
            0x09: self.car_rate & MASK32,
            0x0A: self.code_rate & MASK32,
            0x0B: self.code_frac & MASK32,
            0x0C: self.car_phase & MASK32,
        })
        return words

    @property
    def band(self):
        return (self.code_words[0x00] >> 22) & 1

    @property
    def boc(self):
        return bool((self.code_words[0x00] >> 21) & 1)

    def source(self, start, delay_chips=0.0, amplitude=2.0, phase_error=0.0, freq_error=0.0,
               **extra):
        """Signal that this slot sees delay_chips late, when it starts at window start."""
        rate = self.code_rate / SCALE
        freq = signal_freq(self.car_freq) + freq_error
        return signal.Source(
            chips=self.chips,
            code_rate=rate,
            code_phase=self.code_frac / SCALE - start * rate - delay_chips,
            carrier_freq=freq,
            carrier_phase=self.car_phase / SCALE - start * freq + phase_error,
            amplitude=amplitude,
            boc=self.boc,
            **extra,
        )


def signal_freq(car_word):
    value = car_word & MASK32
    return (value - (1 << 32) if value >> 31 else value) / SCALE


def ca_plan(prn, code_rate, car_freq, code_len=codes.CA_LENGTH, **kwargs):
    chips = codes.ca_code(prn)[:code_len] if code_len == codes.CA_LENGTH else \
        codes.gold_chips(*codes.ca_generators(prn), code_len)
    return Plan(codes.ca_lane_words(prn, code_len), chips, word(code_rate), word(car_freq), **kwargs)


def l5_plan(prn, component, code_rate, car_freq, code_len=codes.L5_LENGTH, **kwargs):
    xa, xb = codes.l5_generators(prn, component)
    chips = codes.gold_chips(xa, xb, code_len)
    return Plan(codes.l5_lane_words(prn, component, code_len), chips, word(code_rate),
                word(car_freq), **kwargs)


def memory_plan(run, code_num, chips, code_rate, car_freq, boc=True, band=0, **kwargs):
    for offset, data in enumerate(codes.chips_to_words(chips)):
        run.write_memory(320 * code_num + offset, data)
    return Plan(codes.memory_lane_words(code_num, len(chips), boc=boc, band=band), chips,
                word(code_rate), word(car_freq), **kwargs)


# UPDATE POLICY


class Composer:
    """Writes the pending update for epoch k+1 a few windows after dump k, the way the
    composer would, with words that move a little every epoch so that every load shows."""

    def __init__(self, plans, delay=3, seed=7):
        self.plans = dict(plans)
        self.delay = delay
        self.rng = np.random.default_rng(seed)
        self.skip = set()  # (slot, target) left without an update
        self.custom = {}  # slot -> function(run, dump, composer), replaces the default
        self.after_flip = {}  # slot -> plan used from the flip on

    def words(self, slot, seq):
        plan = self.plans[slot]
        freq = (plan.car_freq + int(self.rng.integers(-4000, 4000))) & MASK32
        rate = plan.car_rate
        code = (plan.code_rate + int(self.rng.integers(-2000, 2000))) & MASK32
        step = int(self.rng.integers(-(1 << 26), 1 << 26)) & MASK32
        return freq, rate, code, step

    def __call__(self, run, dump):
        slot = dump.slot
        if dump.flags & FLAG_FLIP and slot in self.after_flip:
            self.plans[slot] = self.after_flip.pop(slot)
        if slot in self.custom:
            self.custom[slot](run, dump, self)
            return
        if dump.flags & (FLAG_FINAL | FLAG_FLIP):
            return
        target = (dump.seq + 1) & 0xFFFF
        if (slot, target) in self.skip:
            return
        window = dump.epoch_time - run.time_base + self.delay
        run.update(window, slot, Update(dump.gen, target, self.words(slot, target)))


# RUN HELPERS


def start_all(run, plans, starts, bank=1):
    for slot, plan in plans.items():
        run.params(0, slot, bank, plan.words())
        run.commit(1, slot, COMMIT_ENABLE | COMMIT_TIMED, run.time_base + starts[slot])


def streams(windows, l1_sources, l5_sources, sigma=1.0, step=1.0, seed=1):
    l1 = signal.band_stream(l1_sources, windows, sigma, step, seed)
    l5 = signal.band_stream(l5_sources, windows, sigma, step, seed + 1)
    return l1, l5


def sources_by_band(plans, starts, options=None):
    bands = ([], [])
    for slot, plan in plans.items():
        options_here = (options or {}).get(slot, {})
        bands[plan.band].append(plan.source(starts[slot], **options_here))
    return bands


def finish(run, composer, windows):
    run.on_dump = composer
    return run.run(windows)


# CASES


@case
def ca_prn(acc_width):
    """C/A codes of several PRNs at full length, Doppler and tap spacings per slot."""
    prns = [1, 7, 12, 19, 24, 31, 32, 5]
    spacing = [(-256, -128, 0, 128, 256), (-128, -64, 0, 64, 128), (-512, -256, 0, 256, 511),
               (-200, -100, 0, 100, 200), (-256, -128, 0, 128, 256), (-64, -32, 0, 32, 64),
               (-300, -150, 17, 150, 300), (-256, -128, 0, 128, 256)]
    plans = {}
    starts = {}
    rng = np.random.default_rng(11)
    for slot, prn in enumerate(prns):
        plans[slot] = ca_plan(prn, 0.40 + 0.01 * slot, rng.uniform(-0.02, 0.02),
                              taps=spacing[slot], code_frac=int(rng.integers(0, 1 << 32)),
                              car_phase=int(rng.integers(0, 1 << 32)))
        starts[slot] = 20 + 37 * slot
    windows = 8200
    total = windows + 256
    options = {slot: {"delay_chips": 0.1 * (slot - 3), "phase_error": 0.05 * slot}
               for slot in plans}
    l1_sources, l5_sources = sources_by_band(plans, starts, options)
    l1, l5 = streams(total, l1_sources, l5_sources, sigma=2.0, step=1.0, seed=21)
    run = LaneRun(acc_width, 0x1_0000_0000 - 4000, l1, l5)
    start_all(run, plans, starts)
    composer = Composer(plans)
    return run, finish(run, composer, windows)


def ca_plan_args(prn, code_len):
    return codes.gold_chips(*codes.ca_generators(prn), code_len)


def standard_run(acc_width, plans, starts, windows, time_base, sigma=2.0, step=1.0, seed=5,
                 options=None, memory_run=None):
    l1_sources, l5_sources = sources_by_band(plans, starts, options)
    l1, l5 = streams(windows + 512, l1_sources, l5_sources, sigma=sigma, step=step, seed=seed)
    run = memory_run or LaneRun(acc_width, time_base, l1, l5)
    run.l1, run.l5 = l1, l5
    start_all(run, plans, starts)
    return run


@case
def l5(acc_width):
    """L5 I and Q codes at 10,230 chips, XA short cycle, with C/A slots on the other band."""
    rng = np.random.default_rng(12)
    plans = {
        0: l5_plan(1, "I", 0.95, 0.004),
        1: l5_plan(2, "I", 0.94, -0.003),
        2: l5_plan(1, "Q", 0.95, 0.004, taps=(-128, -64, 0, 64, 128)),
        3: l5_plan(3, "Q", 0.93, 0.011),
        4: ca_plan(3, 0.45, 0.002),
        5: ca_plan(4, 0.44, -0.006),
        6: l5_plan(4, "I", 0.9, -0.008, code_len=3000),
        7: l5_plan(4, "Q", 0.92, 0.001, code_len=9000),
    }
    for plan in plans.values():
        plan.code_frac = int(rng.integers(0, 1 << 32))
    starts = {slot: 16 + 23 * slot for slot in plans}
    options = {0: {"secondary": codes.NH10}, 1: {"secondary": codes.NH10},
               2: {"secondary": codes.NH20, "delay_chips": 0.3}, 3: {"secondary": codes.NH20}}
    run = standard_run(acc_width, plans, starts, 27000, 0x7FFF_0000, options=options)
    return run, finish(run, Composer(plans), 27000)


@case
def memcode_boc(acc_width):
    """E1-like memory codes of 4,092 chips with BOC(1,1), in several code-memory positions."""
    run = LaneRun(acc_width, 0x2_0000, [], [])
    numbers = [0, 5, 63, 17, 0, 5, 30, 1]
    plans = {}
    rng = np.random.default_rng(13)
    for slot, number in enumerate(numbers):
        chips = codes.e1_like_code(number)
        boc = slot not in (4, 6)
        band = 1 if slot == 7 else 0
        length = 1000 if slot == 7 else codes.E1_LENGTH
        plans[slot] = memory_plan(run, number, chips[:length], word(0.88 + 0.01 * slot),
                                  rng.uniform(-0.01, 0.01), boc=boc, band=band,
                                  taps=(-128, -64, 0, 64, 128) if slot % 2 else
                                  (-256, -32, 0, 32, 256),
                                  code_frac=int(rng.integers(0, 1 << 32)))
        plans[slot].code_rate = word(0.88 + 0.01 * slot)
    starts = {slot: 30 + 11 * slot for slot in plans}
    options = {slot: {"secondary": codes.CS25, "delay_chips": 0.05 * slot} for slot in plans}
    run = standard_run(acc_width, plans, starts, 15000, 0x2_0000, options=options, memory_run=run)
    return run, finish(run, Composer(plans), 15000)


@case
def taps(acc_width):
    """Five taps at many spacings, with and without BOC, on a 127-chip Gold code."""
    spacing = [(-512, -256, 0, 256, 511), (-64, -32, 0, 32, 64), (-200, -100, 5, 100, 200),
               (-512, -1, 0, 1, 511), (0, 0, 0, 0, 0), (-384, -129, -255, 127, 383),
               (-300, -150, 0, 150, 300), (100, -100, 511, -512, 3)]
    plans = {}
    rng = np.random.default_rng(14)
    for slot in range(8):
        prn = slot + 3
        plan = Plan(codes.ca_lane_words(prn, 127), ca_plan_args(prn, 127), word(0.3 + 0.02 * slot),
                    word(rng.uniform(-0.01, 0.01)), taps=spacing[slot],
                    code_frac=int(rng.integers(0, 1 << 32)))
        if slot in (2, 5, 7):
            plan.code_words[0x00] |= 1 << 21
        plans[slot] = plan
    starts = {slot: 5 + 9 * slot for slot in plans}
    options = {slot: {"delay_chips": 0.2 * slot - 0.7} for slot in plans}
    run = standard_run(acc_width, plans, starts, 5200, 0xFFFF_FFFF_FFFF_F000, options=options)
    return run, finish(run, Composer(plans), 5200)


@case
def sat(acc_width):
    """Strong matched signals that saturate the accumulators at an ACC_WIDTH of 20."""
    plans = {slot: ca_plan(1, 0.032, 0.0, taps=(-256, -32, 0, 32, 256),
                           car_phase=word(0.125 * slot)) for slot in range(8)}
    l1 = signal.band_stream([plans[0].source(10, amplitude=1.2)], 70512, 0.0, 0.15)
    run = LaneRun(acc_width, 0x100, l1, np.zeros_like(l1))
    start_all(run, plans, {slot: 10 for slot in plans})
    return run, finish(run, Composer(plans), 70000)


@case
def framing(acc_width):
    """Block and interval framing with N up to 20, M up to 5, secondary lengths and bit phase."""
    frames = [(20, 5, 20, 7, 3, 13), (1, 1, 1, 0, 0, 0), (10, 2, 10, 9, 1, 9),
              (4, 5, 100, 3, 4, 99), (20, 1, 25, 19, 0, 24), (5, 3, 7, 0, 2, 6),
              (2, 4, 20, 0, 0, 0), (20, 5, 20, 0, 0, 0)]
    plans = {}
    for slot, frame in enumerate(frames):
        plans[slot] = Plan(codes.ca_lane_words(slot + 1, 31), ca_plan_args(slot + 1, 31),
                           word(0.5), word(0.001 * slot), frame=frame)
    starts = {slot: 3 + slot for slot in plans}
    run = standard_run(acc_width, plans, starts, 7000, 0x5555_0000)
    return run, finish(run, Composer(plans), 7000)


def reconfigure(run, composer, slot, window, new_plan, flags, not_before=0, bank=0):
    run.params(window - 1, slot, bank, new_plan.words())
    run.commit(window, slot, flags, not_before)
    composer.after_flip[slot] = new_plan


@case
def commit_mid(acc_width):
    """Commits taken in mid-interval flip the bank only at the interval end."""
    run = LaneRun(acc_width, 0x1000, [], [])
    plans = {}
    for slot in range(8):
        frame = (1, 1, 1, 0, 0, 0) if slot == 2 else (4, 2, 1, 0, 0, 0)
        if slot == 4:
            frame = (4, 2, 10, 0, 0, 0)
        plans[slot] = Plan(codes.ca_lane_words(slot + 1, 63), ca_plan_args(slot + 1, 63),
                           word(0.5), word(0.002 * (slot - 3)), frame=frame)
    starts = {slot: 20 + 13 * slot for slot in plans}
    composer = Composer(plans)
    enable = COMMIT_ENABLE

    def variant(slot, prn=None, length=63, **changes):
        plan = plans[slot]
        prn = prn or slot + 12
        new = Plan(codes.ca_lane_words(prn, length), ca_plan_args(prn, length), plan.code_rate,
                   plan.car_freq, taps=plan.taps, frame=plan.frame)
        for key, value in changes.items():
            setattr(new, key, value)
        return new

    memory_chips = codes.e1_like_code(9)[:300]
    changes = {
        0: (variant(0, taps=(-128, -64, 0, 64, 128)), enable, 0),
        1: (variant(1, car_freq=word(0.013), code_rate=word(0.45), car_rate=0x100000),
            enable | COMMIT_RELOAD_NCO, 0),
        2: (variant(2), enable, 0),
        3: (variant(3), enable | COMMIT_TIMED, 0x1000 + 2300),
        4: (variant(4, frame=(2, 3, 10, 0, 0, 0)), enable, 0),
        5: (memory_plan(run, 9, memory_chips, plans[5].code_rate, 0.0, boc=True, band=1),
            enable | COMMIT_RELOAD_NCO, 0),
        6: (variant(6, length=127), enable, 0),
    }
    for slot, (new, flags, not_before) in changes.items():
        reconfigure(run, composer, slot, 1500 + 7 * slot, new, flags, not_before)
    l1_sources, l5_sources = sources_by_band(plans, starts)
    l1, l5 = streams(4600, l1_sources, l5_sources, sigma=2.0, seed=8)
    run.l1, run.l5 = l1, l5
    start_all(run, plans, starts)
    return run, finish(run, composer, 4000)


@case
def gen_discard(acc_width):
    """Pending updates of the old generation around a flip are discarded."""
    run = LaneRun(acc_width, 0x3000, [], [])
    plans = {slot: Plan(codes.ca_lane_words(slot + 1, 63), ca_plan_args(slot + 1, 63),
                        word(0.5), word(0.001 * slot), frame=(2, 2, 1, 0, 0, 0))
             for slot in range(8)}
    starts = {slot: 10 + 5 * slot for slot in plans}
    composer = Composer(plans)
    period = 126
    flip_seq = 8  # the commits below are taken in the second interval

    def old_gen_next(run, dump, composer):
        if dump.flags & FLAG_FLIP:
            target = (dump.seq + 1) & 0xFFFF
            window = dump.epoch_time - run.time_base + 3
            run.update(window, dump.slot, Update(dump.gen, target, composer.words(dump.slot, 0)))
            return
        default(run, dump, composer)

    def old_gen_later(run, dump, composer):
        if dump.flags & FLAG_FLIP:
            composer.flip_seq[dump.slot] = dump.seq
            target = (dump.seq + 2) & 0xFFFF
            window = dump.epoch_time - run.time_base + 3
            run.update(window, dump.slot, Update(dump.gen, target, composer.words(dump.slot, 0)))
            return
        if dump.seq == composer.flip_seq[dump.slot] + 1:
            return
        default(run, dump, composer)

    def new_gen_early(run, dump, composer):
        default(run, dump, composer)
        if dump.flags & (FLAG_FLIP | FLAG_FINAL):
            return
        if dump.seq == flip_seq - 1:
            target = (dump.seq + 2) & 0xFFFF
            window = dump.epoch_time - run.time_base + 40
            run.update(window, dump.slot, Update(dump.gen ^ 1, target, composer.words(dump.slot, 0)))

    def new_gen_after_flip(run, dump, composer):
        if dump.flags & FLAG_FLIP:
            target = (dump.seq + 1) & 0xFFFF
            window = dump.epoch_time - run.time_base + 3
            run.update(window, dump.slot, Update(dump.gen ^ 1, target, composer.words(dump.slot, 0)))
            return
        default(run, dump, composer)

    def default(run, dump, composer):
        if dump.flags & (FLAG_FLIP | FLAG_FINAL):
            return
        target = (dump.seq + 1) & 0xFFFF
        window = dump.epoch_time - run.time_base + composer.delay
        run.update(window, dump.slot, Update(dump.gen, target, composer.words(dump.slot, target)))

    composer.flip_seq = {slot: -10 for slot in plans}
    composer.custom = {0: old_gen_next, 1: old_gen_later, 2: new_gen_early, 3: new_gen_early,
                       4: new_gen_after_flip, 5: default, 6: default, 7: default}
    for slot in range(7):
        flags = COMMIT_ENABLE | (COMMIT_RELOAD_NCO if slot == 3 else 0)
        new = Plan(codes.ca_lane_words(slot + 20, 63), ca_plan_args(slot + 20, 63), word(0.5),
                   word(0.001 * slot + 0.0005), frame=(2, 2, 1, 0, 0, 0))
        reconfigure(run, composer, slot, 10 + 5 * slot + 4 * period + 60, new, flags)
    l1_sources, l5_sources = sources_by_band(plans, starts)
    l1, l5 = streams(3000, l1_sources, l5_sources, sigma=2.0, seed=9)
    run.l1, run.l5 = l1, l5
    start_all(run, plans, starts)
    return run, finish(run, composer, 2400)


@case
def aid_stamp(acc_width):
    """Set B selected by its stamp, including a stamp exactly at the epoch time."""
    run = LaneRun(acc_width, 0xFFFF_FFFF - 1500, [], [])
    plans = {slot: Plan(codes.ca_lane_words(slot + 1, 63), ca_plan_args(slot + 1, 63),
                        word(0.5), word(0.001 * slot)) for slot in range(8)}
    starts = {slot: 10 + 7 * slot for slot in plans}
    composer = Composer(plans)
    offsets = {0: 0, 1: 1, 2: -1, 3: None, 4: 1 << 40, 5: 0, 6: -100, 7: 0}
    composer.code = {slot: plans[slot].code_rate for slot in plans}
    composer.intent = {}

    def stamped(run, dump, composer):
        slot = dump.slot
        if dump.flags & (FLAG_FLIP | FLAG_FINAL):
            return
        length = 63
        next_epoch = dump.epoch_time + -(-((length << 32) - dump.code_frac) // composer.code[slot])
        target = (dump.seq + 1) & 0xFFFF
        set_a = composer.words(slot, target)
        set_b = ((set_a[0] + 0x10000) & MASK32, set_a[1], set_a[2], (set_a[3] + 0x1000000) & MASK32)
        offset = offsets[slot]
        if slot == 7 and target % 2:
            offset = 1
        valid = offset is not None
        stamp = next_epoch + offset if valid else 0
        composer.intent[(slot, target)] = valid and offset <= 0
        composer.code[slot] = set_a[2]
        window = dump.epoch_time - run.time_base + 3
        run.update(window, slot, Update(dump.gen, target, set_a, set_b, valid, stamp & (2**64 - 1)))

    composer.custom = {slot: stamped for slot in plans}
    l1_sources, l5_sources = sources_by_band(plans, starts)
    l1, l5 = streams(3600, l1_sources, l5_sources, sigma=2.0, seed=10)
    run.l1, run.l5 = l1, l5
    start_all(run, plans, starts)
    end = finish(run, composer, 3000)
    for dump in run.dumps:
        expected = composer.intent.get((dump.slot, (dump.seq - 1) & 0xFFFF))
        if expected is not None:
            assert bool(dump.flags & FLAG_SET_B) == expected, "aid_stamp missed its epoch"
    return run, end


@case
def late(acc_width):
    """Missing, stale, early and wrong-generation updates, and the late counter."""
    run = LaneRun(acc_width, 0x40_0000, [], [])
    plans = {slot: Plan(codes.ca_lane_words(slot + 1, 63), ca_plan_args(slot + 1, 63),
                        word(0.5), word(0.001 * slot)) for slot in range(8)}
    starts = {slot: 10 + 7 * slot for slot in plans}
    composer = Composer(plans)
    composer.skip = {(0, 3), (0, 4), (0, 9)} | {(1, target) for target in range(3, 40, 3)}

    def stale(run, dump, composer):
        window = dump.epoch_time - run.time_base + 3
        target = (dump.seq + 1) & 0xFFFF
        if dump.seq in (4, 8):
            target = dump.seq
        run.update(window, dump.slot, Update(dump.gen, target, composer.words(dump.slot, target)))

    def early(run, dump, composer):
        window = dump.epoch_time - run.time_base + 3
        target = (dump.seq + 1) & 0xFFFF
        run.update(window, dump.slot, Update(dump.gen, target, composer.words(dump.slot, target)))
        if dump.seq in (3, 7):
            run.update(window + 10, dump.slot,
                       Update(dump.gen, target + 1, composer.words(dump.slot, target + 1)))

    def wrong_gen(run, dump, composer):
        window = dump.epoch_time - run.time_base + 3
        target = (dump.seq + 1) & 0xFFFF
        gen = dump.gen ^ 1 if dump.seq in (2, 5, 6) else dump.gen
        run.update(window, dump.slot, Update(gen, target, composer.words(dump.slot, target)))

    composer.custom = {2: stale, 3: early, 4: wrong_gen, 5: lambda run, dump, composer: None}
    l1_sources, l5_sources = sources_by_band(plans, starts)
    l1, l5 = streams(2400, l1_sources, l5_sources, sigma=2.0, seed=11)
    run.l1, run.l5 = l1, l5
    start_all(run, plans, starts)
    return run, finish(run, composer, 1800)


@case
def stop_restart(acc_width):
    """Stops at the interval end, restarts timed and untimed, a stop to a stopped slot."""
    run = LaneRun(acc_width, 0x9000, [], [])
    frames = {0: (2, 2, 1, 0, 0, 0), 3: (1, 1, 1, 0, 0, 0)}
    plans = {slot: Plan(codes.ca_lane_words(slot + 1, 63), ca_plan_args(slot + 1, 63), word(0.5),
                        word(0.001 * slot), frame=frames.get(slot, (2, 1, 1, 0, 0, 0)))
             for slot in range(8)}
    starts = {slot: 10 + 7 * slot for slot in plans}
    composer = Composer(plans)
    base = run.time_base
    stop_windows = {0: 700, 1: 650, 2: 720, 3: 760, 4: 600, 5: 680}
    for slot, window in stop_windows.items():
        flags = COMMIT_TIMED if slot == 1 else 0
        run.params(window - 1, slot, 0, plans[slot].words())
        run.commit(window, slot, flags, base + window + 400 if slot == 1 else 0)
    run.commit(1200, 4, 0, 0)
    restarts = {0: (1500, COMMIT_ENABLE | COMMIT_TIMED, 1600), 2: (1450, COMMIT_ENABLE, 0),
                5: (1400, COMMIT_ENABLE | COMMIT_TIMED, 1403), 3: (1550, COMMIT_ENABLE, 0)}
    for slot, (window, flags, start) in restarts.items():
        new = Plan(codes.ca_lane_words(slot + 9, 63), ca_plan_args(slot + 9, 63), word(0.48),
                   word(-0.002), frame=(3, 1, 1, 1, 0, 0), code_frac=0x1234_5678)
        if slot == 5:
            new = plans[5]
        run.params(window - 2, slot, 1, new.words())
        run.commit(window, slot, flags, base + start if start else 0)
    l1_sources, l5_sources = sources_by_band(plans, starts)
    l1, l5 = streams(3200, l1_sources, l5_sources, sigma=2.0, seed=12)
    run.l1, run.l5 = l1, l5
    start_all(run, plans, starts)
    return run, finish(run, composer, 2600)


@case
def gaps(acc_width):
    """A mix of codes and updates, for the testbench to run with random gaps between windows."""
    run = LaneRun(acc_width, 0x77_0000, [], [])
    plans = {
        0: ca_plan(6, 0.45, 0.003),
        1: Plan(codes.ca_lane_words(2, 127), ca_plan_args(2, 127), word(0.37), word(-0.004),
                frame=(3, 2, 5, 1, 1, 2)),
        2: memory_plan(run, 3, codes.e1_like_code(3)[:700], word(0.6), 0.002),
        3: l5_plan(2, "Q", 0.97, 0.001, code_len=1500),
        4: Plan(codes.ca_lane_words(9, 200), ca_plan_args(9, 200), word(0.25), word(0.0),
                taps=(-50, -20, 3, 20, 50)),
        5: ca_plan(10, 0.5, -0.01),
        6: memory_plan(run, 40, codes.e1_like_code(40)[:257], word(0.33), -0.001, boc=False),
        7: l5_plan(5 if 5 in codes.L5_XB_INIT_I else 1, "I", 0.8, 0.0, code_len=777),
    }
    plans[2].code_rate = word(0.6)
    plans[6].code_rate = word(0.33)
    starts = {slot: 4 + 3 * slot for slot in plans}
    run = standard_run(acc_width, plans, starts, 6000, 0x77_0000, memory_run=run)
    return run, finish(run, Composer(plans), 6000)


@case
def rate(acc_width):
    """Carrier frequency rate, including a frequency word that wraps through +0.5 cycle."""
    rates = [0x0000_4000, -0x0000_4000, 0x0010_0000, None, 0x7FFF_FFFF, -1, -0x8000_0000, 0x8001]
    freqs = [0.01, -0.01, 0.5 - 1e-4, 0.0, -0.02, 0.003, 0.1, -0.2]
    plans = {}
    options = {}
    for slot in range(8):
        car_rate = rates[slot] if rates[slot] is not None else 0x2000
        plans[slot] = Plan(codes.ca_lane_words(slot + 1, 127), ca_plan_args(slot + 1, 127),
                           word(0.4), word(freqs[slot]), car_rate=car_rate & MASK32)
        options[slot] = {"carrier_rate": car_rate / float(1 << 64)}
    starts = {slot: 8 + 2 * slot for slot in plans}
    composer = Composer(plans)

    def new_rates(run, dump, composer):
        if dump.flags & (FLAG_FLIP | FLAG_FINAL):
            return
        target = (dump.seq + 1) & 0xFFFF
        freq, _, code, step = composer.words(dump.slot, target)
        car_rate = int(composer.rng.integers(-(1 << 24), 1 << 24)) & MASK32
        window = dump.epoch_time - run.time_base + 3
        run.update(window, dump.slot, Update(dump.gen, target, (freq, car_rate, code, step)))

    composer.custom = {3: new_rates}
    run = standard_run(acc_width, plans, starts, 6000, 0xABC0_0000, options=options)
    return run, finish(run, composer, 6000)


# MAIN


def main():
    parser = argparse.ArgumentParser(description="Write one lane test case.")
    parser.add_argument("--case", required=True, choices=sorted(CASES))
    parser.add_argument("--acc-width", type=int, default=24)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    if not 20 <= args.acc_width <= 32:
        parser.error("--acc-width must be 20 to 32")
    run, _ = CASES[args.case](args.acc_width)
    dumps = run.write(args.out, f"case {args.case}, ACC_WIDTH {args.acc_width}")
    print(f"{args.case}: {run.end} windows, {len(dumps)} dumps, late {run.late_counts()}")
    if not dumps:
        sys.exit("case produced no dumps")


if __name__ == "__main__":
    main()
