#!/usr/bin/env python3
import top_aiding as aiding
import top_records
import top_scenarios as scenarios
from top_scenarios import MS, START, Channel, Plan, acq, block, codes, records, require

# CHANNEL MIX
# Per lane, slots 0 to 4 track GPS L1 C/A from the Gold generator, slot 5 an E1 pilot from code
# memory and slots 6 and 7 L5 I or Q. Every channel is in Kalman mode and aided.
E1_SLOT = 5
E1_CODES = 4  # memory codes 1 to 4, shared by the E1 channels
E1_HOST = 0x3000_0000
L5_CODES = [(prn, component) for prn in range(1, 5) for component in "IQ"]
ACQ_PRN = 1  # the search looks for the satellite of channel 0
ACQ_SEARCH = acq.SearchCommand(first_bin=-2000, bin_step=500, bins=9, blocks=1)
ACQ_GAP = 1000  # windows from the model's end of a search to the next ACQ_START
LATCH_AT = START + 2 * MS + 30000
PPS_AT = START + 3 * MS + 40000
PPS_PERIOD = 4 * MS


def doppler_of(number):
    return -3800.0 + 61.0 * number


def e1_code_host(code):
    return E1_HOST + 0x1000 * code


def full_channel(number):
    slot, lane = number % 8, number // 8
    doppler = doppler_of(number)
    options = dict(doppler=doppler, replica_doppler=doppler - 8.0,
                   code_bias_samples=(7 * number) % 5, cn0=50.0, raw=number % 4 == 0,
                   code_doppler=True, code_aided=True, seed=number)
    if slot == E1_SLOT:
        code = 1 + lane % E1_CODES
        chips = codes.e1_like_code(code)
        channel = Channel(number, prn=1, loop="dll", **options)
        channel.source.chips = chips
        channel.source.boc = True
        channel.source.secondary = codes.CS25
        channel.source.secondary_phase = top_records.E1_SECONDARY
        lane_words = codes.memory_lane_words(code, codes.E1_LENGTH, boc=True, band=0)
        taps_a, taps_b = codes.taps_words(128, 64, 0, -64, -128)
        lane_words.update({0x05: taps_a, 0x06: taps_b,
                           0x07: codes.frame_word(1, 1, sec_len=25, sec=top_records.E1_SECONDARY)})
        channel.lane.update(lane_words)
        channel.loop = scenarios.loop_bank("dll", 15.0, 10.0, 2.0, costas=False, t=4e-3)
        aiding.aided(channel, 4 * MS)
        channel.code_period = 4 * MS
    elif slot >= 6:
        prn, component = L5_CODES[(2 * lane + slot - 6) % len(L5_CODES)]
        channel = Channel(number, prn=prn, band=1, loop="pull_in", bn_pll=10.0, **options)
        channel.source.chips = codes.l5_code(prn, component)
        channel.lane.update(codes.l5_lane_words(prn, component))
        aiding.aided(channel)
        channel.code_period = MS
    else:
        prn = 1 + (5 * lane + slot) % 32
        channel = Channel(number, prn=prn, loop="pull_in", bn_pll=10.0, **options)
        aiding.aided(channel)
        channel.code_period = MS
    channel.filter = scenarios.filter_bank(True, band=channel.band)
    return channel


def e1_loads():
    """CODE_LOAD of every E1 memory code from host memory, with the host's words."""
    commands, memory = [], {}
    for code in range(1, E1_CODES + 1):
        words = codes.chips_to_words(codes.e1_like_code(code))
        host = e1_code_host(code)
        commands.append(block.raw_command(block.OP_CODE_LOAD, 0, 0,
                                          [320 * code, len(words), 0, host, 0]))
        memory.update({host + 4 * index: word for index, word in enumerate(words)})
    return commands, memory


# SCENARIO


def full_load(windows, num_lanes):
    channels = [full_channel(number) for number in range(8 * num_lanes)]
    plan = Plan(windows, channels)
    loads, memory = e1_loads()
    for index, words in enumerate(loads):
        plan.commands.insert(index, block.Command(0, words))
    plan.code_memory = memory
    plan.config.update({f"host_word {address}": f"{word:08x}" for address, word in memory.items()})

    # Aiding: one entry per code period from the channel's first item on, posted 0.1 ms ahead of
    # its stamp. The composer refuses an entry before that item, which at full load can take
    # 130,000 cycles (16,250 windows) after its epoch, so the first E1 entry is posted 20,500
    # windows after the first E1 epoch. The other stamps fall mid-period.
    for channel in channels:
        period = channel.code_period
        stamp = START + period + (MS // 2 if period == MS else 28000) + 8 * channel.number
        while stamp + 5000 < windows:
            plan.command(stamp - MS // 10, aiding.entry(channel, stamp))
            stamp += period

    # Acquisition of channel 0's satellite. The second search follows the model's end of the
    # first, so that the engine is no longer busy with it.
    g1, g2 = codes.ca_generators(ACQ_PRN)
    generators = acq.Generators.from_lane(g1, g2)
    plan.acq_writes = [(0x020, generators.g1_ctrl), (0x024, generators.g1_state),
                       (0x028, generators.g2_ctrl), (0x02C, generators.g2_state)]
    first = MS // 4
    plan.command(first, scenarios.acq_start_command(ACQ_SEARCH))
    probe = block.Block(num_lanes=1)
    answer = probe._acq_start(0, scenarios.acq_start_command(ACQ_SEARCH),
                              first + block.COMMAND_DELAY)
    require(answer is None, "the search command is accepted")
    second = probe.acq_searches[-1][3] + ACQ_GAP
    plan.command(second, scenarios.acq_start_command(ACQ_SEARCH))
    plan.acq_windows = (first, second)

    # a measurement latch by command and one at a PPS pulse
    plan.command(LATCH_AT - 20000, block.latch(True, LATCH_AT, 0))
    plan.reg_writes = [(block.REG_PPS_WIDTH, 10), (block.REG_PPS_PERIOD, PPS_PERIOD),
                       (block.REG_PPS_CMP_LO, PPS_AT), (block.REG_PPS_CMP_HI, 0),
                       (block.REG_PPS_CTRL, 1), (block.REG_LATCH_CTRL, 1)]

    plan.units = block.ALL_UNITS
    plan.check_registers = True
    plan.config.update({f"expect_overflow {k}": 0 for k in range(5)})
    plan.config["load_monitor"] = 1
    plan.checks = [check_full_load]
    return plan


def check_full_load(plan, model):
    """Every class of record flows, every channel is in Kalman mode with its updates in time in
    the model, and every aiding entry is taken."""
    counts = [sum(1 for r in model.records if r.record_class == k) for k in range(5)]
    require(all(counts), f"records of every class, got {counts}")
    searches = {r.words[1] & 0xFFFF for r in model.records
                if r.record_class == records.CLASS_ACQUISITION}
    require(len(searches) == 2, f"records of both searches, got {sorted(searches)}")
    latches = {record_time(r.words) for r in model.records
               if r.record_class == records.CLASS_MEASUREMENT}
    pulses = set(range(PPS_AT, plan.windows, PPS_PERIOD))
    require(latches == {LATCH_AT} | pulses, f"latches at {sorted(latches)}")
    for channel in plan.channels:
        rows = scenarios.tracking_words(model, channel.number)
        require(len(rows) >= 1, f"channel {channel.number} has tracking records")
        require(all(scenarios.kalman_record(words) for words in rows),
                f"channel {channel.number} in Kalman mode")
        for words in rows:
            flags = words[0] >> 16
            require(not flags & (1 << 3 | 1 << 4 | 1 << 10 | 1 << 12),
                    f"channel {channel.number}: late, dropped or merged item in the model")
    counters = model.composer.counters
    require(counters.order == counters.full == counters.not_running == counters.late == 0,
            f"aiding rejects or late entries: {counters}")
    print(f"  {len(plan.channels)} channels, records per class {counts}, "
          f"{counters.taken} aiding entries taken, searches at windows {plan.acq_windows}")


def record_time(words):
    return words[2] | words[3] << 32


SCENARIOS = {"full_load": lambda windows: full_load(windows, NUM_LANES[0])}
TESTS = {"full_load": [("full_load", {})]}
NUM_LANES = [16]


if __name__ == "__main__":
    import sys
    if "--num-lanes" in sys.argv:
        NUM_LANES[0] = int(sys.argv[sys.argv.index("--num-lanes") + 1])
    scenarios.SCENARIOS.update(SCENARIOS)
    scenarios.TESTS.update(TESTS)
    scenarios.main()
