#!/usr/bin/env python3
import top_aiding as aiding
import top_scenarios as scenarios
from top_scenarios import MS, START, Plan, block, records, require, signed

# CHANNELS
# Channels 0 and 1 have a second-order DLL behind a code bias. Channel 0 starts scalar, so its
# code correction and code integrator are away from zero when it flips into Kalman mode. Its
# replica starts 120 Hz low with the loop's carrier integrator set to make that up, so that its
# first carrier correction is large enough for its code share to show in the first code word.
# Channel 1 starts in Kalman mode and flips to scalar, where its DLL must start from zero. Both
# commits follow the first epoch, so both flips take effect at the third. Channel 8 starts in
# Kalman mode on a Doppler ramp. All three are aided every period, and a latch every quarter
# period takes their code phase.
INTO_CHANNEL = 0
OUT_CHANNEL = 1
START_CHANNEL = 8
DLL_BN = 2.0
LATCH_FIRST = START + 10000
LATCH_PERIOD = MS // 4
START_OFFSET = 120.0  # Hz below the signal, made up by ACC2 at the start of channel 0
COMMIT_DELAY = 20000  # windows after an epoch, once its record has left
WORD_TOLERANCE = 2  # code word units, for the residues and the rounding of the carrier word

# words of a tracking record
W_CAR_FREQ, W_CODE_RATE = 4, 5
W_CODE_ERR = 18
W_CAR_CORR, W_CODE_CORR = 21, 22
W_CAR_WORD, W_CODE_WORD = 23, 24


def second_order_dll(channel):
    """Loop words 0x06 and 0x07 of a second-order DLL of DLL_BN at 1 ms."""
    omega = DLL_BN / 0.53
    channel.loop[0x06] = round(omega * omega * 1e-3 * scenarios.KC)
    channel.loop[0x07] = round(1.414 * omega * scenarios.KC)


def kalman_code_rate(windows):
    into = scenarios.kalman_channel(INTO_CHANNEL, kalman=False, code_bias_samples=3.0,
                                    replica_doppler=1510.0 - START_OFFSET)
    into.loop[0x08] = round(START_OFFSET / scenarios.FS * 2 ** 42)
    out = scenarios.kalman_channel(OUT_CHANNEL, code_bias_samples=-2.0)
    started = scenarios.kalman_channel(START_CHANNEL, prn=9, doppler=-1210.0,
                                       replica_doppler=-1200.0, doppler_rate=80.0)
    for channel in (into, out):
        second_order_dll(channel)
    channels = [aiding.aided(channel) for channel in (into, out, started)]
    plan = Plan(windows, channels)

    # neither flip reloads the NCO or the loop, so neither captures
    first = START + MS + COMMIT_DELAY
    for channel, kalman in ((into, True), (out, False)):
        channel.filter = scenarios.filter_bank(kalman)
        for words in channel.commands():
            plan.command(first, words)
        plan.command(first + 1000, block.commit(channel.number, reload_filter=kalman,
                                                not_before=first + 2000))

    for channel in channels:
        stamp = START + MS + MS // 2 + 16 * channel.number
        while stamp + MS // 2 < windows:
            plan.command(stamp - MS // 10, aiding.entry(channel, stamp))
            stamp += MS
    plan.command(LATCH_FIRST - 5000, block.latch(True, LATCH_FIRST, LATCH_PERIOD))

    plan.units = block.ALL_UNITS
    plan.check_registers = True
    plan.checks = [check_code_rate]
    return plan


# CHECKS
# Written from the composer's "Code rate in Kalman mode" and the loop unit's code filter. The
# code word follows the code share of the carrier word's change, plus the change of the loop
# code term Lk, which is 0 in Kalman mode.


def code_share(channel, car_change):
    return signed(car_change) * channel.composer[0x03] / 2 ** 32


def first_dll_output(channel, code_err):
    """code_corr of a DLL that starts from a zero state."""
    def mul(error, gain):
        return (error * gain + (1 << 15)) >> 16

    def sat32(value):
        return max(-(1 << 31), min((1 << 31) - 1, value))

    out = sat32(sat32(mul(code_err, channel.loop[0x06]) >> 1) + mul(code_err, channel.loop[0x07]))
    return (out + (1 << 15)) >> 16


def check_step(channel, before, after, loop_change, what):
    expected = code_share(channel, after[W_CAR_WORD] - before[W_CAR_WORD]) + loop_change
    step = signed(after[W_CODE_WORD] - before[W_CODE_WORD])
    require(abs(step - expected) <= WORD_TOLERANCE,
            f"channel {channel.number} {what}: code word steps by {step}, expected {expected:.1f}")


def check_code_rate(plan, model):
    modes = {}
    for channel in plan.channels:
        rows = scenarios.tracking_words(model, channel.number)
        modes[channel.number] = [scenarios.kalman_record(words) for words in rows]
        for index, words in enumerate(rows):
            if modes[channel.number][index]:
                require(words[W_CODE_CORR] == 0, f"channel {channel.number} record {index}: "
                        f"loop code correction {signed(words[W_CODE_CORR])} in Kalman mode")
        for index in range(1, len(rows)):
            before, after = rows[index - 1], rows[index]
            kalman = modes[channel.number][index - 1], modes[channel.number][index]
            if kalman == (False, False):
                check_step(channel, before, after,
                           signed(after[W_CODE_CORR]) - signed(before[W_CODE_CORR]),
                           f"scalar record {index}")
            elif kalman == (True, True):
                check_step(channel, before, after, 0, f"Kalman record {index}")
            elif kalman == (False, True):
                check_step(channel, before, after, -signed(before[W_CODE_CORR]),
                           f"into Kalman mode at record {index}")
            else:
                restart = first_dll_output(channel, signed(after[W_CODE_ERR]))
                require(signed(after[W_CODE_CORR]) == restart,
                        f"channel {channel.number} record {index}: code correction "
                        f"{signed(after[W_CODE_CORR])} out of Kalman mode, a DLL from zero "
                        f"gives {restart}")
                check_step(channel, before, after, restart, f"out of Kalman mode at record {index}")

        # a start captures the item's words, and the first words add the item's own correction
        first = rows[0]
        car_step = signed(first[W_CAR_WORD] - first[W_CAR_FREQ])
        correction = signed(first[W_CAR_CORR])
        if modes[channel.number][0]:
            require(abs(car_step - correction / 2 ** 16) <= 1,
                    f"channel {channel.number}: first carrier word steps by {car_step}, the "
                    f"filter's frequency step is {correction / 2 ** 16:.1f}")
        else:
            require(car_step == correction, f"channel {channel.number}: first carrier word "
                    f"steps by {car_step}, the loop correction is {correction}")
        check_step(channel, {W_CAR_WORD: first[W_CAR_FREQ], W_CODE_WORD: first[W_CODE_RATE]},
                   first, signed(first[W_CODE_CORR]), "at the start")

    pattern = {number: "".join("K" if mode else "S" for mode in flags)
               for number, flags in modes.items()}
    print(f"  modes {pattern}")
    require(pattern == {INTO_CHANNEL: "SSSKK", OUT_CHANNEL: "KKKSS", START_CHANNEL: "KKKKK"},
            "channel 0 flips into Kalman mode and channel 1 out of it at the third epoch")
    rows = scenarios.tracking_words(model, INTO_CHANNEL)
    require(rows[2][W_CODE_CORR] != 0, "the loop code term is not zero at the switch")
    latches = [record for record in model.records
               if record.record_class == records.CLASS_MEASUREMENT]
    require(len({record.words[2] for record in latches}) >= 16, "latches of the code phase")
    counters = model.composer.counters
    require(counters.taken > 0 and counters.order == counters.full == counters.late == 0,
            f"aiding entries {counters}")


SCENARIOS = {"kalman_code_rate": kalman_code_rate}
TESTS = {"kalman_code_rate": [("kalman_code_rate", {})]}


if __name__ == "__main__":
    scenarios.SCENARIOS.update(SCENARIOS)
    scenarios.TESTS.update(TESTS)
    scenarios.main()
