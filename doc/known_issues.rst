Known issues
============

This is the one list of what does not work yet: features not built, targets not met or not
measured, tests that fail, and weaknesses found by probes or by reasoning. The test flow reads the
section "Failing tests", so a test listed there runs and is reported without failing
``make test``.

Features not built
------------------

- Acquisition, so the acquisition target (peak code phase and Doppler bin matching numpy.fft in
  95% of trials at -21 dB) is not measured.
- The L5 hand-over bus, the measurement latch and its records, and the two adaptive notch filters.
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

- Timing at 600 MHz is not met. ``make synth SYNTH_PARAMS=NUM_LANES=2`` estimates a miss of
  199 ps against the 1,667 ps clock, on a quotient step of the loop unit's divider (a 31-bit
  subtract and select in one stage). No attempt at fixing timing has been made yet, the 16-lane
  build has not been synthesized, and nothing has been placed or routed. The refill arbiter and the
  dump collector's 16-to-1 mux are single combinational stages and may be next.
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
  specification). The code follows the host's aiding, and any loop code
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
- The scheduler drops a third item of a channel that already has one in flight and one waiting.
  Should that item carry the ``start`` or ``final`` flag, the commit would never complete.
- The carrier rate word must be written to both the lane and the composer bank.
- FLL pairs across a data-bit edge are kept, and the Costas fold corrects only the sign of the
  total. With two code periods per interval on a data channel, an interval that starts at a bit
  edge holds one flipped and one normal pair, which cancel, so its frequency error is noise. This
  was found by reasoning and is not tested. A data channel run with Costas clear takes the flipped
  pairs unfolded, and nothing rejects that setting.
- The secondary code length is held twice (lane ``FRAME`` and integration ``INTEG_CTRL``), and no
  check makes them agree.
- A write response for a record issued before a ring was disabled, arriving in the exact cycle the
  ring is enabled again, is credited to the restarted ring (found by reading the ring writer).
- The dump-queue and scheduler proofs are bounded (depth 10 and 16). The context-store proof is
  unbounded.
- Top-level spans are 2.5 to 5.2 ms, so each channel gives one to three tracking records. Long
  behaviour is shown by the block model alone (``top_long_*``).
- Top-level tests do not cover interrupt coalescing, ring credits, ring wrap, PPS, time marks, a
  successful code load or sample overflow. Those are covered by unit tests only.
- The composer's aiding path has not been synthesized. Its selection stage compares four 65-bit
  time differences with a constant and muxes the chosen entries in one stage, which may be long.
- When the lane loads set B, the composer has carried set A's rounding residue, so the carrier phase
  over that one code period can differ from the 48-bit value by up to one word LSB per sample
  (about 1.7e-5 cycle over a 1 ms period). Found by reasoning.
- An aiding entry extrapolates its Doppler for at most 2^31 − 1 windows (28.6 s) past its stamp.
- An AIDING command holds the composer's input until the items in flight and the recomposition
  have left, a few tens of cycles per command. The effect on other channels at full load is not
  measured.
- The block model (``dv/model``) answers AIDING to a stopped channel with ``NOT_RUNNING`` and
  stops with an error on AIDING to a running channel, because it has no aiding queue yet. So no
  top-level test sends aiding to a running channel, and the composer's aiding is tested at unit
  level only (``composer_aid_*``).
- The composer testbench is built by Verilator without C++ optimization, because its optimized
  build passed the 10-minute limit of a test on a loaded machine (``dv/tb/composer/tests.mk``).
