Known issues
============

This is the one list of what does not work yet: features not built, targets not met or not
measured, tests that fail, and weaknesses found by probes or by reasoning. The test flow reads the
section "Failing tests", so a test listed there runs and is reported without failing
``make test``.

Features not built
------------------

- Aiding: the aiding queue, recomposition on arrival and the aiding command. AIDING is rejected
  with ``NOT_BUILT``. The lane's second word set and stamp compare are built and tested.
- The acquisition target (peak code phase and Doppler bin matching numpy.fft in 95% of trials at
  -21 dB) is not measured. The engine is built, and its records match a bit-exact model in
  single searches at -18 dB and -6 dB (``acq_engine_gold``, ``acq_engine_e1``,
  ``acq_engine_sat``). The block model rejects an accepted ACQ_START because it has no search
  yet.
- The measurement latch and its records.
- The full-load target (128 channels at 1 ms, acquisition running, 30% of write responses stalled)
  is not measured on the whole block. Top-level tests use the two-lane build. At unit level,
  ``sched_burst`` shows the scheduler's bound of 2,049 cycles for 128 channels, and
  ``kf_filter_load`` gives 128 filter updates offered at once, with 30% of result cycles stalled,
  a worst latency of 128,672 cycles against the 600,000 cycles of a 1 ms code period.

Failing tests
-------------

- ``kf_filter_steps``: the engine's phase and frequency steps differ from the float64 model's by
  up to about 160 and 40 units in the start transient, where the specification says "a few units
  of the last place". The engine's sin, cos and sinc approximations (errors up to 6.5e-7) account
  for it. The states stay within 3e-8 cycle and 6e-6 Hz of the model.

- ``lane_mem_busy``: with the code-memory grant busy 60% of the time, a memory code's first words
  can arrive after the eight windows before a start, and codes whose last word holds only 1 or 4
  chips (33 and 100 chips) can miss a chip at the period end, because the two-word buffer refills
  one word ahead only.

Weaknesses
----------

- No top-level test arms a hand-over yet. The block model's hand-over is switched on for the RTL
  (``BUILT_UNITS`` in ``block.py``), and the hand-over is tested at unit level (``handover_*``,
  two real lanes, the hand-over unit and the context store against the slot model).
- The hand-over's words reach the target with one cycle to spare when the source is slot 7, the
  target slot 0 and the windows are back to back. The assertion ``a_ho_start_window`` checks the
  start window in every run. In unit synthesis the hand-over unit meets the 1,667 ps clock with
  4 ps to spare at 837.3 µm² (``make synth SYNTH_TOP=yf_corr_handover``), so its product and sum
  stages have no margin. The lane with the longer secondary-index reduction (five and four
  conditional subtracts in stages 5 and 6, was four and three) meets it with 68 ps, its latest
  path running from ``p2`` to ``p3`` (``make synth SYNTH_TOP=yf_corr_lane``).
- A hand-over whose source code rate is above 2^32/60 starts the target a chip late without any
  report, and nothing checks that the source is on L1/E1 and the target on L5/E5a.
- A notch filter's sign-sign frequency update finds a tone slowly when the tone is far from the
  notch's frequency. In runs of the model in ``dv/tb/cond/gen_notch_cases.py`` from ``w = 0``
  with ``u`` of 20 and ``p`` of 2 or 3, a tone of 3 steps in noise of 1.5 steps per rail came
  within 10^-3 cycle in 1,800 to 2,000 samples at 0.2 cycle per sample, and in 6,700 to 10,600
  samples at 0.41 to 0.45 cycle (one noise seed each). The notch tests start the tones below
  0.2 cycle away from their notches.
- While a notch is enabled, the conditioning unit passes one sample per eight cycles, exactly the
  stream's rate, so it has no spare throughput to empty its FIFO after a burst. Only the FIFO's
  eight samples absorb jitter in the stream.
- The notch filters make each conditioning unit about 4.1 times larger (1,618.6 against
  395.3 µm² in ``make synth SYNTH_TOP=yf_sample_cond``). A synthesis run of the earlier
  quarter-wave engine with its table replaced by a stub put the table at about half of the
  engine (663 of 1,338 µm²), and the eighth-wave table now in use saved 273 µm² per unit.
- Timing at 600 MHz is not met. ``make synth`` of the default 16-lane build (commit 9379c53)
  estimates a miss of 552 ps against the 1,667 ps clock, from the lane's ``p1`` to ``p2``, while
  ``make synth SYNTH_TOP=yf_corr_lane`` meets the clock with 69 ps to spare. Because synthesis
  relaxes the clock to the worst path, that run cannot show which other paths miss. In unit runs
  ``make synth SYNTH_TOP=yf_acq_engine`` misses by 114 ps on commit 931e98e (``u_accum.o_total``
  to ``u_peak.bin_carry_r``) and ``make synth SYNTH_TOP=yf_timebase`` by under 1 ps
  (``pps_next_r``, a 32-bit add). Nothing has been placed or routed.
- The lane's parameter banks (8 slots, 2 banks, 16 words of 32 bits in each lane) are held in
  flip-flops, 8,192 bits a lane where the rule for arrays is 4,096 bits.
- The memory-code source needs codes whose last word holds at least 16 chips and periods of about
  64 chips or more for a flip to a different memory code.
- The filter accuracy bound is checked over 1,000 updates only at 1 ms with the VCTCXO and an IMU
  of 5 cm/s²/√Hz (``kf_filter_accuracy``). The 20 to 100 ms intervals run with the OCXO and an IMU
  of 20 cm/s²/√Hz for 60 updates each (``kf_filter_intervals``), and the other pairings of clock,
  IMU and interval are not run.
- A failing scalar update of the filter program zeroes its gain and innovation but not the vector
  ``p = P·Hᵀ``. When ``P``, the state or the bank already holds a NaN or an infinity, the failing
  update spreads it into ``x`` and ``P``, where the specification says that a failing update
  changes neither. Zeroing ``p`` needs about 30 issue slots, and the program uses 1,001 of 1,024.
- In Kalman mode nothing closes the code loop (found by the review of the filter's
  specification). The code follows the host's aiding, which is not built, and any loop code
  correction frozen in the composer at the switch stays in the code rate. A 5-unit correction
  drifts the code by 0.087 chip/s. A start in Kalman mode forms the code base with the first
  frequency step in it, and the DLL runs open while the channel is in Kalman mode and steps the
  code rate when it leaves. So Kalman mode holds the code for a few seconds at most today.
- A reconfiguration of a Kalman channel that keeps the filter loses the flip item's phase step,
  because the lane discards the pending update of the old generation, while the filter subtracts
  the step at its next update (found by the same review).
- The filter program leaves 23 free issue slots.
- In Kalman mode the filter's code model assumes that the code NCO follows the carrier correction
  (composer ``CTRL[0]`` set). Nothing checks that the host sets it.
- A Kalman update that misses its load epoch (a late pending update) loses its phase step in the
  lane, while the filter still subtracts it at its next update. Found by reasoning; at full load
  the updates finish in time, so it is not tested.
- Pull-in in Kalman mode depends on the initial variances. With ``P0`` of 0.01, 0.01, 0.04, 400
  and 100, a channel started at 0.19 cycle of phase error drifted to 0.47 cycle over 15 ms in the
  block model, because the first update blames the weak in-phase sums on the amplitude. The tests
  use 0.0025, 0.01, 0.1, 100 and 10.
- The scheduler's ready to the Kalman engine's result follows the composer's ready in the same
  cycle, a combinational path through the scheduler.
- The engine's integer-to-float rounding stage has about 33 bits of carry in one stage (a 25-bit
  increment into the exponent), and the transition search adds up to 42 bits in one stage at an
  ``ACC_WIDTH`` of 32. Unit synthesis estimates meet 1,667 ps with margins of 2 to 19 ps, and the
  search unit alone missed by 15 ps at an ``ACC_WIDTH`` of 32.
- A clamp in the transition search's combined sums does not set the item's saturation flag, as
  the specification states. The host cannot tell such a clamp from the record.
- A COMMIT that starts a channel whose bank holds a code length of 0 and other unwritten words is
  accepted, and the lane's phase and prefill assertions then fail. This showed in ``top_errors``
  once the data-channel reject was gone, and the scenario no longer commits that channel. The
  specification does not define such a start, and nothing rejects it.
- CFG_WRITE accepts extended-integration and composer words up to 15, while their tables list 5
  and 9 words. The block model rejects the others.
- The composer's sum of filter frequency steps ``Fk`` wraps at 50 bits. Only extreme steps reach
  that range, and no test does.
- The transition search is tested at unit level only. No top-level test runs a data channel with
  M above 1, and there is no proof of the search.
- The composer does not see a commit's reload flags. The host sets ``CTRL[1]`` of the composer
  bank to recapture the words at a reconfiguration.
- The carrier rate word must be written to both the lane and the composer bank.
- A data channel with blocks of one code period (``N = 1``) keeps the FLL pair across every block
  edge, because the framing does not show where its bit edges are. With ``M`` above 1 such an
  interval can hold one flipped and one normal pair, which cancel, and a data channel with ``N = 1``
  and Costas clear takes a flipped pair unfolded. Nothing rejects these settings.
- The dump-queue and scheduler proofs are bounded (depth 10 and 16). The context-store proof is
  unbounded.
- Top-level spans are 2.5 to 5.2 ms, so each channel gives one to three tracking records. Long
  behaviour is shown by the block model alone (``top_long_*``).
- The acquisition engine waits for windows to capture, so a search started with no band enabled
  stays busy until reset, and no command or register aborts it.
- The acquisition engine stays busy for up to 4,019 cycles after its record, because its FFT
  pipelines are fed in whole frames. A search right after a record gets ``ACQ_BUSY``.
- No top-level test of this branch runs ACQ_START through the command ring. The acquisition units
  meet the clock one at a time by the synthesis estimate, with 0 to 118 ps to spare, but the
  whole engine misses it by 46 ps on the power stage's 31-bit add
  (``make synth SYNTH_TOP=yf_acq_engine``), and the block with the engine has not been
  synthesized.
- The acquisition second peak is searched in the peak's Doppler bin only, and the noise mean
  includes the peak and its neighbours (``doc/acquisition.rst``).
- Top-level tests do not cover interrupt coalescing, ring credits, ring wrap, PPS, time marks, a
  successful code load or sample overflow. Those are covered by unit tests only.
