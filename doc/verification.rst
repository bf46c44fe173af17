Verification
============

Every unit has its own self-checking testbench, and the block has a top-level testbench that
compares every record with the reference model. Expected values come from the Python model in
``dv/model`` or from a model inside the testbench written from the interface specification, never
from the RTL.

Running tests
-------------

``make test`` runs every registered test in the simulator and in Verilator, each from its own
folder under ``build/test/``. Verilator starts every register at a random value, and the other
simulator starts it at X, so state that escapes reset shows in one of them. Tests that share a
top, build options and files share one Verilator build. ``make test-NAME`` runs one test in both,
and ``make sim-NAME`` or ``make verilator-NAME`` in one. A unit registers its tests in
``dv/tb/UNIT/tests.mk`` in the format described at the top of ``dv/tests.mk``.

A test passes only when it exits with 0 and prints ``YF_TB PASS``. A build error, a failed check or
assertion, the cycle watchdog or the wall-clock limit is a failure. The summary ends with the line
``N passed, N failed``. Tests listed under "Failing tests" in ``doc/known_issues.rst`` still run,
and their failures are reported on a separate line.

Formal proofs
-------------

``make formal`` runs the SymbiYosys proofs. Each property is also a concurrent assertion in the
RTL or its proof harness, so it is checked in simulation too. The proof front end does not read
concurrent assertions, so the proofs read copies of the RTL with them removed
(``formal/strip_sva.py``).

.. list-table::
   :header-rows: 1

   * - Target
     - Property
     - Size
     - Result
   * - ``formal-context``
     - a request or completion for channel c changes only c's state
     - 8 channels
     - unbounded proof (induction)
   * - ``formal-dump-queue``
     - the dump queue loses and duplicates nothing and keeps per-channel order
     - 2 lanes, 4-entry queue
     - bounded, depth 10
   * - ``formal-sched``
     - every item is dispatched within the stated bound, one item in flight per channel; every
       accepted item is transferred exactly once in its channel's arrival order or merged into
       the item accepted before it, and a transfer carries every flag merged into it; on the
       filter path every result reaches the engine and the composer port exactly once, in order,
       with its own loop and filter results
     - 2 channels, 2 engine threads
     - bounded, depth 16 (service bound) and 14 (filter path)
   * - ``formal-equiv``
     - mutants m012 and m014 change nothing observable from reset (eqy, k-induction and PDR)
     - timebase, context store at 8 channels
     - proved
   * - ``formal-rings``
     - ring pointers stay aligned, inside the ring and behind ``RING_RD``, bursts stay inside one
       4 KB page, every record is written once or counted once
     - rings of 64 B to 16 MB
     - bounded, depth 16

Mutants
-------

``dv/mutants/mutants.tsv`` holds deliberate test bugs: one-line RTL faults, each with the test that
must catch it. ``dv/mutants/draw.py`` draws the lines with ``shuf`` from a fixed random source and
picks the fault from a fixed list of operators, preferring half of the lines in control logic.
Rows are only added. ``make mutants`` applies each row of the units listed in
``dv/mutants/units.txt`` to a copy of the tree under ``build/mutants/`` and runs its test in the
simulator. A mutant is killed by a failed check, an assertion or the cycle watchdog. A build error
or a wall-clock time-out is not a kill.

A survivor passes only when ``dv/mutants/equivalent.tsv`` lists it as proved equivalent, with its
proof target, or as one of at most two waived rows, with the reason. Of the 30 rows drawn, m018
(composer) and m025 (extended integration) left the table when the lines they changed were
rewritten, and eight rows follow lines that moved. Of the 28 left, 26 are killed and m012 and m014
are proved equivalent by ``make formal-equiv``, which was run again after the context store
changed. eqy's ``sat`` strategy was seen to prove a register fed by ``a`` equal to one fed by
``!a``, so the proofs use its ``sby`` strategy. Four rows (m031 to m034) were drawn for the
Kalman engine after its tests first ran, from its hand-written files, with the generated program
table left out.

The test column was first filled with one test per unit at the draw. Where the first run showed that
another existing test catches a row, the row names that test, and rows m008, m017 and m029 name the
tests written to catch them. Row m027 falls in the integration unit's assertion bookkeeping, which
the first draw did not yet treat as simulation-only.

CI runs the rows of the units whose own tests all pass. The correlator unit's rows (m001 to m008)
are all killed when run by hand, and join CI when ``lane_mem_busy`` passes. The Kalman engine's
rows are all killed when run by hand (``dv/mutants/run.py`` with a units file naming ``kf``), and
join CI when ``kf_filter_steps`` passes.

Reference model
---------------

The reference model is the Python package ``yfmodel`` in ``dv/model``. It uses NumPy only and is
written from the interface specification, sections "Correlator lane arithmetic" and "Channel
commit protocol" and the lane parameter table, without reference to the RTL.

What is modelled:

* ``codes.py`` holds the lane's two Fibonacci generators with masks, lengths, initial states and
  reload counts, and the code-memory bit order. It computes the lane words for GPS L1 C/A PRN 1 to
  32 and for L5 I and Q of the few PRNs that the tests use. The NH10, NH20 and CS25 secondary codes
  are typed in. E1 memory codes are an outside data set, so the model stands in fixed-seed random
  4,092-chip codes for them.
* ``lane.py`` is a transaction-level model of a lane of eight slots. It takes parameter writes,
  commits, pending updates and one sample pair per window, and produces every field of every dump
  and the late and drop counters. It is bit-exact. Samples between two epochs are processed as one
  NumPy vector, and saturation falls back to a scalar loop from the first sample that saturates.
* ``signal.py`` is the float64 signal model: codes with BOC(1,1), secondary codes and data bits,
  carrier Doppler with rate, code Doppler, AWGN and 4-bit quantization into stream bytes. A sample
  is rounded to the nearest multiple of the quantization step and clipped to -8 to 7.
* ``lane_cases.py`` writes the lane test vectors (``stim.txt`` and ``expect.txt``) for the lane
  testbench. The cases are ``ca_prn``, ``l5``, ``memcode_boc``, ``taps``, ``sat``, ``framing``,
  ``commit_mid``, ``gen_discard``, ``aid_stamp``, ``late``, ``stop_restart``, ``gaps`` and
  ``rate``. Every case takes ``--acc-width``. The ``sat`` case saturates only at an
  ``ACC_WIDTH`` of 20 and runs without saturation at larger widths.

A case never puts a commit or an update within two windows of that slot's epoch, and never ends
the sample stream within two windows of an epoch. The exact cycle at which a lane takes such an
item is a pipeline matter that these cases do not test.

* ``integ.py``, ``loop.py`` and ``composer.py`` follow the arithmetic of the extended
  integration, loop unit and composer parameter tables, one item at a time per channel. They are
  bit-exact, and the top-level tests compare them with the RTL through the block model. The loop
  model agrees field for field with a second model (``loop_ref.py``), written apart from the same
  tables, on 3,000 random items. ``integ.py`` also holds the bit-transition search.
* ``records.py`` formats the raw dump, tracking and event records as 32-bit words and 128-bit
  beats.

The block model ``block.py`` chains these units and is described with the top-level testbench
below. It also holds the units behind AIDING, HANDOVER and LATCH, written from the interface
specification, sections "Aiding" (composer parameters), "L5 hand-over" and "Measurement latch":

* ``composer.py`` keeps each channel's aiding queue, selects sets A and B, extrapolates the
  entries, keeps the reference Doppler and recomposes the latest item when an entry arrives
  before the cut-off, with the six aiding counters.
* The hand-over arms at the command, decides at each epoch of its source, derives the target's
  words from the source's state after the epoch's loads and starts the target two windows later.
* The latch takes the LATCH command schedule and PPS triggers, and copies every running slot's
  state at the latch window into a measurement record. The lane keeps each slot's ``cn0`` from
  the pending updates it loads.

``BUILT_UNITS`` in ``block.py`` names the units the RTL has, and the model rejects the others'
commands with ``NOT_BUILT``. What is not modelled yet: the scheduler's timing, the ring writer's
drop decisions, acquisition, the ``LATCH_NOW`` and time-mark triggers, a skipped latch
(``LATCH_OVERRUN``) and the hand-over's ``BUSY`` reject. The lane model treats its dump buffer as
always drained, so the drop counter stays zero.

The self-check ``dv/model/selfcheck.py`` runs as the test ``model_selfcheck``. It checks:

* the first ten chips of every C/A PRN against their octal values, and the Gold bounds (-65, -1
  and 63) of every periodic cross-correlation and off-peak autocorrelation of PRN 1 to 32,
* the L5 XA short cycle at 8,190 chips, XA's maximal length without reload, the balance of the
  typed-in L5 codes, and the code-memory bit order,
* an independent per-sample replay of every slot's carrier and code NCOs in three cases, which
  must match every dump's phase, frequency word, code rate and chip fraction. So the accumulated
  carrier phase equals the exact sum of the frequency words and the loaded phase steps, and every
  period ends at the first sample whose chip count reaches the code length,
* a noiseless correlation: the prompt power peaks at the true code phase and falls off on both
  sides, early and late powers agree within 2%, and the prompt sum agrees with a float64
  correlation of the same samples in phase (within 0.1 rad) and in gain (2.9 to 3.4, the
  carrier table's amplitude),
* that an update item of extended integration holds the exact sum of its interval's dumps, the
  CORDIC angle and gain against ``atan2``, and the composer's exact mean rate over 500 items.

Kalman engine and channel filter
--------------------------------

The engine is checked at three levels, each against a model written apart from the RTL.

* The FMA and the divider have their own testbenches (``kf_fma_*``, ``kf_div_*``). A generator
  writes operands with the expected result and flags from softfloatpy (round to nearest even,
  tininess after rounding), and the testbench streams one operation per cycle with random idle
  cycles and compares every bit, with any NaN expected as ``0x7FC00000``. Each unit has a directed
  set of special classes and boundaries and a random set of 120,000 operations.
* The instruction-level testbench (``kf_isa_*``) runs small test programs on the whole engine and
  compares every result word with the instruction-set simulator ``dv/model/yfmodel/kf_isa.py``,
  which executes the instruction set of ``doc/kalman.rst`` with softfloatpy. The test programs are
  assembled from the sources next to them, and the generator refuses a package that differs from
  its source. These tests cover every opcode with special operands, a dependent chain on all 16
  threads with the write-back latency assertion on, divides on every thread in one round, memory
  spaces and banks, the reload rule, result order under backpressure, reset in mid-traffic and the
  registers.
* The filter-level testbench (``kf_filter_*``) feeds update items directly and compares every
  result with the float64 model ``dv/model/yfmodel/kalman.py``, written from the interface
  specification, section "Channel filter". The generator ``dv/tests/cases/kf_filter_cases.py``
  simulates the true signal with the clock and IMU figures of *Weak Signal Carrier Tracking Using
  Extended Coherent Integration with an Ultra-Tight GNSS/IMU Receiver*, section "Simulation
  Tests", and closes the NCO with the model's own steps. The engine therefore runs open loop on
  the model's items, and its steps differ from the model's by the rounding of binary32.

.. list-table:: Filter-level tests
   :header-rows: 1

   * - Test
     - What it shows
   * - ``kf_filter_accuracy``
     - 1,000 updates at 1 ms (GPS L1 C/A, VCTCXO, IMU 5 cm/s²/√Hz, 45 dB-Hz, 10 Hz initial
       error) within 1e-3 cycle and 0.01 Hz of the model, and the covariance diagonal registers
       positive and within 1e-3 of the model's after every update
   * - ``kf_filter_steps``
     - the same items, with each step within four units of the model's step
   * - ``kf_filter_intervals``
     - 20 to 100 ms intervals (N = 20, M = 1 to 5) with the OCXO and IMU 20 cm/s²/√Hz, 60
       updates each, and the 100 ms channel's covariance diagonal after every update
   * - ``kf_filter_interleave``
     - 24 channels interleaved on 16 threads, each bit-identical to its run alone
   * - ``kf_filter_isolation``
     - garbage sums and NaN parameters isolate their channels at the predicted update, the
       results freeze, RESTART restarts them, and the other channels are bit-identical to a run
       without them
   * - ``kf_filter_reload``
     - start, reload filter with a generation change, both banks
   * - ``kf_filter_load``
     - 128 items at once with 30% of result cycles stalled, each result within 600,000 cycles,
       counters and the covariance diagonal registers

The covariance is kept as one triangle, so it is symmetric by construction. Its diagonal is
seen only through the ``DIAG`` registers, for one channel at a time.

The block model runs a channel in Kalman mode through the instruction-set simulator with the
filter program, so top-level records stay bit-exact in Kalman mode, and the generator also
compares every filter state with the float64 model within 1e-3 cycle and 0.01 Hz.

Acquisition FFT pipelines
-------------------------

The FFT testbench (``fft_*``) streams frames through ``yf_acq_fft_fwd``, ``yf_acq_fft_inv`` or
both in a chain, and compares every output with numpy.fft within the per-output and per-frame
bounds of ``doc/acquisition.rst``, section "Error bound". Every output must also equal the
fixed-point model ``dv/tb/acq/fft_model.py`` bit for bit, and the generator stops if the model
breaks the bounds. The testbench checks ``o_index``, the latency of every output in input beats
and the number of outputs.

The cases are random frames back to back and with 30% idle cycles, impulses, tones on and between
bins, zero frames, full-scale corners and frames whose signs add up in one bin, at ``IN_W`` of 2,
8 and 19 and at the engine's widths (10 forward, 16 inverse). A reset comes once in the first frame, before any output, and once in the second frame,
also with ``i_valid`` high and random samples during the reset. The frames after it must come out
exactly. The round trip runs the forward and the inverse
pipeline in a chain and expects 4,096 times the input.

Acquisition engine
------------------

Each unit of the acquisition engine has its own testbench in ``dv/tb/acq``, with expected values
written from ``doc/acquisition.rst``: the decimator and capture against a testbench model over
random windows and three capture shifts (``acq_capture``), the replica of Gold and memory codes
in all four quarters with BOC (``acq_replica``), the bin words against 64-bit arithmetic
(``acq_freq``), the ACQ_START checks at and around every limit (``acq_cmd``), and the peak finder
on planted grids with every wrapped exclusion and ties between bins (``acq_peak``,
``acq_peak_gaps``). ``acq_engine_gold``, ``acq_engine_e1`` and ``acq_engine_sat`` run whole
searches on a planted signal and compare every word of the record, the capture read back through
the registers and the code-memory reads with the model in ``dv/tb/acq/gen_acq_engine_case.py``.
That model follows ``doc/acquisition.rst`` and takes the FFTs from the fixed-point model of the
pipelines (``dv/tb/acq/fft_model.py``), so the records must match bit for bit. The cases are two
searches of a 1 ms Gold code over 7 bins and 2 blocks, the second finding the first's flush
frames in the pipelines, a 4 ms memory code with BOC in quarter 2 over 5 bins and
4 blocks, and a strong signal with small shifts that sets all three saturation flags and ties
saturated totals. The block model rejects ACQ_START by its ranges only and has no search.

Transition search
-----------------

``integ.py`` models the bit-transition search bit for bit, and the integration testbench compares
every item with it (``integ_bts_*``). The cases cover M = 1 to 5 with transitions at every block
boundary and in random patterns, a transition in the last millisecond of an M = 5 block, ties and
the sign rule at zero and at the most negative sum, sums that differ by at most 4 near full scale,
saturation at an ``ACC_WIDTH`` of 20, and builds with ``MAX_M`` of 1 to 5 and ``ACC_WIDTH`` of 20,
24 and 32. The generator checks its own coverage (every hypothesis winning, ties, clamps) and
stops when a case misses it. ``loop_false_lock_20ms`` drives the loop unit with 25 Hz of
frequency error at a 20 ms interval and checks the false-lock multiple and the attenuation of
3.92 dB against the formula of *Weak Signal Carrier Tracking Using Extended Coherent Integration
with an Ultra-Tight GNSS/IMU Receiver*, section "Effect of False Frequency Lock".

Notch filters
-------------

The notch testbench ``dv/tb/cond/tb_cond_notch.sv`` replays a command file of register writes,
beats with their expected outputs and register reads against ``yf_sample_cond``. The generator
``dv/tb/cond/gen_notch_cases.py`` holds its own model of the conditioning arithmetic, written from
"Sample conditioning registers" apart from ``cond.py`` and the RTL, and it checks each case's
targets on the model's output, stopping when one is missed. The generator also checks that the
committed rotation table matches ``rtl/cond/gen_cond_tables.py``. Beats come every eight cycles
to a consumer that takes at most one sample per eight cycles, or every 9 to 13 cycles with a
burst of four every 64 beats to a consumer that is ready three cycles out of four, or in bursts
of six, 100 cycles apart, to a consumer that is ready two cycles out of five. A dropped beat
fails the test.

.. list-table:: Notch tests
   :header-rows: 1

   * - Test
     - What it shows
   * - ``notch_bypass``
     - disabled notches with every field set pass 2,700 samples bit for bit, with blanking, DC
       removal and requantization on, and a notch enabled and disabled again keeps its frequency
   * - ``notch_tone``
     - a tone of 3 steps at 0.13 cycle acquired from ``w = 0``, reduced by 25 dB or more, the
       frequency read back within 2^-12 cycle, the removed power and the detection flag
   * - ``notch_two_tones``
     - tones at −0.2 and 0.3 cycle on notch 1 and notch 2, each reduced by 20 dB or more and
       read back within 2^-12 cycle
   * - ``notch_moving``
     - a tone sweeping from 0.10 to 0.12 cycle over 12,288 samples, followed within 2^-10 cycle
       and reduced by 15 dB or more
   * - ``notch_blank_reset``
     - pulses blanked while both notches coast, then a reset with the FIFO full and a sample in
       the engine, the registers at their reset values and a fresh run after it
   * - ``notch_toggle``
     - 3,000 beats with about 300 register writes that switch the notches on and off while
       samples are in flight, in all three pacings. With a radius shift of 15 the estimates stay
       near zero and every sample must leave unchanged, in order and exactly once
   * - ``notch_rotation``
     - every index of the rotation pipeline, reached by rounding down and up, against
       ``trunc(16384 cos)`` and ``trunc(16384 sin)`` computed by the testbench in real arithmetic

Top-level testbench
-------------------

The top-level testbench ``dv/top/tb_top.sv`` drives ``yf_top`` in its two-lane build from
sample files and compares every record that the block writes into host memory with the block
model ``dv/model/yfmodel/block.py``. The block model chains the sample conditioning
(``cond.py``), the lanes, extended integration, the loop unit and the composer, and it closes the
loop as the block does: each item's pending update is written back into its lane one window after
the epoch, ahead of the next epoch. It also runs the command checks of the context store and the
decoder, so it predicts every ``CMD_REJECT``, ``START_DONE``, ``COMMIT_DONE``, ``STOP_DONE`` and
``LOCK`` event.

The testbench contains:

* two stream players, which play one beat per window and can insert idle gaps of whole windows,
  the same gaps on both bands,
* an AXI4-Lite driver, which offers address and data together or in either order,
* an AXI4 memory slave with a sparse 128-bit memory, random stalls on every channel, a B channel
  that can be stalled in a set share of its cycles (``+b_stall``), read and write error ranges and
  a check of the record burst rules,
* a host model, which sets up the command ring and the record rings, posts each command when the
  players have played its window, drains the rings and writes ``RING_RD``,
* a record checker and the common cycle watchdog.

A scenario is built by ``dv/tests/cases/top_scenarios.py`` at test time. It generates the band
streams with ``signal.py`` (4-bit samples with noise), writes the channel setup as ``CFG_WRITE``
commands followed by timed ``COMMIT`` commands, runs the block model over the whole stream and
writes the expected records per class. A test can hold two runs with a reset between them.

We compare the records as follows.

* Tracking and raw dump records are compared bit for bit, per channel in ring order.
* Events are compared per channel, each against any expected event of its channel, because the
  order of events from different sources is left free.
* The time of a ``CMD_REJECT`` or ``CODE_LOADED`` event (words 2 and 3) is masked, because it
  depends on the fetch latency. The generation bit of every event header is masked, because
  ``event_t`` carries none.
* Every expected record must arrive, so a lost record fails the test.

Timing that the specification leaves free is kept out of the scenarios. Commits are timed,
commands stay more than 64 windows away from their channel's epochs and completions, and no epoch
falls within four windows of the end of the stream. The model checks these margins and refuses a
scenario that breaks them.

.. list-table:: Top-level tests
   :header-rows: 1

   * - Test
     - What it shows
   * - ``top_one_channel``
     - GPS L1 C/A at 510 Hz with a 3-sample code bias, code loop alone and the carrier word exact
   * - ``top_conditioning``
     - the same channel behind pulse blanking, DC removal and a requantization shift of 13,
       which checks ``cond.py`` against the sample conditioning
   * - ``top_pull_in``
     - 1510 Hz with a π/4 carrier offset, FLL-assisted PLL with the closure sequence
   * - ``top_dynamics``
     - 1550 Hz at 50 Hz/s, second-order FLL with Bn of 100 Hz and of 5 Hz at -21 dB
   * - ``top_all_channels``
     - all 16 channels, both bands, every record checked
   * - ``top_isolation``
     - a second run starts, stops and reconfigures channels 3, 9 and 14, and the other
       channels' tracking and raw dump records must equal the first run's
   * - ``top_reset``
     - a reset in mid-traffic, then a register write and a stream beat in the first cycle after
       reset, and the port levels during reset
   * - ``top_errors``
     - every reject reason of this build, a full ring, a write error on the event ring and a
       command read error with resume, with 30% of B cycles stalled
   * - ``top_kalman_pull_in``
     - a channel started in Kalman mode at 1510 Hz with a π/4 carrier offset
   * - ``top_kalman_switch``
     - a scalar channel reconfigured to Kalman mode and back, with the carrier word continuous at
       both switches
   * - ``top_kalman_isolation``
     - a Kalman channel isolated by its innovation test, its frozen records and its RESTART, with a
       second channel bit-identical to a run without the first
   * - ``top_kalman_mixed``
     - scalar and Kalman channels together, and the reload rule across commits

Pull-in, closure and convergence take longer than an RTL run can cover. The tests
``top_long_one_channel``, ``top_long_pull_in`` and ``top_long_dynamics`` run the block model alone
over 600 to 800 ms of the same scenarios, and check that the code error settles at the predicted
steady-state error, that the closure sequence passes FLL, FLL-assisted PLL and PLL in that order
and stays in PLL, and that both FLL bandwidths follow the 50 Hz/s ramp, the narrower one with
less spread. ``top_long_latch`` latches an aided channel under a 500 Hz/s ramp, a Kalman channel
and an L5 channel reconfigured with reload NCO every 0.25 ms for 300 ms, and checks that each
record's phase and frequency word equal the sum of the NCO increments since the start, formed in
closed form from the words each epoch loaded. ``top_long_aiding`` runs 100 periods of a 4 ms code
with an entry every 2 ms, each loaded at the first epoch at or after its stamp with no reject,
and 400 aided items under a ramp whose carrier words stay within one unit of the exact sum of the
aiding terms.

Test plan for the units still to come
-------------------------------------

These cases come from the design review. Their rules are fixed in the interface specification, and
each becomes a test when its unit lands.

* Aiding timing: aiding stamped 0.5 ms ahead of an epoch, posted 0.1 ms ahead, once with one
  running channel and once with 127 others busy. The entry must take effect at the same epoch, and
  the channel's records must be bit-identical between the two runs.
* Two aiding entries in one 4 ms E1 code period, every 2 ms: each entry must take effect at the
  first epoch at or after its stamp, and no valid command may be rejected.
* E1 acquisition: the same code starting in each of the four blocks of the 4 ms period. The
  reported quarter sums must tell the four alignments apart.

