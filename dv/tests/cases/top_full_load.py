#!/usr/bin/env python3
import top_aiding as aiding
import top_records
import top_scenarios as scenarios
from top_scenarios import MS, START, Channel, Plan, acq, block, codes, records, require

# CHANNEL MIX
# Per lane, slots 0 to 4 track GPS L1 C/A from the Gold generator, slot 5 a 1,023-chip BOC(1,1)
# pilot from code memory and slots 6 and 7 L5 I or Q. Every channel runs 1 ms intervals in
# Kalman mode and is aided, so all 128 channels dump within a few windows of each other.
MEMORY_SLOT = 5
MEMORY_CHIPS = 1023
MEMORY_HOST = 0x3000_0000
L5_CODES = [(prn, component) for prn in range(1, 5) for component in "IQ"]

# Searches run back to back from the enable of the bands, each posted ACQ_GAP windows after the
# model's end of the one before, until one is in progress at the last epoch. With 12 bins a
# search and its gap take 84,596 windows, so the FFT passes of the first follow the first epoch
# and those of the second the second epoch, and in a 9.5 ms span the eighth search still runs
# at the ninth epoch.
ACQ_PRN = 1  # the satellite of channel 0
ACQ_SEARCH = acq.SearchCommand(first_bin=-6500, bin_step=500, bins=12, blocks=1)
ACQ_FIRST = 100
ACQ_GAP = 1000

# The PPS latch falls in the record burst of the first epoch and the command latch in that of
# the second.
PPS_AT = START + MS + 5000
PPS_PERIOD = 4 * MS
LATCH_AT = START + 2 * MS + 5000


def epoch_count(windows):
    return (windows - START - block.END_MARGIN) // MS


def doppler_of(number):
    return -3800.0 + 61.0 * number


def memory_code(lane):
    """Code number and chips of a lane's memory code: the first 1,023 chips of the model's
    stand-in E1 code of that number."""
    number = 1 + lane
    return number, codes.e1_like_code(number)[:MEMORY_CHIPS]


def full_channel(number):
    slot, lane = number % 8, number // 8
    doppler = doppler_of(number)
    options = dict(doppler=doppler, replica_doppler=doppler - 8.0,
                   code_bias_samples=(7 * number) % 5, cn0=50.0, raw=number % 4 == 0,
                   code_doppler=True, code_aided=True, seed=number)
    if slot == MEMORY_SLOT:
        code, chips = memory_code(lane)
        channel = Channel(number, prn=1, loop="dll", **options)
        channel.source.chips = chips
        channel.source.boc = True
        channel.source.secondary = codes.CS25
        channel.source.secondary_phase = top_records.E1_SECONDARY
        lane_words = codes.memory_lane_words(code, MEMORY_CHIPS, boc=True, band=0)
        taps_a, taps_b = codes.taps_words(128, 64, 0, -64, -128)
        lane_words.update({0x05: taps_a, 0x06: taps_b,
                           0x07: codes.frame_word(1, 1, sec_len=25, sec=top_records.E1_SECONDARY)})
        channel.lane.update(lane_words)
        channel.loop = scenarios.loop_bank("dll", 15.0, 10.0, 2.0, costas=False, t=1e-3)
    elif slot >= 6:
        prn, component = L5_CODES[(2 * lane + slot - 6) % len(L5_CODES)]
        channel = Channel(number, prn=prn, band=1, loop="pull_in", bn_pll=10.0, **options)
        channel.source.chips = codes.l5_code(prn, component)
        channel.lane.update(codes.l5_lane_words(prn, component))
    else:
        prn = 1 + (5 * lane + slot) % 32
        channel = Channel(number, prn=prn, loop="pull_in", bn_pll=10.0, **options)
    aiding.aided(channel)
    channel.filter = scenarios.filter_bank(True, band=channel.band)
    return channel


def code_loads(num_lanes):
    """CODE_LOAD of every lane's memory code from host memory, with the host's words."""
    commands, memory = [], {}
    for lane in range(num_lanes):
        code, chips = memory_code(lane)
        words = codes.chips_to_words(chips)
        host = MEMORY_HOST + 0x1000 * code
        commands.append(block.raw_command(block.OP_CODE_LOAD, 0, 0,
                                          [320 * code, len(words), 0, host, 0]))
        memory.update({host + 4 * index: word for index, word in enumerate(words)})
    return commands, memory


def search_end(window):
    """The model's last busy window of a search posted at window."""
    probe = block.Block(num_lanes=1)
    answer = probe._acq_start(0, scenarios.acq_start_command(ACQ_SEARCH),
                              window + block.COMMAND_DELAY)
    require(answer is None, "the search command is accepted")
    return probe.acq_searches[-1][3]


# SCENARIO


def full_load(windows, num_lanes):
    channels = [full_channel(number) for number in range(8 * num_lanes)]
    plan = Plan(windows, channels)
    loads, memory = code_loads(num_lanes)
    for index, words in enumerate(loads):
        plan.commands.insert(index, block.Command(0, words))
    plan.code_memory = memory
    plan.config.update({f"host_word {address}": f"{word:08x}" for address, word in memory.items()})

    # Aiding: one entry per period from the channel's first item on, stamped mid-period and
    # posted 0.1 ms ahead. The composer refuses an entry before that item, which at full load
    # can take 130,000 cycles (16,250 windows) after its epoch.
    plan.aid_entries = 0
    for channel in channels:
        stamp = START + MS + MS // 2 + 8 * channel.number
        while stamp + 5000 < windows:
            plan.command(stamp - MS // 10, aiding.entry(channel, stamp))
            plan.aid_entries += 1
            stamp += MS

    g1, g2 = codes.ca_generators(ACQ_PRN)
    generators = acq.Generators.from_lane(g1, g2)
    plan.acq_writes = [(0x020, generators.g1_ctrl), (0x024, generators.g1_state),
                       (0x028, generators.g2_ctrl), (0x02C, generators.g2_state)]
    plan.acq_windows = []
    window = ACQ_FIRST
    while window <= START + epoch_count(windows) * MS:
        plan.command(window, scenarios.acq_start_command(ACQ_SEARCH))
        end = search_end(window)
        require(end + block.END_MARGIN < windows, f"search from window {window} ends at {end}, "
                f"past the stream's {windows} windows")
        plan.acq_windows.append((window, end))
        window = end + ACQ_GAP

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
    """Every class of record flows, every channel dumps at each measured epoch in Kalman mode
    with its updates in time in the model, a search is in progress at each of those epochs, and
    every aiding entry is taken."""
    counts = [sum(1 for r in model.records if r.record_class == k) for k in range(5)]
    require(all(counts), f"records of every class, got {counts}")
    searches = {r.words[1] & 0xFFFF for r in model.records
                if r.record_class == records.CLASS_ACQUISITION}
    require(searches == set(range(1, len(plan.acq_windows) + 1)),
            f"records of every search, got {sorted(searches)}")
    latches = {record_time(r.words) for r in model.records
               if r.record_class == records.CLASS_MEASUREMENT}
    pulses = set(range(PPS_AT, plan.windows, PPS_PERIOD))
    require(latches == {LATCH_AT} | pulses, f"latches at {sorted(latches)}")

    epochs = None
    for channel in plan.channels:
        rows = scenarios.tracking_words(model, channel.number)
        times = [record_time(words) for words in rows]
        require(len(rows) == epoch_count(plan.windows), f"channel {channel.number} has "
                f"{len(rows)} tracking records, expected {epoch_count(plan.windows)}")
        require(all(scenarios.kalman_record(words) for words in rows),
                f"channel {channel.number} in Kalman mode")
        for words in rows:
            flags = words[0] >> 16
            require(not flags & (1 << 3 | 1 << 4 | 1 << 10 | 1 << 12),
                    f"channel {channel.number}: late, dropped or merged item in the model")
        epochs = epochs or times
        require(all(abs(a - b) < 64 for a, b in zip(times, epochs)),
                f"channel {channel.number} dumps at {times}, channel 0 at {epochs}")

    # a search is in progress at every measured epoch, counted from its doorbell to the model's
    # end of it, which the engine's own end cannot pass
    for epoch in epochs:
        require(any(first < epoch <= end for first, end in plan.acq_windows),
                f"no search in progress at epoch {epoch}, searches {plan.acq_windows}")
    counters = model.composer.counters
    require(counters.order == counters.full == counters.not_running == counters.late == 0,
            f"aiding rejects or late entries: {counters}")
    require(counters.taken == plan.aid_entries,
            f"{counters.taken} of {plan.aid_entries} aiding entries taken")
    print(f"  {len(plan.channels)} channels, epochs {epochs}, records per class {counts}, "
          f"{counters.taken} aiding entries taken, searches from and to windows "
          f"{plan.acq_windows}")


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
