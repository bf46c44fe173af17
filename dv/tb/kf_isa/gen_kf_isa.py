#!/usr/bin/env python3
"""Commands and expected results for the Kalman engine instruction-level testbench.

Expected values come from the instruction-set simulator dv/model/yfmodel/kf_isa.py, which
computes in softfloat. The test program's committed package is checked against its source.
"""

import argparse
import random
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(REPO / "dv" / "model"))
sys.path.insert(0, str(REPO / "rtl" / "kf"))
import kf_asm  # noqa: E402
from yfmodel import kf_isa  # noqa: E402

MASK32 = 0xFFFFFFFF
MASK40 = (1 << 40) - 1
CHANNELS = 128
THREADS = 16

REG_UPDATES = 0x000
REG_FAILS = 0x004
REG_ISOLATIONS = 0x008
REG_DIAG_CHANNEL = 0x00C
REG_DIAG = 0x010
REG_FP_FLAGS = 0x024
REG_MAX_LATENCY = 0x028

SPECIALS = [
    0x00000000, 0x80000000, 0x3F800000, 0xBF800000, 0x3F000000, 0xBF000000, 0x3FC00000, 0x40200000,
    0xC0200000, 0x40600000, 0x7F800000, 0xFF800000, 0x7FC00000, 0x7F800001, 0xFFC00001, 0x7F7FFFFF,
    0xFF7FFFFF, 0x00800000, 0x80800000, 0x00000001, 0x807FFFFF, 0x007FFFFF, 0x4F000000, 0xCF000000,
    0x4EFFFFFF, 0xCF000001, 0x4F000001, 0x3EFFFFFF, 0x3F000001, 0x4B000001, 0x4B7FFFFF, 0x7FFFFFFF,
    0xFFFFFFFF, 0x01000001, 0x00FFFFFF, 0x0C000000, 0x73800000, 0x34000000,
]

# Every ordered pair of these is one item's a and b in the operand tests.
PAIR_VALUES = [
    0x00000000, 0x80000000, 0x3F800000, 0xBF800000, 0x3F000000, 0x40200000, 0xC0200000, 0x7F800000,
    0xFF800000, 0x7FC00000, 0x7F800001, 0x00000001, 0x807FFFFF, 0x4F000000, 0xCF000000,
]


def operand(rng):
    kind = rng.random()
    if kind < 0.45:
        return rng.choice(SPECIALS)
    if kind < 0.75:
        return rng.getrandbits(32)
    exponent = rng.randrange(100, 155)
    return rng.getrandbits(1) << 31 | exponent << 23 | rng.getrandbits(23)


class Model:
    def __init__(self, program, rng):
        self.prog = kf_isa.load(program)
        self.rng = rng
        self.cmds = []
        self.expected = []
        self.banks = {}
        self.state = {}
        self.reset_model()

    def reset_model(self):
        self.seen = set()
        self.gen = {}
        self.restart = set()
        self.reload_filter = set()
        self.updates = 0
        self.fails = 0
        self.isolations = 0
        self.diag_channel = 0
        self.diag = [0] * 5
        self.flags = 0

    # STIMULUS
    def prm(self, channel, bank, word, data):
        self.banks.setdefault((bank, channel), [0] * 32)[word] = data & MASK32
        self.cmds.append(f"prm {channel:x} {bank:x} {word:x} {data & MASK32:08x}")

    def fill_banks(self, channel, words=None):
        for bank in (0, 1):
            for word in range(32):
                value = words[bank][word] if words else operand(self.rng)
                self.prm(channel, bank, word, value)

    def set_reload_filter(self, channel, value, gens=(0, 1)):
        """Reload filter of the commits that made the given generations of the channel."""
        for gen in gens:
            if value:
                self.reload_filter.add((channel, gen))
            else:
                self.reload_filter.discard((channel, gen))
            self.cmds.append(f"reloadf {channel:x} {gen:x} {int(value)}")

    def do_restart(self, channel):
        self.restart.add(channel)
        self.cmds.append(f"restart {channel:x}")

    def scalar_notice(self, channel):
        self.restart.add(channel)
        self.cmds.append(f"scalar {channel:x}")

    def restart_and_notice(self, restart_channel, scalar_channel):
        self.restart.update((restart_channel, scalar_channel))
        self.cmds.append(f"both {restart_channel:x} {scalar_channel:x}")

    def item(self, channel, gen=0, start=False, sums=None, samples=None, periods=None, loaded=None):
        rng = self.rng
        if sums is None:
            sums = [rng.randrange(-(1 << 39), 1 << 39) >> rng.randrange(0, 39) for _ in range(6)]
        samples = rng.randrange(1, 1 << 24) if samples is None else samples
        periods = rng.randrange(1, 128) if periods is None else periods
        time = rng.getrandbits(64)
        # load fields packed as in the command: step_loaded, set_loaded, load_age from bit 2
        if loaded is None:
            set_loaded = rng.getrandbits(1)
            loaded = (set_loaded and rng.getrandbits(1)) | set_loaded << 1
            loaded |= (rng.randrange(0, 512) if set_loaded else 0) << 2
        loaded = int(loaded)
        reload = (start or channel not in self.seen or channel in self.restart
                  or ((channel, gen) in self.reload_filter and gen != self.gen.get(channel)))
        self.seen.add(channel)
        self.gen[channel] = gen
        self.restart.discard(channel)

        in_words = kf_isa.input_words(sums, samples, periods, reload, step_loaded=loaded & 1,
                                      set_loaded=loaded >> 1 & 1, load_age=loaded >> 2 & 0x1FF)
        bank = self.banks.get((gen, channel), [0] * 32)
        state = self.state.get(channel, [0] * 32)
        run = kf_isa.run_detail(self.prog, in_words, bank, state)
        self.state[channel] = run.state
        out = run.out
        res = kf_isa.result(out)
        self.flags |= run.flags
        self.updates += 1
        self.fails += bin(res["fail"]).count("1")
        self.isolations += res["new_isolation"]
        if channel == self.diag_channel:
            self.diag = res["diag"]

        sums_text = " ".join(f"{value & MASK40:010x}" for value in sums)
        self.cmds.append(f"item {channel:x} {gen:x} {int(start)} {time:016x} {sums_text} "
                         f"{samples:x} {periods:x} {loaded:x}")
        state_text = " ".join(f"{word:08x}" for word in res["state"])
        self.expected.append(
            f"res {channel:x} {res['phase_step'] & MASK32:08x} {res['freq_step'] & MASK32:08x} "
            f"{state_text} {res['fail']:x} {res['fail_run']:x} {res['isolated']:x} "
            f"{res['new_isolation']:x} {time:016x}")

    def apply_event(self, event):
        kind, channel = event[0], event[1]
        if kind == "reloadf":
            if event[3]:
                self.reload_filter.add((channel, event[2]))
            else:
                self.reload_filter.discard((channel, event[2]))
        else:
            self.restart.add(channel)

    def timed_item(self, channel, gen=0, start=False, before=(), accept=(), after=()):
        """An item with reload flag changes, RESTARTs and scalar notices in the cycle before its
        acceptance, the cycle of the acceptance and the cycle after it. Events are ("reloadf",
        channel, gen, value), ("restart", channel) and ("scalar", channel), with at most one
        RESTART and one notice per cycle. The item takes the reload flags as they stand in the
        cycle of its acceptance, and a RESTART or notice from that cycle on applies to the next
        item of its channel."""
        for when, events in (("before", before), ("accept", accept), ("after", after)):
            for kind in ("restart", "scalar"):
                if sum(1 for event in events if event[0] == kind) > 1:
                    raise ValueError(f"two {kind} events in one cycle")
            for event in events:
                channel_arg, gen_arg, value = (tuple(event[1:]) + (0, 0))[:3]
                self.cmds.append(f"side {when} {event[0]} {channel_arg:x} {gen_arg:x} {int(value):x}")
        for event in before:
            self.apply_event(event)
        for event in accept:
            if event[0] == "reloadf":
                self.apply_event(event)
        self.item(channel, gen=gen, start=start)
        for event in accept:
            if event[0] != "reloadf":
                self.apply_event(event)
        for event in after:
            self.apply_event(event)

    def wait(self, cycles):
        self.cmds.append(f"wait {cycles:x}")

    def drain(self):
        self.cmds.append("drain")

    def ready(self, res_percent, ev_percent):
        self.cmds.append(f"ready {res_percent:x} {ev_percent:x}")

    def write_reg(self, addr, data):
        self.cmds.append(f"wreg {addr:x} {data & MASK32:08x}")
        if addr in (REG_UPDATES, REG_FAILS, REG_ISOLATIONS):
            setattr(self, {REG_UPDATES: "updates", REG_FAILS: "fails",
                           REG_ISOLATIONS: "isolations"}[addr], 0)
        elif addr == REG_DIAG_CHANNEL:
            self.diag_channel = data & 0x7F
        elif addr == REG_FP_FLAGS:
            self.flags &= ~data & 0xF

    def check_reg(self, addr, value):
        self.cmds.append(f"rreg {addr:x} {value & MASK32:08x}")

    def check_regs(self):
        self.check_reg(REG_UPDATES, self.updates)
        self.check_reg(REG_FAILS, self.fails)
        self.check_reg(REG_ISOLATIONS, self.isolations)
        self.check_reg(REG_DIAG_CHANNEL, self.diag_channel)
        for index, word in enumerate(self.diag):
            self.check_reg(REG_DIAG + 4 * index, word)
        self.check_reg(REG_FP_FLAGS, self.flags)

    def check_flags(self, clear=True):
        self.check_reg(REG_FP_FLAGS, self.flags)
        if clear:
            self.write_reg(REG_FP_FLAGS, 0xF)

    def reset(self, cycles):
        self.cmds.append(f"reset {cycles:x}")
        self.expected.append("reset")
        self.reset_model()

    def cost(self, slots):
        self.cmds.append(f"cost {slots:x}")

    def write(self, out):
        out = Path(out)
        (out / "cmds.txt").write_text("\n".join(self.cmds + ["end"]) + "\n")
        (out / "expected.txt").write_text("\n".join(self.expected + ["end"]) + "\n")


# SCENARIOS


def operands_scenario(model, rng):
    """Every channel's two banks hold operands, and items alternate the generation."""
    pairs = [(a, b) for a in PAIR_VALUES for b in PAIR_VALUES]
    for channel in range(CHANNELS):
        words = [[operand(rng) for _ in range(32)] for _ in range(2)]
        for bank in (0, 1):
            slot = 2 * channel + bank
            if slot < len(pairs):
                words[bank][0], words[bank][1] = pairs[slot]
        model.fill_banks(channel, words)
    channels = list(range(CHANNELS))
    rng.shuffle(channels)
    for round_number in range(2):
        for start in range(0, CHANNELS, 8):
            for channel in channels[start:start + 8]:
                model.item(channel, gen=(channel + round_number) & 1)
            model.drain()
            # clear the flags in two halves
            model.check_flags(clear=False)
            model.write_reg(REG_FP_FLAGS, 0x5)
            model.check_flags(clear=False)
            model.write_reg(REG_FP_FLAGS, 0xA)
            model.check_flags(clear=False)
    model.check_regs()


def chain_scenario(model, rng):
    """Three rounds of sixteen threads, then a saturated stream that measures the cost."""
    for channel in range(64):
        words = []
        for _ in range(2):
            bank = [operand(rng) for _ in range(32)]
            bank[3] = kf_isa.f32_bits(rng.uniform(0.5, 1.5))
            bank[4] = kf_isa.f32_bits(rng.uniform(-4.0, 4.0))
            words.append(bank)
        model.fill_banks(channel, words)
    for channel in range(16):
        model.item(channel, gen=channel & 1)
    model.drain()
    model.check_flags()
    for channel in range(64):
        model.item(channel, gen=rng.getrandbits(1))
    model.drain()
    model.check_flags()
    model.check_regs()
    model.cost(len(model.prog) + 2 * sum(1 for ins in model.prog if ins.op == kf_isa.OP_DIV))


def divide_scenario(model, rng):
    """Sixteen threads divide in the same round, with special operands."""
    for channel in range(48):
        model.fill_banks(channel)
    for block in range(3):
        for channel in range(16 * block, 16 * block + 16):
            model.item(channel, gen=rng.getrandbits(1))
        model.drain()
        model.check_flags()
    model.check_regs()


def memory_scenario(model, rng):
    """Several channels keep their state across items, with the diagonal captured."""
    channels = [0, 1, 5, 17, 64, 100, 126, 127]
    for channel in channels:
        model.fill_banks(channel)
    model.write_reg(REG_DIAG_CHANNEL, 17)
    for _ in range(6):
        for channel in channels:
            model.item(channel, gen=rng.getrandbits(1),
                       sums=[rng.randrange(-1000, 1000) for _ in range(6)])
        model.drain()
        model.check_regs()
    model.write_reg(REG_DIAG_CHANNEL, 127)
    for channel in channels:
        model.item(channel, gen=0, sums=[rng.randrange(-1000, 1000) for _ in range(6)])
    model.drain()
    model.check_regs()


def reload_scenario(model, rng):
    """Start flag, first item, reload filter with a generation change, and RESTART."""
    for channel in range(8):
        words = [[rng.getrandbits(32) for _ in range(32)] for _ in range(2)]
        model.fill_banks(channel, words)

    def step(channel, gen=0, start=False):
        model.item(channel, gen=gen, start=start)
        model.drain()

    # first items and continuation
    for channel in range(8):
        step(channel)
    for channel in range(8):
        step(channel)
    # start flag
    step(2, start=True)
    step(2)
    # generation change without reload filter continues
    step(3, gen=1)
    step(3, gen=0)
    # reload filter with and without a generation change
    model.set_reload_filter(4, 1)
    step(4, gen=0)
    step(4, gen=1)
    step(4, gen=1)
    step(4, gen=0)
    model.set_reload_filter(4, 0)
    step(4, gen=1)
    # Each generation's first item follows the commit that made that generation, also when a
    # later commit with other flags was taken before the item.
    model.set_reload_filter(4, 0, gens=(0,))
    model.set_reload_filter(4, 1, gens=(1,))
    step(4, gen=0)
    model.set_reload_filter(4, 1, gens=(0,))
    model.set_reload_filter(4, 0, gens=(1,))
    step(4, gen=1)
    step(4, gen=0)
    model.set_reload_filter(4, 0, gens=(0,))
    model.set_reload_filter(4, 1, gens=(1,))
    step(4, gen=1)
    # RESTART between items
    model.do_restart(5)
    step(5)
    step(5)
    # RESTART while the channel's item is in the engine applies to the next item
    model.item(6)
    model.do_restart(6)
    model.drain()
    step(6)
    step(6)
    # RESTART of another channel, and two RESTARTs of one channel
    model.do_restart(0)
    model.do_restart(7)
    model.do_restart(7)
    step(1)
    step(7)
    step(7)
    step(0)
    model.check_regs()


def scalar_scenario(model, rng):
    """A scalar item between two Kalman items of one generation restarts the filter."""
    for channel in range(6):
        words = [[rng.getrandbits(32) for _ in range(32)] for _ in range(2)]
        model.fill_banks(channel, words)

    def step(channel, gen=0):
        model.item(channel, gen=gen)
        model.drain()

    for channel in range(6):
        step(channel)
        step(channel)
    # one-bank scalar stint without and with reload filter
    model.scalar_notice(0)
    step(0)
    step(0)
    model.set_reload_filter(1, 1)
    model.scalar_notice(1)
    step(1)
    step(1)
    model.set_reload_filter(1, 0)
    # notice while the channel's item is in the engine applies to the next item
    model.item(2, gen=1)
    model.scalar_notice(2)
    model.drain()
    step(2, gen=1)
    step(2, gen=1)
    # notice of another channel leaves this one running
    model.scalar_notice(4)
    step(3)
    # RESTART and notice in one cycle, for two channels and for one
    model.restart_and_notice(3, 5)
    step(3)
    step(5)
    step(4)
    model.restart_and_notice(5, 5)
    step(5)
    step(5)
    model.check_regs()


def reload_timing_scenario(model, rng):
    """Reload flag changes, RESTARTs and notices of the item's channel and of another channel in
    the cycles around the acceptance, each followed by items of both channels."""
    channels = range(6)
    for channel in channels:
        words = [[rng.getrandbits(32) for _ in range(32)] for _ in range(2)]
        model.fill_banks(channel, words)
    for channel in channels:
        model.item(channel)
        model.item(channel)
    model.drain()

    def follow(*pairs):
        for channel, gen in pairs:
            model.item(channel, gen=gen)
        model.drain()

    # RESTART and notice of the item's channel before, at and after the acceptance
    for when in ("before", "accept", "after"):
        for kind in ("restart", "scalar"):
            model.timed_item(1, **{when: [(kind, 1)]})
            model.drain()
            follow((1, 0), (1, 0))
    # of another channel, with the item's channel continuing
    for when in ("before", "accept", "after"):
        model.timed_item(1, **{when: [("restart", 2), ("scalar", 3)]})
        model.drain()
        follow((1, 0), (2, 0), (3, 0), (2, 0), (3, 0))
    # both at once for one channel, and an item of another channel between
    model.timed_item(4, accept=[("restart", 4), ("scalar", 4)], after=[("restart", 5)])
    follow((5, 0), (4, 0), (4, 0), (5, 0))

    # Reload filter of the item's generation set or cleared around a generation change
    for when in ("before", "accept", "after"):
        for value in (1, 0):
            model.set_reload_filter(1, 1 - value, gens=(1,))
            model.timed_item(1, gen=1, **{when: [("reloadf", 1, 1, value)]})
            model.drain()
            model.set_reload_filter(1, 0)
            follow((1, 0))
    # the other generation's flag and another channel's flag change, the item's own stays clear
    model.set_reload_filter(1, 1, gens=(0,))
    model.timed_item(1, gen=1, accept=[("reloadf", 1, 0, 0), ("reloadf", 2, 1, 1)],
                     after=[("reloadf", 1, 1, 1)])
    follow((2, 1), (1, 0), (2, 0))
    model.set_reload_filter(1, 0)
    model.set_reload_filter(2, 0)
    # a flag and a RESTART of one channel at the acceptance of another channel's item
    model.timed_item(3, gen=1, accept=[("reloadf", 4, 1, 1), ("restart", 4)],
                     after=[("reloadf", 4, 1, 0), ("scalar", 3)])
    follow((4, 1), (3, 1), (4, 1), (3, 1))

    # Random events around items on six channels, without draining
    for _ in range(120):
        timing = {}
        for when in ("before", "accept", "after"):
            events = []
            for _ in range(rng.randrange(0, 3)):
                events.append(("reloadf", rng.choice(channels), rng.getrandbits(1),
                               rng.getrandbits(1)))
            if rng.random() < 0.3:
                events.append(("restart", rng.choice(channels)))
            if rng.random() < 0.3:
                events.append(("scalar", rng.choice(channels)))
            timing[when] = events
        channel = rng.choice(channels)
        model.timed_item(channel, gen=rng.getrandbits(1), start=rng.random() < 0.05, **timing)
        if rng.random() < 0.3:
            model.item(rng.choice(channels), gen=rng.getrandbits(1))
    model.drain()
    model.check_regs()


def order_scenario(model, rng):
    """Results leave in acceptance order while the composer and event port stall."""
    channels = list(range(0, 128, 5))
    for channel in channels:
        model.fill_banks(channel)
    model.ready(30, 40)
    for _ in range(96):
        model.item(rng.choice(channels), gen=rng.getrandbits(1), periods=rng.randrange(1, 128),
                   sums=[rng.randrange(-100000, 100000) for _ in range(6)])
    model.drain()
    model.ready(100, 100)
    model.check_regs()


def reset_scenario(model, rng):
    """Reset while items are in flight, and an item in the first cycle after it."""
    channels = list(range(0, 40))
    for channel in channels:
        model.fill_banks(channel)
    for number, channel in enumerate(channels[:24]):
        model.item(channel, gen=number & 1, sums=[rng.randrange(-1000, 1000) for _ in range(6)])
    model.wait(300)
    model.reset(5)
    for number, channel in enumerate(channels[8:40]):
        model.item(channel, gen=number & 1, sums=[rng.randrange(-1000, 1000) for _ in range(6)])
    model.drain()
    model.check_regs()
    for channel in channels[:8]:
        model.item(channel, sums=[rng.randrange(-1000, 1000) for _ in range(6)])
    model.drain()
    model.check_regs()


def registers_scenario(model, rng):
    """Reset values, clearing by write, the diagonal channel and the sticky flags."""
    model.check_regs()
    model.check_reg(REG_MAX_LATENCY, 0)
    model.check_reg(0x02C, 0)
    model.check_reg(0x0FC, 0)
    model.write_reg(REG_DIAG_CHANNEL, 0xFFFFFFFF)
    model.check_reg(REG_DIAG_CHANNEL, 0x7F)
    model.write_reg(REG_DIAG_CHANNEL, 9)
    model.cmds.append(f"wreg {REG_DIAG + 4:x} ffffffff")  # read only, ignored
    channels = [3, 9, 40, 77]
    for channel in channels:
        model.fill_banks(channel)
    for _ in range(5):
        for channel in channels:
            model.item(channel, gen=rng.getrandbits(1), periods=rng.randrange(1, 128),
                       sums=[rng.randrange(-1000, 1000) for _ in range(6)])
        model.drain()
        model.check_regs()
        model.cmds.append("rlat")
    # any write clears a counter
    model.write_reg(REG_UPDATES, 0x1234)
    model.write_reg(REG_FAILS, 0)
    model.check_regs()
    model.write_reg(REG_ISOLATIONS, 1)
    model.cmds.append(f"wreg {REG_MAX_LATENCY:x} 00000000")
    model.check_regs()
    model.check_reg(REG_MAX_LATENCY, 0)
    # the low address bits are ignored
    model.check_reg(REG_DIAG_CHANNEL + 3, 9)
    for channel in channels:
        model.item(channel, gen=0, periods=4, sums=[rng.randrange(-1000, 1000) for _ in range(6)])
    model.drain()
    model.check_regs()
    model.cmds.append("rlat")


SCENARIOS = {
    "operands": operands_scenario,
    "chain": chain_scenario,
    "divide": divide_scenario,
    "memory": memory_scenario,
    "reload": reload_scenario,
    "scalar": scalar_scenario,
    "reload_timing": reload_timing_scenario,
    "order": order_scenario,
    "reset": reset_scenario,
    "registers": registers_scenario,
}


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--program", required=True, help="test program source")
    parser.add_argument("--scenario", required=True, choices=sorted(SCENARIOS))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    source = Path(args.program)
    package = source.with_name(source.stem + "_pkg.sv")
    assembler = kf_asm.assemble_file(source)
    if package.read_text() != kf_asm.package_text(assembler, source):
        sys.exit(f"{package} differs from what {source} assembles to")

    rng = random.Random(args.seed)
    model = Model(source, rng)
    SCENARIOS[args.scenario](model, rng)
    model.write(args.out)
    print(f"{args.scenario}: {len(model.cmds)} commands, "
          f"{sum(1 for line in model.expected if line.startswith('res'))} results")


if __name__ == "__main__":
    main()
