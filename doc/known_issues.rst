Known issues
============

This is the one list of what does not work yet: features not built, targets not met or not
measured, tests that fail, and weaknesses found by probes or by reasoning. The test flow reads the
section "Failing tests", so a test listed there runs and is reported without failing
``make test``.

Features not built
------------------

- The Kalman engine and the five-state channel filter, so Kalman mode, the normalized-innovation
  test and isolation of a channel are missing. The filter accuracy target (1e-3 cycle and 0.01 Hz
  of a float64 model over 1,000 updates) is not measured.
- Aiding: the aiding queue, recomposition on arrival and the aiding command. AIDING is rejected
  with ``NOT_BUILT``. The lane's second word set and stamp compare are built and tested.
- The bit-transition search. A data channel may only use M = 1, and a commit asking for more is
  rejected with ``PARAM``.
- Acquisition, so the acquisition target (peak code phase and Doppler bin matching numpy.fft in
  95% of trials at -21 dB) is not measured.
- The L5 hand-over bus, the measurement latch and its records, and the two adaptive notch filters.
- The full-load target (128 channels at 1 ms, acquisition running, 30% of write responses stalled)
  is not measured. Top-level tests use the two-lane build, and the scheduler's bound of 2,049
  cycles for 128 channels is shown by ``sched_burst`` at unit level only.

Failing tests
-------------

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
