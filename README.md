# Yaffle-GNSS tracking block

Yaffle-GNSS is a dual-band (L1/E1 and L5/E5a) GNSS baseband tracking block in SystemVerilog for
ASAP7 at 600 MHz. The default build tracks 128 channels on 16 time-multiplexed correlator lanes.
The host programs it through AXI4-Lite registers and a command ring in its memory, and receives
tracking, raw-dump, measurement, acquisition and event records through rings written by the
block's AXI4 master.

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

- Two sample streams of 4-bit I and Q with input FIFOs, pulse blanking, DC removal, two
  adaptive notch filters, requantization and power statistics per band.
- Receiver time, PPS from an atomic compare value, and time marks through a synchronizer.
- A measurement latch of every running channel's code and carrier state at one sample, on a
  command schedule, a register write, the PPS or a time mark, written as measurement records.
- Correlator lanes of eight channel slots: 32-bit carrier and code NCOs with a frequency-rate
  word, 3-bit carrier wipe-off, five taps at programmable spacing, BOC(1,1), a noise correlator,
  a programmable two-register Gold generator (GPS L1 C/A and L5) and a 64-code memory.
- Atomic per-channel start, stop and reconfiguration at interval ends, with generation-tagged
  pending updates, and COMMIT checks that reject a bank with unwritten words, a code too short
  for its flip, an unsupported mode or mode switch, or a non-finite or non-positive filter word.
- Extended integration over N code periods and M blocks with secondary-code wipe-off on pilots,
  the maximum-likelihood bit-transition search over up to 16 sign hypotheses on data channels,
  and FLL cross and dot sums.
- A scheduler with one item in flight per channel, a stated service bound, and a filter class that
  takes Kalman-mode updates through the Kalman engine in order.
- The Kalman engine: a binary32 fused multiply-add and divider (checked bit for bit against
  softfloatpy), 16 hardware threads and a fixed microprogram that runs the five-state channel
  filter with its normalized-innovation test, isolation and restart, corrections predicted to
  their load epoch, and accounting of the corrections from the lane's interval load report, which
  neither a dropped dump nor a merge in the scheduler loses.
- The loop unit: Costas and pure-PLL discriminators, FLL cross-dot, normalized early-minus-late,
  bilinear-transform loop filters, the closure sequence FLL, FLL-assisted PLL, PLL, lock detectors,
  C/N0 and the false-lock detector.
- The composer: one word formula for scalar and Kalman mode, 48-bit precision with the rounding
  residue carried, saturation, and aiding from the host (range rate and acceleration with a
  receiver-time stamp, a four-entry queue per channel, recomposition on arrival and two word sets
  that the lane picks by the stamp).
- The L5 hand-over: a running L1/E1 channel hands its code phase and Doppler, scaled to L5/E5a, to
  an armed target channel at a chosen epoch.
- The host interface: registers, command ring with every command decoded, code-memory load,
  five record rings with credit arbitration, overflow counters and interrupt coalescing. A
  command's timing and answer do not depend on other channels' items, records or events: no unit
  waits for the event path while it executes a command, AIDING is answered after a fixed 128
  cycles and a code load is paced to end a fixed time after its last data beat.
- The acquisition engine: a 4.096 MS/s capture of up to 10 ms beside tracking, a Gold or
  code-memory replica with BOC(1,1) for E1, FFT correlation over up to 255 Doppler bins with
  non-coherent sums of up to 10 blocks, a peak, second peak and noise mean per search, and an
  abort.

## Documents

- `doc/interface.rst`: ports, registers, commands, records and every rule a test needs.
- `doc/architecture.rst`, `doc/lane.rst`, `doc/kalman.rst`, `doc/acquisition.rst`: the design.
- `doc/synthesis.rst`: synthesis and layout figures of every run, by unit and commit.
- `doc/design_review.rst`: the review findings and the test that covers each.
- `doc/verification.rst`: the reference model, the testbenches and how tests are run.
- `doc/known_issues.rst`: the known-issues list.
- `sw/yf_regs.h`: the register header.
- `tools/README.rst`: the tools behind each make target and their versions.

## Building and testing

The test command is

```
make lint test elab mutants formal
```

`.ci/run` installs what the checks need and runs exactly that, with the parallelism taken from
the core count, and prints the wall and CPU time of every step and of the whole run. Outside CI,
`make synth` synthesizes the full design, `make pnr PNR_TOP=<unit>` lays out one unit, `make
pnr-eq` proves its routed netlist equal to the RTL, `make gate-reset GATE_TOP=<unit>` runs a
netlist through reset from unknown values and `make gate-test` runs a top-level test on the
two-lane netlist. `make test COVERAGE=1 coverage` builds the Verilator models with line and branch
coverage and reports it by unit with the cover points of the test plan. Coverage is not in CI
(`doc/known_issues.rst`). The tools behind each target are listed in `tools/README.rst`.

## Measured results

Every figure names the make target that produced it, run on this repository.

| Target | Result |
|---|---|
| `make test-top_full_load` | 128 channels, all in Kalman mode, aided and at 1 ms, with acquisition searches back to back, a command and a PPS latch and 30% of write responses stalled, over 2.3 ms: every tracking record is complete before its channel's next dump, with no late, dropped or merged item and no ring overflow. Worst latency 135,332 cycles from a period's last sample to its record's write response, 0.226 of the 1 ms period (cd8c3b3 and b22521b) |
| `make test-kf_filter_accuracy` | 1,000 updates at 1 ms (VCTCXO, IMU 5 cm/s²/√Hz) and 1,000 at 100 ms (OCXO, IMU 20): within 5.2e-8 cycle of phase and 8.0e-6 Hz of the float64 model (target 1e-3 cycle and 0.01 Hz) |
| `make test-kf_accuracy_grid` | outside CI: 1 ms and 20 to 100 ms, both clocks and both IMU densities, 24 pairings of 1,000 updates: worst 5.7e-8 cycle and 7.0e-6 Hz |
| `make test-kf_filter_load` | 128 updates offered at once with 30% of result cycles stalled: worst latency 135,224 cycles against 600,000 in 1 ms |
| `make test-acq_search` | 40 searches of GPS L1 C/A at −21 dB, the signal power over the noise power of both rails per complex input sample at 75 MS/s: peak code phase and Doppler bin match numpy.fft in 40 of 40 trials (target 95%) |
| `make lint` | Verilator `-Wall` and slang clean on five builds (`NUM_LANES` 2, 4 and 16, `MAX_M` 1 and 3, `ACC_WIDTH` 20 and 32), Verible's format, generated tables equal to their generators' output, and the register header's offsets equal to the interface tables |
| `make elab` | no latch, combinational loop, undriven or multiply driven net in the full design |
| `make test` | 380 tests, each in the simulator and in Verilator. Thirteen long top-level tests have time limits of their own, 700 to 1,200 s in place of 600 s (`doc/verification.rst`, "Running tests"), and no test is listed as failing |
| `make mutants` | 62 rows (deliberate test bugs, applied to a copy of the RTL) over thirteen units: in `.ci/run` on b22521b, 58 killed, 2 proved equivalent (`make formal-equiv`) and 2 waived with their reasons in `dv/mutants/equivalent.tsv` |
| `make formal` | context-store isolation, the dump queue and the record rings of 64 B to 512 B by k-induction, the scheduler's service bound, item order and filter path by PDR at any depth, rings of 4 KB to 16 MB bounded at depth 16, and the equivalence of mutants m012 and m014 (`doc/verification.rst`, "Formal proofs") |
| `make coverage` | over the 295 tests that finished with `COVERAGE=1`, 98.9% of lines and 97.3% of branches, every unit above 90% and every cover point hit. The other 38 top-level runs did not finish, so the target over the whole list has not passed |
| `.ci/run` | on a fresh clone of b22521b on 8 cores: lint, elab, the proofs and the mutants (58 killed, 2 equivalent, 2 waived) passed, and all 380 tests passed in both simulators, in 25 min 35 s and 180.5 CPU-minutes, against a budget of 30 minutes and 150 CPU-minutes (`doc/known_issues.rst`) |

## Synthesis and layout

`doc/synthesis.rst` holds every run with its command and commit. Synthesis of the default build
(16 lanes, `MAX_M` 5, `ACC_WIDTH` 24) on f243249 gives 1,689,106 cells, 557,960 µm² and 1,216 RAM
macros, and misses the 1,667 ps clock by 38 ps in the composer's aiding select. At `ACC_WIDTH` 32
it misses by 74 ps in the code loop filter. Alone (`make synth SYNTH_TOP=<unit>`, a8545f5 and
db2b16e) every unit meets the clock but the host interface with six event sources (under 1 ps
short). Every unit was laid out whole except the array, which was laid out at
two lanes. The whole block was not laid out.

| `make pnr PNR_TOP=` | Commit | Result |
|---|---|---|
| `yf_timebase`, `yf_sample_cond` | c957486 | pass, `make pnr-eq` pass |
| `yf_host_if` (`NUM_EVENT_SOURCES=6`) | df3f65c | pass, `make pnr-eq` pass |
| `yf_code_mem`, `yf_dump_collect` | 293fdad, 293fdad | pass |
| `yf_corr_lane` | 63e751f | pass, `make pnr-eq` pass |
| `yf_acq_engine` | cdcc889 | pass, `make pnr-eq` pass |
| `yf_context_store` | 37cab84 | pass, `make pnr-eq` pass |
| `yf_loop_unit` | 471195d | pass, `make pnr-eq` pass |
| `yf_update_sched` (`CORE_UTILIZATION=15`) | 9751f71 | pass, `make pnr-eq` pass |
| `yf_kf_engine` | 66a97ba | pass, `make pnr-eq` pass |
| `yf_composer` (`PNR_SETTINGS="PLACE_DENSITY=0.56"`) | d97ffdd | pass, `make pnr-eq` pass |
| `yf_ext_integ` | c7a9d6e | fail: timing met, 1 slew violation on a hold buffer |
| `yf_corr_array` (`NUM_LANES=2`) | dcea7e2 | fail: WC setup −37.91 ps on the code memory's acquisition read, 2 slew violations on hold buffers |

Every run routed every net with no router DRC violation. On the two-lane netlist of 4a1220a, `make
gate-reset` leaves every control output known and `make gate-test GATE_TEST=top_one_channel` passes
all 19 checks in 7,136 s with `GATE_TEST_TIMEOUT=9000`.
