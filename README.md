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
  five record rings with credit arbitration, overflow counters and interrupt coalescing.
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
make lint test elab mutants
```

`.ci/run` installs what the checks need and runs exactly that, with the parallelism taken from
the core count. Outside CI, `make formal` runs the SymbiYosys proofs, `make synth` synthesizes the
full design, `make pnr PNR_TOP=<unit>` lays out one unit, `make pnr-eq` proves the routed netlist
equal to its RTL, `make gate-reset GATE_TOP=<unit>` runs a synthesized netlist through reset, and
`make test-top_full_load_long` runs the full-load test over 9.5 ms. `make test COVERAGE=1` builds every
Verilator model with line and branch coverage, and `make coverage` then reports it by unit with
its cover points (`doc/verification.rst`, "Coverage"). Coverage is not in CI yet.

## Measured results

Every figure below names the make target that produced it, run on this repository.

| Target | Result |
|---|---|
| `make test-top_full_load` | 128 channels on the default build, all in Kalman mode and aided and all at 1 ms (GPS L1 C/A and L5 from the Gold generator, a 1,023-chip BOC(1,1) pilot with a secondary code from the code memory on one slot of each lane), acquisition searches back to back so that one is in progress at every epoch, a command latch, a PPS latch and 30% of write responses stalled, over 2.3 ms: every tracking record is complete before its channel's next dump, with no late, dropped or merged item and no ring overflow. The worst latency is 136,226 cycles from a period's last sample to its record's write response, 0.227 of the 1 ms code period. `make test-top_full_load_long` (9.5 ms, outside CI) was not run on this release |
| `make test-kf_filter_accuracy` | 1,000 filter updates at 1 ms (VCTCXO, IMU 5 cm/s²/√Hz) and 1,000 at 100 ms (OCXO, IMU 20): the engine's states stay within 5.2e-8 cycle of phase and 8.0e-6 Hz of frequency of the float64 model (the target is 1e-3 cycle and 0.01 Hz) |
| `make test-kf_accuracy_grid` | outside CI: 1,000 updates at 1 ms and at 20 to 100 ms in 20 ms steps, with each clock (VCTCXO, OCXO) and each IMU density (5, 20 cm/s²/√Hz), 24 pairings: worst 5.7e-8 cycle and 7.0e-6 Hz (table in `doc/verification.rst`) |
| `make test-kf_filter_load` | 128 filter updates offered at once, 30% of result cycles stalled: worst latency 135,224 cycles, against 600,000 cycles in 1 ms; one update costs 16·1,052 + 32 = 16,864 cycles |
| `make test-acq_search` | 40 searches of GPS L1 C/A at -21 dB per sample, 1 ms over 21 bins of 500 Hz: the peak code phase and Doppler bin match the float64 numpy.fft model in 40 of 40 trials (the target is 95%) |
| `make test-acq_engine_gold` | an acquisition search of 7 bins and 2 blocks takes 69,710 cycles from the end of its capture to its record, as the formula `4096·(N·B + 3) + 78` of `doc/acquisition.rst` gives |
| `make lint` | Verilator `-Wall` and slang clean on five builds (`NUM_LANES` 2, 4 and 16, and two builds with `MAX_M` 1 and 3 and `ACC_WIDTH` 20 and 32), every RTL file in `verible-verilog-format`'s form at 100 columns, and the generated tables equal to their generators' output |
| `make test` | 333 tests, each in the simulator and in Verilator; the tests listed under "Failing tests" in `doc/known_issues.rst` (five top-level Verilator runs that take more than half the 600-second limit of a test) are reported without failing it. `.ci/run` prints every build and run with its wall and CPU time, sums by group and both totals at its end. On a fresh clone of 2e9c00a on 8 cores it took 47 min 52 s and 318.9 CPU-minutes, against 57 min 59 s and 429.2 on 4b5b246: all 333 tests passed in both simulators, and elab failed on a read that 8f6b640 fixes (`make elab` and the host-interface tests rerun on it). The budget of 30 minutes and 150 CPU-minutes is not met (`doc/known_issues.rst`) |
| `make elab` | the full design passes the synthesis lint with no latch, combinational loop, undriven or multiply driven net |
| `make mutants` | the 44 rows of the thirteen units in `dv/mutants/units.txt`. On f92a15f's RTL 42 were killed and 2 proved equivalent (m012 and m014, `make formal-equiv`). In `.ci/run` on 2e9c00a, 42 were killed and the same 2 stayed equivalent. These rows are deliberate test bugs, applied to a copy of the RTL |
| `make formal` | one line per proof with its time, failing on any proof that does not pass or a missing tool: context-store isolation and the dump queue proved unbounded by k-induction (depth 2); the scheduler's service bound with every accepted item transferred once in order or merged (bounded, depth 16), its filter path (depth 14), record-ring pointers (depth 16) and the equivalence of mutants m012 and m014. At the shorter depths of 12 and 11 the whole target took 861 s of wall time and 620 s of CPU time on ffac576 on a shared machine; at depth 16 the service-bound and ring tasks take most of an hour. `make formal` is not in CI |

## Synthesis and layout

`doc/synthesis.rst` holds every figure with its command and commit. In short:

| Run | Commit | Result |
|---|---|---|
| `make synth` (default build: 16 lanes, `MAX_M` 5, `ACC_WIDTH` 24) | f243249 | 1,689,106 cells, 448,245 registers, 557,960 µm² with 1,216 RAM macros, every one-read one-write array on `fakeregfile_64x64`; misses the 1,667 ps clock by 38 ps in the composer's aiding select (`u_composer.u_aid.select_r[2][992]` to `select_r[3][695]`). On 0956226, before the wrappers' change, it missed by 204 ps in the code loop filter (`u_loop.u_filter.u_gain_1c.o_term[1]` to `code_half_3[30]`) |
| `make synth SYNTH_PARAMS=ACC_WIDTH=32` | f243249 | 1,724,059 cells, 459,420 registers, 572,278 µm² with 1,254 RAM macros; misses the clock by 74 ps in the code loop filter (`u_loop.u_filter.accc_2[0]` to `code_half_3[27]`) |
| `make synth SYNTH_PARAMS=NUM_LANES=2` | 4a1220a | 781,115 cells, 202,289 registers, 255,992 µm² with 464 RAM macros; misses the clock by 327 ps in the composer's word pipeline (`u_composer.u_words.pipe_r[3]` to `pipe_r[4]`) |
| `make synth SYNTH_TOP=<unit>` | a8545f5 | every unit meets the clock alone but the Kalman engine, 5 ps short, and the host interface with six event sources, less than 1 ps short. The lane has 74 ps to spare, extended integration 4 ps and the loop unit 29 ps |
| `make pnr PNR_TOP=<unit>` | 2bc8f3a to f243249 | `yf_timebase`, `yf_sample_cond`, `yf_dump_collect`, `yf_host_if`, `yf_code_mem`, `yf_corr_lane` and `yf_acq_engine` (cdcc889, 49 ps of setup slack at WC) route with no DRC violation and no negative slack at either corner (all laid out whole). `yf_update_sched` and every unit with `fakeregfile_128x64` macros (`yf_context_store`, `yf_kf_engine`, `yf_loop_unit`, `yf_ext_integ`) leave router DRC violations. On a larger die (`CORE_UTILIZATION=15`, 4a1220a) the scheduler has none at the die's edge and 1,010 beside those macros, and with a copy of their abstract that is not part of the flow it routes clean and misses setup at WC by 12 ps. The array at two lanes (`yf_corr_array`, `PNR_PARAMS=NUM_LANES=2`, f243249) routes with no DRC violation but misses setup at WC by 79 ps, most of it from the code memory's acquisition read data to `o_acq_rdata`. `yf_composer` and the whole block were not laid out (`doc/known_issues.rst`) |
| `make gate-reset GATE_TOP=yf_top GATE_NETLIST=build/synth/yf_top.v`, `make gate-test GATE_TEST=top_one_channel` | 079f8bd | on the two-lane netlist of 4a1220a: every control output is known after reset (pass, 7.5 s). `top_one_channel` passes on the netlist with all 19 checks in 7,136 s (`make gate-test` with `GATE_TEST_TIMEOUT=9000`; the default limit of 2,400 s is too short) |

The lane's parameter banks stay in flip-flops, a stated exception to the 4,096-bit rule for arrays (`doc/lane.rst`).
