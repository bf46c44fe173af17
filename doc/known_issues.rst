Known issues
============

This is the one list of what does not work yet: features not built, targets not met or not
measured, tests that fail, and weaknesses found by probes or by reasoning. The test flow reads the
section "Failing tests", so a test listed there runs, and a failure of the checks that its entry
names is reported without failing ``make test``.

Targets not met
---------------

- Timing at 600 MHz is not met. ``make synth`` of the default build on f243249, the first with every
  one-read one-write array on ``fakeregfile_64x64``, misses the 1,667 ps clock by 38 ps from stage 2
  to stage 3 of the composer's aiding select (``u_composer.u_aid.select_r[2][992]`` to
  ``select_r[3][695]``). With ``SYNTH_PARAMS=ACC_WIDTH=32`` it misses by 74 ps in the code loop
  filter's half sum (``u_loop.u_filter.accc_2[0]`` to ``code_half_3[27]``). On 0956226 the default
  build missed by 204 ps in that half sum (``u_loop.u_filter.u_gain_1c.o_term[1]`` to
  ``code_half_3[30]``, a saturating 32-bit add in one stage), and on b283726 by 172 ps in the loop
  unit's EML divider. The composer's and the filter's own RTL did not change in between, so the
  figure moves by more than a hundred picoseconds with changes elsewhere. Synthesis relaxes the
  clock to the worst path, so each run hides every other. Extended integration set the worst path on
  55b8532 (152 ps, its block sum) and on b3cdfac (297 ps, from its interval state to its saturation
  flag), and has been off it since stage 4 clamps the interval sums (a5136ab). On 708c11d the block
  missed by 138 ps in the loop unit's lock divider. The lane now clamps its sums a stage after the
  add and builds its 32-bit sums as carry-select adders, and ``make synth SYNTH_TOP=yf_corr_lane``
  meets the clock with 74 ps to spare on 708c11d, where it missed by 190 ps on 55b8532 in stage 1. A
  path report of the block on 0956226 shows its latest path as a ripple chain of 26 full adders with
  small loads, where the same add has at least 8.8 ps of slack in the loop unit alone, so that miss
  comes from the adder that synthesis builds in the block and not from the wire estimate. The
  filter's saturating adds are not split like the lane's. The lane's margin inside the block is not
  known. Alone (``make synth SYNTH_TOP=<unit>`` on a8545f5, and on db2b16e for the scheduler, the
  composer and the Kalman engine), every unit meets the clock but the host interface with six event
  sources, which misses by less than a picosecond.
- Layout (``make pnr``) closes at both corners on c957486 for ``yf_timebase`` and
  ``yf_sample_cond``, on df3f65c for ``yf_host_if`` (``NUM_EVENT_SOURCES=6``, as the block builds
  it), on 293fdad for
  ``yf_code_mem`` and ``yf_dump_collect`` (``CORE_UTILIZATION=18``, pins on every track), on
  63e751f for ``yf_corr_lane``, on cdcc889 for ``yf_acq_engine``, on 37cab84 for
  ``yf_context_store``, on 471195d for ``yf_loop_unit``, on 9751f71 for ``yf_update_sched``
  (``CORE_UTILIZATION=15``, for its 6,344 port bits) and on dcea7e2 for ``yf_composer``
  (``PLACE_DENSITY=0.56``, because the default 0.60 left one slew violation on a hold buffer). The
  routed netlists of all of these but the code memory and the dump collector pass ``make
  pnr-eq``. The worst hold slack at BC of the
  timebase (8.81 ps), the context store (8.08 ps) and the lane (7.07 ps) is under the hold
  repair's 10 ps margin. The scheduler needed its arrays on ``fakeregfile_64x64`` (next item) and
  the merge fold a cycle behind the request buffer's write data. The acquisition engine had missed
  setup at WC by 226 ps on 4ab6732, from the capture RAM to ``o_reg_rdata``, and the capture word
  is now read ahead into a register.
- Every layout that held ``fakeregfile_128x64`` macros failed on router DRC beside those macros
  (the context store, the Kalman engine, the loop unit, extended integration and the scheduler),
  with up to 13,291 violations. The platform's abstract puts M4 power rectangles 24 nm from the
  signal pins and leaves them outside its obstruction. From f243249 on, the RAM wrappers tile these
  arrays with ``fakeregfile_64x64`` only, and every layout run since then routed with no router DRC
  violation. The whole block was not laid out.
- ``yf_ext_integ`` does not close in layout on ``fakeregfile_64x64`` macros. It routes with no
  violation and meets setup and hold at both corners, but its final report lists slew violations
  at hold buffers that drive a port's fan-out to macros. On f243249 there are 7, on the parameter
  data of ``i_prm``. On c7a9d6e, which registers the parameter write, 1 is left, of 528 ps against
  320 ps, on the dump's channel field into the read address of ten state macros. After those two
  attempts the unit was left there. Registering the channel would add a stage to the pipeline and
  its hazard check. The loop unit failed in the same way on f243249 and closes on d525fca, which
  registers its parameter write. The hold repair builds long buffer chains on port inputs, because
  the minimum input delay of 166 ps is less than the clock insertion at BC of the flip-flops late in
  the tree (up to 276 ps in extended integration) and of the macros plus their hold time, and the
  last buffer of a chain can drive the whole fan-out (``doc/synthesis.rst``, "Layout").
- The correlator array (``make pnr PNR_TOP=yf_corr_array PNR_PARAMS=NUM_LANES=2``, f243249, 283,587
  cells and 137 macros) routes every net with no router DRC violation and meets hold at both
  corners, but misses setup at WC by 78.56 ps on 47 endpoints. The 32 bits of ``o_acq_rdata`` miss
  by up to 78.56 ps, from the code memory's acquisition select registers, which sit at 583 ps of
  clock insertion, through the AND-OR of the parts' read data. The others are ``o_load_ready`` from
  ``i_load_addr`` (8.76 ps), the hand-over unit's registers fed from ``i_unit_words`` (46.10 ps),
  the lanes' parameter banks fed from ``i_prm`` (up to 10.87 ps) and the lane's 64-bit compare of
  the epoch time with the hand-over's start time (11.02 ps). Closing the code memory's read port
  needs its read data registered. An acquisition read then takes two cycles, where
  ``doc/interface/regs_corr.rst`` gives one, and the replica loads that ``doc/acquisition.rst``
  bounds grow longer, so the change waits for a decision on the interface. With that register added
  in an uncommitted copy of the code memory, the same layout misses setup at WC by 19.86 ps on 5
  endpoints, all from the array's inputs: ``i_reg`` into the hand-over unit's ``transfers_r`` and
  ``i_rst_n`` into lane 1's dump buffer read address. On dcea7e2, which exports the lanes' running
  flags and generation bits to the composer, the same layout (277,072 cells) misses setup at WC by
  37.91 ps on 7 endpoints, again from ``u_code_mem.acq_select_r`` to ``o_acq_rdata``, and ends
  with two slew violations on hold buffers (569.02 ps and 320.36 ps against 320 ps), with no
  router DRC violation. The endpoints were not listed one by one on this run. ``make pnr-eq`` and
  ``make gate-reset`` were not run on the array, because its layout does not close.
- ``make gate-test`` needs about two hours for ``top_one_channel`` on the two-lane netlist (7,136 s
  on the netlist of 4a1220a, against 62 s for the RTL), past its default limit of 2,400 s, so it
  passes only with ``GATE_TEST_TIMEOUT`` raised (``doc/synthesis.rst``, "Gate-level simulation").
- ``.ci/run`` meets its wall-clock budget of 30 minutes but not its 150 CPU-minutes on 8 cores.
  It prints every build and run with its wall and CPU time, sums by group and both totals at its
  end (``make times``). On a fresh clone of b22521b it took 25 minutes 35 seconds and 180.5
  CPU-minutes. Lint, elab, the proofs and the mutants passed, and all 380 tests passed in both
  simulators. By group, in CPU seconds (cd8c3b3 in brackets): top-level runs 3,300 in Verilator
  (2,774) and 4,028 in the simulator (3,798), unit builds 761 (756), proofs 616 (578), unit runs
  473 in Verilator (460) and 325 in the simulator (319), the two top-level builds 718 (645),
  generators 364 (329), mutants 86 (76) and lint 54 (48). The six top-level tests added since
  cd8c3b3 took 140 of those seconds, and the rest of the rise of 16 CPU-minutes was not traced.
  The run on cd8c3b3 took 23 minutes 40 seconds and 164.6 CPU-minutes with the load average up to
  17, and one on 0dda20b, on an idle machine, 27 minutes 56 seconds and 215.4 CPU-minutes. Two
  steps took more than half of their limit: the profiled build of the two-lane model (389 of 600 s
  of wall clock) and the ring proofs (360 of 600 s). On a 2-core machine the run would take about
  two hours, and that build could pass its limit.

  These changes lowered the cost in side-by-side runs (CPU seconds):

  - The two-lane Verilator model is compiled a second time with a profile of 300,000 cycles of
    ``top_one_channel`` (cf991eb). 800,000 cycles of ``top_one_channel`` took 17.0, 19.3 and 16.0
    against 33.6, 34.4 and 32.6, and ``top_aiding_periods`` 152.6 against 331.7. The build costs
    about 230 more.
  - The unit models are compiled at ``-Og``, and four whose runs outweigh their build at ``-O1``
    (1d71542), for example ``handover_transfer`` in 61.4 + 6.6 against 105.2 + 5.7.
  - The unit tests share one copy of each file list in the simulator's cache (882bc01, 80db6b0),
    so tests of one unit design reuse its compiled form (51 unit tests in 20.9 to 22.1 against
    31.1 and 34.3). The top-level runs keep their own lists, because the shared copy gave no
    clear gain there in two pairs of ten tests, so each still compiles the design (about 20 each).
  - Under Verilator, the 17 assertions with a delay or a repetition read a count or a shift
    register of their trigger in place of the sequence (0c87bdb), 8.2% less over eight pairs of
    800,000 cycles of ``top_one_channel`` (293.9 against 320.2 in all). The simulator still runs
    the sequence forms, so each of these properties is written twice. Fifteen of them are
    instances of two checkers that hold both forms (``yf_gap_check`` and ``yf_delay_check``),
    and the notch's result sequence and the code memory's response latency keep both forms in
    place. The two forms gave the same first failing cycle in a random bench of 4,000 episodes,
    which is not in the repository.
  - Earlier: the top-level testbench drives its reset through an event-controlled block
    (2a653f0), 12% to 25% off the two-lane Verilator model, and the scheduler's PDR tasks run
    without the anytime schedule, which took ``make formal`` from 635 to 578.

  These were measured and did not pay: ``OPT_FAST=-O3`` and ``-march=x86-64-v2`` or ``-v3`` (within
  noise), ``-O0`` for more unit builds (runs up to twenty times longer), a macro model that tests
  for unknown values first (5% slower), exposing only the scheduler queues' heads to its
  assertions (0 to 1%), and other solvers for the ring proofs (abc pdr and boolector did not
  finish the small induction in 900 s, and bitwuzla took 251 s against 252 s for the bounded
  task). Line profiles of the generators left them within noise (470.9 against 460.1 for all 182).

  A ``perf`` profile of 300,000 cycles of ``top_one_channel`` on 2a653f0 puts 68% of the samples
  in the design's clocked logic, 8.3% in the sampled values of the assertions, 5.7% in the
  design's combinational logic and 3.6% in assertion control. By source block (``--prof-cfuncs``,
  before the reset change, with 35% in shared code it does not attribute), the memory macro models
  take 7.6%, the acquisition FFT 5.4% in a run without a search, ``yf_fifo`` 4.2%,
  ``yf_context_store`` 3.4% (its check-field loop over every channel) and the RAM wrappers 3.2%.
  On 501a482, a build without assertions ran 800,000 cycles of ``top_one_channel`` in 22.8
  against 33.1 s (one pair), and copying sampled values took 11% to 13% of a run, about 35 KB a
  cycle, of which 7.8 KB is in the composer (``u_words.pipe_r``, ``u_aid.side_r``,
  ``select_r``). These were measured and not changed:

  - Removing the one-port macro model's clear on an unknown write control gave 44.4 s against
    44.0 s for 800,000 cycles (one pair).
  - Without the update and dump forces, 800,000 cycles took 0% to 10% less (seven pairs).
    Building ``top_kalman_late`` and ``top_kalman_drop``, which need them, apart would add a third
    top-level build of about 150 CPU seconds.
  - Updating the context store's check fields for the written channel alone, and gating the FFT
    stages while no frame is in flight, are changes of the RTL and were not made.
- The two-lane Verilator model is about 1.2 times slower per cycle than on f92a15f. The earlier
  figures of 261 to 271 s for ``top_aiding_periods`` on f92a15f, against 652 s on c60dca7, were not
  reproduced. Side by side on the shared machine, ``top_aiding_periods`` took 624 s of CPU time on
  f92a15f and 755 s on 55b8532, and ``top_one_channel`` 133 and 145 s. Most of the extra cost is in
  the RTL. For 800,000 cycles of ``top_one_channel`` (the model of
  ``make verilator-top_one_channel`` stopped by ``+watchdog=800000``), three runs side by side took
  72 s on f92a15f (built with its own options), 88 s on 55b8532 and 89 s with 55b8532's RTL and
  f92a15f's testbench. In a second set, f92a15f took 69 s, 55b8532 81 s and f92a15f's RTL with
  55b8532's testbench and build options 73 s. The code memory's one-macro parts (293fdad) cost
  about 4 s of 76 s, and the RAM wrapper's assertions nothing measurable. The rest is spread over
  the units and was not traced to one change. The same 800,000 cycles of 55b8532 took 76 to 88 s,
  more at higher load.
- ``make coverage`` over the whole test list has not finished. The Verilator runs of the 280 unit
  tests and 15 of the 53 top-level tests passed with ``COVERAGE=1`` and ``TEST_TIMEOUT=1500``,
  and the run was stopped before the other top-level runs (see "Coverage runs" in
  ``doc/verification.rst``). Over the tests that finished, every unit was above 90% of
  lines and of branches and every point of ``COVER_POINTS`` was hit. The reject-reason points are
  hit in ``tb_host_if``, where the stand-ins of the context store and the units give the reasons,
  so they do not show that each owning unit gives its reason at the block's port. ``NOT_BUILT``,
  which this build never gives, has a cover point that is not in ``COVER_POINTS``.
- The minimum input delay is 166 ps (134 ps of fast-corner clock insertion plus 32 ps
  clock-to-q). Flip-flops with more insertion still get hold buffers behind their inputs. The code
  memory's reach 272 ps at BC.
- ``make formal`` runs in ``.ci/run`` and adds to its time. It took 1,469 s of CPU time on
  38a145f, of which the ring proofs took 871 s, ``formal-equiv`` 316 s and ``formal-sched`` 270 s.
  Side by side on the shared machine at a load average of 5 to 12, it took 635 s of CPU time
  on 73fcbf4 and 578 s on ac88a7a, whose equivalence proofs run PDR alone and whose scheduler
  proofs run PDR without the anytime schedule (``make formal``, "Run time" in
  ``doc/verification.rst``). ``formal-equiv`` took 166 s and 133 s, ``formal-sched`` 99 s and
  73 s, and the ring proofs 366 s in both. The ring proofs take most of the time, and no other
  engine, solver or search option that was tried proved them in less. In ``.ci/run`` on 0dda20b
  the proofs took 727 s of CPU time, the ring proofs 473 s of it (478 s of their 600 s limit).

Failing tests
-------------

A test listed here still runs. Its entry names the test and, in parentheses, the checks that it
is known to fail, each as text that the message of the failing check line contains::

  - ``name`` (``check text``, ``other check text``): reason

The summary of ``make test`` reports such a test as KNOWN only when a run failed on its checks
alone and every failing check line of the run log names one of the listed checks. A time-out, the
watchdog, an assertion, another non-zero exit, a failed build, file list or generator, a missing
result line or a check that the entry does not name is a failure, listed or not. KNOWN counts
neither as passed nor as failed in the closing line, and has a line of its own. A listed test that
passes is reported, so that its entry can be removed. A check text is matched as part of the
message, so it must be specific enough to name one check, and a log line outside the checks that
contains "error" or "fatal" makes the run a failure even where it reports no error.

No test is listed.

Weaknesses
----------

- The probes of ``top_code_load_timing`` and ``top_cmd_event_flood`` start from untimed
  COMMITs, whose start window the model does not give, so their records are compared only between
  the two runs of each test. A change that moved the start in both runs alike would not be seen.
  The windows of the records hide a shift of less than eight cycles. On 551b375 the lane reads
  alone moved the load's end by one window, and with the acquisition replica by three.
- A CFG_WRITE or COMMIT to a channel whose commit has not completed is refused with ``BUSY``. The
  completion comes when the composer finishes the channel's first item of the new generation, and
  that item passes the scheduler, the loop unit, the Kalman engine and the composer, which every
  channel shares. So the answer to such a command sent before the completion's event follows the
  load. A host that waits for the event is not affected. No test sends one.
- A COMMIT to a channel with two of its own events waiting in the context store is refused with
  ``BUSY``, and how long they wait follows the load of the event path. Likewise the decoder waits
  once 32 events of earlier commands fill the command event queue, and the hand-over unit and the
  acquisition engine wait while their own two-event queues are full, so their later commands are
  presented or answered later under a held event path.
- A time mark edge that comes while the timebase still holds the previous mark's event is counted
  in ``MARK_MISSED`` and is not written, because the pin cannot wait (``top_mark_missed``).
- ACQ_START is refused with ``ACQ_BUSY`` until the previous search's record has entered the
  acquisition class's staging FIFO, which waits when the ring writer has not taken the two records
  before it. The answer then follows the other classes' records, but only when write responses are
  held longer than two searches. No test holds them that long.
- The loop unit takes a request only when its event buffer has room for the events of the requests
  in flight, and the Kalman engine waits for the event path to take its events, so a long-held
  event path delays the items of every channel. The composer takes an item only while fewer than
  five items wait for the record path, so a long-held record path delays every channel's pending
  updates. A channel's words then arrive late whatever it does itself. These are waits of items,
  not of commands, and they were not changed.
- A recomposition's pending update is in time for the epoch only when ``PERIOD`` is within 47
  windows of the true period (see *Range* under "Aiding"), where the drop's conditions allow 64.
  Between the two, an entry posted in the 17 windows before the epoch takes effect one epoch later.
  No test sets ``PERIOD`` that far from the true period.
- ``composer_rate`` measures 7.58 cycles per item against the limit of 8. A late-entry
  recomposition holds every item for 38 cycles, although only the channel's own next item needs to
  wait. The figure of the composer before the fixed composition time was not measured.
- Since the composer reads its front RAMs a cycle after the take, a parameter write presented in
  the cycle of a take is seen by that take. No test covers that cycle.
- ``top_handover_event_wait`` does not check that the hand-over's event waited in the held run.
- ``top_cmd_event_wait`` does not assert that the decoder waited, and its probe's records are
  compared with neither the model nor the other run, because the probe's untimed COMMIT may be
  presented later in the held run. Channel 8, started behind it at a fixed time, is compared.
- The context store's place counts are checked by simulation assertions (``a_places_bound``,
  ``a_places_held``) and by ``ctx_event_places``, but the isolation proof of ``formal-context``
  covers only the channel state and the check fields, not the places.
- The context store testbench's ``release_target`` samples the reservation's answer a cycle late
  and so releases nothing. ``ctx_car_rate``, which calls it, never releases its targets, and
  releases are tested by ``ctx_event_places`` alone.
- The top-level testbench writes its received records (``records_RUN_CLASS.txt``) into the test's
  folder, which the runs of both simulators share. The files left are those of the later run, and
  runs of the two simulators at the same time, as under ``make -j``, write into the same files. No
  check reads them.
- Synthesis turns a register bit that holds a constant into that constant, and takes one that no
  reset sets to power up at that value (18,378 bits of the two-lane block on 4a1220a). The
  gate-level runs therefore start those bits known, where the RTL starts them at x.
- The layout of ``yf_kf_engine`` on 66a97ba meets setup at WC with 16.47 ps to spare. Its latest
  path runs from ``i_item_valid`` through 23 hold buffers at the port, the acceptance and 8 more
  hold buffers, the decode of the thread and 7 hold buffers at a D pin of the thread table
  (``time_r``), whose writes take the acceptance as their enable. That is the shape that had
  failed on the input words before they were registered from the port in every cycle. The thread
  table's channel, generation and time are still written in the cycle of the acceptance.
- The netlist of ``make gate-test`` is flat. Its wrapper declares the names inside the block that
  ``tb_top`` reaches (the update and dump handshakes and the Kalman item strobes) and leaves them
  undriven, and the rule refuses a test whose configuration holds one of those handshakes or resets
  during a filter update. Only top-level tests without such holds or resets can run on the netlist.
- With ``COVERAGE=1`` the Verilator run of ``top_one_channel`` took 1.6 times the CPU time of a
  plain run beside it, although the testbench is built without points. The points in ``rtl/``
  carry the cost, a fifth of their counts in the memory macro models. In the coverage run,
  ``top_full_load`` took 716 s of wall time and 545 s of CPU time, ``top_kalman_pull_in`` 909 and
  714 s, and ``top_aiding_periods`` 1,292 and 1,068 s, close to the 1,500 s limit of that run. A
  ``make test`` with ``COVERAGE=1`` and the 600-second ``TEST_TIMEOUT`` would therefore end these
  runs by time-out, so CI cannot yet take its coverage from its own test run.
- ``make coverage`` with ``COVERAGE`` set runs the Verilator half of the list, but the run order
  of ``make test`` applies only when ``test`` is a goal. Alone, it starts every generator and
  every build ahead of the first run. In our run, whose goals put the unit runs first, the last
  build and generator ended 43 minutes after the call and the first top-level run started at 50
  minutes.
- ``make coverage`` fails on an exclusion that matches no point, so a ``COVERAGE_TESTS`` list that
  builds no instance of the excluded memory models fails for that reason alone.
- ``top_full_load`` times two epochs of every channel over 2.3 ms. The first starts every filter
  and the second is the first to load aiding. Its last records must leave within 2,500 windows of
  the stream's end, about 0.33 of the period after their dump, so a later record shows as missing,
  not as late. The gap between its two searches falls inside the first epoch's record burst. The
  ports do not show the cycle at which a lane loads its update, so the test times the tracking
  record. ``make test-top_full_load_long`` (9.5 ms) was not run on this release.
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
- The accuracy grid (``make test-kf_accuracy_grid``: 1 ms and 20 to 100 ms, both clocks and both
  IMU densities, 1,000 updates each) is outside the CI list because it costs about 230 s of CPU
  time. CI runs two of its pairings in ``kf_filter_accuracy``.
- After a flip into Kalman mode with reload filter alone, the NCO keeps the set that the lane
  loaded at the flip, which holds the DLL's last correction ``Lk``, for two code periods, until
  the first set of the new generation loads. The filter does not predict that term, so it starts
  with a code error of up to 1.75e-4 chip at 5 units and 1 ms periods (see "Code rate in Kalman
  mode" with the composer's parameters). Found by reasoning. No test measures its effect on the
  filter.
- ``top_kalman_switch`` and ``top_kalman_code_rate`` flip into Kalman mode at one period per
  interval, where the first item of the new generation is already a Kalman update item. No
  top-level test flips into Kalman mode with epoch items before the first update, so the rule
  that every item of a Kalman bank clears ``Lk`` is tested in ``composer_kalman_entry`` only.
- ``NONFINITE`` refuses infinities and NaNs in every binary32 filter word, and zero, subnormal
  or negative ``TS``, ``R20`` and ``P0_*``, but bounds no finite value. A finite bank can still
  overflow in the engine, for example ``H0`` of 1e30 at L1, or make ``Q`` indefinite with a
  negative spectral density (see "Bank checks" with the context store's registers). Found by the
  review of the filter-bank check, not tested.
- A flip that keeps the filter and changes the code period is checked only at filter level
  (``kf_filter_period_flip``), against the generator's NCO. No top-level test runs such a flip in
  Kalman mode.
- ``kf_filter_planted`` checks the kept bits in ``A`` only. The rate word starts at +0.0 and
  cannot be planted from the bank, and ``P`` is seen only through the ``DIAG`` registers, which
  that test does not read.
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
  SYNTH_TOP=yf_kf_engine`` meets the clock with 3 ps on 2f23c2c). The search's combine still adds
  ``ACC_WIDTH + 8`` bits (40 at an ``ACC_WIDTH`` of 32) with a clamp in one stage. Stage 3 of
  extended integration only adds from a5136ab on, and ``make synth SYNTH_TOP=yf_ext_integ
  SYNTH_PARAMS=ACC_WIDTH=32`` meets the clock with 5 ps on a5136ab, with its latest path in the
  search's square.
- A data channel with ``N = 1``, ``M = 1`` and Costas set keeps the FLL pair across every block
  edge, and only the Costas fold corrects a flipped pair. ``MODE`` rejects the other ``N = 1``
  data settings.
- The 25 Hz false lock at 20 ms is tested in the loop unit only (``loop_false_lock_20ms``), and
  there is no proof of the transition search.
- The ring proof of 4 KB to 16 MB rings is bounded at depth 16, which reaches no wrap of
  ``RING_WR`` and no full outstanding table (see "Depths and covers" in
  ``doc/verification.rst``). Its k-induction had not finished after 15 minutes. Rings of 64 B to
  512 B are proved by k-induction.
- The scheduler's proofs run at 2 channels, where the service bound in unstalled cycles is 3. The
  same bound, ``2 * NUM_CHANNELS - 1``, was proved once at 3 channels (PDR, 126 s). For larger
  builds it stands only as ``a_service_cycles`` in simulation, and the paced harness's 6-cycle wait
  has no simulation twin because the tests do not pace the destinations.
- The context store indexes its parameter shadow by the low bits of the channel number, so a
  parameter write that named a channel beyond ``NUM_CHANNELS`` would change the check flags of
  another channel. The decoder refuses such channel numbers, the proof assumes it, and
  ``a_prm_channel_range`` checks it in simulation. Found when the proof took its touch from the
  ports.
- The scheduler's PDR runs without the anytime schedule, which reports UNKNOWN when every
  property of a task folds to a constant. A change that made a task's properties trivial would
  fail the target rather than pass it.
- The dump-queue and ring invariants read the RTL's registers by hierarchical name, so a rename in
  ``yf_fifo`` or ``yf_host_rec_wr`` stops the proof from building and its target fails.
- The context harness connects every port of ``yf_context_store`` by name, reads ``state_r`` and
  ``flags_r`` by hierarchical name and lists the unit's files in ``context.sby``. The equivalence
  proof of m014 reads the unit through ``rtl/context/context.f`` and needs the text of line 364
  of ``yf_context_store.sv`` that the mutant table gives. A renamed port, register or file, or a
  moved line, stops ``formal-context`` or ``formal-equiv`` and fails it.
- The simulation twins added for the scheduler, the ring writer and the context store were checked
  only by passing runs, not against planted bugs.
- The loop unit (from d525fca) writes a parameter word a cycle after it arrives and forwards it to
  a read in that cycle. The unit reads part of its bank in the cycles after it takes a request, so
  the forward matters only for a write that arrives while the request is in the unit, and the
  specification does not say which word such a request uses. ``loop_prm_next_cycle`` rewrites a
  whole bank and presents a request of that bank in the next cycle. It still passed in both
  simulators with the forward removed in a copy of the RTL, so no unit test covers the forward. A
  probe that rewrote the bank from the cycle after the take, one request per starting word, changed
  3 of 16 results on the RTL and 4 with the forward removed. Extended integration's forward (from
  c7a9d6e) is covered by ``integ_prm_next_cycle``, which failed in both simulators without it.
- The composer (from 2192dc0) registers its parameter write and forwards it to a read in the next
  cycle at both of its read ports. ``composer_prm_next_cycle`` failed in both simulators with the
  forwards removed in a copy of the RTL, but it reaches only the port that reads CTRL and the
  aiding words when a job is taken, and the Kalman bit. The other words are read when the job
  leaves the aiding front, so their forward matters only for a write to a bank while a job of that
  bank is in the front, and the testbench's reference takes every word when the job is taken. A
  command's recomposition reads the active bank, which the host does not write. Neither forward is
  covered by a test.
- A probe of ``composer_prm_next_cycle`` that mostly wrote the active bank of a running channel,
  which the interface does not allow, failed in both simulators on the RTL before the write was
  registered as well as after it. Run in Verilator on the earlier RTL with one kind of write at a
  time, it failed for ``CAR_IF``, ``CODE_NOM`` and the Kalman bit, passed its comparisons for the
  other words, and with ``PERIOD`` alone did not finish in 120 s. The reference does not model
  such writes, and the probe is not kept as a test.
- Top-level spans are 2.1 to 12.2 ms, so each channel gives a few tracking records. Long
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
  choose the cycle in which the lane takes a COMMIT. ``lane_load_cycle`` covers it at unit level
  (cover point ``c_lane_commit_at_dump``).
- ``top_credits`` checks the credit rule only in the spans where a reject's event is certainly
  staged (18 record bursts of other classes in its run), because the staging FIFOs cannot be seen
  at the ports. The rules monitor checks ``o_irq`` exactly two cycles after the write response or
  the timer, while its 64-cycle margin for forming an event record is the testbench's own,
  because the stated event-path latency counts from the merge and holds only with nothing in its
  way.
- ``host_lock_burst`` runs a backed-up event path at unit level against a model of the loop unit's
  admission rule, with the loop unit as the only event source waiting. The bound
  ``max(16, 9·S)`` with every event source backed up is derived and not tested. ``S`` holds only
  while ``awready`` and ``wready`` are high and every write response comes within 13 cycles of its
  burst's last beat, which the block cannot promise of host memory.
- When the lane loads set B, the composer has carried set A's rounding residue, so the carrier phase
  over that one code period can differ from the 48-bit value by up to one word LSB per sample
  (about 1.7e-5 cycle over a 1 ms period). Found by reasoning.
- An aiding entry extrapolates its Doppler for at most 2^31 − 1 windows (28.6 s) past its stamp.
- An AIDING command holds the composer's input from its presentation until it has decided and
  any recomposition of its own has been composed. By reading of the composer's RTL that is 9
  cycles with an idle composer and no recomposition and 46 with one, and it was 116 in the worst
  case of ``composer_aid_latency``. A late-entry recomposition holds it for 38 cycles.
  ``top_full_load`` posts aiding to every channel and meets its target, but the effect is not
  measured on its own.
- ``AID_RECOMPOSED``, and the number of pending updates written, depend on whether the composer
  had composed the channel's item when it took the command (``composer_aid_load``). ``AID_LATE``
  follows the load in one case: an entry that arrived before the channel's first item was composed
  and that a drop removes before that item is composed when the load holds it back (see "Aiding"
  with the composer parameters). Found by the block model and not tested at the block's ports.
- A command's ``PERIOD`` is read from the composer's bank a few cycles after the command is
  presented, so a parameter write to that bank in between would be seen. The host writes only the
  inactive bank, and no test writes one then.
- The lane's running flag changes ``8 + s`` cycles after the strobe of its window (``s`` the slot),
  by reading of the lane's RTL. The composer testbench drives the flags as a model of the lane,
  and the top-level tests keep their commands more than 64 windows from a start window or final
  epoch, so no test shows the exact windows in which the answer can go either way.
- The take-time drop changes no word only while every item of a channel is composed before its
  next epoch and ``PERIOD`` is within 64 windows of the true period. No assertion checks that a
  dropped entry would never again have been set A or set B. The composer testbench's reference
  applies the same drop, so it would not notice a case outside those conditions. The drop keeps an
  entry until its arrival is ``PERIOD + 128`` windows old, so a host that posts several entries of
  a channel within one code period finds ``AID_FULL`` sooner than with a drop that knew the
  channel's epochs (``top_aiding_drop``: four entries posted at once, then a fifth 1,396 windows
  later at ``PERIOD`` 4,096). Keeping each channel's latest epoch time from the lanes would let the
  drop keep the newest entry that arrived by that epoch instead, and was not built.
- Only ``composer_aid_load``, ``composer_aid_late`` and ``composer_aid_latency`` make
  recompositions for entries that arrived after an item's epoch. The composer takes each in the
  cycle after its item's composition ends, and an assertion checks that nothing else is taken
  then. No cover point counts how often several follow one another.
- ``top_commit_rate`` checks only that a hand-over target configured through the lane's
  ``CAR_RATE`` is accepted when armed. No transfer follows, so such a target is never seen
  tracking. In ``top_reload_generation`` the second commit is always a stop, and neither a second
  reconfiguration that keeps the channel running nor a generation that flips back before any
  update item is run. ``top_aiding_drop`` compares only tracking and raw-dump records between its
  two runs, and it would pass whether or not the loaded run still delays the composer past the
  fifth command, which both runs now refuse with ``AID_FULL``. The new aiding load tests check that
  the delay happens through ``AID_RECOMPOSED``.
- The block model composes every item before the channel's next epoch, and its margin checks do
  not refuse a Kalman scenario whose code period is shorter than the engine's hold (about 2,050
  windows at two lanes). A first version of ``top_reload_generation`` at 2,048 windows a period got
  late dumps that the model did not predict.
- Verilator takes the reset of a sequence assertion as sampled at the clock edge, where the
  standard uses its value after the edge, so in Verilator an attempt that starts at the edge where
  a reset ends is not checked, while the simulator checks it. The Verilator forms of the 17
  assertions with a delay or a repetition keep that behaviour.
- The composer testbench is built by Verilator without C++ optimization, because its optimized
  build passed the 10-minute limit of a test on a loaded machine (``dv/tb/composer/tests.mk``).
- The context store accepts a flip to a memory code from an active code of 22 chips or more, the
  lane's limit in "Limits" of ``doc/lane.rst``. Flips to a memory code from an active code of 22 to
  63 chips, the refusal of Kalman reconfigurations that reload the NCO or the loop without the
  filter, and the hand-over target checks are tested at unit level only (``ctx_bank_checks``,
  ``handover_reject``, ``lane_mem_flip``). No top-level test makes such a flip or reservation,
  and no hand-over target case fails ``MODE`` through Kalman mode.
- A hand-over target on a memory code can start eight windows after arming, before its first
  three code words are read, so it would track with wrong chips and fire ``a_ho_start_window``,
  ``a_prefill_done`` and ``a_start_not_early`` ("Limits" in ``doc/lane.rst``). No test runs a
  memory-code target.
- The lane testbench's model counts a commit or update that slot 6 takes in cycle 0 of a window,
  or slot 7 in cycle 0 or 1, from the current window, while the lane counts it for the slot's pass
  of the previous window, which is still in the pipeline. For a start this only moves the prefill
  earlier, and ``lane_start_phase`` passes, but a reconfiguration, stop or pending update taken in
  those cycles would be predicted one window late. No test places one there. ``lane_start_phase``
  takes its starts in cycles 0 to 7 of back-to-back windows only, and not in the load cycles 8 to
  10 of slots 5 to 7 or after a gap between windows.
- ``lane_mem_flip`` grants after 127 cycles (``+cm_worst=127``), one cycle less than the code
  memory's worst case of 128. A run with ``+cm_worst=128`` passed in both simulators but is not in
  the test list.
- ``make test-top_full_load_long`` (9.5 ms, outside the CI list) sets a wall-clock limit of
  3,600 s for itself.
- ``top_kalman_drop`` makes a lane drop dumps by forcing the handshake between lane 0 and the
  dump collector low on both sides. In the block a lane waits only behind a full 16-entry dump
  queue, and the two-lane build has 16 slots, so the testbench holds the port instead. The two
  spans lie at least 2,000 windows from every epoch, so each drops exactly one dump of one slot.
  A dropped epoch is always late in the block, because its set is composed from the slot's
  previous dump, which is still in the buffer when the dump is dropped. So the loads at a dropped
  epoch that ``kf_filter_drop_first`` and the model-only drops of ``top_kalman_late`` run cannot
  occur in the block. Found by reasoning.
  No top-level test has a dump that meets its buffer in the cycle the buffer is read out, two
  drops in a row, a final dump behind a full buffer or a dropped flip. The lane's tests hold its
  buffers full (``lane_drop``, ``lane_load_report``, ``lane_stop_held``), and the engine sees
  longer runs of drops in ``kf_filter_drop_first``, ``kf_filter_drop_many`` and
  ``kf_filter_drop_end``.
- No top-level test has two or three late sets in a row, because a hold over more than one epoch
  item makes the scheduler merge items, which the block model does not model. They run at filter
  level in ``kf_filter_late_sets``.
- A dropped dump takes its period out of the item's sample and period counts, so the filter
  predicts over an interval one period short for each dropped dump, while it places the loads by
  their distance to the interval end (``load_age``). The float64 model shares that approximation,
  so no test bounds its effect on tracking (about ``f·T/K`` of phase per dropped period, 0.002
  cycle at 2 Hz and 1 ms periods). Found by reasoning.
- The filter generator covers lost interval ends with a load, and one without a load followed by
  a load. Two lost ends in a row without a load and a lost flip are not generated.
- ``NONFINITE`` and its ``HO_TARGET`` case are tested at unit level (``ctx_nonfinite``,
  ``ctx_filter_range``) and at the top level for two infinities and two NaNs
  (``top_errors_nonfinite``). The context store, with the wider shadow entry, closes in layout
  on f243249.
- The code share of a Kalman start's first frequency step was below one code word unit in
  ``top_kalman_code_rate``, so the start rule shows in the words only through a scalar start with
  a large first carrier correction.
- An update item that the scheduler merges away gives the filter no update, so the next update
  predicts over its own interval only and misses the merged interval's own motion of the error
  (about ``f·T`` of phase per merged interval, 0.04 cycle at 2 Hz and 20 ms). The float64 model
  shares this, so ``kf_filter_merge`` does not bound it. Found by reasoning.
- The scheduler's fold of merged load reports is tested at unit level (``sched_filter_merge``,
  and the request-buffer model of ``sched_random`` and the other ``sched_*`` tests) and at filter
  level (``kf_filter_merge``). No top-level test merges items in Kalman mode, and the block model
  has no scheduler.
- The fold adds a 128-to-1 selection of 19 bits and a 16-bit subtract and compare to the
  scheduler's arrival path ahead of the request buffer's write, and 2,432 flip-flops. The
  scheduler was not synthesized or laid out again with it.
- A dropped flip dump clears the load report, so a load of the old generation in that interval is
  not reported to the new generation's first item. Found by reasoning, not tested.
- ``load_age`` is clamped at 511 periods, so after two or more dropped interval ends in a row at
  long intervals the state correction falls short. Found by reasoning, not tested.
- No top-level test runs Kalman, then scalar, then Kalman again on one bank. The scheduler's
  notice that restarts the filter is tested at engine and scheduler level (``kf_isa_scalar``,
  ``sched_filter_*``).
- Verilator 5.052 drops the earlier of two nonblocking writes to bits of one vector, with indices
  from a queue of structures, in one time step of a task (a 35-line model cleared one bit and set
  another, and only the set landed). The Kalman engine testbench therefore builds each time step's
  reload flags in a variable and writes the vector once.
- ``LOAD_SPACING`` rests on the bounds that the documents give for the code memory's other
  readers: each slot asks at most once every 256 cycles and is granted within ``8·NUM_LANES``
  cycles, a start or flip to a memory code adds at most three reads of a slot, and no slot starts
  or flips twice in one load. ``host_code_load_pace`` drives the load port from a model of these
  rules with every read on the load's bank, and the load was refused in 60% of its cycles, but the
  model does not reach the bound and no test loads beside the real lanes at their worst. A run that
  breaks the bound fails the assertions ``a_burst_written`` and ``a_load_on_time`` of
  ``yf_host_fetch``, and the load then ends late rather than lose a word.
- CODE_LOAD of all 20,480 words takes 320 bursts of about 1,300 cycles, about 420,000 cycles in
  all, by reckoning from ``LOAD_SPACING``, against about 22,000 for the load port alone. The block
  model executes CODE_LOAD at once, so a command that a scenario posts within that time after a
  load runs later in the block than in the model.
- Verilator 5.052 loses a clock edge for every process when a process wakes from a delay in the
  time step of that edge and then waits for the opposite edge. A 20-line model with a loop of
  ``@(negedge clk); #1;`` on a 2 ns clock saw 1 of 100 rising edges. ``integ_clear`` failed in
  this way until its probe moved to a quarter period after the falling edge. We read the other
  delays that a search of ``dv/tb`` for ``#`` finds. Of those, ``tb_timebase`` places a time mark
  at an offset of 10 (``one_mark``) on its 20 ns clock, which lands on the falling edge ahead of a
  wait for the rising edge, so its falling-edge checks can miss that edge. That case was found by
  reasoning, was not run on its own and was left as it is.
- On a loaded machine (load average 20 to 40) Verilator builds of the two-lane top, the hand-over
  testbench and ``top_code_load`` and the Verilator run of ``top_full_load`` passed the 600 s limit
  of a test, and passed with a longer limit. ``top_full_load``'s simulator run took 581 s of CPU
  time.
