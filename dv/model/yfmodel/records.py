CLASS_TRACKING = 0
CLASS_RAW_DUMP = 1
CLASS_MEASUREMENT = 2
CLASS_ACQUISITION = 3
CLASS_EVENT = 4

MASK32 = 0xFFFFFFFF


def header(record_class, channel, gen, flags):
    return (record_class & 7) | (channel & 0x7F) << 8 | (gen & 1) << 15 | (flags & 0xFFFF) << 16


def header_dump_flags(flags):
    """Dump flags as the record header carries them, start at bit 16 up to interval_end at bit
    24, the reverse of the dump_flags_t packing that the lane model keeps."""
    out = 0
    for bit in range(9):
        if flags >> (8 - bit) & 1:
            out |= 1 << bit
    return out


def frame_word(seq, period, block, sec):
    return (seq & 0xFFFF) | (period & 0x1F) << 16 | (block & 7) << 21 | (sec & 0x7F) << 24


def beats(words):
    """128-bit beats of a record, word 0 in bits [31:0] of the first beat."""
    out = []
    for first in range(0, len(words), 4):
        value = 0
        for index, word in enumerate(words[first:first + 4]):
            value |= (word & MASK32) << (32 * index)
        out.append(value)
    return out


def raw_dump(channel, dump):
    """Raw dump record, 16 words, from a lane dump before the secondary wipe-off."""
    words = [header(CLASS_RAW_DUMP, channel, dump.gen, header_dump_flags(dump.flags)),
             frame_word(dump.seq, dump.period, dump.block, dump.sec),
             dump.epoch_time & MASK32, dump.epoch_time >> 32 & MASK32]
    for pair in dump.sums:
        words += [pair[0] & MASK32, pair[1] & MASK32]
    return words


def filter_words(filtered):
    """Words 26 to 31 of a tracking record, zero outside Kalman mode."""
    if filtered is None or not filtered.kalman:
        return [0] * 6
    status = (filtered.fail & 0x3F) | int(filtered.isolated) << 6 | 1 << 7 \
        | (filtered.fail_run & 0xFF) << 8
    return [value & MASK32 for value in filtered.state] + [status]


def tracking(item, result, set_a, word_sat, filtered=None):
    """Tracking record, 32 words, of an update item, its loop and filter results and the
    composed set A."""
    flags = header_dump_flags(item.dflags) | int(item.sum_sat) << 9 | int(item.sched_late) << 10 \
        | int(word_sat) << 11 | int(item.sched_dropped) << 12
    sums = [max(-(1 << 31), min((1 << 31) - 1, value)) & MASK32 for value in item.sums[2:8]]
    kalman = filtered is not None and filtered.kalman
    car_corr = filtered.freq_step if kalman else result.car_corr
    words = [header(CLASS_TRACKING, item.channel, item.gen, flags),
             frame_word(item.seq, item.period, item.block, item.sec),
             item.epoch_time & MASK32, item.epoch_time >> 32 & MASK32,
             item.car_freq & MASK32, item.code_rate & MASK32,
             item.car_phase & MASK32, item.car_phase >> 32 & MASK32,
             item.code_frac & MASK32,
             (item.samples & 0xFFFFFF) | (item.periods & 0x7F) << 24 | int(item.negated) << 31]
    words += sums
    words += [result.phase_err & MASK32, result.freq_err & MASK32, result.code_err & MASK32,
              (result.closure & 3) | int(result.pll_lock) << 2 | int(result.fll_lock) << 3
              | (item.hypothesis & 0xF) << 4 | (result.false_k & 0xFF) << 8 | (result.false_atten & 0xFFFF) << 16,
              (result.cn0 & 0xFFFF) | (result.lock_metric & 0xFFFF) << 16,
              car_corr & MASK32, result.code_corr & MASK32]
    words += [set_a[0] & MASK32, set_a[2] & MASK32, set_a[3] & MASK32]
    words += filter_words(filtered)
    return words


def measurement(channel, state, triggers, time):
    """Measurement record, 16 words, of a slot's state at a latch."""
    return [header(CLASS_MEASUREMENT, channel, state["gen"], triggers & 0xF),
            state["chip"] & 0x3FFF, time & MASK32, time >> 32 & MASK32, state["frac"] & MASK32,
            state["phase"] & MASK32, state["phase"] >> 32 & MASK32, state["freq"] & MASK32,
            state["cn0"] & 0xFFFF] + [0] * 7


def event(code, channel, gen, argument, time, data0=0, data1=0):
    """Event record, 8 words."""
    return [header(CLASS_EVENT, channel, gen, code & 0xFF), argument & 0xFFFF,
            time & MASK32, time >> 32 & MASK32, data0 & MASK32, data1 & MASK32, 0, 0]
