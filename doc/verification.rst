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
top, build options and files share one Verilator build, in ``build/vbuild/`` under the name of the
first of them. ``make test-NAME`` runs one test in both, and ``make sim-NAME`` or
``make verilator-NAME`` in one. A unit registers its tests in ``dv/tb/UNIT/tests.mk`` in the format
described at the top of ``dv/tests.mk``.

``make lint`` also compares the register header ``sw/yf_regs.h`` with the register and parameter
tables of ``doc/interface.rst`` and ``doc/interface/`` (``sw/check_header.py``). It fails on a
documented offset without a define of that offset, on a define in a register section whose offset
no table gives, on a table row it cannot parse, and when the header does not compile with the C
compiler at ``-Wall -Werror`` or no compiler is found.

Every build and run leaves a ``.time`` file beside its log with its wall and CPU seconds.
``make times`` lists them, the most CPU first, with their sums and the steps that took more than
half their time limit, and ``.ci/run`` prints that table and then its own wall clock and CPU time
(user and system, of every process it waited for).

We keep the cost of a run down in these ways:

- Verilator builds run with ``-O3`` and compile the C++ of the per-cycle code at ``-O1``
  (``VERILATOR_OPT`` in the Makefile). The two-lane top-level build, which every two-lane test
  runs, compiles it at ``-O2`` (``TB_TOP_VERILATOR`` in ``dv/top/tests.mk``), which costs about
  85 s of CPU time once per run and gains about a tenth on every two-lane run (see the table
  below). Earlier pairs of 400,000 cycles had shown no clear difference.
- A unit model is compiled as one C++ file (``VERILATOR_UNIT_OPT`` in the Makefile). Split into
  parts, every part and both precompiled headers parse the runtime's headers again. The builds
  named in ``VERILATOR_QUICK_BUILDS`` (``dv/tests.mk``) are compiled at ``-O0`` as well, because
  their tests run for a few seconds in all. Each of them took less CPU time at ``-O0`` than at
  ``-O1``, build and runs together. Units with longer tests lose more in their runs than the build
  saves: ``acq_engine_gold`` and ``acq_engine_e1`` ran about eight times longer at ``-O0``.
- Where ccache is installed (``.ci/run`` installs it), the Verilator runtime, which every build
  compiles the same way, is compiled once in a run (``build/ccache``), which saves about 14 s of
  CPU time in every build after the first. In the stopped run below, 24 of 75 compiles were hits.
  ``.ci/run`` prints the cache's hits and misses.
- The simulator runs on one thread unless the test sets ``THREADS``, and keeps its compiled designs
  in ``build/simcache``, so the top-level tests compile the design once. For 400,000 cycles of
  ``top_one_channel`` one thread took 29.5 s of CPU time and the default 35.1 s. A run that starts
  before the cache holds its design compiles it again on threads of its own: side by side, the
  simulator's run of ``top_dynamics`` took 95 s of CPU time with an empty cache and 67 s after a
  run of ``top_one_channel`` had filled it.
- A profile of the Verilator run of ``top_one_channel`` (``perf``, 45 s of a run) puts 72% of the
  time in the evaluation of the design, 11% in the sampling and control of its assertions and
  about 11% in the testbench's processes and the timing runtime that resumes them. The top-level
  testbench therefore sleeps through the edges at which its waits for a window count, a drain or
  the settling time cannot end, and the watchdog counts in an always block. The top-level build
  is told that the testbench's computed delays are never zero (``--no-sched-zero-delay``), without
  which Verilator moves the design's clocked logic into its active region and the run takes a
  quarter longer.
- A profile of the two-lane model by source line (``perf`` over 800,000 cycles of
  ``top_one_channel``, built with ``-g``) spreads the design's evaluation over its units, the
  largest being the correlator lanes at 7.1%, with 7.6% in the sampling of assertions and 4.0% in
  the assertion control calls of multi-cycle properties. The code memory's part selects and the
  event merge's round-robin pick are written in cheaper forms of the same logic for that reason.
- The memory model of the top-level testbench steps in an always block, which samples the bus at
  the clock edge, calls the model's ``step`` function and drives what it returns. As a class
  process the model was resumed in every cycle, and Verilator forks a process for each assignment
  through a virtual interface. The stream players wait out a window with one delay and one edge
  wait in place of seven edge waits. The stall draws keep their order, and the records and the log
  of ``top_one_channel`` stayed the same. In a ``perf`` profile of its Verilator run, the
  testbench's class functions, the coroutine and trigger runtime and the allocator fell from about
  10% of the samples to about 6%. Run in turn on the shared machine with the binaries of
  ``make test-top_one_channel``, 900,000 cycles took 12.9 and 13.1 s of CPU time in the simulator
  against 14.2 and 14.1 s before, and 600,000 cycles took 37.8 and 40.6 s in Verilator against
  38.8 and 40.0 s, a difference within the spread of the machine.
- Verilator evaluates every piece of logic that reads a signal written by a process with delays or
  waits whenever such a process resumes, which in the top-level testbench is at least twice a
  cycle. The testbench's run steps drove ``rst_n`` themselves, and the design's reset reaches
  about 6,700 lines of generated combinational code, which ran in the active and in the NBA region
  at every time step (8.7% and 7.5% of a ``perf`` profile of ``top_one_channel``). The run steps
  now drive ``reset_drive``, and an event-controlled block copies it to ``rst_n`` by a
  non-blocking assignment in the same time step, so the design sees every change of its reset at
  the same edge as before. The forces of the update and dump holds still put about 1% of that
  code in the active region.
- The scenario generators and the block model map tdata bytes to rails and to the conditioning
  statistics through tables of 256 entries, form the carrier's square term once for all sources
  and add the noise in place. A run reuses a band stream that it has already made for the same
  sources, which the two runs of ``top_dynamics``, ``top_reset`` and ``top_long_dynamics`` and the
  reference runs of the notch and Kalman isolation checks share. Every file and log of the 77
  generators of the model-based tests (``lane_model_*``, ``model_selfcheck``, ``acq_*``,
  ``notch_model_*`` and ``top_*``) stayed the same byte for byte. Run one after the other on the
  shared machine, as ``make test-NAME`` runs them, they took 422 s of CPU time against 585 s
  before, ``top_long_dynamics`` 68 s against 119 s and ``top_long_aiding`` 58 s against 68 s.
- ``make test`` starts the top-level Verilator builds first, then the 16-lane tests and the run of
  ``top_one_channel`` in the simulator (``SIM_FIRST``), then the other top-level runs of both
  simulators, longest first by their span with a Verilator millisecond counted as three of the
  simulator's, and the unit tests last. Under ``-j`` make starts every job whose prerequisites are
  done as it walks its list and comes back to a waiting run only after the whole walk. In
  ``make test`` each test's generator therefore waits for the one eight places earlier, a unit's
  Verilator build for its first test's generator, and the other two-lane runs in the simulator
  and the unit tests' generators for the two-lane Verilator build and the first run. Without
  that, make passed over the long runs for the whole list, and in a stopped run of ``.ci/run`` on
  a loaded machine the simulator's run of ``top_full_load`` started after 5.8 minutes, behind unit
  builds and the mutants.
- A Verilator build splits its C++ into as many parts as it has jobs (``VERILATOR_JOBS``, and
  ``VERILATOR_TOP_JOBS`` for the top-level builds, which ``.ci/run`` sets to two) and runs without
  make's jobserver. Verilator takes slots from the jobserver and does not give them
  back when the time limit kills it, which left a run of ``.ci/run`` with three of its eight
  slots. The mutant rows take job slots from the jobserver, so under ``make -j`` they share the
  cores with the tests.

The figures below were taken on the shared machine at a load average of 8 to 13. Each pair of
models ran side by side on the inputs of one test, twice unless one figure is given: 800,000
cycles of the model of ``make verilator-top_one_channel`` (stopped by ``+watchdog=800000``), or the
whole run of the model of ``make verilator-top_kalman_switch``, which passed with 23 checks in
both. The reference is 58f55ec, and "new forms" are the code memory's part selects and the event
merge's pick.

===============================================  =====================  ============  ============
Pair (first against second)                      Run                    First (s)     Second (s)
===============================================  =====================  ============  ============
Verilator build, ``-O1`` against ``-O2``         build, no ccache       131           215
58f55ec against new forms, ``-O1``               800,000 cycles         75.7, 65.7    72.6, 61.8
new forms, ``-O1`` against ``-O2``               800,000 cycles         51.8, 52.9    46.2, 46.2
new forms, ``-O2`` against ``-O3``               800,000 cycles         44.7, 44.1    51.3, 44.7
``-O2`` against ``--output-split-cfuncs 1000``   800,000 cycles         45.4, 44.0    57.1, 50.5
``-O2`` against ``-fno-reloop``                  800,000 cycles         55.6, 48.8    61.0, 51.5
58f55ec, ``--x-assign`` unique against fast      800,000 cycles         81.3, 51.9    80.1, 50.1
58f55ec against new forms and ``-O2``            800,000 cycles         53.4, 52.1    46.3, 47.9
58f55ec against new forms and ``-O2``            ``top_kalman_switch``  316           272
===============================================  =====================  ============  ============

``-O3`` and ``--x-assign fast`` gained less than the spread between pairs, and the split functions
and ``-fno-reloop`` lost, so none of them was taken. ``--x-assign fast`` would also give every
explicit X one fixed value in place of a random one.

We measured where the time of a CI run goes outside the top-level runs on 58f55ec. A run of
``.ci/run`` on a fresh clone was stopped after 27 minutes, on a machine loaded by other jobs to a
load average of 9 to 24, before any unit test had run, and its ``make times`` gives the figures
of lint, elab, the mutants and the two-lane build. The unit tests were run at ``-j1`` in a copy of
58f55ec and on 65aa719 side by side: the Verilator run of every unit test with its build
(what ``make verilator-NAME`` runs), and after that the simulator's runs (``make sim-NAME``) on
65aa719 alone. The two-lane build was run alone at one and at two jobs
(``build/vbuild/top_one_channel/status``). All 283 unit tests passed in both
simulators. ``make times`` sums its steps by these groups.

.. list-table:: CPU time of a CI run outside the top-level runs
   :header-rows: 1

   * - Group
     - Steps
     - 58f55ec, CPU s
     - 65aa719, CPU s
   * - Unit Verilator builds
     - 89
     - 1,952
     - 1,183
   * - Unit runs in Verilator
     - 283
     - 504
     - 515
   * - Unit runs in the simulator
     - 283
     - not run
     - 598
   * - Generators of the unit tests and of ``top_long_*``
     - 283
     - 508
     - not changed
   * - Two-lane top-level Verilator build
     - 1
     - 176 in the stopped run, 179 in 182 s of wall at one job
     - 174 in 99 s of wall at two jobs
   * - Lint
     - 1
     - 84
     - not changed
   * - Mutants
     - 44 rows
     - 75
     - not changed
   * - Elab
     - 1
     - 1.6
     - not changed

The unit builds at ``-O0`` were chosen in two steps. Six were measured in the side-by-side run,
and eight more were then built and run at ``-O0`` alone, and those figures replace their ``-O1``
figures in the column of 65aa719. The 16-lane build was not measured at two jobs. In the stopped
run it passed the 600 s limit at one job, and the comment in ``dv/top/tests.mk`` gives 398 s of
CPU time for it. Lint, elab and the mutants are unchanged and run beside the tests from the start of a run.
The 44 mutant rows took 75 s of CPU time in all, 63 s of it in the simulator's runs. The dearest
row, m043 at 12 s, runs until the testbench's watchdog ends it, and no other took more than 4 s,
so we left the runner as it was.

A test passes only when it exits with 0 and prints ``YF_TB PASS``. A build error, a failed check or
assertion, the cycle watchdog or the wall-clock limit is a failure. The summary ends with the line
``N passed, N failed``. Tests listed under "Failing tests" in ``doc/known_issues.rst`` still run.
Such a test is reported as KNOWN, on a line of its own and in neither figure of the closing line,
only when its runs failed on the checks that its entry names and on nothing else. The summary
reads the failing check lines that the testbench prints (``ERROR file:line at time: message``)
and the count of its ``YF_TB FAIL`` line, so a run with more failed checks than it printed, an
assertion or any other error in its log fails, as does a listed test that ends by time-out.

Every run of a test has a wall-clock limit of ``TEST_TIMEOUT`` (600 s), or the test's own
``NAME_TIMEOUT`` from its ``tests.mk`` where that is larger, in both simulators. Builds keep
``TEST_TIMEOUT``, because tests share them. A larger ``TEST_TIMEOUT`` on the command line, as
for a coverage run, raises every limit. The Verilator runs of the tests below took more than half
of 600 s in ``.ci/run`` on 6afba16 on 8 cores, and ``top_aiding_periods`` was ended there by the
limit after 546 s of CPU time. A loaded machine stretches wall time well beyond CPU time, so each
of them has a limit of about twice its wall time in that run, rounded up to 100 s.

.. list-table:: Tests with their own time limit
   :header-rows: 1

   * - Test
     - Verilator run on 6afba16, wall s
     - Limit, s
   * - ``top_aiding_periods``
     - 600 (ended by the limit)
     - 1,200
   * - ``top_aiding_garbage``
     - 480
     - 1,000
   * - ``top_latch_phase``
     - 473
     - 1,000
   * - ``top_aiding_ahead``
     - 462
     - 1,000
   * - ``top_kalman_pull_in``
     - 445
     - 900
   * - ``top_kalman_isolation_base``
     - 409
     - 900
   * - ``top_kalman_switch``
     - 408
     - 900
   * - ``top_kalman_isolation``
     - 405
     - 900
   * - ``top_full_load``
     - 391
     - 800
   * - ``top_isolation``
     - 370
     - 800
   * - ``top_kalman_late``
     - 351
     - 800
   * - ``top_handover_stop``
     - 311
     - 700
   * - ``top_handover``
     - 308
     - 700

``top_full_load_long``, outside the CI list, sets ``TEST_TIMEOUT`` to 3,600 s for its own targets.

A delay in a testbench never ends on a clock edge. A process that a delay wakes in the time step
of an edge runs in an order against the clock that the language leaves open, and Verilator 5.052
also loses that edge for every process when the woken process then waits for the opposite edge
(see "Weaknesses" in ``doc/known_issues.rst``).

Formal proofs
-------------

``make formal`` runs every proof target in turn (``formal/run_all.sh``) and prints a line for each
with its result, wall time and CPU time, and then the total. It fails when a tool is missing or
when any task ends other than PASS, which includes an induction that does not close (UNKNOWN), a
missing status file and a target that runs past ``FORMAL_TIMEOUT`` (3,600 s). Each proof also has
its own target, and the tasks of one target run one after another. The proof front end does not
read concurrent assertions, so the proofs read copies of the RTL with them removed
(``formal/strip_sva.py``).

.. list-table::
   :header-rows: 1

   * - Target (tasks)
     - Property
     - Size
     - Method
   * - ``formal-context``
     - a request, completion, hand-over or parameter write for channel c changes only c's state
       and check flags, with the touch taken from the ports
     - 8 channels
     - k-induction, closes at depth 3, and a cover of a touched channel that changes
   * - ``formal-dump-queue``
     - the dump queue loses and duplicates nothing and keeps per-channel order
     - 2 lanes, 4-entry queue
     - k-induction, closes at depth 2, and a cover of a full wrapped queue
   * - ``formal-sched`` (``bound``, ``service``)
     - a queued item is transferred after at most ``NUM_CHANNELS - 1`` transfers of other items
       of its class and within ``2 * NUM_CHANNELS - 1`` cycles in which its destination does not
       stall, and within 6 cycles when each destination takes an item every 3 cycles; no transfer
       to a channel in flight, one transfer per channel a cycle, kinds by class
     - 2 channels, queues of 2
     - PDR with paced (``bound``) and free (``service``) destinations, and a cover of the longest
       paced wait
   * - ``formal-sched`` (``order``)
     - every accepted item is transferred exactly once in its channel's arrival order or merged
       into the item accepted before it, and a transfer carries every flag merged into it
     - 2 channels, queues of 2
     - PDR
   * - ``formal-sched`` (``filter``)
     - on the filter path the engine takes exactly the Kalman results, once each and in order, and
       every result reaches the composer port exactly once, in order on its path, with its own
       loop and filter results
     - 2 channels, 2 engine threads
     - PDR, and four covers
   * - ``formal-rings`` (``prove_tiny``, ``prove``)
     - ring pointers stay aligned, inside the ring and behind ``RING_RD``, bursts stay inside their
       ring and one 4 KB page, every record is written, dropped or failed exactly once, and
       responses complete records in issue order
     - rings of 64 B to 128 B and of 256 B to 512 B
     - k-induction, closes at depth 2, and a cover of a wrap
   * - ``formal-rings`` (``bound_full``)
     - the same
     - rings of 4 KB to 16 MB
     - bounded, depth 16
   * - ``formal-equiv``
     - mutants m012 and m014 change nothing observable from reset
     - timebase, context store at 8 channels
     - eqy, PDR on every partition

PDR is ``abc pdr``, and the scheduler's tasks run it without its anytime schedule (see "Run
time"). The ring proofs use bitwuzla as their solver, because yices had not finished the induction
step of the smallest rings after 7 minutes, where bitwuzla took about 2 minutes.

The scheduler's properties are split over three tasks on one harness, so that each task keeps
only the logic that its properties read. An earlier PDR run with every property in one task had
103 properties open at frame 8 after about 2 minutes.

The filter-path harness tags each loop result with its path and a 4-bit count of the results on
that path. The count wraps, which is safe because a path never holds more than 7 results, and the
harness checks that. One count over both paths would not do, because scalar results can overtake
a Kalman result that the engine holds for any time, and its tag would then be reused.

Invariants let induction start from reachable states only:

- The dump-queue harness holds the FIFO's count, flags and pointers in agreement, every stored
  word well formed, and the watched channel's dumps in the queue and in its lane register with
  consecutive indices and a valid epoch chain between the popped and the pushed counts.
- The ring harness ties the writer's masks, bases, allocation pointers, outstanding table, current
  record and AW register to its shadow rings, from the first cycle after reset. The live records
  of a ring in the table follow each other from ``RING_WR`` to the next allocation, and while the
  host reads only written records, the records not yet read are the written ones and the live
  ones together.

Both read the RTL's registers by hierarchical name (``u_dut.u_queue.g_flops``, ``u_dut.alloc_r``
and others), so a rename stops the proof from building and the target fails.

``make formal`` was run on 73fcbf4 and on ac88a7a, which differs from it only in the engines of
the equivalence and scheduler proofs, side by side on the shared 8-core machine at a load average
of 5 to 12 while other jobs ran. Both passed. The targets took:

.. list-table::
   :header-rows: 1

   * - Target
     - Wall, 73fcbf4 (s)
     - Wall, ac88a7a (s)
     - CPU, 73fcbf4 (s)
     - CPU, ac88a7a (s)
     - Tasks, 73fcbf4 (s)
     - Tasks, ac88a7a (s)
   * - ``formal-context``
     - 2
     - 3
     - 2
     - 3
     - prove 2
     - prove 2
   * - ``formal-dump-queue``
     - 2
     - 3
     - 2
     - 3
     - prove 2, cover 0
     - prove 2, cover 0
   * - ``formal-sched``
     - 99
     - 74
     - 99
     - 73
     - bound 5, service 2, order 51, bound_cover 1, filter 32, filter_cover 3
     - bound 6, service 2, order 24, bound_cover 1, filter 32, filter_cover 4
   * - ``formal-rings``
     - 361
     - 361
     - 366
     - 366
     - prove_tiny 60, prove 131, bound_full 169, cover_tiny 3
     - prove_tiny 57, prove 128, bound_full 175, cover_tiny 3
   * - ``formal-equiv``
     - 134
     - 132
     - 166
     - 133
     - m012 33, m014 101
     - m012 33, m014 99
   * - ``make formal``
     - 598
     - 573
     - 635
     - 578
     -
     -

The task times are those that each task reports. The ring tasks were unchanged and take most of
the time. In ``.ci/run`` on 38a145f the proofs took 1,469 s of CPU time, more than twice these
figures, because more jobs ran beside them. Dropping ``bound_full`` would save about 170 s but
leave 4 KB to 16 MB rings without a check of their own, and a shorter depth would check less, so
we kept it at 16.

The proof front end (Yosys 0.69 with ``read_slang``) turns a loop whose last pass writes one
element past an array's end into an x for element 0 of the array, where a simulator ignores the
write. A six-line module with such a loop shows it. m014 adds such a pass to the reset loop of the
context store's channel registers, and there the proof passes. With the row on the loop below it,
as the reflow of 06299d0 had left it, eqy found ``state_r[0]`` and ``flags_r[0]`` unequal in the
base case. Why the reset loop is spared was not examined.

Run time
~~~~~~~~

The proofs spend almost all of their time in the engines. Reading and preparing a design takes
about 4 s for a ring task and 1 s or less for the others, too little to be worth sharing between
a proof and its cover. We tried other engines, solvers and search options that prove the same
properties at the same sizes and depths, and kept two:

- The equivalence proofs run PDR on every partition, where they ran k-induction at depth 5 with
  yices and fell back to PDR. Side by side, m012 took 42 s of CPU time against 53 s and m014
  123 s against 156 s, with every partition proved in both. Most of the time of a partition is
  the start of the proof tool and its solver processes, and the smtbmc engine starts two.
- The scheduler's PDR tasks run without the anytime schedule (``abc pdr -l``, because the engine
  always passes one ``-l`` and a second one turns the schedule off). That schedule sets a
  property aside after a time limit and returns to it later, so a task's time followed the load.
  In two runs of ``make formal`` started together on 73fcbf4 and b9915b6, whose scheduler files
  are the same, ``order`` took 88 s and 19 s. Side by side,
  ``make formal-sched`` then took 67 s of CPU time against 97 s (``order`` 23 s against 47 s,
  ``filter`` 30 s against 32 s). On a small design with two properties, the plain schedule
  failed on whichever of them was false and passed when both held, as the anytime schedule did.
  It reports UNKNOWN, a failure, when every property folds to a constant, so the equivalence
  proofs, many of whose partitions do, keep the anytime schedule.

The variants below were tried and not kept. The figures are the CPU time of one task. A pair
marked side by side was started together, and the other runs shared the machine with one other
proof, so they are a screen only. The ring tasks were screened on ``prove_tiny`` and
``bound_full``, and ``prove`` was not run on the other engines.

.. list-table::
   :header-rows: 1

   * - Task
     - Variant
     - Result
   * - rings ``prove_tiny``
     - smtbmc bitwuzla (kept)
     - 51 to 64 s
   * - rings ``prove_tiny``
     - smtbmc boolector
     - no result after 31 minutes, stopped
   * - rings ``prove_tiny``
     - abc pdr
     - 58 of 312 properties proved after 110 s, stopped
   * - rings ``prove_tiny``
     - abc pdr without the anytime schedule
     - frame 6 after 105 s, stopped
   * - rings ``prove_tiny``
     - smtbmc ``--stbv`` bitwuzla
     - 60 s
   * - rings ``prove_tiny``
     - smtbmc ``--syn`` bitwuzla
     - 79 s
   * - rings ``prove_tiny``
     - bitwuzla without its abstraction module
     - 55 s against 52 s, side by side
   * - rings ``prove_tiny``
     - k-induction at depth 1
     - UNKNOWN, the induction does not close
   * - rings ``bound_full``
     - abc bmc3 (kept)
     - 186 to 236 s
   * - rings ``bound_full``
     - smtbmc bitwuzla
     - step 15 of 16 reached after 203 s, stopped
   * - rings ``bound_full``
     - smtbmc yices
     - step 11 after 73 s, where bmc3 took 51 s, stopped
   * - rings ``bound_full``
     - btor btormc
     - bound 7 after 110 s, stopped
   * - rings ``bound_full``
     - bmc3 on Glucose (``-g``)
     - frame 9 after 39 s, where bmc3 took 29 s, stopped
   * - rings ``bound_full``
     - bmc3 on CaDiCaL (``-c``)
     - frame 5 after 48 s, stopped
   * - rings ``bound_full``
     - ``dc2`` before bmc3
     - frame 10 after 55 s, where bmc3 took 43 s, stopped
   * - rings ``bound_full``
     - ``scorr`` and ``dc2`` before bmc3
     - 29 s in ``scorr``, then frame 11 after 57 s against 51 s side by side, stopped
   * - ``formal-equiv`` m014
     - PDR without the anytime schedule
     - FAIL, 95 of 172 partitions UNKNOWN because their properties fold to constants
   * - sched ``order``
     - ``scorr`` and ``dc2`` before PDR, anytime schedule
     - 53 s against 52 s, side by side
   * - sched ``order``
     - PDR with ``-c``, anytime schedule
     - 49 s
   * - sched ``order``
     - PDR with ``-g``, anytime schedule
     - frame 8 after 50 s, stopped

The tasks of a target still run one after another. Running them in parallel would shorten a
target's wall time but not its CPU time, and it was not done.

Depths and covers
~~~~~~~~~~~~~~~~~

Only the ring proof of 4 KB to 16 MB rings stays bounded. Its k-induction had not finished after
15 minutes, nor had one task over every size from 64 B to 16 MB after 9 minutes. We keep depth 16,
which checks every property for 16 cycles from reset with the wide offsets and base bits of those
rings. It reaches no wrap, because a 4 KB ring holds at least 32 records, and no full 8-entry
outstanding table, which we estimate to need about 20 steps (the first record can be issued at
step 4 and one more every 2 cycles). The writer's logic is the same at every size apart from the
width of its offsets, and the induction at 64 B to 512 B covers every reachable state at those
sizes, wraps, full rings and a full table included.

The covers show that the harnesses reach the behaviour that the properties are about:

* ``bound_cover`` reaches the longest paced wait, 5 cycles behind a transfer of the other channel,
  at step 7.
* ``filter_cover`` reaches a full waiting FIFO (2 engine threads and the 2-entry filter queue)
  with a scalar result taken in the same cycle and a change of path to Kalman at step 7, a change
  back to scalar while the engine holds a result at step 8, and a Kalman result after a reset that
  followed traffic at step 11.
* ``cover_tiny`` reaches a 32-byte record that takes ``RING_WR`` back to the start of a ring at
  step 9.
* The context proof's cover reaches a touched channel whose state changes at step 2. It took
  about 1 s of CPU time, and ``make formal-context`` runs it after the proof.
* The dump queue's cover reaches a full queue behind a wrapped read pointer, with both lanes
  waiting and a dropped epoch of the watched channel leaving it, at step 7.

Assertions in simulation
~~~~~~~~~~~~~~~~~~~~~~~~

Every proved property also stands as a concurrent assertion that the unit tests compile, as
follows. The new ones passed in both simulators in every test of ``dv/tb/sched``,
``dv/tb/host`` and ``dv/tb/context`` and in ``top_one_channel``.

.. list-table::
   :header-rows: 1

   * - Proof property
     - Concurrent assertion
   * - context: untouched channel unchanged
     - ``a_only_touched``, ``a_flags_only_touched`` (touch from the hit signals),
       ``a_only_port_touched`` (touch from the ports), ``a_prm_channel_range``
       (``yf_context_store``)
   * - dump queue: per-channel order, nothing lost or duplicated
     - ``a_lane_order``, ``a_queue_order`` (``yf_dump_collect``), ``a_order`` (``yf_fifo``)
   * - dump queue: content kept
     - ``a_order`` (``yf_fifo``)
   * - dump queue: occupancy, high-water mark, no refusal with room
     - ``a_count_step``, ``a_high_water_follows``, ``a_high_water_bound``,
       ``a_no_idle_refusal`` (``yf_dump_collect``)
   * - scheduler: overtaken at most ``NUM_CHANNELS - 1`` times
     - ``a_service_bound``
   * - scheduler: wait within ``2 * NUM_CHANNELS - 1`` unstalled cycles
     - ``a_service_cycles``
   * - scheduler: no transfer to a channel in flight, one per channel a cycle, kinds
     - ``a_sent_not_in_flight``, ``a_sent_not_in_flight_epoch``, ``a_one_transfer_per_channel``,
       ``a_loop_kind``, ``a_epoch_kind``
   * - scheduler: each transfer is the oldest open item with its merged flags
     - ``a_transfer_oldest``, ``a_open_bound``
   * - filter path: every result taken is inside until the composer takes it
     - ``a_filter_inside``, ``a_wait_covers_queue``, ``a_kf_res_channel``, ``a_order`` (``yf_fifo``)
   * - filter path: engine and composer port in order on each path, with the result's own loop
       and filter results
     - ``a_kf_order``, ``a_upd_order``, ``a_upd_own_filter``
   * - ring writer: ``RING_WR`` aligned, inside the ring, one record a step
     - ``a_wr_in_ring``, ``a_wr_one_record``
   * - ring writer: bursts inside the ring and one 4 KB page, held while stalled
     - ``a_aw_in_ring``, ``a_aw_4k``, ``a_aw_held``, ``a_w_held``, ``a_last_matches``,
       ``a_aw_fixed``
   * - ring writer: outstanding bound, one outcome per response
     - ``a_outstanding_bound``, ``a_out_count``, ``a_one_outcome``, ``a_b_expected``,
       ``a_b_always_ready``
   * - ring writer: every record written, dropped or failed exactly once
     - ``a_records_counted``
   * - ring writer: completion in record order, OKAY only, an error fails the ring
     - ``a_answer_advances``, ``a_answer_fails``, ``a_answer_drops``, ``a_answer_in_order``,
       ``a_no_answer_no_step``
   * - ring writer: fill against ``RING_RD`` while the host reads only written records
     - ``a_fill_room``, ``a_fill_to_alloc``, ``a_fill_written``

The 6-cycle wait of the paced harness has no twin of its own, because the tests do not pace the
destinations. ``a_service_cycles`` states the wait without the cycles in which a destination
stalls. The simulation twins of the scheduler keep their own copies of the queue state and the
Kalman mode, and those of the ring writer count runs of each ring instead of reading the table's
stale flags.

Coverage
--------

Line and branch coverage of ``rtl/`` comes from the Verilator runs of the tests themselves, so it
costs no run of its own. With ``COVERAGE=1`` the Verilator builds add ``--coverage-line`` and
``--coverage-user``, and every run writes ``coverage.dat`` into its folder
(``build/test/NAME/verilator/``). In Verilator 5.052 line coverage also gives a point for each
side of an ``if`` and of a ``?:``, and these points are the branches. A ``case`` item counts as a
line. ``make coverage``
then merges the files of every test of ``COVERAGE_TESTS`` (the whole test list unless it is set)
with ``verilator_coverage``, keeps the points in ``rtl/``, applies the exclusions and prints line
and branch figures per unit (a folder of ``rtl/``) and in total, and every cover point as hit or
missed. A line counts as hit when a block that contains it was entered in any instance of any
build. The report also writes every missed point to ``build/coverage/missed.txt`` and the
annotated sources to ``build/coverage/annotated/``.

With ``COVERAGE`` set, ``make coverage`` waits for the Verilator run of every test of
``COVERAGE_TESTS``, so CI can run ``make test coverage COVERAGE=1`` in one call under ``-j`` and
the report starts after the last of those runs. Without ``COVERAGE`` it reads the files as they
are. A Verilator run of a coverage build that passes but leaves no ``coverage.dat`` fails with
``FAIL no coverage file``.

The target is 90% of lines and 90% of branches in every unit and in total, and every cover point
of ``COVER_POINTS`` in the Makefile hit. ``make coverage`` fails below either figure, on a missed
cover point, when a test's coverage file is missing and when an exclusion matches no point.
Every exclusion is a line of ``dv/coverage_exclusions.txt`` with its reason, in the form
``rtl/FILE.sv:LINE[-LINE] KIND REASON``, where the kind is ``line``, one side of a branch (``if``,
``else``, ``cond_then``, ``cond_else``) or ``branch`` for both. The only exclusions are the
branches of the memory macro models that handle unknown enables and masks, which Verilator's
two-state values never take. A unit below 90% gets tests, not exclusions.

Coverage is off by default, because it slows every Verilator build and run and CI is already over
its time budget. Only ``rtl/`` is counted, so a coverage build reads ``dv/coverage.vlt`` as well,
which turns line and branch points off for every file under ``dv/``. The cover properties of the
testbenches keep their points. With ``integ_bts_last_ms`` built both ways, the points in ``rtl/``
and their counts were the same and the report gave the same figures, while the coverage file
shrank from 626 to 352 points.

We measured the cost on the shared machine at a load average of 12 to 20, in CPU seconds (user and
system), with each pair run side by side in separate build folders with their own compiler caches:

.. list-table::
   :header-rows: 1

   * - Step
     - Plain
     - ``COVERAGE=1``
     - Increase
   * - Verilator build of ``top_one_channel`` (two lanes)
     - 545.4
     - 605.5
     - 11%
   * - Verilator run of ``top_one_channel``
     - 112.9
     - 181.9
     - 61%
   * - Verilator build of ``integ_bts_last_ms``
     - 49.1
     - 45.4
     - none
   * - Verilator run of ``integ_bts_last_ms``
     - 0.45
     - 0.67
     - about 50%

The build of ``integ_bts_last_ms`` with coverage found the runtime's objects in its compiler cache
and the plain one did not, so that pair shows no increase. An earlier pair of the same test, with
and without ``dv/coverage.vlt``, took 97.9 and 90.1 s to build and 0.78 and 0.87 s to run. The
machine was more loaded than when the first figures of this section were taken (153.4 and 232.8 s
for the run of ``top_one_channel``), so the two sets do not compare.

Turning off the testbench's points did not make the top-level run cheaper. All 5,402 points of
that run are in ``rtl/``, and they were counted 14.6 billion times over its 13 ms, a fifth of that in
the memory macro models (``rtl/macros/``), which are counted as a unit of their own. In the coverage run of the whole list
below, ``top_full_load`` took 716 s of wall time and ``top_aiding_periods`` 1,292 s, against 498
and 471 s in CI without coverage, so a coverage run of the whole list needs a longer limit than
the 600 s of ``TEST_TIMEOUT``.

Cover points
~~~~~~~~~~~~

Each corner case of the requirements has a cover property where its condition can be seen, named
so that the report can list it. Most of them are written in a unit testbench, from the ports of
the unit, and the tests named below are the ones that hit them in the runs of "Coverage runs".

.. list-table::
   :header-rows: 1

   * - Corner case
     - Cover property
     - Written in
     - Hit by
   * - a bit transition in the last code period of an ``M = 5`` interval
     - ``c_integ_last_period_bit``: an ``interval_end`` dump of block 4 whose prompt points
       against that of the channel's previous dump, with no secondary chip step between them
     - ``tb_yf_ext_integ``
     - ``integ_bts_last_ms``
   * - a 25 Hz false lock at 20 ms
     - ``c_loop_false_lock_25hz_20ms``: a loop result with ``false_k`` of 1 or −1 on a channel
       whose ``2T`` word is 2621 (40 ms)
     - ``tb_yf_loop_unit``
     - ``loop_false_lock_20ms``
   * - a late pending update
     - ``c_lane_late_update``: a dump flagged ``late``
     - ``tb_corr_lane``
     - ``lane_load_cycle``
   * - a dropped dump
     - ``c_lane_dropped_dump``: a dump flagged ``dropped``
     - ``tb_corr_lane``
     - ``lane_drop``
   * - a reconfiguration in the cycle that a slot dumps
     - ``c_lane_commit_at_dump``: a dump at a deciding epoch of a slot that took a COMMIT with
       enable set, while running, in its load cycle of that epoch's window
     - ``tb_corr_lane``
     - ``lane_load_cycle``
   * - aiding stamped exactly at an epoch
     - ``c_lane_aid_stamp_at_epoch``: a dump flagged ``loaded`` at the target epoch of a pending
       update whose set B stamp equals the dump's epoch time
     - ``tb_corr_lane``
     - ``lane_stamp``
   * - a measurement latch on a code-epoch rollover
     - ``c_lane_latch_at_epoch``: a snapshot whose latch time is the epoch time of a dump of the
       same slot
     - ``tb_corr_lane``
     - ``lane_latch_commit``, ``lane_latch_gaps``, ``lane_latch_gold``
   * - a full ring
     - ``c_ring_full``: a record of an enabled ring taken while the ring has no room
     - ``yf_host_rec_wr`` (assertions)
     - ``host_ring_full``
   * - a stalled write response at every record class
     - ``c_b_stall_tracking``, ``c_b_stall_raw_dump``, ``c_b_stall_measurement``,
       ``c_b_stall_acquisition``, ``c_b_stall_event``: ``m_bvalid`` held low by the memory
       model while ``m_bready`` is high and the oldest response it owes is for a record of that
       class. ``c_r_stall_command``: ``m_rvalid`` held low while ``m_rready`` is high and the
       oldest read burst is a command read
     - ``tb_host_if``
     - ``host_credit`` (classes 0 to 3), ``host_cmd_exec`` and ``host_reject_reasons`` (events
       and command reads)
   * - each error code
     - ``c_reject_opcode`` to ``c_reject_nonfinite``, one for each reject reason of "Records" in
       ``doc/interface.rst`` (named after the reason in lower case): the first beat of a
       ``CMD_REJECT`` event record with that reason on the AXI master's write data channel
     - ``tb_host_if``
     - ``host_cmd_exec`` (``OPCODE``, ``CHANNEL``, ``BUSY``, ``PARAM``, ``RANGE``,
       ``ACQ_BUSY``), ``host_reject_reasons`` (the other ten)

``c_lane_commit_at_dump`` is the case of "Channel commit protocol" in ``doc/interface.rst`` in
which the lane takes a COMMIT in the cycle that its slot dumps at the deciding epoch, so the flip
moves to the next interval end. The lane points follow the timing of ``doc/lane.rst``. The load
cycle of slot ``s`` is ``s + 3`` cycles after the strobe of the window whose sample ends the slot's
period, and the epoch time of that dump is the window's time plus one. The testbench keeps the
``FRAME`` word that it wrote to each bank, and an epoch decides when the period after it is the
last of the interval (every epoch at ``N·M = 1``). ``lane_load_cycle`` takes one reconfiguration
per slot at ``N·M = 1``, in the load cycle on the even slots and a cycle earlier on the odd ones,
so it hits ``c_lane_commit_at_dump`` four times. ``c_lane_latch_at_epoch`` is the case "Latch at an
epoch" of ``doc/interface/latch.rst``, and its count in the three latch tests equals the
testbench's own count of snapshots at epoch times.

For the host points, a write response is owed once the memory model has taken the last beat of its
burst, and a command read is a read burst inside the command ring. The reasons that the context
store and the units give reach ``tb_host_if`` from its stand-ins, which answer each command with
the outcome that the test scripts. ``host_reject_reasons`` scripts every COMMIT check and every
reason of the hand-over, composer and acquisition units, next to an accepted command of each kind,
and checks each event record's reason, channel, ring index and opcode as ``host_cmd_exec`` does.
These points therefore show that the host interface writes every reason into the event ring, not
that the unit that owns a check gives it. The top-level testbench has none of the points, so a
top-level run such as ``top_errors`` adds nothing to them. ``c_reject_not_built`` is written as
well but is not in ``COVER_POINTS``, because this build never gives ``NOT_BUILT``, and the report
lists it as missed and not required.

Other cover properties of the RTL (``c_same_word`` of ``yf_ram_1r1w``) are listed in the report
without counting against the target. ``c_integ_last_period_bit`` looks at the dumps, so the
random-sum tests of the integration unit hit it as well. ``integ_bts_last_ms``, whose bit edges
lie one code period ahead of the block edges, is the test meant to hit it.

Coverage runs
~~~~~~~~~~~~~

We ran the Verilator half of the whole test list with ``COVERAGE=1`` on e3a3921, on the shared
machine at a load average of 6 to 20, with ``VERILATOR_JOBS=1``, ``VERILATOR_TOP_JOBS=2`` and
``TEST_TIMEOUT=1500``. The run was one ``make -k -j3`` call whose goals were the Verilator runs of
the 280 unit tests and then ``coverage``, so the unit runs came first. The simulator's half was
not run, because it adds nothing to the coverage.

All 280 unit tests and 15 of the 53 top-level tests passed (the five model checks named
``top_long_*`` and ten runs of ``tb_top``). We stopped the call after 91 minutes, with three
top-level runs under way and 35 not started, so ``make coverage`` over the whole list was not
reached and fails on their 38 missing coverage files. The ten ``tb_top`` runs took 463 to 1,068 s
of CPU time each, except ``top_one_channel`` at 186 s. ``make times`` gave these sums of CPU
time:

.. list-table::
   :header-rows: 1

   * - Group
     - Steps
     - CPU s
   * - unit Verilator builds
     - 89
     - 3,033.7
   * - unit runs in Verilator
     - 280
     - 1,026.6
   * - unit generators
     - 280
     - 240.0
   * - top-level Verilator builds
     - 2
     - 1,053.3
   * - top-level generators
     - 53
     - 471.0
   * - top-level runs in Verilator
     - 15
     - 5,991.8

The unit figures include a second build and run of ``ctx_all_l16``, made afterwards to check
``make coverage`` with ``COVERAGE`` set. ``dv/coverage_report.py`` over the 295 tests that finished
gave these figures:

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - ``acq``
     - 420 of 420, 100.0%
     - 298 of 302, 98.7%
   * - ``common``
     - 42 of 42, 100.0%
     - 40 of 42, 95.2%
   * - ``composer``
     - 469 of 476, 98.5%
     - 154 of 160, 96.2%
   * - ``cond``
     - 191 of 197, 97.0%
     - 127 of 134, 94.8%
   * - ``context``
     - 156 of 158, 98.7%
     - 76 of 78, 97.4%
   * - ``corr``
     - 547 of 555, 98.6%
     - 377 of 384, 98.2%
   * - ``host``
     - 299 of 306, 97.7%
     - 235 of 242, 97.1%
   * - ``integ``
     - 371 of 371, 100.0%
     - 146 of 154, 94.8%
   * - ``kf``
     - 383 of 384, 99.7%
     - 214 of 216, 99.1%
   * - ``loop``
     - 349 of 355, 98.3%
     - 198 of 208, 95.2%
   * - ``macros``
     - 6 of 6, 100.0%
     - 7 of 7, 100.0%
   * - ``sched``
     - 92 of 92, 100.0%
     - 109 of 110, 99.1%
   * - ``timebase``
     - 117 of 117, 100.0%
     - 66 of 66, 100.0%
   * - total
     - 3,442 of 3,479, 98.9%
     - 2,047 of 2,103, 97.3%

Every point of ``COVER_POINTS`` was hit. ``c_integ_last_period_bit`` was hit 117 times,
``c_loop_false_lock_25hz_20ms`` 48, ``c_ring_full`` 14, ``c_lane_late_update`` 2,915,
``c_lane_dropped_dump`` 158, ``c_lane_aid_stamp_at_epoch`` 190, ``c_lane_commit_at_dump`` 4 and
``c_lane_latch_at_epoch`` 205. The stall points were hit 1,037 to 2,727 times. ``c_reject_opcode``,
``_channel``, ``_busy``, ``_param``, ``_range`` and ``_acq_busy`` were hit 88, 11, 6, 53, 12 and
3 times and the other ten reject points once each. ``c_reject_not_built`` was missed and is not
required.

The 280 unit tests and the five model checks alone gave 98.8% of lines and 97.2% of branches,
with no unit below 94.8%, and every point of ``COVER_POINTS`` hit. No unit was below 90%, so no
test was added, and ``dv/coverage_exclusions.txt`` holds only the memory models' lines for unknown
values.

The 37 missed lines and 56 missed branches are spread over 37 files, with at most 7 points in
one file (``yf_host_decoder.sv``), and ``make coverage`` lists them in
``build/coverage/missed.txt``. We did not study them one by one, and none is excluded.

Before this run, the unit tests of the loop unit, extended integration, the correlator and
``tb_host_if`` had been run with ``COVERAGE=1`` in lists of their own, on d4736de and d4f8de9. Those
lists failed the target on the units whose own tests were not in them.

Before e1b5808, ``host_code_load`` failed in the coverage build and with testbench seeds 2, 3, 5,
6, 8 and 9, because its memory model judged the code memory's handshake with the ready of the
previous edge. After the fix it passed with ten seeds in the coverage build.

Mutants
-------

``dv/mutants/mutants.tsv`` holds deliberate test bugs: one-line RTL faults, each with the test that
must catch it. ``dv/mutants/draw.py`` draws the lines with ``shuf`` from a fixed random source and
picks the fault from a fixed list of operators, preferring half of the lines in control logic.
A file can be given as ``path:first-last`` to keep a draw to one block of it. A file given without
a range is read whole, and such draws give the same rows as before ranges were added. Rows are only
added, and a row leaves the table only when its mutant does not build or its line is gone.
``make mutants`` applies each row of the units listed in ``dv/mutants/units.txt``, the units whose
own tests all pass, to a copy of the tree under ``build/mutants/`` and runs its test in the
simulator. A mutant is killed by a failed check, an assertion or the cycle watchdog. A build
error or a wall-clock time-out is not a kill.

A survivor passes only when ``dv/mutants/equivalent.tsv`` lists it as proved equivalent, with its
proof target, or as one of at most two waived rows, with the reason. ``make formal-equiv`` proves
m012 and m014 equivalent with eqy. eqy's ``sat`` strategy was seen to prove a register fed by
``a`` equal to one fed by ``!a``, so the proofs use its ``sby`` strategy.

Row m014 was drawn on the reset loop of the context store's channel registers, and the reflow of
06299d0 moved it to the load loop four lines below, which holds the same text. There eqy fails on
the partitions of ``state_r`` and ``flags_r``. The row is back on the reset loop, and ``make
formal-equiv`` then passed for m014 on bee0ef5 in 243 s and for m012 on fffb9a8 in 102 s of wall
time. The per-generation reload flags of ad393a2 moved that loop to line 371, where ``make
formal-equiv EQUIV_MUTANTS=m014`` passed on 27cdd0d in 83 s.

Results
~~~~~~~

``make -j2 mutants`` on bee0ef5 ran all 62 rows, because every unit is listed in
``dv/mutants/units.txt``:

.. list-table::
   :header-rows: 1

   * - Unit
     - Rows
     - Killed
     - Equivalent
     - Waived
   * - ``corr``
     - 8
     - 8
     - 0
     - 0
   * - ``cond`` (conditioning and notch filters)
     - 9
     - 8
     - 0
     - 1
   * - ``timebase``
     - 2
     - 1
     - 1
     - 0
   * - ``context``
     - 2
     - 1
     - 1
     - 0
   * - ``sched``
     - 2
     - 2
     - 0
     - 0
   * - ``composer`` (with aiding)
     - 7
     - 7
     - 0
     - 0
   * - ``host``
     - 5
     - 5
     - 0
     - 0
   * - ``integ``
     - 2
     - 2
     - 0
     - 0
   * - ``loop``
     - 3
     - 3
     - 0
     - 0
   * - ``kf``
     - 4
     - 4
     - 0
     - 0
   * - ``acq``
     - 10
     - 10
     - 0
     - 0
   * - ``handover``
     - 4
     - 4
     - 0
     - 0
   * - ``latch``
     - 4
     - 3
     - 0
     - 1
   * - Total
     - 62
     - 58
     - 2
     - 2

The run took 190 s of CPU time and 172 s of wall time, 136 s of it in the simulator's builds
and runs, on the shared machine at a load average of about 15. The first run of the same 62 rows,
on 7b325ab before the new tests, took 219 s of CPU time and 167 s of wall time and left six
survivors. The 44 rows before these draws took 75 s of CPU time. The dearest rows are those of
the acquisition engine whose tests run a whole search (m051 at 18 s, m047 at 11 s, m048 and m052
at 7 s to 8 s), and m043 at 15 s, which runs until the testbench's watchdog ends it.

The two waived rows are:

* m053 takes notch 2's leak in phase 4 instead of phase 1. The leak's inputs change between those
  phases only through a ``NOTCH2_CTRL`` write, and a sample already in the datapath may then use
  the old or the new value ("Sample conditioning registers"), so no test can expect either.
* m063 ends the capture when any lane's ``i_snap_done`` is set instead of all. The lanes raise it
  together, which ``a_lanes_in_step`` checks in every simulation that builds the collector. The
  collector alone is not equivalent without that condition, and no proof of the array with its
  lanes was run.

Rows and their tests
~~~~~~~~~~~~~~~~~~~~

Of the 30 rows drawn first, m018 (composer) and m025 (extended integration) left the table when
the lines they changed were rewritten. Four rows (m031 to m034) were drawn for the Kalman engine
from its hand-written files, with the generated program table left out. Four more (m035 to m038)
were drawn for the notch filters, and eight (m039 to m046) for the acquisition engine and its FFT
pipelines, the composer's aiding path, the hand-over unit and the measurement collector.

Rows m047 to m064 were drawn for the units that had few, one draw per file or block with its own
seed, and committed before they first ran:

.. list-table::
   :header-rows: 1

   * - Rows
     - Unit
     - Files
     - Seed
   * - m047, m048
     - ``acq``
     - ``yf_acq_engine.sv`` lines 206 to 246 and 661 to 696 (capture read-ahead and register reads)
     - 47
   * - m049, m050
     - ``acq``
     - ``yf_acq_cmd.sv``
     - 49
   * - m051, m052
     - ``acq``
     - ``rtl/acq/*.sv`` without the two generated table packages
     - 51
   * - m053 to m055
     - ``cond``
     - ``yf_cond_notch.sv``
     - 53
   * - m056 to m058
     - ``composer``
     - ``yf_composer_aid.sv``
     - 56
   * - m059 to m061
     - ``handover``
     - ``yf_corr_handover.sv``
     - 59
   * - m062 to m064
     - ``latch``
     - ``yf_corr_latch.sv``
     - 62

Every row's text stood at its line on f243249, and no row lies in ``yf_ram_1r1w.sv`` or
``yf_ram_pkg.sv``, which that commit changed. The first run left m048, m051, m052, m053, m058 and
m063. We handled them as follows:

* m048 lets a read at index 10,240 return the held word. ``acq_engine_capture_regs`` reads a
  non-zero word and then indices 10,240 and 16,383, which must read zero.
* m051 lets the capture follow ``ACQ_SCALE`` and the command unit's latest block count after its
  start. ``acq_engine_capture_regs`` writes another capture shift and sends a refused ACQ_START
  with another block count during the capture, and the record and the capture words must still
  match the model of the accepted search.
* m052 subtracts the carry of the low halves in the accumulator's total instead of adding it.
  ``acq_engine_gold`` and ``acq_engine_sat`` let it pass, and ``acq_engine_e1`` (four blocks of a
  4 ms code) catches it.
* m058 drops the borrow from the high word of ``P - a``. ``composer_aid_wrap`` uses a ``PERIOD``
  of 50 windows and epochs across 2^32 windows, so an entry arriving 60 windows before ``P`` must
  stay unseen.

Both new tests passed in both simulators on the unmodified RTL.

The test column was first filled with one test per unit at the draw. Where a run showed that
another existing test catches a row, the row names that test, and rows m008, m017, m029, m048,
m051 and m058 name the tests written to catch them. Row m027 falls in the integration unit's
assertion bookkeeping, which the first draw did not yet treat as simulation-only.

Rows whose lines moved follow their text. Rows m001, m003 and m004 point at the lines where their
statements moved when the dump buffer and the code source changed, and m034 where its statement
moved when the Kalman engine's input stage took the ``step_loaded`` word. Rows m002, m005, m026,
m027 and m034 moved with the load report in the lane, extended integration and the engine, and
m026 and m027 again when the integration unit's banks, records and counters became modules of
their own. A moved row was placed by following its line through the changes of its file since
the draw, so it stays on the statement it was drawn on where the same text occurs twice.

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
  Each dump carries the ``loaded`` and ``stepped`` flags of its own epoch, which the model decides
  when it forms the dump, so an update must not arrive between a dump and its epoch's load.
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

The float64 channel filter ``kalman.py`` multiplies by the transition only over the entries that
are not zero by its form, so a NaN or an infinity in one state does not reach the others through
a zero entry. With finite values it keeps the plain matrix product and its rounding.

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
drop decisions, the pipelines' integers of the acquisition search (``acq.py`` takes the two
transforms in float64), the ``LATCH_NOW`` and time-mark triggers, a skipped latch
(``LATCH_OVERRUN``) and the hand-over's ``BUSY`` reject. The context store's bank checks follow
every accepted CFG_WRITE, and a write of the lane's ``CAR_RATE`` counts as a write of the
composer's ``CAR_RATE`` too, because it writes that word. The model assumes that the testbench
enables both bands before the first command, unless the scenario writes ``CTRL``. An acquisition
abort is given as a receiver time, and the model requires it to fall in the capture or in the
search for every first window of the span. The lane model treats its dump buffer as
always drained, so the drop counter stays zero. A harness that drops a dump tells the slot, which
counts it and, for an ``interval_end`` dump that is not a flip, keeps the load report that the
dump carried. ``HeldPlan`` in ``dv/tests/cases/top_cases.py`` is such a harness. Over a span in
which the testbench holds a lane's dump output, it gives each slot's buffer the span's first
dump, whose set and completion wait for the span's end, and drops the slot's later dumps of the
span, except a final dump, which waits behind the buffered one.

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
  CORDIC angle and gain against ``atan2``, and the composer's exact mean rate over 500 items,
* the ``loaded`` and ``stepped`` flags of every dump against the update schedule of the case, with
  late and skipped updates, steps of 0 and a flip, the load report that every dump repeats, and
  the ``step_loaded``, ``set_loaded`` and ``load_age`` fields of every update item, also with
  dropped dumps, an age above 127, the clamp at 511 and an epoch number that wraps,
* the load report over dropped ``interval_end`` dumps, at K = 1 once and twice in a row and at
  K = 4 after loads at the first, second and no epoch, and the update items' fields that count
  the age back into the lost interval, against reports worked out from the written updates,
* the start window of memory-code and Gold starts, untimed and timed,
* the filter's predicted state and steps for each row of the load-report table, at the first,
  third and last epoch of four, with no load, with a dropped first dump, the first two dumps
  dropped, an age above ``K`` and lost interval ends at K = 1, 4 and 100, worked out from the
  stored corrections with every scalar update failing, and that a NaN
  or an infinity in ``x``, ``P`` or the bank leaves ``x`` and ``P`` at their predicted values,
* that no FLL pair spans a load with a phase step, and that clamps of the transition search set
  the saturation flag,
* the COMMIT rejects ``INCOMPLETE``, ``SHORT_CODE`` and ``MODE``, the hand-over's band rejects and
  its refusal of a fast source, ``NOT_RUNNING`` for ACQ_START with the L1 band disabled, the
  reject counters, aborts in the capture and in the search, and the CFG_WRITE ``PARAM`` rejects
  past the end of each table and of a generator longer than 14 stages,
* that the composer's ``Fk`` stops at its 50-bit limits and marks the item saturated.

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
  registers. ``kf_isa_reload_timing`` places reload flag changes, RESTARTs and scalar notices of
  the item's channel and of another channel in the cycle before an acceptance, the cycle of it and
  the cycle after, and follows each with items of both channels.
* The filter-level testbench (``kf_filter_*``) feeds update items directly and compares every
  result with the float64 model ``dv/model/yfmodel/kalman.py``, written from the interface
  specification, section "Channel filter". The generator ``dv/tests/cases/kf_filter_cases.py``
  simulates the true signal with the clock and IMU figures of *Weak Signal Carrier Tracking Using
  Extended Coherent Integration with an Ultra-Tight GNSS/IMU Receiver*, section "Simulation
  Tests", and closes the NCO with the model's own steps. The engine therefore runs open loop on
  the model's items, and its steps differ from the model's by the rounding of binary32. The
  generator's NCO takes the pending set at the interval's first epoch unless the case makes the
  first epochs miss their sets. The first set loaded after them brings every pending frequency
  step and no phase step, and an interval with no load leaves the frequency steps pending. The
  item's load report follows from that schedule, and a dropped dump takes its period out of the
  sums, the sample count and the code periods while the signal and the NCO run on. A dropped last
  dump loses the whole interval, which then gives no item, and the next item reports the lost
  interval's load with its age counted back into it. When the lost interval loaded no set, the
  next interval's first load is an epoch item's set with every pending frequency step and no
  phase step, reported with ``step_loaded`` clear even at its first epoch.
* A merged interval in the generator is one whose update item the scheduler merges into a held
  item. Its dump reaches extended integration, so the lane clears its report, no set loads at the
  next interval's first epoch, and the generator forms the next item's report by the rule of the
  interface specification, section "Update scheduler". In the scenarios with planned misses,
  drops and merges, the generator also checks every item's account against its own NCO before the
  item is written: the phase step, the frequency step and the phase that the frequency step ran up
  to the interval end, as the report makes the model take them off, must equal what the NCO took
  since the last update. A mismatch stops the generator, so the test fails. The items of
  ``kf_filter_drop_first``, ``kf_filter_drop_many``, ``kf_filter_drop_end`` and
  ``kf_filter_late_sets`` did not change when the check was added.

.. list-table:: Filter-level tests
   :header-rows: 1

   * - Test
     - What it shows
   * - ``kf_filter_accuracy``
     - 1,000 updates at 1 ms (GPS L1 C/A, VCTCXO, IMU 5 cm/s²/√Hz, 45 dB-Hz, 10 Hz initial
       error) and, on a second thread, 1,000 at 100 ms (pilot, OCXO, IMU 20 cm/s²/√Hz, 35 dB-Hz,
       0.5 Hz) within 1e-3 cycle and 0.01 Hz of the model, and the covariance diagonal registers
       of the 1 ms channel positive and within 1e-3 of the model's after every update
   * - ``kf_filter_steps``
     - the same items, with each step within the bound that follows from the stated errors of
       the approximations (interface specification, section "Channel filter", step 7)
   * - ``kf_approx``
     - the program's sin, cos, sinc and sinc slope in binary32 against float64 over their input
       ranges, each largest error plus 5e-8 within the error stated in the specification's table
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
     - start, reload filter with a generation change, both banks, and a generation change that
       keeps the filter with the old generation's set lost
   * - ``kf_filter_miss_one_period``, ``kf_filter_miss_periods``
     - one set that misses its load epoch during the pull-in, at one and at four code periods
       per interval, with the true NCO losing the phase step and taking the frequency step with
       the next set
   * - ``kf_filter_miss_flip``, ``kf_filter_miss_twice``
     - a reconfiguration that keeps the filter, whose first item has ``step_loaded`` clear, and
       two missed sets in a row at one period per interval
   * - ``kf_filter_drop_first``
     - first dumps dropped at 2, 4 and 20 periods per interval, alone and twice in a row, a
       dropped middle dump, a dropped first dump after a late set, and the first two dumps of an
       interval dropped, which puts ``load_age`` above the item's periods
   * - ``kf_filter_late_sets``
     - two and three late sets in a row at 4 and 20 periods per interval, where the first load is
       at the third or the last epoch, and at 2 and 3 periods, where no set is loaded and the
       frequency steps wait for the next interval
   * - ``kf_filter_drop_many``
     - two or more dumps dropped ahead of the interval end during the pull-in, one channel per
       case: the first three of four after a load at the first and at the second epoch, the
       second and third of four, the first 10 and 12 of 20 and the first two of three, so that
       ``load_age`` exceeds the item's periods by up to 9, and a control whose load stays inside
       the item
   * - ``kf_filter_drop_end``
     - ``interval_end`` dumps dropped during the pull-in after their interval loaded its set, one
       channel per case: at K = 1 once and twice in a row, at K = 4 after loads at the first,
       second and last epoch, with a middle dump dropped too and after an interval without a
       load, at K = 2, and at K = 100, where ``load_age`` reaches 199
   * - ``kf_filter_merge``
     - update items merged into a held item during the pull-in, one channel per case: at K = 4
       after a load at the first or the third epoch of the merged interval and after none, two
       merged intervals in a row after a load and after none, at K = 2 twice, and at K = 1, where
       the held item is an update item whose set comes too late to load
   * - ``kf_filter_period_flip``
     - reconfigurations that keep the filter and change the code period during the pull-in, from
       1 ms at K = 1 to 4 ms at K = 2 and back, 4 ms at K = 2 to 1 ms at K = 4 and back, and
       1 ms at K = 2 to 4 ms at K = 1 and back. Above K = 1 the true NCO takes the discarded
       set's frequency step two periods of the new code after the flip.
   * - ``kf_filter_planted``
     - NaN and infinity planted in ``P`` (``P0_*``), in ``x`` (``A_INIT``) and in the bank
       (``H0``, ``Q_AMP``) fail every scalar update and leave ``x`` as the model's, an ``A_INIT``
       of −0.0 (with ``R20`` NaN), a signaling NaN and a negative quiet NaN with a payload come
       back in ``A`` bit for bit, and three clean channels are bit-identical to their runs alone
   * - ``kf_filter_load``
     - 128 items at once with 30% of result cycles stalled, each result within 600,000 cycles,
       counters and the covariance diagonal registers

The accuracy target (1e-3 cycle of carrier phase and 0.01 Hz of Doppler over 1,000 updates) is
checked on every pairing of interval, clock and IMU density by ``kf_accuracy_grid``, which is
outside the CI list because it costs about 230 s of CPU time (243 s of wall clock for the
generator and both simulators on 3a1cc30, with a load average near 30 on 8 cores). Its 24 channels run 1,000 updates each, interleaved on the engine's threads:
1 ms as in ``kf_filter_accuracy`` and 20 to 100 ms on a pilot channel at 35 dB-Hz with a 0.5 Hz
initial error. The CI list keeps the 1 ms VCTCXO and 5 cm/s²/√Hz pairing and the 100 ms OCXO and
20 cm/s²/√Hz pairing in ``kf_filter_accuracy``. The table gives the larger of the two simulators'
figures for each pairing. The model's 24,000 updates had no failed scalar update, and the closest
gate decision was 0.19 of its bound.

.. list-table:: Largest differences from the float64 model, ``make test-kf_accuracy_grid`` on 3a1cc30
   :header-rows: 1

   * - Interval
     - Clock
     - IMU, cm/s²/√Hz
     - Phase, cycle
     - Frequency, Hz
   * - 1 ms
     - VCTCXO
     - 5
     - 8.5e-09
     - 3.1e-06
   * - 1 ms
     - VCTCXO
     - 20
     - 1.2e-08
     - 7.0e-06
   * - 1 ms
     - OCXO
     - 5
     - 8.6e-09
     - 3.2e-06
   * - 1 ms
     - OCXO
     - 20
     - 6.1e-09
     - 3.1e-06
   * - 20 ms
     - VCTCXO
     - 5
     - 8.0e-09
     - 3.0e-07
   * - 20 ms
     - VCTCXO
     - 20
     - 8.9e-09
     - 2.9e-07
   * - 20 ms
     - OCXO
     - 5
     - 7.5e-09
     - 2.7e-07
   * - 20 ms
     - OCXO
     - 20
     - 7.2e-09
     - 3.0e-07
   * - 40 ms
     - VCTCXO
     - 5
     - 1.2e-08
     - 3.3e-07
   * - 40 ms
     - VCTCXO
     - 20
     - 1.2e-08
     - 4.3e-07
   * - 40 ms
     - OCXO
     - 5
     - 8.7e-09
     - 3.1e-07
   * - 40 ms
     - OCXO
     - 20
     - 1.1e-08
     - 2.7e-07
   * - 60 ms
     - VCTCXO
     - 5
     - 3.7e-08
     - 8.7e-07
   * - 60 ms
     - VCTCXO
     - 20
     - 2.5e-08
     - 7.6e-07
   * - 60 ms
     - OCXO
     - 5
     - 4.0e-08
     - 7.4e-07
   * - 60 ms
     - OCXO
     - 20
     - 2.2e-08
     - 6.2e-07
   * - 80 ms
     - VCTCXO
     - 5
     - 2.6e-08
     - 4.2e-07
   * - 80 ms
     - VCTCXO
     - 20
     - 3.1e-08
     - 6.4e-07
   * - 80 ms
     - OCXO
     - 5
     - 1.6e-08
     - 4.8e-07
   * - 80 ms
     - OCXO
     - 20
     - 3.2e-08
     - 6.1e-07
   * - 100 ms
     - VCTCXO
     - 5
     - 3.5e-08
     - 4.5e-07
   * - 100 ms
     - VCTCXO
     - 20
     - 4.4e-08
     - 7.3e-07
   * - 100 ms
     - OCXO
     - 5
     - 2.4e-08
     - 6.6e-07
   * - 100 ms
     - OCXO
     - 20
     - 5.7e-08
     - 1.2e-06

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
saturated totals.

Acquisition against the acquisition model
-----------------------------------------

``acq.py`` models the engine of ``doc/acquisition.rst``. The capture (integrate and dump,
requantization, capture words) and the replica are bit-exact. The search follows the engine's
steps and requantizations, with both transforms in float64 (numpy.fft) in place of the pipelines'
integers, so its totals differ from the engine's by the pipelines' rounding. ``fft_fixed.py`` is
an integer radix-4 FFT with the pipelines' twiddle table and rounding rule but not necessarily
their order of operations. It gives the size of that rounding, and the generator prints, for
every trial, whether the emulation finds the same peak cell as the float64 model.

``dv/tb/acq_search/tb_acq_search.sv`` drives ``yf_acq_engine`` with a window every eight cycles,
a code-memory port with a random grant and a record port with random ready. A trial writes the
scale and generator registers and issues ACQ_START while no window runs, so that the capture
starts at the first window played. The testbench then compares:

* every capture word, read through ``ACQ_CAPTURE_DATA``, bit for bit,
* the header (class, channel, 4 ms flag, capture saturation flag), the search number, the
  capture time and the zero words, bit for bit,
* the peak code phase and Doppler bin with the float64 model, counted over the trials,
* for 4 ms codes, each quarter sum within 1% plus 32 times its square root plus 1,024 of the
  model's, and which quarter holds the largest. The generator stops if the emulation's sums use
  more than half of that bound.

Header bits 18 and 19, the peak value, the second peak and the noise mean are printed but not
compared, because the model has no bits for them.

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
   * - ``acq_search``
     - 40 searches of GPS L1 C/A at −21 dB, the signal power over the noise power of both rails
       per complex input sample at 75 MS/s, fixed seeds, 1 ms over 21 bins of 500 Hz at random
       Doppler and code phase, and the range rejects and an ACQ_START while busy. It
       prints the share of trials whose peak code phase and Doppler bin match the float64 model
       and fails below 95%. The Doppler window is not reduced, because the 1 ms capture at one
       window per eight cycles, not the search, sets the run time (about two minutes per
       simulator).
   * - ``acq_e1_quarter``
     - a 4 ms memory code with BOC(1,1) searched for its second quarter over four blocks, with
       the code starting in each of the four blocks, so that each start puts the peak in another
       quarter sum
   * - ``acq_busy``
     - ``ACQ_STATUS`` busy ends once the record is taken and the last flush frame fed, no later
       than 4,019 cycles after the record's first beat or at its last beat if that comes later,
       plus four cycles for the register reads (the other two tests wait for idle before they
       read the capture)

``top_acquisition`` searches for a GPS L1 C/A satellite at 1510 Hz while channels 0 and 9 track,
on the two-lane build. The capture's first window depends on the command fetch, which the
specification leaves free, so the block model gives the record for each first window in a span of
400 windows around the doorbell, with every cell within 2% of the peak as an alternative. The
record must equal one of them, with the peak value, second peak, noise mean and header bits 18
and 19 masked. The generator derives channel 10's carrier word and start window from the model's
record for a capture 40 windows after the doorbell, as a host would, and channel 10's records are
compared bit for bit. The generator checks on the model that channel 10 tracks, with its code
discriminator below 0.5 chip and its C/N0 within 6 dB of channel 9's.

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

Measurement latch
-----------------

The latch is tested in its three parts, each against expectations written from "Measurement
latch" in the interface specification.

.. list-table::
   :header-rows: 1

   * - Tests
     - Content
   * - ``timebase_latch_cmd``, ``timebase_latch_now_pps``, ``timebase_latch_mark``,
       ``timebase_latch_overrun``
     - The timebase testbench keeps a cycle model of every trigger (command schedule with first
       times ahead, in the past and one window ahead, replacement, disable and malformed commands,
       ``LATCH_NOW`` at every offset from a start, PPS with widths 0 and ``W ≥ P``, time marks with
       a second edge around the first one's latch window, coincident triggers) and compares the
       latch strobe, its window and its trigger bits every cycle, with the array busy at random in
       the last test. ``LATCH_COUNT``, ``LATCH_OVERRUN`` and ``LATCH_TIME_*`` are read back.
   * - ``lane_latch_commit``, ``lane_latch_gaps``, ``lane_latch_gold``
     - The lane testbench's slot model gives the state before each latched window's sample. The
       floors require snapshots at epoch times, at a start window, at the epoch time of a stop and
       with a non-zero C/N0. The dumps are checked as in the other lane tests.
   * - ``corr_latch_order_l2``, ``corr_latch_order_l16``, ``corr_latch_backpressure_l4``
     - The collector with lane buffers in the testbench: records in channel order, every word
       against the record table, the busy span and the first-record cycle, and record ready held
       low at random and for 300 cycles.

The host testbench answers unit commands with scripted answers, among them two PARAM rejects of
malformed LATCH commands (``host_cmd_exec``), and ``top_errors`` sends those two commands to the
block.

Composer aiding
---------------

The composer testbench (``dv/tb/composer``) keeps a reference of the composer written from the
composer parameters of the interface specification. It composes each item when the composer
takes it and each AIDING command after any item taken in the same cycle, and it compares every
pending update, completion, record beat and command answer, and the counters at the end. Pending
updates are compared in the order of each channel's jobs, and the order between channels is not
checked. When an item's composition leaves out a visible entry that arrived after its epoch, the
reference makes the recomposition at once and expects its pending update next among the
channel's. Every answer must come exactly 128 cycles after its command, and the pending update of
the command's recomposition before it. The aiding tests are ``composer_aid_*``. Six of them check
that a command's fate does not follow the load from other channels:

* ``composer_aid_load`` runs one channel's sequence twice, on two channels 100,000 windows apart.
  Four entries follow the first item, and a fifth is taken 3,708 windows after the second epoch,
  when the drop has made room for it.
  In the first run the channel's item of the second epoch is composed before the fifth command. In
  the second, 15 other channels have items just before each of its epochs, and at the second epoch
  their records are held, so the fifth command is taken while their items are in flight and the
  channel's own item comes after it. Both runs must accept every command and give the same aiding
  counters, except ``AID_RECOMPOSED``, the same last pending update for every target, with the
  fifth entry as set A from the second epoch's item on, and the same set A words (23 to 25) in
  every tracking record. Up to 501a482 the drop did not wait a period for the arrival, and the
  fifth command came 1,475 windows after the second epoch. With that timing and the composer RTL
  of c957486, which retired entries at composition, the second run refused the fifth command with ``AID_FULL`` and
  its pending words differed from the second epoch on. With that of 7eff83d, whose compositions
  saw entries that arrived after the item's epoch, the second run's record of the second epoch's
  item took the fifth entry as set A (word 23 ``ffffe7a0`` against ``ffffede0`` from the
  reference), and the run ended at the cycle watchdog, because that RTL makes no recomposition for
  the late entry.
* ``composer_aid_running``, ``composer_aid_early`` and ``composer_aid_waiting`` each run one
  sequence on two channels. On the first every item is offered at its epoch, and on the second one
  item is held until after the commands that follow its epoch. The testbench's flags of the lanes
  rise at the start pass and fall at the final pass, as the lane's do. Both runs must give the same
  answers and the same words in every tracking record, the channel field aside, and both are
  checked against the reference and against words worked out by hand.
  ``composer_aid_running`` takes a command after the start pass and before the start item's
  composition, and refuses one after the final pass and before the final item's composition with
  ``NOT_RUNNING``. ``composer_aid_early`` takes an entry before the start item's composition and
  then uses it as the reference of the next entry. In ``composer_aid_waiting`` the held item
  selects the entry of 11,100, and a command at 12,300 finds the entry of 12,100 stamped and taken
  more than 128 windows before it, which under the drop of 501a482 would have removed the
  entry of 11,100. On the composer RTL of 501a482, with the two flag inputs added and left unused,
  all three failed in both simulators: the held runs of the first two answered ``NOT_RUNNING``
  where the other runs accepted, the held run of the first accepted the command after the final
  pass, the second's records 2 and 3 differed between the runs, and the third's held record of
  epoch 12,000 had no set A (word 23 ``10000000`` against ``0fffff9c``).
* ``composer_aid_latency`` runs one channel's items and nine commands twice, on channels 66 and
  67. In the second run 15 other channels each have an entry that arrived after their epoch, and
  before each of the channel's epochs their update items come in a burst while the record path is
  held for 4,000 cycles. The channel's first command of the epoch comes in the cycle of the burst's
  fifth take, so five items are in flight and each needs a late-entry recomposition, and the
  others come while the output is full. Both runs must give the same answers, which include
  ``AID_ORDER``, ``AID_FULL`` and ``NOT_RUNNING``, the same nine pending updates of the channel
  and the same records. The longest time from a command to its recomposition's pending update was
  116 cycles. On the composer RTL of 551b375 it failed in both simulators: answers came 9 to 86
  cycles after the command with an idle composer, and under load no answer came within 256 cycles
  until the testbench let the records go.
* ``composer_aid_stream`` sends the design review's stream at 1,000 windows per period, an entry
  every period stamped 2,700 windows after it is posted, and requires every entry to be taken and
  to be set B of the item before its epoch.

The composer registers a parameter write a cycle ahead of its banks and forwards the written word
to a read of the same channel and bank in the next cycle. ``composer_prm_next_cycle`` runs 1,500
steps over eight channels, each an item or an AIDING command in the cycle after a write of one word
to the channel's inactive bank: one of the 12 composer words, the lane's ``CAR_RATE`` or the
filter's CTRL bit 0. Every write changes its word. About a third of the steps are items that start
the channel or reconfigure it to the bank just written, so they read the new word in the cycle
after the write, and the test requires at least 300 of them and at least 20 writes of each kind.
The composer must be idle before each step, so an item not taken in that cycle fails the test.

``composer_aid_late`` is ``composer_aid_random`` with commands that also come up to half a period
after the earliest pending epoch and before its item, so that items are composed after entries
that arrived past their epoch. It requires more than 20 such recompositions, and
``make test-composer_aid_late`` made 413 with the simulator and 379 with Verilator.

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

Notch filters against the block model
-------------------------------------

``cond.py`` models both notch filters bit for bit from "Sample conditioning registers", so the
block model runs them too. The tests ``notch_model_*`` drive ``yf_sample_cond`` from a vector file
that ``dv/tests/cases/notch_cases.py`` writes from ``cond.py``: register writes, beats each with
the model's output, register reads with their expected values (frequency estimates, removed
powers, detection bits) and resets. Beats keep the band's rate of one per eight cycles, spread
over each eight-cycle slot or in back-to-back groups of eight, and the sink may be idle for up to
seven cycles of eight. Every output and every read is compared bit for bit. The generator stops
when the model's notch does not reach its tone, so a case cannot pass with an idle notch.

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
   * - ``notch_model_tones``
     - one tone at nine offsets from −35.1 to +36.8 MHz with radius shifts 2 to 6 and step shifts
       18 to 22, then pairs of tones on the two notches, with the estimates read four times per
       case, the removed power and the detection bits
   * - ``notch_model_moving``
     - a tone sweeping 12 MHz in 0.4 ms, tones that jump so that the notches swap tones, a
       frequency written while enabled, and a disable and enable in mid-stream
   * - ``notch_model_signal``
     - a tone on a GPS L1 C/A signal with noise and a DC offset, through blanking, DC removal,
       both notches and requantization, with the DC averages, blank count and power read back
   * - ``notch_model_reset``
     - three resets with both notches running and the input FIFO filled by back-to-back beats,
       every notch register at its reset value, and a notch started from reset

``top_notch`` runs two L1 channels through a tone of 6 steps at +1.25 MHz and one of 3 steps at
−3.7 MHz with both notches on, and compares every record with the block model. The generator
also checks, on the model, that the notches end on their tones and that each channel's C/N0 is
at least 1 dB higher than in the same run without notches (about 2 to 3 dB at 2.5 ms).

Host interface event path
-------------------------

``tb_host_if`` can hold the AXI master's ``awready``, ``wready`` or write responses for as long
as a test likes. For the hand-over unit and the acquisition engine it counts the events that the
host interface has taken and not yet written. Only a source's own events fill its two-entry
queue, so a queued source whose ready is low must have at least two such events, and the
testbench checks that in every cycle. The flood tests run their commands twice from reset, once
with a free path and once with the path held, and compare the times of the decoder's events, its
context requests and the command reads between the two runs. The expected event fields come from
the commands and from the events that the testbench offers.

.. list-table:: Host interface event path tests
   :header-rows: 1

   * - Test
     - What it shows
   * - ``host_cmd_event_queue``
     - 13 rejects among 19 commands, with a free path and with every write response held while
       classes 0 to 3 and the timebase fill the ring writer. Every command after a reject is
       presented in the same cycle in both runs and every reject is written with its time. Three
       hand-over and three acquisition events offered back to back are all written, and the third
       of each waits for its queue
   * - ``host_reject_hold``
     - twelve commands with opcode ``0xD0`` posted at once on the 16-lane build while ``awready``
       is held for 3,000 cycles, beside events of 16 running channels from the context store and
       the loop unit and three from each queued source. All twelve ``CMD_REJECT`` events are
       written, ``RING_OVERFLOW`` stays 0, and every decoder event and request keeps its cycle of
       the free run
   * - ``host_event_flood_aw``, ``host_event_flood_w``, ``host_event_flood_b``
     - 67 rejects, two CODE_LOADs and two COMMITs beside the same events, with ``awready``,
       ``wready`` or the write responses held for 6,000 cycles. Every event is written and
       ``RING_OVERFLOW`` stays 0. The first 32 decoder events and every request and read up to
       the 32nd keep their cycles of the free run, and the last COMMIT is presented later
   * - ``host_event_flood_lanes2``
     - ``host_event_flood_aw`` on the two-lane build
   * - ``host_queued_hold``
     - twelve events each from the hand-over unit, the acquisition engine and the context store
       offered back to back beside eight rejects, while ``awready`` is held for 4,000 cycles. Each
       queued source has its first two events taken at once and then waits, and every event is
       written once the hold ends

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
  that can be stalled in a set share of its cycles (``+b_stall``) and can hold every response for
  a set number of cycles after the burst's last beat (``+b_delay``), read and write error ranges
  and a check of the record burst rules,
* a host model, which sets up the command ring and the record rings, posts each command when the
  players have played its window, drains the rings and writes ``RING_RD``,
* a rules monitor (``dv/top/tb_top_rules.svh``), which counts ring wraps from the burst
  addresses, keeps a reference of the coalescing status bits from the write responses and serves
  the interrupt, times ``o_pps`` and drives ``i_time_mark``,
* a record checker and the common cycle watchdog.

The specification gives no latency from a write response to the ``RING_WR`` advance, so the rules
monitor lets a coalescing status bit follow its due cycle by up to 16 cycles. Its ``o_irq`` check
is therefore exact only outside those 16 cycles and the span of the handler's clearing write.

The memory code of ``top_code_load`` is the pseudo-random stand-in of ``codes.e1_like_code``,
because ``codes.py`` holds no Galileo code tables. The generator also checks that the model's
prompt sum stands at least 1.5 times above the early and late sums, so the records show the
loaded code being tracked.

In ``top_overflow`` no channel uses L5, so the burst beats reach no record. After the run the
testbench plays single L1 beats until windows stop, which takes every L5 sample still held in the
FIFO or the conditioning, so ``OVERFLOW_COUNT`` must equal the L5 beats offered less the windows
started.

``top_credits`` can only see the order of the record bursts, not the staging FIFOs. The credit
rule is checked while a ``CMD_REJECT`` event is certainly staged, that is from 64 cycles after
``CMD_HEAD`` was seen past its command (the decoder waits while the event staging is full) until
its own burst. In that span no other class may send more than its credit between two event bursts.

A scenario is built by ``dv/tests/cases/top_scenarios.py`` at test time. It generates the band
streams with ``signal.py`` (4-bit samples with noise), writes the channel setup as ``CFG_WRITE``
commands followed by timed ``COMMIT`` commands, runs the block model over the whole stream and
writes the expected records per class, and the run's settings into a configuration file, which
the testbench must read to its end. A test can hold up to six runs with a reset between
them. The runs pair up in order, and the second run of a pair can ask for its records to be
compared with the first's.

We compare the records as follows.

* Tracking and raw dump records are compared bit for bit, per channel in ring order.
* Events are compared per channel, each against any expected event of its channel, because the
  order of events from different sources is left free.
* The time of a ``CMD_REJECT`` or ``CODE_LOADED`` event (words 2 and 3) is masked, because it
  depends on the fetch latency. The four tests of commands behind a wait compare it between
  their two runs. The generation bit of every event header is masked, because
  ``event_t`` carries none.
* Every expected record must arrive, so a lost record fails the test.

Timing that the specification leaves free is kept out of the scenarios. Commits are timed but
for the probes of the command timing tests (below), commands stay more than 64 windows away from their channel's epochs and completions, and no epoch
falls within four windows of the end of the stream. An AIDING command also stays more than 64
windows away from its channel's start windows and 32 windows away from the cut-off ``P − 64`` of
every composition of its channel, and at every take each queued entry keeps its stamp 32 windows
away from ``a − 128`` or its arrival time 32 windows away from ``a − PERIOD − 128``, whichever
decides the drop. A
LATCH command is executed more than 64 windows before its first latch, and latches are at least
64 windows apart, so none is skipped. The model checks these margins and refuses a scenario that
breaks them.

The aiding, hand-over and latch scenarios are in ``top_aiding.py``, ``top_handover.py`` and
``top_latch.py`` next to ``top_scenarios.py``. Their tests also read the unit's counters
(``AID_*``, ``HO_TRANSFERS``, ``HO_DISARMS``, ``LATCH_COUNT`` and ``LATCH_OVERRUN``) at the end
of each run and compare them with the model's. The L5 signal of a hand-over is the source
satellite's: its code phase is ten times the L1 code phase plus the offset that the command
names, and its carrier is the L1 Doppler times 115/154.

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
   * - ``top_kalman_isolation_base``
     - channel 1 in Kalman mode alone, the reference run of ``top_kalman_isolation``
   * - ``top_kalman_isolation``
     - a Kalman channel isolated by its innovation test, its frozen records and its RESTART, with a
       second channel bit-identical to the run of ``top_kalman_isolation_base`` (the generator
       checks the model's records of channel 1 in both runs, and each test checks the block's
       records against the model)
   * - ``top_kalman_code_rate``
     - a scalar channel flipped into Kalman mode with its DLL away from zero, a Kalman channel
       flipped out of it, and a channel started in Kalman mode on a ramp, all aided, with a latch
       every 0.25 ms. The generator checks every step of the code word against the code share of
       the carrier word's step and the loop code term, which is 0 in Kalman mode and restarts from
       a zero DLL on leaving it
   * - ``top_kalman_mixed``
     - scalar and Kalman channels together, and the reload rule across commits
   * - ``top_kalman_keep``
     - a reconfiguration without reloads, whose filter, NCO and loop carry over the flip, and
       whose first interval of the new generation has no load (``step_loaded`` and
       ``set_loaded`` clear)
   * - ``top_kalman_late``
     - an update held at the composer past its load epoch at two periods per interval, so the
       next interval's first load is at its last epoch (``set_loaded`` set, ``step_loaded``
       clear, ``load_age`` 0), and every dump's accumulated carrier phase replayed from the start
       words and the loaded sets. The generator also runs the model alone over 8 ms more with
       the held interval's first dump dropped, which leaves that interval without a load, a later
       first dump dropped and an ``interval_end`` dump dropped, whose load the next item reports
       three periods back, and checks the load fields, the replay and the filter program against
       the float64 filter there
   * - ``top_kalman_drop``
     - lane 0's dump output held by the testbench over two spans of two epochs each, on a
       255-chip cut of the code at two periods per interval. The slot's buffer keeps the first
       dump of a span and drops the second, an interval's first dump in the first span and an
       ``interval_end`` dump in the second, and the buffered dump leaves at the span's end, after
       the epoch its set was meant for, so each span also gives two late epochs. The model
       predicts the drops from the single buffer entry per slot and the spans, which lie at least
       2,000 windows from every epoch, so the expected counts are exact, not bounds. The
       testbench compares every tracking and raw dump record (the ``dropped`` and ``late`` flags
       and the filter words among them), ``LATE_COUNT`` and ``DROP_COUNT``, the scheduler's
       ``LATE`` and ``MERGED`` and the engine's ``UPDATES``, ``FAILS``, ``ISOLATIONS`` and
       ``DIAG_A`` to ``DIAG_RATE``. The generator checks the load fields, the carrier phase
       replay and the filter program against the float64 filter
   * - ``top_acquisition``
     - an L1 search while channels 0 and 9 track, then channel 10 started from the search's
       record (see "Acquisition against the acquisition model")
   * - ``top_notch``
     - two L1 channels through a strong CW tone and a weaker one with both notches on (see
       "Notch filters against the block model")
   * - ``top_aiding_epoch``
     - entries stamped exactly at an epoch (set B), one window after (set A) and one window before
       (set B), a late entry, and the first activation of aiding with the words unchanged
   * - ``top_aiding_ahead``
     - entries stamped 0.5 ms ahead of three epochs and posted 0.1 ms before their stamps, on
       channel 0 alone and with all 16 channels running and aided, with channel 0's records
       identical between the runs
   * - ``top_aiding_periods``
     - a 4 ms code with an entry every 2 ms for three periods, each loaded at the first epoch at
       or after its stamp, with no reject
   * - ``top_aiding_garbage``
     - extreme rates, out-of-order and crowded stamps, a full queue met three times, far-future
       stamps and an entry taken before the first item on channel 2, with every other channel's
       records identical to a run without them
   * - ``top_aiding_accel``
     - L1 and L5 channels under 500 and 380 Hz/s ramps aided every millisecond, the rate word from
       the acceleration and the carrier words within one unit of the exact sum of the aiding terms
   * - ``top_handover``
     - an L1 channel handed over to L5 of the same satellite, the target's records, a hand-over
       disarmed by its source's reconfiguration and every reject of the hand-over unit except
       ``BUSY``
   * - ``top_handover_stop``
     - a hand-over disarmed by the stop of its source, a HANDOVER from the stopped source, and a
       second hand-over that transfers
   * - ``top_latch_epoch``
     - latches exactly at epochs, one of them a flip with reload NCO, a 0.25 ms schedule that PPS
       joins at every other latch, and a disable
   * - ``top_latch_start_stop``
     - latches at a start window, at the last sample before a final epoch and at a final epoch,
       with PPS latches every 0.1 ms
   * - ``top_latch_phase``
     - a latch every 2,000 windows for 8 ms on an aided ramp, a Kalman channel and a reload, each record's
       phase equal to the sum of the NCO increments since the start
   * - ``top_ring_wrap``
     - 16 channels with quarter-period codes into 4 KB rings, which wrap four times (tracking)
       and twice (raw dump) while the host drains them
   * - ``top_coalescing``
     - the count rule on the tracking ring, the timer rule on the raw dump ring and both on the
       event ring, with ``o_irq`` and ``IRQ_STATUS`` checked every cycle against the write responses
   * - ``top_pps_marks``
     - ``o_pps`` width and period in cycles, and a time mark after each rise whose ``TIME_MARK``
       event must carry the window and phase of the rise plus the mark's delay
   * - ``top_code_load``
     - CODE_LOAD of a 4,092-chip code from host memory, its ``CODE_LOADED`` event, and a channel
       tracking that memory code with BOC(1,1) and the CS25 secondary code from index 2, whose
       chip of 1 wipes off the first epoch
   * - ``top_overflow``
     - two bursts of L5 beats at one a cycle, the overflow count against a ledger of every L5 beat,
       the sticky status, ``IRQ_STATUS[18]`` and one ``ERROR`` event per episode
   * - ``top_credits``
     - raw dumps of 16 channels flooding ring 1 with 97% of B cycles stalled and twelve rejects
       waiting beside them, with no class sending more than its credit while a reject waits
   * - ``top_full_load``
     - the 16-lane build with all 128 channels in Kalman mode and aided (see "Full load")
   * - ``top_commit_rate``
     - channels 0 and 2 started, at setup and at run time, from banks whose composer ``CAR_RATE``
       was never written and whose lane ``CAR_RATE`` was, with every set A rate word equal to it,
       and an L5 hand-over target configured the same way that is armed and then disarmed by its
       source's reconfiguration. The generator checks that the same commands give two
       ``INCOMPLETE`` rejects and an ``HO_TARGET`` reject when the lane's write is not recorded
       as a write of the composer's word
   * - ``top_reload_generation``
     - two scalar channels at N = 4 and two Kalman channels at N = 2, each reconfigured by a
       commit C1 and stopped by a commit C2 taken after C1's completion and before the first
       update item of C1's generation, with opposite reload flags (C1 clear and C2 set, and the
       reverse). The loop state and the filter start of that item follow C1. The generator checks
       that the item's record differs under C2's flags, and that the filter starts only after a
       C1 with reload filter
   * - ``top_aiding_drop``
     - an aided channel on a 64-chip code at 4,096 windows a period, given four entries after its
       first epoch E1 and a fifth 800 windows after E2, which finds the queue full because the drop
       keeps every entry that arrived less than ``PERIOD + 128`` windows before. It runs alone and
       beside 15 channels started 5 to 33 windows earlier on the same period, with every write
       response held for 4,000 cycles, and its records must be identical in the two runs and equal
       to the model's. ``AID_TAKEN``, ``AID_LATE``, ``AID_ORDER``, ``AID_FULL`` and
       ``AID_NOT_RUNNING`` are read in both runs and ``AID_RECOMPOSED`` only in the first, because
       whether an entry needs a recomposition depends on the load. The generator checks that four
       entries are queued at the fifth's take and stay queued, and that the records equal those of
       a run without the fifth command
   * - ``top_aiding_activity``
     - the two runs of ``top_aiding_drop`` with channel 0 stopped so that E4 is its final epoch.
       Its commands arrive 1,500 windows before its start window T (``NOT_RUNNING``), 1,500 windows
       after T, 300 windows after E1 and after E3 (taken), and 300 windows after E4
       (``NOT_RUNNING``), so that in the loaded run three of them come before the composition of
       the item that they follow. The answers, the counters but ``AID_RECOMPOSED`` and channel 0's
       records must be the same in both runs and equal to the model's
   * - ``top_aiding_wait_drop``
     - the two runs of ``top_aiding_drop`` with entries w and x taken 2,500 windows after E1 and E2,
       y 100 windows after E3 and stamped 50 windows after it, and z 300 windows after E3. At z's
       take y is more than 128 windows old by stamp and by arrival, so a drop by those two ages
       would remove x, which is set A of the item of E3 that still waits in the loaded run. The
       drop keeps x, and channel 0's records must be the same in both runs and equal to the
       model's. The generator checks that x changes the set A carrier word of E3's record
   * - ``top_aiding_random_load``
     - three pairs of the two runs of ``top_aiding_drop``, each with a random stream for channel 0
       from a fixed seed: random stamps (ahead, late, crowded), spacing and count, a stop after E2
       or E3, a restart four periods after the final epoch, a command in each span where the
       channel does not run and before and after each first epoch, and a burst that fills the
       queue. Answers, counters but ``AID_RECOMPOSED`` and channel 0's records must be the same in
       both runs of a pair and equal to the model's
   * - ``top_cmd_after_aiding``
     - channel 0 of ``top_aiding_drop`` given four entries 300 windows after E1, and 4,170 windows
       later an AIDING command for the stopped channel 15 with one for channel 0 right behind it.
       The second is presented 128 cycles after the first, while the second entry's arrival is
       still 54 windows short of ``PERIOD + 128`` windows old, so the queue is full and it is
       refused with ``AID_FULL``. It runs alone and beside 14 channels whose epochs come 100 to
       126 windows before the pair
   * - ``top_commit_after_aiding``
     - channel 0's inactive bank rewritten 2,000 windows after E1, and 200 windows before E2 an
       AIDING command for channel 15 with an untimed COMMIT for channel 0 right behind it, which
       the lane takes before E2, so the flip is at E3 and ``COMMIT_DONE`` has the time of E4. It
       runs alone and beside 14 channels whose second epochs come 100 to 126 windows before the
       pair
   * - ``top_cmd_after_reject``
     - the commit of ``top_commit_after_aiding`` behind two commands that the decoder rejects (an
       unknown opcode and a channel that is not built), alone and beside 15 channels whose
       ``START_DONE`` events and first records come 100 to 128 windows before, and a burst of
       twelve such commands 100 windows after the other channels' second epochs. Every event of
       the model, each ``CMD_REJECT`` included, must be written, and ``RING_OVERFLOW`` of every
       ring must read 0
   * - ``top_aiding_answer_time``
     - entries e1, e2 and e3 of channel 0, and 4,400 windows later an AIDING command for channel 1,
       which runs in both runs and whose epoch is 80 windows before it, followed by c1 and c2 for
       channel 0. The queue holds e1 to c1 when c2 is taken. Two answers of 128 cycles make c2
       arrive after e2's stamp is 128 windows old, so the drop removes e1 and c2 is taken and
       becomes set A at E3. In the loaded run 14 channels have their epochs 102 to 128 windows
       before the chain, ahead of channel 1's. The generator checks that a composer answering in
       64 cycles would leave c2 refused
   * - ``top_errors_nonfinite``
     - COMMIT rejects with ``NONFINITE`` for +inf in ``E_OFFSET``, -inf in ``L_OFFSET``, a quiet
       NaN in ``P0_RATE`` and a signed signalling NaN in ``TS``, a start once the word is
       rewritten, a scalar bank with an infinity that starts, ``MODE`` ahead of ``NONFINITE``, a
       hand-over target refused for its bank, and a running Kalman channel refused a
       reconfiguration. ``CTX_REJECT_NONFINITE`` is read at the end, and the generator checks that
       the two tracking channels' records equal a run without the rejected commands
   * - ``top_code_load_timing``
     - a CODE_LOAD of 320 words into code-memory bank 0, followed in the ring by an untimed COMMIT
       that starts the probe, channel 0, on that code and by an AIDING for it, which finds it not
       yet running. In the second run 14 channels run codes 0, 1, 3, 4 and 5 of the same bank at
       just under half a chip per sample, so their refill reads use the bank during the load, and an
       acquisition search on code 0 starts 40 windows ahead of the load, so its replica reads the
       bank too. The probe's records, the ``CODE_LOADED`` time and the probe's answers must be the
       same in both runs. Channel 8 starts on
       the loaded code with a timed COMMIT after the load, and its records must equal the model's.
       The generator checks that channel 8's prompt stands 1.5 times above early and late, and that
       its records differ in a run without the load
   * - ``top_ctx_event_room``
     - write responses held 20,000 cycles in both runs. In the second run channels 1 to 7 start
       and are stopped, and channels 9 to 15 get four immediate stops each while the ``START_DONE``
       events of 1 to 7 wait, so 42 events of other channels wait in the context store, more than
       its queue of ``16·NUM_LANES`` entries would hold if the channels shared it. Channel 0 then
       gets an immediate stop and a timed start. Both must be accepted, and its records and
       events must be the same in both runs and equal to the model's. Every other event of the
       model must be written too, with one exception: the third or fourth stop of a channel of 9
       to 15 may find the channel's two places taken by the events of its first two stops, and a
       ``CMD_REJECT`` with reason ``BUSY`` may then stand for its ``STOP_DONE`` (``busy_stops``
       with ``stops_kept 2``). ``RING_OVERFLOW`` of every ring must read 0
   * - ``top_cmd_event_flood``
     - thirty commands with an unknown opcode or a channel that is not built, then an untimed
       COMMIT that starts the probe, channel 0. Write responses come at once in the first run and
       are held 20,000 cycles in the second. Thirty events fit in the command event queue, so the
       decoder does not wait, and the probe's start, seen in its records and in the time of its
       ``START_DONE``, must be the same in both runs. Every ``CMD_REJECT`` event must be written,
       and ``RING_OVERFLOW`` of every ring must read 0
   * - ``top_handover_event_wait``
     - channel 0 hands over to channel 9 at its second epoch W, and 300 windows later a HANDOVER
       from channel 1 to channel 10 follows. In the second run write responses are held 20,000
       cycles and 11 channels start with their first item 1,000 windows before W, so their events
       and records hold the event path when the hand-over's event is made. The second HANDOVER must
       be accepted in both runs, and the sources' records and events must be the same
   * - ``top_stop_flood_start``
     - channel 0 of ``top_aiding_drop``, with a PLL lock detector that locks at its first item,
       started at window 4,000 by a timed COMMIT and stopped by a COMMIT 2,000 windows after its
       first epoch E1 (window 8,096), so its events are ``START_DONE`` and ``LOCK`` at E1 and
       ``STOP_DONE`` at E3. Write responses are held exactly 4,000 cycles in both runs. In the
       second run the 15 other channels, never started, get three immediate stops each 150
       windows before E1, so the stops' events still wait when channel 0's ``START_DONE`` is made.
       Channel 0's records and events must be the same in both runs and equal to the model's.
       Every stop must give its ``STOP_DONE``, except that the third stop of a channel may find
       both of the channel's places taken and give a ``CMD_REJECT`` with reason ``BUSY`` instead
       (``busy_stops`` with ``stops_kept 2``). ``RING_OVERFLOW`` of every ring must read 0
   * - ``top_cmd_event_wait``
     - sixty-four commands with an unknown opcode or a channel that is not built, then an untimed
       COMMIT that starts the probe, channel 0, and a COMMIT that starts channel 8 at a not-before
       time 16,000 windows later. Write responses come at once in the first run and are held
       20,000 cycles in the second, in which the command event queue fills and the decoder waits.
       Every ``CMD_REJECT`` event must be written, with its ring index and reason, and
       ``RING_OVERFLOW`` of every ring must read 0. The probe must start and have tracking
       records, and its events are compared with the model's with their times masked. Channel 8's
       records and events must equal the model's in both runs

In ``top_cmd_after_aiding``, ``top_commit_after_aiding``, ``top_cmd_after_reject`` and
``top_aiding_answer_time`` the write responses are held for exactly 4,000 cycles in both runs and
no other channel of the memory stalls. Channel 0's records, answers, aiding counters and
``CMD_REJECT`` events (with channel 15's or channel 1's) must be equal to the model's in each run
and the same in both. Every other record and event of the model must be written too, and
``RING_OVERFLOW`` of every ring must read 0. The events are compared between the runs with their
time, which the model masks, and without the ring index, which counts the other channels' setup
commands. For that the host keeps its ring drains out of the 16 windows before each post
(``steady_posts``) and offers every register write with address and data together, so each doorbell
falls in the same cycle of its window in both runs. The model of these tests presents a command
only after the decoder has answered the one before it, an AIDING command 16 windows (128 cycles)
after its presentation, and the generator checks that the answers, counters and records stay the
same for doorbell delays of 1 to 6 windows and decoder costs of 0 to 2 windows per command. The
chain of ``top_aiding_answer_time`` keeps c1's and c2's takes 12 and 4 windows from the drop of e2,
so its model keeps a margin of 4 windows there in place of 32, and the range of delays stands for
the margin. Each generator also checks that channel 0's records change when the command under test
comes 1,104 windows (an AIDING command) or 888 windows (a COMMIT) later, as a decoder that waits
for the composer's output or the event path was seen to present it in the loaded run, and in
``top_aiding_answer_time`` when the chain comes 700 windows later or the composer answers in 64
cycles.

In ``top_aiding_activity``, ``top_aiding_wait_drop`` and ``top_aiding_random_load`` the model of
the loaded run composes channel 0's items 400 windows after their epochs, and the generator checks
that channel 0's answers, counters and records are the same with each item composed at its epoch
and 3,896 windows after it. ``AID_RECOMPOSED`` of the loaded run must lie between the counts of
the model at 3,896 and at 400 windows, and the generator checks that this span leaves out the
count of the run alone. A test therefore fails when a command that arrives less than 400 windows
after one of channel 0's epochs finds that epoch's item already composed in the loaded run, that
is when the load did not take effect as planned. A random stream is drawn again from the same seed
until it meets a stopped channel, a full queue, an out-of-order stamp and a late entry, and until
channel 0's answers, counters and records are the same at both delays. The second condition
leaves out streams in which ``AID_LATE`` follows the delay, which the specification allows when a
command taken before the first item's composition drops an entry that arrived before the first
epoch.

The tests of ``dv/tests/cases/top_cmd_timing.py`` check that a command's timing and answer do
not follow other channels or a held event path (interface specification, "Command ring", "Channel
commit protocol" and "Record rings"). Each runs its commands twice, and the second run adds the
load: other channels, write responses held 20,000 cycles (the ``b_delay`` setting of a run's
configuration), or both. A command that belongs to another channel only in the second run is a
NOP in the first, so every command keeps its ring index. The probe of ``top_code_load_timing`` and
``top_cmd_event_flood`` starts from an untimed COMMIT, and its start window follows the window in
which the lane takes the command, which the model does not give. Its tracking and raw dump
records are therefore compared between the two runs only, and its events with the model with
their times masked and between the runs as a sorted list (the ``compare_run_events`` key of a
run's configuration). These two tests run without random stalls on the read and write channels, send AXI4-Lite address and data together, and post the
probe's commands 200 windows after a drain of the rings starts, so the doorbell comes in the same
cycle of its window in both runs. The testbench checks that every command posted at run time
wrote ``CMD_TAIL`` in the same cycle from the players' start in both runs.

The probe of ``top_cmd_event_wait`` also starts from an untimed COMMIT, which the decoder may
present later in the held run, so its records are compared with neither the model nor the other
run. Channel 8 therefore starts behind it at a fixed not-before time. The block holds at least 43
of the rejects' events without a write response (32 in the command event queue, one in the merge,
two staged and eight in flight), and eight more leave with each round of responses, so in the
held run the decoder waits for at most three rounds of 20,000 cycles (7,500 windows). The
generator checks that twice that wait ends before channel 8's not-before time. The test does not
check that the decoder waited. In the records that ``make test-top_cmd_event_wait`` left in the
test folder on 2ddb1b5, the probe's ``START_DONE`` came 7,410 windows later in the held run than
in the free run.

A run's configuration can hold the write channel of the memory. ``aw_hold W C`` holds
``awready`` low and ``w_hold W C`` holds ``wready`` low for C cycles from the cycle in which the
players reach window W, and a run may hold several spans. ``aw_hold_every P C`` holds ``awready``
low for the first C cycles of every P cycles from the players' start to the end of the run. A hold
only lowers a ready, so no beat is dropped or reordered, and the random stalls draw the same
numbers as in a run without it. ``expect_reg_at W A V`` reads register A when the players reach
window W and expects V. In a run with a hold or with ``busy_stops``, the event ring's
``RING_OVERFLOW`` must read 0 unless the configuration names another count.

``busy_stops M`` names channels 0 to 31 (bit c for channel c) whose immediate stops may be refused
because the channel's own events fill its two places in the context store. Every COMMIT with enable
clear to such a channel that the model does not reject is a candidate. The event ring may then hold
a ``CMD_REJECT`` with reason ``BUSY``, the channel's number in its channel field and the command's
ring index in place of one of the channel's ``STOP_DONE`` events with time 0. Each candidate must
have exactly one of the two, and nothing else of the channel may differ from the model. With
``stops_kept N`` none of a channel's first N candidates may be refused, and at least N
``STOP_DONE`` events with time 0 must be written for the channel. The testbench prints the number
of refused stops. A key that the testbench does not know fails the run.

The tests of ``dv/tests/cases/top_event_hold.py`` check that no event is lost on its way to the
ring writer while ``awready`` or ``wready`` is held (interface specification, "Record rings",
"Command ring" and "Channel commit protocol"). Every event of the model must be written and every
ring's ``RING_OVERFLOW`` must read 0. The rejected commands carry channel field 20, which the
two-lane build does not have, and take turns between the unknown opcode ``0xD0`` (``OPCODE``) and
a COMMIT to that channel (``CHANNEL``). The immediate stops are allowed ``busy_stops`` with
``stops_kept 2``, because a channel's first two events find both of its places free.

.. list-table:: Tests of events under a held write channel
   :header-rows: 1

   * - Test
     - What it shows
   * - ``top_hold_stops``
     - no channel runs, and 64 immediate stops, four rounds over the 16 channels, are posted at
       once while ``awready`` is held for 12,000 cycles. ``CMD_HEAD`` is read 1,200 windows after
       the post, inside the hold, and must have passed the last command
   * - ``top_hold_mixed``
     - 40 rejected commands, then 20 turns of a rejected command, an immediate stop of channel 3,
       6, 9, 12 or 15 (four each) and a CFG_WRITE to a stopped channel, all posted at once.
       ``awready`` is held for 4,000 cycles from 16 windows before the post and again for 12,000
       cycles from six windows after the first hold ends. The first 40 rejects are more than the
       command event queue holds, so the decoder must wait for it
   * - ``top_hold_wready``
     - the commands and holds of ``top_hold_mixed`` with ``wready`` held in place of ``awready``
   * - ``top_hold_commit_rate``
     - the scenario of ``top_commit_rate`` with ``awready`` held for 3,000 cycles in every 8,000.
       The third hold starts with two immediate stops of each of the 12 channels that the scenario
       leaves stopped and 40 rejected commands, while the scenario's ``START_DONE`` events are
       made. Every tracking, raw dump and event record of the model must be written. The generator
       checks that the added commands change no other record of the scenario

On f4130d5, whose event queues still dropped what they could not hold, ``make test-<name>`` of
each of these tests failed in both simulators on missing events, with the event ring's
``RING_OVERFLOW`` equal to the number missing: 44 of 64 events in ``top_hold_stops``, 28 and 29 of
80 in ``top_hold_mixed`` and ``top_hold_wready``, and 14 of 69 in ``top_hold_commit_rate``, among
them the ``START_DONE`` events of channels 0 and 1. On 995243a all four pass in both simulators,
and the context store refused 28, 4 and 1 immediate stops with ``BUSY`` in ``top_hold_stops``,
``top_hold_mixed`` and ``top_hold_wready``.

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

Spans of the top-level tests
----------------------------

A top-level run costs in proportion to its span, the ``--ms`` of its generator, at 600,000
cycles per millisecond. A span needs to reach the last event that the test checks (a record's
epoch, a command, a PPS pulse) and then leave room for the drain. We leave at least 0.1 ms after
that event for channels in the scalar loops and 0.2 ms for Kalman or aided channels, as the Kalman
tests already did, ahead of the testbench's 20,000 settling cycles, and cut the tests below to
that length in steps of 0.1 ms. A cut test draws its noise for its former span
(``--noise-ms``), because the generator draws the I noise of the whole span ahead of the Q noise.
Its sample files are therefore the first part of the former ones, and its commands, configuration
and expected records are the same bytes, which we compared with the former generator's output for
every test in the table.

.. list-table:: Cut spans
   :header-rows: 1

   * - Tests
     - Span (ms)
     - Last checked event
   * - ``top_one_channel``, ``top_conditioning``, ``top_dynamics``, ``top_all_channels``,
       ``top_reset``, ``top_overflow``, ``top_errors_commit``, ``top_errors_nonfinite``,
       ``top_errors_param``
     - 2.5 to 2.1
     - records of the epoch at window 150,256 (2.003 ms)
   * - ``top_errors_acq``, ``top_reset_burst``, ``top_reset_fetch``, ``top_reset_acq``,
       ``top_reset_filter``
     - 2.6 to 2.1
     - records of the epoch at 2.003 ms
   * - ``top_errors``
     - 3.0 to 2.4
     - the busy-staging commands, posted up to window 170,400 (2.272 ms)
   * - ``top_pps_marks``, ``top_mark_missed``
     - 2.5 to 2.4
     - the seventh PPS pulse at window 170,000 and its time mark
   * - ``top_coalescing``, ``top_ring_wrap``, ``top_credits``
     - 2.5 to 2.4
     - records of the quarter-period epoch at 2.256 ms
   * - ``top_isolation``
     - 3.2 to 3.1
     - records at 3.003 ms
   * - ``top_code_load``
     - 4.5 to 4.1
     - records of the 4 ms code at 4.003 ms
   * - ``top_pull_in``
     - 5.2 to 5.1
     - records at 5.003 ms
   * - ``top_handover``
     - 5.3 to 5.2
     - the rejects of the commands posted up to window 381,056 (5.081 ms)
   * - ``top_kalman_switch``, ``top_kalman_isolation``, ``top_kalman_isolation_base``
     - 7.5 to 7.2
     - records at 7.003 ms
   * - ``top_aiding_periods``
     - 12.3 to 12.2
     - records at 12.003 ms

The other two-lane tests keep their spans, because a cut of 0.1 ms would leave less than that
room after their last checked record, latch or hand-over event (``top_latch_phase`` has a
measurement record at 8.187 ms of 8.2). ``top_notch`` and ``top_notch_l5`` end with the notches
still moving towards their tones, and the generator checks the notch frequencies and the
testbench the L5 notch registers at the end of the run, so a shorter span would check other
values. ``top_acquisition`` starts channel 10 at run time from the search's record, and its
latest start gives records up to 3.553 ms of 3.8. The 47 two-lane tests now hold 187.0 ms of
signal, against 195.9 ms before. Every cut test passed in both simulators with
``make test-NAME`` after the cut, ``top_aiding_periods`` in Verilator with 491 s of CPU time and
499 s of wall time on the shared machine.

``top_commit_rate``, ``top_reload_generation`` and ``top_aiding_drop`` run codes cut to 64
chips, so their spans are 0.12, 0.4 and 0.29 ms. Their last records are at windows 8,596, 28,928
and 20,385, from 404 to 1,365 windows before the end, and they drain in the testbench's settling
cycles, not in 0.1 ms of signal. Every expected record of the three tests arrived in both
simulators with ``make test-NAME`` on the RTL of c957486, also under the 4,000-cycle response
delay of ``top_aiding_drop``. ``top_aiding_activity`` and ``top_aiding_wait_drop`` run the same
code over 0.29 ms, and ``top_aiding_random_load`` over 0.55 ms in each of its six runs, whose
last records of channel 0 are at window 40,864. The four tests of commands behind a wait run it
over 0.29 ms too, and their last checked records and ``COMMIT_DONE`` events are those of E4 at
window 20,385. ``top_stop_flood_start`` stops its channel at E3, and its last checked records and
``STOP_DONE`` event are those of E3 at window 16,289, so it runs over 0.23 ms.

Full load
---------

``top_full_load`` runs the default build (16 lanes) with every one of its 128 channels in Kalman
mode, aided and tracking at 1 ms. In every lane, slots 0 to 4 track GPS L1 C/A from the Gold
generator, slot 5 a 1,023-chip BOC(1,1) pilot with the CS25 secondary code from code memory (the
first 1,023 chips of the lane's stand-in E1 code, loaded by ``CODE_LOAD``) and slots 6 and 7 L5 I
or Q. Every channel starts at the same window, so all 128 channels dump within a few windows of
each other every millisecond, which is the worst case for the update path. Each channel gets an
aiding entry every code period from its first item on. Acquisition searches of 12 bins run back
to back from the enable of the bands, each posted 1,000 windows after the model's end of the one
before, so that a search is in progress at every epoch and the FFT passes of a search run
during each epoch's record burst. A PPS latch falls in the first burst and a LATCH command's
latch in the second. A quarter of the channels write raw dumps, 30% of write responses are
stalled and the other AXI4 channels are stalled in 20% of cycles. The block model runs all 128
channels, so every record of every channel is compared, not a sample.

The span is 2.3 ms, two epochs of every channel. The second epoch's items are the first to load
an aiding entry, and its records must leave before the run ends, 2,500 windows after the stream,
so the span leaves about 0.1 ms after the worst record. The generator checks in the model that
every channel has one record per epoch in Kalman mode with no late, dropped or merged item, that
a search is in progress at each epoch, that every aiding entry is taken and that both latches
are written.

The ports do not show the cycle at which a lane loads a pending update, so the testbench times
the tracking record instead, which the composer writes after the update. A record is complete at
the write response of the burst with its last beat. Its latency is counted from the acceptance of
the stream beat of the period's last sample (stream sample ``E − 2`` for epoch time ``E``), which
the dump cannot precede, and the record must be complete before the beat of the last sample of
the channel's next period is accepted. For the last epoch that beat lies past the stream, and the
monitor counts eight cycles a window from the last beat. The testbench also requires every
tracking record's ``late``, ``dropped``, ``sched_late`` and ``sched_dropped`` flags clear, every
channel's ``LATE_COUNT`` and ``DROP_COUNT`` zero, the scheduler's ``LATE`` and ``MERGED`` zero and
every ``RING_OVERFLOW`` zero, and it prints the scheduler's ``MAX_LATENCY`` and the dump queue's
high water mark.

.. list-table:: Full-load figures
   :header-rows: 1

   * - Target
     - Span
     - Worst latency
     - Share of the 1 ms code period
     - ``MAX_LATENCY``
   * - ``make test-top_full_load``
     - 2.3 ms
     - 136,226 cycles
     - 0.227
     - 135,863 cycles
   * - ``make test-top_full_load_long``
     - 9.5 ms
     - not run in this release
     - not run
     - not run

Both simulators give the same figures. The worst record belongs to the first epoch (epoch time
75,257), at which every filter also starts, and the dump queue reaches its 16 entries.

``make test-top_full_load_long`` runs the same scenario over 9.5 ms, nine epochs with the eighth
search still in progress at the ninth, and is not in the CI list. It sets its own limit of an
hour.

Test plan for the units still to come
-------------------------------------

These cases come from the design review. Their rules are fixed in the interface specification, and
each becomes a test when its unit lands.

* E1 acquisition: the same code starting in each of the four blocks of the 4 ms period. The
  reported quarter sums must tell the four alignments apart.

