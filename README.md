# Yaffle-GNSS tracking block

Yaffle-GNSS is a dual-band (L1/E1 and L5/E5a) GNSS baseband tracking block in SystemVerilog for
ASAP7 at 600 MHz. The default build tracks 128 channels on 16 time-multiplexed correlator lanes.
The host programs it through AXI4-Lite registers and a command ring in its memory, and receives
tracking, raw-dump and event records through rings written by the block's AXI4 master.

```
 L1 stream -> [conditioning L1] --+--> [correlator array: lanes x 8 slots] --dumps--> [dump queue]
 L5 stream -> [conditioning L5] --+       ^ pending updates   ^ code words                |
                                  |       |               [code memory]                   v
 [timebase] -- windows, time, PPS |       |                                    [extended integration]
                                          |                                               | items
 [context store] <-- commits --- [host interface] <-- records -- [composer] <-- [update scheduler]
                                  AXI4-Lite, AXI4 master, irq                         |      ^   |
                                                                          [loop unit] <+-----+   |
                                                                      [Kalman engine] <----------+
```

## Features that work today

- Two sample streams of 4-bit I and Q with input FIFOs, pulse blanking, DC removal,
  requantization and power statistics per band.
- Receiver time, PPS from an atomic compare value, and time marks through a synchronizer.
- Correlator lanes of eight channel slots: 32-bit carrier and code NCOs with a frequency-rate
  word, 3-bit carrier wipe-off, five taps at programmable spacing, BOC(1,1), a noise correlator,
  a programmable two-register Gold generator (GPS L1 C/A and L5) and a 64-code memory.
- Atomic per-channel start, stop and reconfiguration at interval ends, with generation-tagged
  pending updates.
- Extended integration over N code periods and M blocks with secondary-code wipe-off on pilots,
  the maximum-likelihood bit-transition search over up to 16 sign hypotheses on data channels,
  and FLL cross and dot sums.
- A scheduler with one item in flight per channel, a stated service bound, and a filter class that
  takes Kalman-mode updates through the Kalman engine in order.
- The Kalman engine: a binary32 fused multiply-add and divider (checked bit for bit against
  softfloatpy), 16 hardware threads and a fixed microprogram that runs the five-state channel
  filter with its normalized-innovation test, isolation and restart, and corrections predicted to
  their load epoch.
- The loop unit: Costas and pure-PLL discriminators, FLL cross-dot, normalized early-minus-late,
  bilinear-transform loop filters, the closure sequence FLL, FLL-assisted PLL, PLL, lock detectors,
  C/N0 and the false-lock detector.
- The composer: one word formula for scalar and Kalman mode, 48-bit precision with the rounding
  residue carried, saturation.
- The host interface: registers, command ring with every command decoded, code-memory load,
  five record rings with credit arbitration, overflow counters and interrupt coalescing.

Not built yet: acquisition, the L5 hand-over, the measurement latch and the notch filters. Their
commands are rejected with reason `NOT_BUILT`.

## Documents

- `doc/interface.rst`: ports, registers, commands, records and every rule a test needs.
- `doc/architecture.rst`, `doc/lane.rst`, `doc/kalman.rst`: the design.
- `doc/design_review.rst`: the review findings and the test that covers each.
- `doc/verification.rst`: the reference model, the testbenches and how tests are run.
- `doc/known_issues.rst`: the known-issues list.
- `sw/yf_regs.h`: the register header.
- `tools/README.rst`: the tools behind each make target and their versions.

## Building and testing

The test command is

```
make lint test elab mutants
```

`.ci/run` installs what the checks need and runs exactly that. `make formal` runs the SymbiYosys
proofs and `make synth` the synthesis of the full design. Neither runs in CI yet.

## Measured results

Every figure below names the make target that produced it, run on this repository.

| Target | Result |
|---|---|
| `make lint` | Verilator `-Wall` and slang clean on five builds: `NUM_LANES` 2, 4 and 16, and two builds with `MAX_M` 1 and 3 and `ACC_WIDTH` 20 and 32 |
| `make test` | 176 tests, each in the simulator and in Verilator: 174 pass, and `lane_mem_busy` and `kf_filter_steps` fail as listed known issues. `.ci/run` (lint, test, elab, mutants) takes about 27 minutes with `-j8`. |
| `make elab` | the full design passes the synthesis lint with no latch, combinational loop, undriven or multiply driven net |
| `make mutants` | the 20 rows of the eight units in `dv/mutants/units.txt`: 18 killed, 2 proved equivalent (`make formal-equiv`). The 8 correlator rows are killed when run by hand. |
| `make formal` | context-store isolation proved unbounded; dump queue (depth 10), scheduler service bound (depth 16), the scheduler's filter path (depth 14) and record-ring pointers (depth 16) hold as bounded proofs |
| `make test-kf_filter_accuracy` | 1,000 filter updates at 1 ms: the engine's states stay within 2.1e-8 cycle of phase and 8.0e-6 Hz of frequency of the float64 model (the target is 1e-3 cycle and 0.01 Hz) |
| `make test-kf_filter_load` | 128 filter updates offered at once, 30% of result cycles stalled: worst latency 128,672 cycles, against 600,000 cycles in 1 ms; one update costs 16,048 cycles |
| `make synth SYNTH_PARAMS=NUM_LANES=2` | 339,908 cells, 91,065 of them registers; the synthesis estimate misses the 1,667 ps clock by 199 ps on the loop unit's divider |

The default 16-lane build has not been synthesized, and nothing has been placed or routed. The
synthesis figures above predate the Kalman engine and the transition search. The full-load target
is measured for the engine alone, and the acquisition target is not measured, because the
acquisition engine is not built (see `doc/known_issues.rst`).
