Known issues
============

This is the one list of what does not work yet: features not built, targets not met or not
measured, tests that fail, and weaknesses found by probes or by reasoning. The test flow reads the
section "Failing tests", so a test listed there runs and is reported without failing
``make test``.

Targets not measured
--------------------

- The full-load target (128 channels at 1 ms, acquisition running, 30% of write responses stalled)
  is not measured on the whole block. Top-level tests use the two-lane build. At unit level,
  ``sched_burst`` shows the scheduler's bound of 2,049 cycles for 128 channels, and
  ``kf_filter_load`` gives 128 filter updates offered at once, with 30% of result cycles stalled,
  a worst latency of 134,832 cycles against the 600,000 cycles of a 1 ms code period.

Failing tests
-------------

- ``top_kalman_isolation``: passes in the team simulator, but its Verilator run takes longer than
  the 600-second wall-clock limit of a test, both in the last ``.ci/run`` and when run again with
  one other test on an otherwise idle machine. It passed in Verilator before the acquisition
  engine, the notch filters, the hand-over and the latch were added to the top level.
- ``top_aiding_periods``: passes in the team simulator, and its Verilator run of 12.3 ms of
  signal takes longer than the 600-second limit in the same two runs.

Weaknesses
----------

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
- The lane's stage 1 now takes its bank words from a register loaded in stage 0. Whether that
  removes the 552 ps miss is not shown, because the 16-lane build was not synthesized again. In
  ``make synth SYNTH_TOP=yf_corr_array SYNTH_PARAMS=NUM_LANES=2`` the two lanes missed the clock
  by 96 ps before the change (latest path ``p6`` to ``p7``) and by 88 ps after it (``p3`` to
  ``p4``), and ``p1`` to ``p2`` was the latest path in neither run. ``make synth
  SYNTH_TOP=yf_corr_lane`` met the clock with 44 ps before and 16 ps after, both times on the path
  from ``p3`` into the dump buffer RAM.
- ``make synth SYNTH_PARAMS=NUM_LANES=2`` of the whole block misses the clock by 1,558 ps in the
  conditioning unit's notch rotation (``u_cond_l1.u_notch.u_rotation``, ``index_r`` to
  ``cosine_r``), so that run cannot show the lanes' paths. Before the lane's ``cn0_r`` was given a
  reset, the run stopped with an error, because the register is constant in that build.
- The lane's parameter banks (8 slots, 2 banks, 16 words of 32 bits in each lane) are held in
  flip-flops, 8,192 bits a lane where the rule for arrays is 4,096 bits.
- The hand-over's words reach the target with one cycle to spare when the source is slot 7, the
  target slot 0 and the windows are back to back. The assertion ``a_ho_start_window`` checks the
  start window in every run. In unit synthesis the hand-over unit meets the 1,667 ps clock with
  4 ps to spare at 837.3 µm² (``make synth SYNTH_TOP=yf_corr_handover``), so its product and sum
  stages have no margin. The lane with the longer secondary-index reduction (five and four
  conditional subtracts in stages 5 and 6, was four and three) met it with 68 ps before the
  lane's later changes (``make synth SYNTH_TOP=yf_corr_lane``).
- A hand-over whose source code rate is above 2^32/60 starts the target a chip late without any
  report, and nothing checks that the source is on L1/E1 and the target on L5/E5a.
- A start needs the first word of a memory code within six windows (48 cycles) of the pass that
  takes the commit, and the code memory's worst-case arbitration is 128 cycles. Many memory-code
  starts in the same windows can miss it, and the lane's prefill assertion then fails. The lane
  tests grant the code memory at random with 60 % of cycles busy, and no test runs the worst case.
- A flip to a different memory code number needs periods of about 64 chips or more, as the
  specification states. Shorter periods have not been tried with the three-word buffer.
- The filter accuracy bound is checked over 1,000 updates only at 1 ms with the VCTCXO and an IMU
  of 5 cm/s²/√Hz (``kf_filter_accuracy``). The 20 to 100 ms intervals run with the OCXO and an IMU
  of 20 cm/s²/√Hz for 60 updates each (``kf_filter_intervals``), and the other pairings of clock,
  IMU and interval are not run.
- In Kalman mode nothing closes the code loop (found by the review of the filter's
  specification). The code follows the host's aiding, and any loop code
  correction frozen in the composer at the switch stays in the code rate. A 5-unit correction
  drifts the code by 0.087 chip/s. A start in Kalman mode forms the code base with the first
  frequency step in it, and the DLL runs open while the channel is in Kalman mode and steps the
  code rate when it leaves. So without aiding, Kalman mode holds the code for a few seconds at
  most.
- In Kalman mode the filter's code model assumes that the code NCO follows the carrier correction
  (composer ``CTRL[0]`` set). Nothing checks that the host sets it.
- Above one code period per interval, a missed set's frequency step is assumed to be loaded with
  the next epoch's set. When that set is late too, the filter subtracts a step that the NCO did
  not apply in that interval. Found by reasoning, not tested.
- A reconfiguration that keeps the filter but reloads the NCO sets the composer's ``Fk`` to 0, so
  the old generation's discarded frequency step never reaches the NCO, while the filter subtracts
  or carries it. Found by reasoning, not tested.
- With +inf in ``P`` the float64 model's product ``Φ·P·Φᵀ`` gives NaN from its zero terms where
  the engine's element-wise prediction keeps the infinity, so their gate decisions differ.
  ``kf_filter_planted`` plants only NaN and -inf in ``P``. The specification does not say which
  is meant.
- The engine forms the correlation shape as ``b·|u| + c`` with ``b`` of 0 beyond ``|u| = 1``,
  which gives NaN for an infinite ``E_OFFSET`` or ``L_OFFSET`` where the specification gives 0.
  Found by reasoning, not tested.
- The bound of ``kf_filter_steps`` comes from model twins with each approximation biased by a
  constant, its stated error. That is not a proven worst case, because an error that changes sign
  between updates could exceed it. The engine's worst step differences were 0.44 and 0.43 of the
  bound.
- The stated approximation errors come from ``kf_approx``'s sweep of every eighth binary32 input
  (every 4,096th below 2^-16) plus 5e-8 for the inputs between, not from every binary32 input.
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
  and 12 words. The block model rejects the others.
- The composer's sum of filter frequency steps ``Fk`` wraps at 50 bits. Only extreme steps reach
  that range, and no test does.
- The transition search is tested at unit level only. No top-level test runs a data channel with
  M above 1, and there is no proof of the search.
- A data channel with blocks of one code period (``N = 1``) keeps the FLL pair across every block
  edge, because the framing does not show where its bit edges are. With ``M`` above 1 such an
  interval can hold one flipped and one normal pair, which cancel, and a data channel with ``N = 1``
  and Costas clear takes a flipped pair unfolded. Nothing rejects these settings.
- The dump-queue and scheduler proofs are bounded (depth 10 and 16). The context-store proof is
  unbounded.
- Top-level spans are 2.5 to 12.3 ms, so each channel gives a few tracking records. Long
  behaviour is shown by the block model alone (``top_long_*``).
- The acquisition engine waits for windows to capture, so a search started with no band enabled
  stays busy until reset, and no command or register aborts it.
- The acquisition engine stays busy for up to 4,018 cycles after its record, because its FFT
  pipelines are fed in whole frames. A search right after a record gets ``ACQ_BUSY``.
- The synthesis estimate of the whole acquisition engine (``make synth SYNTH_TOP=yf_acq_engine``)
  misses the clock by 34 ps on 78a64b4, in a twiddle multiplier of the inverse FFT, and met it
  with 40 ps to spare on 69e93dd. ``yf_acq_accum`` alone misses by 14 ps on the 33-bit sum of two
  of its sums. The block with the engine has not been synthesized, and nothing has been placed.
- The acquisition model computes the two transforms in float64, so the tests against it compare
  the peak cell, the capture, the header and, for 4 ms codes, the quarter sums within a bound,
  but not the peak value, the second peak, the noise mean or header bits 18 and 19 of a record.
  The bound and the expected match rate rest on ``fft_fixed.py``, an emulation with the
  pipelines' twiddles and rounding that was not compared with the pipelines bit for bit.
- ``top_acquisition`` accepts the record of any first capture window within 400 windows of the
  doorbell and any cell within 2% of the model's peak. Channel 10 is started from the model's
  record for a capture 40 windows after the doorbell, written into the command file before the
  run, not from the block's record at run time.
- The notch filters run at the top level on the L1 band only (``top_notch``). The L5 unit's
  notches run in no top-level test.
- The acquisition second peak is searched in the peak's Doppler bin only, and the noise mean
  includes the peak and its neighbours (``doc/acquisition.rst``).
- In ``top_pps_marks`` every second edge of a close pair was reported, so ``MARK_MISSED`` is
  checked at zero there and a missed time mark is not reached at top level.
- ``top_credits`` checks the credit rule only in the spans where a reject's event is certainly
  staged (18 record bursts of other classes in its run), because the staging FIFOs cannot be seen
  at the ports. The rules monitor's 16-cycle allowance for the coalescing status bit, and the
  64-cycle margin for forming an event record, are the testbench's own assumptions, since the
  specification gives neither latency.
- The measurement collector picks the lowest lane with a snapshot and muxes its entry (8 to 1 in
  the lane, 16 to 1 in the collector) into one register in one cycle. It has not been synthesized
  and may join the paths that miss 600 MHz.
- In Kalman mode at ``N·M = 1`` every FLL pair across an interval end spans the epoch that loaded
  the filter's phase step (the step of item ``k`` loads at epoch ``k + 1``, and the pair of epochs
  ``k + 1`` and ``k + 2`` spans it). A step of 0.05 cycle with a 1 ms code puts tracking word 17
  and the FLL lock detector 50 Hz off. Nothing subtracts the step or drops such a pair.
- Codes shorter than eight chips cannot switch code at a flip, because the source's lookahead has
  already crossed the period end at the deciding epoch. CFG_WRITE accepts code lengths from 1, and
  nothing rejects a commit that flips from such a code. The lane's source assertion then fails.
- The context store's counters (``CTX_COMMITS`` to ``CTX_EVENTS``), the timebase's
  ``MARK_COUNT``, ``MARK_MISSED``, ``LATCH_COUNT`` and ``LATCH_OVERRUN``, and the hand-over unit's
  ``HO_TRANSFERS`` and ``HO_DISARMS`` keep a count that comes in the cycle of a clearing write, as
  "Register access" states, but no directed test makes the two meet in one cycle.
- ``LOCK`` events that back up slow the loop unit, because it takes a request only when its event
  buffer has room for an event from every request in flight. The scheduler's bound is then
  ``128·A + 1`` cycles with ``A`` the event class's service interval, against 2,049 cycles with
  a free event path (``doc/interface/regs_sched.rst``). No test runs a backed-up event path.
- The composer's aiding path has not been synthesized. Its selection stage compares four 65-bit
  time differences with a constant and muxes the chosen entries in one stage, which may be long.
- When the lane loads set B, the composer has carried set A's rounding residue, so the carrier phase
  over that one code period can differ from the 48-bit value by up to one word LSB per sample
  (about 1.7e-5 cycle over a 1 ms period). Found by reasoning.
- An aiding entry extrapolates its Doppler for at most 2^31 − 1 windows (28.6 s) past its stamp.
- An AIDING command holds the composer's input until the items in flight and the recomposition
  have left, a few tens of cycles per command. The effect on other channels at full load is not
  measured.
- The composer testbench is built by Verilator without C++ optimization, because its optimized
  build passed the 10-minute limit of a test on a loaded machine (``dv/tb/composer/tests.mk``).
