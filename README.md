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
  residue carried, saturation, and aiding from the host (range rate and acceleration with a
  receiver-time stamp, a four-entry queue per channel, recomposition on arrival and two word sets
  that the lane picks by the stamp).
- The L5 hand-over: a running L1/E1 channel hands its code phase and Doppler, scaled to L5/E5a, to
  an armed target channel at a chosen epoch.
- The host interface: registers, command ring with every command decoded, code-memory load,
  five record rings with credit arbitration, overflow counters and interrupt coalescing.
- The acquisition engine: a 4.096 MS/s capture of up to 10 ms beside tracking, a Gold or
  code-memory replica with BOC(1,1) for E1, FFT correlation over up to 255 Doppler bins with
  non-coherent sums of up to 10 blocks, and a peak, second peak and noise mean per search.

## Documents

- `doc/interface.rst`: ports, registers, commands, records and every rule a test needs.
- `doc/architecture.rst`, `doc/lane.rst`, `doc/kalman.rst`, `doc/acquisition.rst`: the design.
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
| `make test` | 277 tests, each in the simulator and in Verilator. In the last `.ci/run` (commit 0a572c5, about 41 minutes with `-j8`), 274 passed, `kf_filter_steps` failed as a listed known issue, and the Verilator runs of `top_kalman_isolation` and `top_aiding_periods` took longer than the 600-second limit of a test, as they also did when run again on an idle machine; both pass in the simulator, and both are now in the known-issues list. |
| `make elab` | the full design passes the synthesis lint with no latch, combinational loop, undriven or multiply driven net |
| `make mutants` | the 40 rows of the twelve units in `dv/mutants/units.txt`: 38 killed, 2 proved equivalent (`make formal-equiv`, run again after the timebase and context store changed) |
| `make formal` | context-store isolation proved unbounded; dump queue (depth 10), scheduler service bound with every accepted item transferred once in order or merged (depth 16), the scheduler's filter path (depth 14) and record-ring pointers (depth 16) hold as bounded proofs. `formal-context`, `formal-sched`, `formal-equiv` and `formal-rings` were run after the last changes to their units; `formal-dump-queue` was not. |
| `make test-kf_filter_accuracy` | 1,000 filter updates at 1 ms: the engine's states stay within 2.1e-8 cycle of phase and 8.0e-6 Hz of frequency of the float64 model (the target is 1e-3 cycle and 0.01 Hz) |
| `make test-kf_filter_load` | 128 filter updates offered at once, 30% of result cycles stalled: worst latency 128,672 cycles, against 600,000 cycles in 1 ms; one update costs 16,048 cycles |
| `make test-acq_search` | 40 searches of GPS L1 C/A at -21 dB per sample, 1 ms over 21 bins of 500 Hz: the peak code phase and Doppler bin match the float64 numpy.fft model in 40 of 40 trials (the target is 95%) |
| `make test-acq_engine_gold` | an acquisition search of 7 bins and 2 blocks takes 69,710 cycles from the end of its capture to its record (`ACQ_SEARCH_CYCLES`), as the formula `4096·(N·B + 3) + 78` of `doc/acquisition.rst` gives; 41 bins of one block take 0.30 ms by that formula |

The full-load target is measured for the engine alone (see `doc/known_issues.rst`).

## Synthesis

Synthesis maps to the ASAP7 RVT cells at the slow corner against the 1,667 ps clock of
`syn/yf_top.sdc`, whose port delays leave a third of the cycle to the logic on each side of a
unit's ports. The timing is the synthesis estimate of the layout (wires, clock tree and port
buffers). Nothing has been placed or routed. `tools/README.rst` names the tools behind `make synth`.

The whole block at its default build (`NUM_LANES` 16, `MAX_M` 5, `ACC_WIDTH` 24) was synthesized
once, with `make synth` on commit 9379c53, before the acquisition engine was placed in the top.
This is the only figure for the whole block:

| Cells | Registers | RAM macros | Area (µm²) | Clock | Latest path |
|---|---|---|---|---|---|
| 1,228,159 | 324,653 | 80 `fakeram7_256x32`, 245 `fakeregfile_128x64`, 406 `fakeregfile_64x64` | 368,954 | missed by 552 ps | lane 14, `p1` to `p2` |

Where one path misses by far, synthesis relaxes the whole clock to it, so the other paths of that
run may miss by as much and cannot be judged from it. The netlist is flat, so the share of each
unit comes from the unit runs below. Each row is `make synth SYNTH_TOP=<unit>` at the unit's
default parameters, which are those of the default build. The host interface is run with the
block's four event sources (`SYNTH_PARAMS=NUM_EVENT_SOURCES=4`). The runs are on commit 699ac9e,
the code memory with the one-hot arbiter on 8c5c4ea and the acquisition engine on 931e98e. A
negative margin is a miss.

| Unit | Cells | Registers | RAM macros | Area (µm²) | Margin (ps) | Latest path |
|---|---|---|---|---|---|---|
| `yf_corr_lane` (one of 16) | 56,674 | 14,813 | 23 `fakeregfile_64x64` | 13,528.1 | 69 | `p4` to `p5` |
| `yf_code_mem` | 4,235 | 123 | 80 `fakeram7_256x32` | 28,042.7 | -98 | `i_cm_req` to `o_cm_gnt_slot` |
| `yf_code_mem`, one-hot arbiter | 4,809 | 215 | 80 `fakeram7_256x32` | 28,105.5 | 5 | `i_cm_req` to `o_cm_gnt_slot` |
| `yf_dump_collect` | 9,816 | 1,384 | 11 `fakeregfile_64x64` | 3,941.0 | 4 | `i_lane_valid` to `o_lane_ready` |
| `yf_ext_integ` | 60,347 | 15,649 | 45 `fakeregfile_128x64` | 21,435.4 | 50 | transition search, `prompt_q_r` to `pair_q_r` |
| `yf_update_sched` | 60,862 | 16,380 | 15 `fakeregfile_128x64`, 17 `fakeregfile_64x64` | 16,746.5 | 5 | `i_item` to a queue's `count_r` |
| `yf_loop_unit` | 69,237 | 15,498 | 36 `fakeregfile_128x64`, 14 `fakeregfile_64x64` | 23,350.9 | 13 | `post_ep_r` to the gain's `low_r` |
| `yf_kf_engine` | 39,387 | 9,588 | 124 `fakeregfile_128x64` | 39,835.2 | 3 | multiply-add, `pp_cross_r` to `product_r` |
| `yf_composer` | 40,140 | 12,102 | 22 `fakeregfile_128x64` | 12,497.5 | 43 | `pipe_r[5]` to `pipe_r[6]` |
| `yf_context_store` | 9,646 | 2,019 | 3 `fakeregfile_128x64` | 2,119.6 | 3 | `i_done` to `cfg_writes_r` |
| `yf_host_if` (`NUM_EVENT_SOURCES` 4) | 43,895 | 11,173 | none | 6,298.2 | 23 | `i_rst_n` to `o_m_bready` |
| `yf_sample_cond` (one of 2) | 13,350 | 1,392 | none | 1,618.6 | 32 | notch, `phase_r` to `product_r` |
| `yf_timebase` | 2,827 | 648 | none | 383.5 | 0 (a miss under 1 ps) | `pps_next_r[0]` to `pps_next_r[31]` |
| `yf_acq_engine` | 133,829 | 28,060 | 5 `fakeram7_128x64`, 162 `fakeram7_256x32` | 76,984.4 | -114 | `u_accum.o_total` to `u_peak.bin_carry_r` |

Later runs of `yf_acq_engine`: on 69e93dd, with the power stage's sum split over two stages, it
met the clock with 40 ps to spare; on 78a64b4, with the peak finder's noise sum one cycle behind
the peak search, it has 134,243 cells and 28,111 registers and misses by 34 ps in a twiddle
multiplier of the inverse FFT (`doc/acquisition.rst`, section "Synthesis").

Synthesis trades spare time for area, so a small margin means that the clock is met, not that
the path is about to fail. The lane alone meets the clock with 69 ps to spare, while the whole
block misses by 552 ps in the lane's first stage. A later run of the acquisition engine alone, after its
noise sum moved one cycle back (commit 78a64b4), misses by 34 ps in a twiddle multiplier of the
inverse FFT. The loop unit's divider, whose quotient step
missed by 199 ps in an earlier two-lane run of the whole block, meets the clock in the loop unit
and alone (`make synth SYNTH_TOP=yf_loop_div`: 4,700 cells, met with 2 ps to spare). The dump
collector's 16-to-1 select also meets the clock, and its latest path is the handshake from
`i_lane_valid` to `o_lane_ready`.
