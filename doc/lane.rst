Correlator lane
===============

A lane (``yf_corr_lane``) serves eight channel slots with one pipeline. Each window of eight cycles
brings one sample per band, and the lane reads slot ``s`` in the strobe cycle plus ``s``. The slot's
whole state (NCOs, chip window, code source, counters, flags and the six accumulators) is one ring
word in an eight-word one-read one-write RAM behind the RAM wrapper. Stage 0 issues the read, stages
1 to 6 work on the word as it moves down the pipeline, and stage 7 writes it back. The next read of
the same slot comes eight or more cycles later, so no bypass is needed.

The dump buffer RAM holds two entries per slot (16 words). The second entry takes only a final
dump that finds the first one full, and the round-robin output reads it after the first. A slot
writes no dump after its final dump until the stop has completed and the channel is started again,
so the second entry is always free when a final dump needs it.

A handful of per-slot items live outside the ring word because they are written by inputs at any
time: the two parameter banks, the pending update, the pending commit, the two code-memory words
and the dump buffer. The pipeline samples them at fixed stages, which sets the timing in the table
further down.

The parameter banks (``u_slots.prm_r``, 6,656 bits a lane) stay in flip-flops, an exception to the
rule that arrays over 4,096 bits go into macros. Every cycle reads the active bank of one slot and
the inactive bank of another, 416 bits each, and CFG_WRITE writes single 32-bit words. The
platform's macros have neither a second read port nor a write mask, so they cannot serve either
access.

Pipeline
--------

We keep every stage to one 32-bit add or compare on its longest path. The 64-bit phase and
frequency additions are split over stages 1 and 2 with the carries registered between them, and the
phase step loaded at an epoch is split over stages 4 and 5. The stamp and not-before compares in
stage 3 are 64 bits wide and are made as two 32-bit compares side by side.

Synthesis builds plain sums as ripple adders, so a 32-bit sum takes most of a cycle. Every 32-bit
NCO sum is therefore written as a carry-select adder (``add_split`` in ``yf_corr_lane_pkg``), and
each accumulator sum is split the same way at half of ``ACC_WIDTH``. The ring word reaches stage 1
about 220 ps after the clock edge, which left no room for a ripple adder behind it.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 0
     - ring RAM read, capture of both band samples and the window time, active bank select and
       decode for stage 1 (the generation comes from the per-slot register ``gen_r``), the slot's
       ring-written bit for stage 1
   * - 1
     - band select, carrier table and wipe-off, the five tap phases and their
       chips from the window, BOC and noise signs, low halves of phase + F, fraction + R,
       chip fraction + C and window time + 1
   * - 2
     - high halves with the carries, chip index step and epoch detect, each accumulator's term
       (the wiped sample, negated or 0 by its tap, 0 for a stopped slot), inactive bank select and
       decode for stage 3, the slot's pending update and commit registers for stage 3
   * - 3
     - accumulator adds without a clamp, dump assembly and choice of the dump buffer entry, pending
       update and commit sampled and matched, stamp and not-before compares, word set chosen,
       hand-over source and start compares
   * - 4
     - clamp of the sums and the saturation flag, epoch steps (word load, late, flags, framing,
       flip, deciding epoch), start preparation
       and start, hand-over start, code source step and window shift, noise sequence, low half of
       phase + step, hand-over bus registered, dump buffer write
   * - 5
     - high half of phase + step, secondary index reduction (first five steps), code source and
       window from ``yf_code_src``
   * - 6
     - secondary index reduction (last four steps)
   * - 7
     - ring RAM write

Stages 1 to 4 never index a per-slot register by the slot of their own pass, because those
multiplexers, with the slot's fan-out, were the longest paths in synthesis. Each stage takes such
values from a register loaded one stage earlier:

* The active bank decoded in stage 0 moves down with the pass, since the active bank is never
  written.
* The inactive bank is selected in stage 2 and moves on to stage 4. It is written only before the
  COMMIT that makes the lane use it, and never while the staging is busy, so a pass that sees the
  commit in stage 3 read it after the last write. Assertions compare both banks with the bank
  words wherever a pass uses them.
* The pending update, the commit and their flags are registered in stage 2 as they stand after
  that cycle, with a write of that cycle included. Stage 3 therefore sees exactly what it saw when
  it read the slot registers itself, and the load cycle rules below hold unchanged.
* The dump is written into its buffer in stage 4, with the sums clamped in stage 4, so the adds of
  stage 3 do not run into the buffer RAM's input. Stage 3 still chooses the entry, so drops are
  decided and counted as before.
* Stage 4 adds the loaded phase step to the phase as it leaves stage 3 and picks the start value
  or the sum afterwards, so the start and load selects stay off the carry chain.
* Stage 3 only adds each accumulator's term, and stage 4 clamps the sum and sets ``sat``. A sum is
  out of range when its two top bits differ, because no term exceeds 32 in magnitude. With the
  add, clamp and flag in stage 3, that stage was the latest path of the block on f92a15f.

After a flip the secondary index is ``(sec + 1) mod L`` for the new length ``L``, and after a
hand-over start ``(s0 + m) mod L``, which is below 512. We compute both by restoring subtraction of
``L·2^b`` for ``b`` from 8 down to 0, spread over stages 5 and 6, so no divider is needed.

Modules
-------

The lane is split at its pipeline boundaries. The sums travel beside the pass record in
``yf_corr_lane_acc``, with a register for each stage, and join the slot state again at the ring
write.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``yf_corr_lane``
     - window counter, ring RAM, stages 1 to 3, 5 and 6, dump assembly and the dump buffer
   * - ``yf_corr_lane_slots``
     - parameter banks, the per-slot registers outside the ring word, the banks decoded a stage
       early and the slot registers copied for stage 3
   * - ``yf_corr_lane_stage4``
     - stage 4, the code source (``yf_code_src``) and the hand-over bus registers
   * - ``yf_corr_lane_acc``
     - the twelve accumulators from the ring read to the write-back, with their terms, adds and
       clamps
   * - ``yf_corr_lane_snap``
     - measurement snapshots and the ``cn0`` registers
   * - ``yf_corr_lane_pkg``
     - the pass record and ``add_split``
   * - ``yf_corr_dump_buf``
     - the two dump entries per slot and the round-robin output

Code source and chip window
---------------------------

The window holds chips ``k−2`` to ``k+5`` with a valid bit each, so taps at up to two chips either
side always find their chip. The code source sits one chip further ahead (``k+6``) and advances
with every chip step, which is at most one per sample.

* ``yf_code_src`` steps the source in stage 4 and returns the new source state and window to stage
  5.
* The Gold source (``yf_gold_gen``) keeps both generator states and reload counts in the ring word.
  It reloads both generators when its own chip index reaches the end of a period.
* The memory source keeps a pointer (entry, bit, word of the period) in the ring word and three
  32-chip words per slot in ``yf_mem_code_src``. When the pointer moves onto the next entry, the
  entry it leaves is refilled with the word two ahead. The words after the last word of a period
  are words 0 and 1 of the next period's code. A code of one word (32 chips or fewer) stays on its
  entry and is not refilled.
* Any two words in a row hold at least 33 chips, so a refill has at least 33 windows before its
  word is needed, also when the last word of a period holds a single chip.
* At a start, the windows between taking the commit and the start time fill the window. The
  first pass loads the source from the new bank (and requests the first three words of a memory
  code). A Gold code shifts chips 0 to 5 in over the next six passes, and a memory code shifts all
  six from its first word in the first pass that finds the word present. Positions ``k−2`` and
  ``k−1`` stay invalid and give 0.
* At a flip the new code starts at chip 0 of the period after the flip epoch. The flip is decided
  one period earlier, so the source switches to the new bank when its own lookahead crosses the
  period end. Early taps (positive offsets) just before the flip therefore read the new code's first
  chips, and late taps just after it read the old code's last chips. A stop does not switch the
  source.
* A switch from the Gold source to a memory code requests the new code's first three words at the
  deciding epoch. A flip between memory codes requests again, from the new code, the buffered
  words that lie past the end of the final period.

Load and commit timing
----------------------

Cycle ``t0`` is the strobe of the window whose sample ends the period of slot ``s``, that is the
window in which the slot reaches its epoch.

.. list-table::
   :header-rows: 1

   * - Event
     - Cycle
     - Rule
   * - slot ``s`` read from the ring
     - ``t0 + s``
     - stage 0
   * - load cycle of slot ``s``
     - ``t0 + s + 3``
     - the pending update and the commit are sampled
   * - pending update counts for this epoch
     - at or before ``t0 + s + 2``
     - a write in the load cycle is not seen, so the epoch is late and the update is discarded at
       the next epoch as stale
   * - commit counts for a deciding epoch
     - at or before ``t0 + s + 2``
     - a commit taken in the load cycle moves the flip to the next interval end
   * - dump buffer entry chosen
     - ``t0 + s + 3``
     - a buffer that is read out in that cycle takes the dump
   * - dump written into the buffer
     - ``t0 + s + 4``
     - the sums are clamped in stage 4
   * - earliest ``o_dump_valid``
     - ``t0 + s + 6``
     - one cycle for the round-robin pick and one for the buffer RAM read
   * - ring write-back
     - ``t0 + s + 7``
     - stage 7
   * - start window, untimed commit
     - window ``W + 8``, or ``W + 64`` for a memory code
     - ``W`` is ``i_window_time`` in the cycle the lane takes the commit
   * - start window, timed commit
     - the larger of the untimed start window and the not-before time
     - the first sample processed is that window's

Slots 5 to 7 have their load cycles after the window's eight cycles. With back-to-back windows they
fall in the first cycles of the next window.

A window's receiver time counts the window itself, so a commit that arrives while
``i_window_time`` shows ``W``, during that window or while the next one waits, is taken at ``W``.
The pass of window ``W + 7`` (``W + 63`` for a memory code) starts the slot, so its write-back
holds the loaded NCOs when the start window is read. The lane keeps the low seven bits of ``W``
per slot and compares them with each pass's window time, so the count needs no counter of its own.
Six bits would not do. With back-to-back windows, slot 6 in the first cycle of window ``W`` and
slot 7 in its first two cycles can take a commit before their pass of window ``W − 1`` reaches
stage 3. That pass is one window older than the take, and in six bits its difference of −1 would
equal 63, the start pass of a memory code. The assertions ``a_start_not_early`` and
``a_start_untimed_on_time`` compare every start with the whole receiver time of the take.

Load report
-----------

The interval's load report (``valid``, ``first``, ``seq``) is a field of the ring word. Stage 3
puts it into the dump: the stored report when it is valid, and otherwise the load of this epoch,
whose ``first`` is the stored ``first``. While the stored report is not valid, its ``first`` bit
marks that no epoch has passed since it was cleared, and the dump shows it as 0. Stage 4 writes
the dump's report back, or clears the report to ``first`` set at a start, at a flip and at an
``interval_end`` epoch whose dump the buffer accepted. A dropped ``interval_end`` dump leaves the
report in place, so the next delivered ``interval_end`` dump still names the first load since the
last one that the filter saw.

Hand-over
---------

The hand-over unit (``yf_corr_handover``) sits in the array beside the lanes. It shows every lane
the armed source and the earliest transfer time. The source's lane compares them in stage 3 and,
at the transfer epoch or at a flip of the source, registers the words of stage 4 onto the bus. The
unit derives the target's words in six cycles and holds them, with the target's start time
``W + 2``, until the target's lane reports the start.

The target's commit comes from the context store as a start timed for ``2^64 − 1``, so the lane
prepares it like any start and never starts it on time. In its stage 3 the target's slot compares
its epoch time with the start time, and stage 4 starts it with the words from the unit in place of
the bank's frequency, code rate and fraction. A release clears the pending commit and marks the
slot, and its next pass forgets the prepared code window, so a later start loads its source again.

Measurement latch
-----------------

The timebase marks a latched window with ``i_latch`` beside its strobe. In stage 1 of every pass
of that window, the lane copies chip index, chip fraction, carrier phase, frequency word and
generation of a running slot straight from the ring RAM's read data, before the stage adds the
sample, together with the slot's ``cn0``. The copies go into eight snapshot entries, one per slot,
that stand apart from the pipeline, so a latch changes no ring word and no dump.

``cn0`` is a 16-bit register per slot outside the ring word. Stage 3 writes it with the pending
update's ``cn0`` when the epoch loads set A or B, and stage 4 clears it at a start. Both writes land
at least four cycles before the slot's next read.

The lane offers its lowest full entry on ``o_snap_*`` and pulses ``o_snap_done`` nine cycles after
the strobe, when slot 7 has been copied. The collector in the array (``yf_corr_latch``) waits for
that pulse and then drains lane by lane. The timebase never latches while the collector is busy,
and an assertion checks that no entry is written while it is still full.

The collector registers its pick of the lowest lane with a snapshot, and takes the picked lane's
entry one cycle later. The registered pick is never stale when it is used, because a record takes
four beats, and a lane shows its next entry in the cycle after a take. The first pick is made in
the cycle of the done pulse, when every lane shows its first entry. So the select costs no cycle,
and the first record is still offered 11 cycles after the latched window's strobe.

Choices where the specification is silent
-----------------------------------------

* The flip epoch of a stop is never late, because no dump follows it.
* At a flip with reload NCO, the frequency fraction is cleared and no phase step is added.
* A flip clears the pending update, whatever its target, so nothing from before a stop can load
  after a restart.
* After a flip, period and block restart at 0. The first-period, first-block and first-index
  fields of the new bank are used only at a start.
* An update is stale when its target is before the epoch in 16-bit modular order.
* The late and drop counters saturate at 65,535 and are not cleared by a start.
* A stop leaves the source on the old code, so the early taps at the end of the final period read
  the old code's chips 0 and 1.

Limits
------

* Codes shorter than eight chips cannot switch code at a flip, because the lookahead has already
  crossed the period end when the flip is decided. An assertion checks the source generation.
* A refill of a running memory code has at least 33 windows (264 cycles), more than ``CM_LATENCY``
  of 2 plus the worst-case arbitration of 128 cycles.
* A memory-code start reads its three words one after the other. Each read waits at most
  ``8·NUM_LANES`` cycles for its grant, and the request, the response latency of 2 and the buffer
  write add 4, so all three are present 396 cycles after the first pass at 16 lanes. The start
  pass comes at least 62 windows (496 cycles) after the first pass, whatever the other slots do.
* A hand-over target on a memory code needs the same 64 windows between its commit and its start
  for its three words, while the hand-over unit may start it eight windows after arming. The
  assertions ``a_ho_start_window`` and ``a_prefill_done`` then fail. No test runs a memory-code
  target.
* A flip to a memory code asks for the new code's first word at the deciding epoch. The source
  shifts in the new chip 0 when the chip index reaches ``L − 5`` of the old code's ``L`` chips, at
  least ``8·(L − 5)`` cycles later, and the word needs 3 cycles for an in-flight read that it
  replaces plus 132 cycles. So the old code must be at least 22 chips long. The new code's next two
  words are needed 32 chips later or more.

Verification
------------

The testbench ``dv/tb/corr/tb_corr_lane.sv`` runs in two modes. With ``+vectors`` it reads
``stim.txt`` and ``expect.txt`` written by the reference model's ``lane_cases.py``. Otherwise it
builds a directed scenario and computes the expected dumps with its own behavioral slot model
(``dv/tb/corr/tb_corr_model_pkg.sv``), which follows the specification's sample and epoch rules one
window at a time and knows nothing of the pipeline. A composer in the testbench writes pending
updates from the model's dumps. Both modes compare every field of every dump, and the late and drop
counters at the end, except that the reference model's vectors do not carry the ``loaded`` and
``stepped`` flags or the load report, which only the testbench model checks. Each scenario also sets a floor on the flags it must see, so that its corner
case is not skipped silently.

.. list-table::
   :header-rows: 1

   * - Test
     - Content
   * - ``lane_gold_ca``
     - C/A PRN 1 to 32 in four batches with start and stop, first ten chips of each PRN against
       the C/A code table
   * - ``lane_l5``
     - L5 codes (13-stage generators, XA reload at 8,190) on the L5 band beside C/A on L1
   * - ``lane_mem``, ``lane_mem_busy``
     - memory codes of 31 to 10,230 chips and one with BOC, and on four slots seven rounds of
       codes of 1 to 111 chips with start and stop, among them every last-word fill of 1 to 15
       chips. The second runs with a grant busy 60 % of the time.
   * - ``lane_mem_flip``
     - flips to memory codes from memory codes of 22 to 40 chips and from a Gold code of 22 chips,
       and back, at nearly one chip per sample, with every code-memory request granted after
       127 cycles of waiting, one cycle less than the worst case at 16 lanes
   * - ``lane_taps_boc``
     - tap offsets from −512 to +511, BOC on half the slots
   * - ``lane_sat``
     - saturation at ``ACC_WIDTH`` 20
   * - ``lane_frame``, ``lane_frame_w20``, ``lane_frame_w32``
     - N, M, secondary length and first counters at ``ACC_WIDTH`` 24, 20 and 32
   * - ``lane_commit``, ``lane_commit_gaps``
     - mid-interval, timed and reload commits, code changes between sources, stop and restart,
       the second with random gaps between windows
   * - ``lane_stamp``
     - set B stamped exactly at, one window after and one before the epoch time
   * - ``lane_load_cycle``
     - updates and commits in the load cycle and one cycle earlier
   * - ``lane_start_phase``
     - untimed starts taken in each of the eight cycles of a window by every slot, for memory codes
       and for the Gold source, and timed starts with the not-before time before and after the
       earliest start window. Every window before a start commit follows the one before it
       directly. Each start window is compared with ``W + 64`` or ``W + 8`` (or the not-before
       time) from the window in which the testbench drove the commit, and the test needs all 128
       pairs of slot and cycle for both sources to start on time.
   * - ``lane_drop``
     - dump buffers held full with ``i_dump_ready`` low
   * - ``lane_load_report``
     - intervals of 1 to 8 periods (``N`` up to 5, ``M`` up to 3) in which the composer sends one,
       two or three sets in a row after their epochs, at the start of every third to sixth
       interval, while the dump buffers are held full for 100 to 160 windows at a time. The test
       needs at least 4 intervals whose first dump was dropped after loading a set, 20 whose first
       load was at the first epoch, 5 each at the second, third and fourth, and 5 with no load.
       It also needs 3 delivered interval ends at ``K = 1`` and 3 above whose report names a
       load made before a dropped ``interval_end`` dump.
   * - ``lane_stop_held``
     - six stops whose flip epochs fall while ``i_dump_ready`` is low, then three restarts. Every
       final dump must arrive after the buffered dump.
   * - ``lane_latch_commit``, ``lane_latch_gaps``, ``lane_latch_gold``
     - latches every few windows and at epoch times and start windows, on the ``commit``
       scenario (the second with gaps) and on ``gold_ca``. Every snapshot is compared with the
       slot model's state before the latched window's sample, and the dumps are checked as
       before.

The hand-over testbench ``dv/tb/corr/tb_corr_handover.sv`` runs two real lanes, the hand-over
unit and the context store against the slot model, which it starts at ``W + 2`` with target words
that the testbench derives from the model's source by the rules of "L5 hand-over". Every dump of
every channel is compared, so the source and the other running channels are checked for isolation
as well. The testbench plays the decoder and the composer, completes commits at the first dump of
a new generation and holds the event stream at random.

.. list-table::
   :header-rows: 1

   * - Test
     - Content
   * - ``handover_transfer``, ``handover_transfer_gaps``
     - source slot 7 to target slot 0 of the other lane, then slot 3 to slot 7 with the largest
       offset and a target frame, the second with random gaps between windows
   * - ``handover_reject``
     - ``HO_SOURCE`` for a stopped source and a source with busy staging, ``HO_TARGET`` for a
       running target, a busy target and a target equal to the source, ``RANGE``, and
       ``HO_ARMED`` for a second hand-over while one is armed
   * - ``handover_stop``, ``handover_reconfig``
     - the source stops or is reconfigured before the transfer, the target is released, a new
       hand-over of that target transfers, and a released target starts with COMMIT
   * - ``handover_e1``
     - bit 8 with a source frame of N 20 and M 5, a target secondary code of 37 and then of 1,
       ``HO_RATIO`` and both IFs changed
   * - ``handover_now``
     - a not-before time in the past, so the ``A + 8`` bound decides

The test ``handover_unit`` drives the hand-over unit alone with 400 random hand-overs, a quarter
of them disarmed, edge values of the words and registers, and answers of the context store given
by the testbench. It compares the target's words with a plain 64-bit computation of the rules,
checks that they are out within six cycles of the bus, and requires both outcomes of the carry
from the low half of the product at least 20 times.
