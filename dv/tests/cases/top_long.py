#!/usr/bin/env python3
import argparse
import pathlib
import sys

import numpy as np

import top_aiding
import top_latch
import top_scenarios as scenarios

FS = scenarios.FS
CHIP_UNIT = 2 ** -14


def carrier_hertz(word):
    word = word - (1 << 32) if word >> 31 else word
    return word * FS / 2 ** 32


def one_channel(ms, check):
    """The first-order DLL pulls in the 3-sample bias and settles at the error that the
    uncorrected code Doppler leaves, 4 Bn times smaller than the code rate offset."""
    plan = scenarios.one_channel(int(ms * scenarios.MS))
    model = plan.model()
    errors = np.array([result.code_err for _, _, result, _ in model.trace], dtype=np.float64)
    offset = scenarios.signal.L1_CHIP_RATE * 510.0 / scenarios.signal.L1_CARRIER
    predicted = offset / (4 * 2.0) / CHIP_UNIT
    settled = errors[len(errors) // 2:].mean()
    start = errors[:5].mean()
    print(f"one_channel: {len(errors)} updates, first five {start:.0f}, settled {settled:.0f}, "
          f"predicted {predicted:.0f} (2^-14 chip)")
    check(start < 0, f"one_channel code error starts negative ({start:.0f}), the replica leads")
    check(abs(settled - predicted) < 0.25 * predicted,
          f"one_channel code error settles at {settled:.0f}, predicted {predicted:.0f}")
    check(errors[len(errors) // 2:].std() < 2 * abs(predicted),
          "one_channel code error spread after settling")


def pull_in(ms, check):
    plan = scenarios.pull_in(int(ms * scenarios.MS))
    model = plan.model()
    closure = [result.closure for _, _, result, _ in model.trace]
    firsts = [closure.index(state) if state in closure else None for state in (0, 1, 2)]
    print(f"pull_in: {len(closure)} updates, first FLL, FLL-assisted PLL, PLL at {firsts}")
    check(closure[0] == 0, "pull_in starts in FLL")
    check(None not in firsts and firsts[0] < firsts[1] < firsts[2],
          "pull_in passes FLL, FLL-assisted PLL, then PLL")
    tail = closure[-len(closure) // 4:]
    check(tail.count(2) > 0.75 * len(tail), "pull_in stays in PLL over the last quarter")
    words = [composed.words[0] for _, _, _, composed in model.trace[-len(closure) // 4:]]
    hertz = np.mean([carrier_hertz(word) for word in words])
    print(f"pull_in: mean carrier over the last quarter {hertz:.3f} Hz")
    check(abs(hertz - 1510.0) < 0.5, f"pull_in carrier at {hertz:.3f} Hz, signal 1510 Hz")
    phases = np.array([result.phase_err for _, _, result, _ in model.trace[-len(closure) // 4:]])
    print(f"pull_in: mean phase error over the last quarter {phases.mean() / 65536:.4f} cycle")
    check(abs(phases.mean()) < 0.07 * 65536, "pull_in phase error near zero once in PLL")


def dynamics(ms, check):
    spread = {}
    for bn in (100.0, 5.0):
        plan = scenarios.dynamics(int(ms * scenarios.MS), bn)
        model = plan.model()
        errors = []
        for _, item, _, composed in model.trace:
            seconds = (item.epoch_time - scenarios.START) / FS
            errors.append(carrier_hertz(composed.words[0]) - (1550.0 + 50.0 * seconds))
        errors = np.array(errors[len(errors) // 2:])
        spread[bn] = errors.std()
        print(f"dynamics Bn {bn:g} Hz: carrier error after settling, mean {errors.mean():.3f} Hz, "
              f"spread {errors.std():.3f} Hz")
        check(abs(errors.mean()) < 2.0, f"dynamics Bn {bn:g} Hz follows 50 Hz/s")
    check(spread[5.0] < spread[100.0], "dynamics: 5 Hz is quieter than 100 Hz")


def generator_checks(plan, model, checks, check):
    for function in checks:
        try:
            function(plan, model)
            check(True, function.__name__)
        except scenarios.CheckFailed as failure:
            check(False, f"{function.__name__}: {failure}")


def latch(ms, check):
    """The phase invariant at a latch every 0.25 ms over the whole span, with aiding, Kalman
    phase steps and a reload."""
    plan = top_latch.latch_phase(int(ms * scenarios.MS), period=scenarios.MS // 4)
    model = plan.model()
    generator_checks(plan, model, plan.checks, check)


def aiding(ms, check):
    """Two entries per 4 ms code period and the residue carry under a ramp, over the span."""
    for build in (top_aiding.aiding_periods, top_aiding.aiding_accel):
        plan = build(int(ms * scenarios.MS))
        model = plan.model()
        generator_checks(plan, model, plan.checks, check)


CHECKS = {"one_channel": one_channel, "pull_in": pull_in, "dynamics": dynamics, "latch": latch,
          "aiding": aiding}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--check", required=True, choices=sorted(CHECKS))
    parser.add_argument("--ms", type=float, required=True)
    args = parser.parse_args()
    results = []

    def check(passed, name):
        results.append((bool(passed), name))

    CHECKS[args.check](args.ms, check)
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    with open(out / "selfcheck.txt", "w") as result:
        for passed, name in results:
            result.write(f"{'PASS' if passed else 'FAIL'} {name}\n")
            print(f"{'PASS' if passed else 'FAIL'} {name}")
    sys.exit(0 if results and all(passed for passed, _ in results) else 1)


if __name__ == "__main__":
    main()
