Known issues
============

This is the one list of what does not work yet: features not built, targets not met or not
measured, tests that fail, and weaknesses found by probes or by reasoning. The test flow reads the
section "Failing tests", so a test listed there runs and is reported without failing
``make test``.

Targets not met
---------------

- Timing at 600 MHz is not met. ``make synth`` of the default build misses the 1,667 ps clock by
  59 ps on b55f7e3, from lane 10's ``p1`` to ``p2``, where it missed by 1,382 ps on 9157ffb
  before the notch rotation's table was read in blocks. That run predates the lane's stage
  changes of this release, and the merged block was not synthesized again. On the lane's own
  commits ``make synth SYNTH_TOP=yf_corr_array SYNTH_PARAMS=NUM_LANES=16`` misses by 80 ps on
  98d43a4 in a lane's stage 3 (``p3`` to ``p4``, the saturating accumulators) and by 53 ps on
  b3de3b5 (``p3`` into the dump buffer RAM), ``NUM_LANES=2`` misses by 6 ps on 98d43a4 (``i_rst_n``
  to ``o_acq_ready``, between two ports of the code memory), and ``make synth
  SYNTH_TOP=yf_corr_lane`` meets the clock with 27 ps to spare. Synthesis relaxes the clock to the
  worst path, so each run shows only its worst path.
- The lane's parameter banks (``prm_r``, 6,656 bits a lane) are held in flip-flops, where the rule
  for arrays is 4,096 bits. Every pass reads both banks of its slot (the active bank in stage 0,
  the inactive one in stage 2), about 832 bits per cycle, and CFG_WRITE writes single words into
  macros that have no write mask and a read port that is busy every cycle. Moving them needs a
  waiver or an interface change that gives CFG_WRITE back-pressure or a merge buffer.
- Layout (``make pnr``) closes at both corners for ``yf_timebase``, ``yf_sample_cond``,
  ``yf_dump_collect`` (at ``CORE_UTILIZATION=18`` with pins on every track) and ``yf_host_if``
  only. ``yf_context_store`` leaves 3 router DRC violations at a fakeregfile pin (two attempts),
  ``yf_code_mem`` misses setup at the slow corner by 164 ps from ``i_cm_req`` to
  ``o_cm_gnt_slot``, a port-to-port path, and ``yf_composer`` and ``yf_kf_engine`` leave 2,291
  and 13,404 router DRC violations, mostly on M4 beside the macros with ``MACRO_PLACE_HALO = 2 2``.
  The lane, extended integration, the scheduler, the loop unit, the acquisition engine and the
  whole block were not laid out. These runs were made before the last changes of the context
  store, the composer and the Kalman engine.
- ``.ci/run`` took 27 minutes 50 seconds on 8 cores on a fresh clone of 2e07381, above the 25
  minutes aimed at. It used 207 minutes of CPU time, most of it in the Verilator builds and runs,
  so a 2-core machine would need about 105 minutes, inside the two-hour limit but with little to
  spare.
- In unit layouts hold repair adds buffers behind input ports, because the minimum input delay
  (0.03 of the period) is below the clock tree's latency. ``yf_composer`` got 19,910 and then
  7,616 hold buffers.
- ``make gate-reset GATE_TOP=yf_host_if`` fails on ``o_ctx_req_commit``, a one-bit request field
  decoded from a command word with no reset, because the check treats every one-bit output as a
  control output.

Failing tests
-------------

None at present.

Weaknesses
----------

- In ``top_full_load`` the E1 channels run 4 ms intervals (their code period), so 112 of the 128
  channels run at 1 ms. The second search is posted 1,000 windows after the model's end of the
  first, not on the arrival of the first record, and both searches end about 2.5 ms into the
  4.5 ms span. The ports do not show the cycle at which a lane loads its update, so the test times
  the tracking record, which the composer writes after the update.
- On a shared machine (load average 15 to 26) the 16-lane Verilator build of ``top_full_load``
  took 404 and 496 s of the 600-second limit of a test, its run 311 to 526 s, and the
  simulator's run 210 to 592 s. Under heavy load the test is close to the limit.
- ``top_aiding_periods`` is the longest two-lane Verilator run, 261 to 271 s of CPU time. Its
  12.3 ms cannot be shortened without losing its second aided epoch.
- A notch filter's sign-sign frequency update finds a tone slowly when the tone is far from the
  notch's frequency. In runs of the model in ``dv/tb/cond/gen_notch_cases.py`` from ``w = 0``
  with ``u`` of 20 and ``p`` of 2 or 3, a tone of 3 steps in noise of 1.5 steps per rail came
  within 10^-3 cycle in 1,800 to 2,000 samples at 0.2 cycle per sample, and in 6,700 to 10,600
  samples at 0.41 to 0.45 cycle (one noise seed each). The notch tests start the tones below
  0.2 cycle away from their notches.
- While a notch is enabled, the conditioning unit passes one sample per eight cycles, exactly the
  stream's rate, so it has no spare throughput to empty its FIFO after a burst. Only the FIFO's
  eight samples absorb jitter in the stream.
- The notch filters make each conditioning unit about 3.5 times larger (1,384.1 against
  395.3 µm² in ``make synth SYNTH_TOP=yf_sample_cond``, the table read in blocks).
- The hand-over's words reach the target with one cycle to spare when the source is slot 7, the
  target slot 0 and the windows are back to back. The assertion ``a_ho_start_window`` checks the
  start window in every run.
- The filter accuracy bound is checked over 1,000 updates only at 1 ms with the VCTCXO and an IMU
  of 5 cm/s²/√Hz (``kf_filter_accuracy``). The 20 to 100 ms intervals run with the OCXO and an IMU
  of 20 cm/s²/√Hz for 60 updates each (``kf_filter_intervals``), and the other pairings of clock,
  IMU and interval are not run.
- A flip into Kalman mode without a capture drops the DLL's last correction ``Lk`` from the code
  rate at the first Kalman update item, and the filter's code correction takes off only
  ``β·Δfs``. From then on the code rate differs from the filter's prediction by ``Lk``
  (1.75e-3 chip per 20 ms interval at 5 units), which the filter sees only through its code
  measurements. Up to ``K − 1`` epoch items of the first Kalman interval still carry ``Lk``.
  Found by the review of the Kalman-mode code rate, not tested.
- The Kalman engine starts the filter from its bank only at an item whose generation differs from
  that of the channel's previous item in the engine. After a scalar stint on one bank the Kalman
  items on either side have the same generation, so the filter continues from its stale state
  although the context store required reload filter for the flip. A host must send ``RESTART``
  during the scalar stint. Found by reasoning, not tested. The engine cannot see scalar items,
  so a fix needs a signal from the context store to the engine.
- ``NONFINITE`` refuses infinities and NaNs in every binary32 filter word, and zero, subnormal
  or negative ``TS``, ``R20`` and ``P0_*``, but bounds no finite value. A finite bank can still
  overflow in the engine, for example ``H0`` of 1e30 at L1, or make ``Q`` indefinite with a
  negative spectral density (see "Bank checks" with the context store's registers). Found by the
  review of the filter-bank check, not tested.
- Above one code period per interval, a missed set's frequency step is assumed to be loaded with
  the next epoch's set. When that set is late too, the filter subtracts a step that the NCO did
  not apply in that interval. Found by reasoning, not tested.
- An interval whose first dump was dropped reports ``step_loaded`` as 0 whether or not its set
  was loaded, so the filter then keeps a phase step that the NCO applied and places the
  frequency step one period late (0.052 cycle for 0.05 cycle and 2 Hz at 20 ms). Found by the
  review of the specification changes, not tested.
- A flip that keeps the filter and changes the code period is checked only at filter level
  (``kf_filter_period_flip``), against the generator's NCO. No top-level test runs such a flip in
  Kalman mode.
- ``kf_filter_planted`` checks the kept bits in ``A`` only. The rate word starts at +0.0 and
  cannot be planted from the bank, and ``P`` is seen only through the ``DIAG`` registers, which
  that test does not read.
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
- In Kalman mode at ``N·M = 1`` no FLL pair is formed while the filter's phase steps are not 0,
  so the channel's FLL sums are zero, tracking word 17 carries no measurement and the FLL lock
  detector holds its state.
- The engine's integer-to-float conversion now rounds over two stages (``make synth
  SYNTH_TOP=yf_kf_engine`` meets the clock with 3 ps on 2f23c2c). The search's combine and stage 3
  of extended integration still add ``ACC_WIDTH + 8`` bits (40 at an ``ACC_WIDTH`` of 32) with a
  clamp in one stage, and ``make synth SYNTH_TOP=yf_ext_integ SYNTH_PARAMS=ACC_WIDTH=32`` meets
  the clock with 26 ps on ff92c27.
- A data channel with ``N = 1``, ``M = 1`` and Costas set keeps the FLL pair across every block
  edge, and only the Costas fold corrects a flipped pair. ``MODE`` rejects the other ``N = 1``
  data settings.
- The 25 Hz false lock at 20 ms is tested in the loop unit only (``loop_false_lock_20ms``), and
  there is no proof of the transition search.
- The dump-queue and scheduler proofs are bounded (depth 10 and 16). The context-store proof is
  unbounded. An ``abc pdr`` run of the dump-queue proof found no answer in 30 minutes.
- Top-level spans are 2.5 to 12.3 ms, so each channel gives a few tracking records. Long
  behaviour is shown by the block model alone (``top_long_*``).
- The acquisition engine stays busy for up to 4,018 cycles after its record, because its FFT
  pipelines are fed in whole frames. A search right after a record gets ``ACQ_BUSY``.
- The capture-phase abort drain of a memory code is bounded at 2,371 cycles after the acceptance
  and reached that bound in ``acq_engine_abort_mem``, but the testbench models the lane reads at
  the engine's code-memory port, not through the code memory's arbiter. Host loads into the same
  bank can lengthen the drain further, and no bound or test includes them.
- The block model counts the acquisition engine busy for ``ACQ_DRAIN`` = 128 windows (1,024
  cycles) after a capture-phase abort, less than a memory-code drain (up to 2,371 cycles after
  the acceptance) or the Gold drain of a 4 ms code in quarter 3 (4,094 cycles), so the model can
  accept an ACQ_START that the engine rejects with ``ACQ_BUSY``. The top-level case with an abort
  (``errors_acq`` in ``dv/tests/cases/top_cases.py``) starts its next search 20,000 windows after
  the abort, so no top-level test reaches that span.
- The acquisition model computes the two transforms in float64, so the tests against it compare
  the peak cell, the capture, the header and, for 4 ms codes, the quarter sums within a bound,
  but not the peak value, the second peak, the noise mean or header bits 18 and 19 of a record.
  The bound and the expected match rate rest on ``fft_fixed.py``, an emulation with the
  pipelines' twiddles and rounding that was not compared with the pipelines bit for bit.
- ``top_acquisition`` starts channel 10 from the block's record at run time and checks that
  record against the model's record for its capture window. The capture window is bounded from
  below by the window in which ACQ_START was posted, and from above only by the model's span of
  400 windows.
- The acquisition second peak is searched in the peak's Doppler bin only, and the noise mean
  includes the peak and its neighbours (``doc/acquisition.rst``).
- ``top_mark_missed`` makes every edge after the first optional, and checks that at least one is
  missed and that ``MARK_MISSED`` equals the edges not reported.
- ``top_reset_acq`` resets at a window that the model's timing puts about 400 windows into the
  search. The engine's phase is not read before the reset.
- ``top_kalman_late`` holds the update handshake by forcing both ports of the scheduler and the
  composer. The block model has no scheduler, so it would not model a held item that makes
  another wait.
- No top-level test places a reconfiguration in the cycle a slot dumps, because the host cannot
  choose the cycle in which the lane takes a COMMIT. ``lane_commit`` covers it at unit level.
- ``top_credits`` checks the credit rule only in the spans where a reject's event is certainly
  staged (18 record bursts of other classes in its run), because the staging FIFOs cannot be seen
  at the ports. The rules monitor checks ``o_irq`` exactly two cycles after the write response or
  the timer, while its 64-cycle margin for forming an event record is the testbench's own,
  because the stated event-path latency counts from the merge and holds only with nothing in its
  way.
- The event merge now has nine inputs, and no test checks the nine-record bound.
- ``LOCK`` events that back up slow the loop unit, because it takes a request only when its event
  buffer has room for an event from every request in flight. The scheduler's bound is then
  ``128·A + 1`` cycles with ``A`` the event class's service interval, against 2,049 cycles with
  a free event path (``doc/interface/regs_sched.rst``). No test runs a backed-up event path.
- When the lane loads set B, the composer has carried set A's rounding residue, so the carrier phase
  over that one code period can differ from the 48-bit value by up to one word LSB per sample
  (about 1.7e-5 cycle over a 1 ms period). Found by reasoning.
- An aiding entry extrapolates its Doppler for at most 2^31 − 1 windows (28.6 s) past its stamp.
- An AIDING command holds the composer's input until the items in flight and the recomposition
  have left, a few tens of cycles per command. ``top_full_load`` posts aiding to every channel
  and meets its target, but the effect is not measured on its own.
- The composer testbench is built by Verilator without C++ optimization, because its optimized
  build passed the 10-minute limit of a test on a loaded machine (``dv/tb/composer/tests.mk``).
- The context store accepts a flip to a memory code from an active code of 22 chips or more, the
  lane's limit in "Limits" of ``doc/lane.rst``. Flips to a memory code from an active code of 22 to
  63 chips, the refusal of Kalman reconfigurations that reload the NCO or the loop without the
  filter, and the hand-over target checks are tested at unit level only (``ctx_bank_checks``,
  ``handover_reject``, ``lane_mem_flip``). No top-level test makes such a flip or reservation,
  and no hand-over target case fails ``MODE`` through Kalman mode.
- With ``RING_COAL_COUNT`` 2 and ``RING_COAL_TIMER`` 100, a record that meets the count rule in
  the cycle the timer fires is claimed by both rules in "Interrupt coalescing", so the
  specification does not say whether it starts the next count. Found by the review of the
  specification changes, not tested.
- 58 of the 95 RTL files are not in the form that ``verible-verilog-format`` (column limit 100)
  gives them, and no check runs the formatter.
- The code memory's assertion checks grants within 256 cycles, while the memory-code start and the
  22-chip flip rule rest on a grant within ``8·NUM_LANES`` (128) cycles. ``lane_mem_flip`` grants
  after 127 cycles of waiting.
- ``make test-top_full_load_long`` (9.5 ms, outside the CI list) sets a wall-clock limit of
  3,600 s for itself.
