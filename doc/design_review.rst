Design review
=============

The plan was reviewed before design work by reviewers who had only the requirements and the
plan. Each finding below has the case that broke the plan, its fix, and the test or run that
covers it now. A second set of cases, found later by reading the plan, is in the second table.

Findings of the first review
----------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A stopped channel can never be restarted, because staging was released only by a
       new-generation update that a stop never produces.
     - serious
     - A stop flips at an interval end like every commit, the flip dump is final, and the composer
       completes the stop on that item.
     - ``ctx_restart``, ``composer_commit``, ``lane_model_stop_restart_w24``
   * - An update computed under the old configuration is loaded after a commit, so a channel
       moved to a new PRN and Doppler runs 5 kHz off for one epoch.
     - serious
     - Pending updates carry generation and target epoch, and the lane discards a mismatch.
     - ``lane_model_gen_discard_w24``, ``lane_commit``
   * - The FMA latency exceeds the barrel turn of an eight-thread Kalman engine.
     - serious
     - 16 threads, one padded write-back latency, an assertion on it.
     - ``kf_isa_chain``, ``kf_isa_divide`` with the write-back assertions on
   * - One pending aiding entry loses aiding that was due.
     - serious
     - A four-entry aiding queue in stamp order, rejects for order and full.
     - ``composer_aid_exact``, ``composer_aid_two``, ``composer_aid_reject``,
       ``top_aiding_periods``, ``lane_stamp``, ``lane_model_aid_stamp_w24``
   * - Aiding reached the NCO only once per interval and the carrier could not ramp.
     - serious
     - The composer runs at every epoch, and the lane has a frequency-rate word and two word sets.
     - ``lane_model_rate_w24``, ``composer_rate``, ``top_aiding_accel``
   * - A mode change or the first aiding stepped the carrier.
     - serious
     - One word formula for both modes, with the base captured so that the word is continuous.
     - ``composer_start``, ``composer_kalman_switch``, ``top_kalman_switch``,
       ``composer_aid_first``
   * - Normalization by code periods broke R20/M.
     - serious
     - Normalize by the interval's sample count, which every update item carries.
     - ``integ_random``, ``integ_model`` check the sample count, ``kf_filter_intervals`` runs
       M = 1 to 5 with ``R = R20·0.02/T``
   * - A commit landed in the middle of an integration interval.
     - serious
     - The lane owns the framing and flips only at an interval end, decided one code period
       ahead.
     - ``lane_model_commit_mid_w24``, ``lane_commit``
   * - The Kalman feedback delay double-counted corrections.
     - serious
     - The correction is a known control input predicted to its load epoch.
     - ``kf_filter_accuracy``, ``kf_filter_intervals``, ``top_kalman_pull_in``
   * - 32-bit NCO quantization left a code-phase drift of 0.87 chip over 1,000 updates.
     - serious
     - The composer keeps 48-bit words and carries the rounding residue, and the filter subtracts
       its steps after quantization.
     - ``composer_residue``, ``kf_filter_accuracy``
   * - The host could not choose the hand-over epoch.
     - serious
     - Hand-over takes a not-before time and transfers the epoch counter.
     - ``handover_transfer``, ``handover_now``
   * - Raw-dump records burst faster than the AXI master.
     - serious
     - A full staging FIFO holds its producer, and only a full ring drops.
     - ``host_backpressure``, ``top_all_channels``
   * - Two hand-over sources drove the bus in one window.
     - minor
     - One hand-over armed at a time.
     - ``handover_reject``
   * - False late flags on 19 of every 20 epochs with N·M above 1.
     - minor
     - Words are composed for every epoch and tagged with the target epoch.
     - ``lane_model_framing_w24``, ``top_one_channel``
   * - Acquisition on single-port RAMs ran at half rate.
     - minor
     - Parity banks or double-width words. The sum RAM holds even and odd code phases in two
       banks (``doc/acquisition.rst``).
     - ``acq_engine_gold``, ``acq_search`` (one search per 4096·(N·B + 3) + 78 cycles)
   * - A second commit toggled the generation back.
     - minor
     - A commit is rejected while staging is busy.
     - ``ctx_two_commits``
   * - Aiding stamped exactly at an epoch could be judged late.
     - minor
     - The lane compares its actual epoch time with the stamp.
     - ``lane_stamp``, ``lane_model_aid_stamp_w24``
   * - A 16-bit accumulator saturates on a strong E1 signal.
     - minor
     - ``ACC_WIDTH`` from 20 to 32, sums of ``ACC_WIDTH + 7`` bits.
     - ``lane_sat``, ``lane_model_sat_w20``, ``integ_sat_acc20``, ``integ_sat_acc32``
   * - E1 to E5a hand-over overflowed the chip index.
     - minor
     - Reduce modulo 1,023 chips first.
     - ``handover_e1``
   * - Hand-over scaled the front-end IF.
     - minor
     - Scale only the Doppler part.
     - ``handover_transfer``, ``handover_e1``

Cases of the second review
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A Kalman phase step predicted over a whole 20 ms interval is loaded one code period after
       the interval end, leaving the NCO 0.095 cycle off.
     - serious
     - Predict over the time from the interval end to the loading epoch, and split the average
       phase at that epoch (interface specification, "Channel filter").
     - ``kf_filter_intervals`` checks every step against the prediction to one code period from
       the engine's own state, at 20 to 100 ms
   * - The epoch at which aiding takes effect depends on the other channels' load, which breaks
       isolation.
     - serious
     - Recompose on aiding arrival up to a fixed cut-off of 64 windows before the epoch.
     - ``composer_aid_recompose``, ``top_aiding_ahead`` (one channel alone and all 16 loaded,
       records bit-identical)
   * - An E1 search cannot tell which millisecond of the 4 ms code it found.
     - serious
     - Four non-coherent sums by block modulo 4, all four reported at the peak.
     - ``acq_e1_quarter``
   * - Two aiding entries in one 4 ms code period make aiding lag and then get rejected.
     - serious
     - Offer the newest entry before the predicted epoch and its successor, retire older ones,
       require stamps 64 windows apart.
     - ``composer_aid_two``, ``top_aiding_periods`` (two entries per E1 period), and on the lane
       side ``lane_stamp``
   * - A hand-over whose source stops blocks every later hand-over.
     - serious
     - Reject a hand-over whose source is not running, and disarm it with an event when the
       source stops or is reconfigured.
     - ``handover_stop``, ``handover_reconfig``
   * - A correction subtracted before the prediction is counted twice: the frequency step, already
       taken off ``f``, is carried into the phase again by the transition, so the 100 ms channel of
       ``kf_filter_intervals`` lost lock in the model.
     - serious
     - Predict first and then take off the applied corrections (interface specification, "Channel
       filter", steps 2 and 3). Found while writing the float64 model.
     - ``kf_filter_intervals``

Review of the channel filter and its path
-----------------------------------------

The specification of the channel filter, the Kalman engine, the filter class of the scheduler, the
composer's Kalman mode and the transition search was given, with the requirements and without the
RTL, to a reviewer who had no part in it.

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - In Kalman mode nothing closes the code loop. A DLL output of 5 units frozen in ``Lk`` at
       the switch drifts the code by 0.087 chip/s, so every tap reads zero after about 17 s. A
       start in Kalman mode forms the code base with the first frequency step already in it, and
       a DLL that ran open during Kalman mode steps the code rate when the channel leaves it.
     - serious
     - The code rate in Kalman mode is the captured rate plus the code share of every carrier
       correction and of the aiding change, with nothing else held. A Kalman update item clears
       ``Lk``, a capture forms ``Bk`` from the captured rate alone, and the loop unit holds its
       code filter at zero in Kalman mode, so the DLL restarts without a step when the channel
       leaves it (interface specification, "Code rate in Kalman mode" and "Code filter").
     - ``composer_kalman_code_rate``, ``composer_kalman_switch``, ``composer_kalman_code``,
       ``composer_start``, ``loop_kalman_code``, ``top_kalman_code_rate``
   * - On a lost signal the quadrature updates pass about as often as the in-phase updates fail,
       so a count of consecutive failed scalar updates runs 1, 0, 1, 0 and never isolates the
       channel.
     - serious
     - The failure count counts items, and an item fails when any of its scalar updates fails.
     - ``kf_filter_isolation``, ``top_kalman_isolation``
   * - A reconfiguration that keeps the filter loses the phase step of the flip item, because the
       lane discards its pending update of the old generation, while the filter still subtracts it
       at the next update.
     - minor
     - The lane reports each load in its dump (``loaded``), update items carry it as
       ``step_loaded``, and the filter subtracts only what was loaded (interface specification,
       "Channel filter", step 3).
     - ``kf_filter_miss_flip``, ``kf_filter_reload``, ``lane_load_cycle``, ``integ_random``,
       ``top_kalman_keep``
   * - Kalman channels holding the loop unit delay scalar items behind them far beyond the
       2,049 cycles that the scheduler stated.
     - minor
     - One bound for every update item, with the engine's share for the Kalman channels.
     - ``sched_filter_full``, ``kf_filter_load``
   * - The sign rule of the transition search read both ways at ``m = 1``.
     - minor
     - The rule does not apply at ``m = 1``.
     - ``integ_bts_m1``


Review of the architecture changes
----------------------------------

The requirements and the specification of four architecture changes were given, without the RTL,
to a reviewer: the configuration flip decided at the epoch that opens an interval's last code
period, FLL prompt pairs across interval ends with the fold on Costas channels, the register bus
at one request per unit window, and event records formed in the host interface. Each rule that the
specification lacked is now stated as the RTL follows it.

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A stop whose final dump is dropped, because the slot's dump buffer is still full at the
       flip epoch, never completes. The channel stays running and busy, and every later
       CFG_WRITE, COMMIT or HANDOVER to it gets ``BUSY`` until reset.
     - serious
     - A final dump is never dropped. Each slot's dump buffer has a second entry that takes a
       final dump when the first is full, and it is read after the first (specification, "Dump
       buffer").
     - ``lane_stop_held`` (six final dumps missing before the fix)
   * - A sample-overflow ``ERROR`` event for every dropped beat fills a 4 KB event ring in about
       1,000 cycles, after which every other event is dropped. The event's time and count were
       not defined.
     - serious
     - One ``ERROR`` per overflow episode, which opens when the band's ``IRQ_STATUS`` bit goes
       from 0 to 1. The event waits per band in the event merge until it is taken, with the time
       of the first drop and data zero (specification, "Records"). The merge already held the
       event, so a full staging FIFO never lost it.
     - ``host_overflow_episode`` (127 ``ERROR`` records before the fix), ``host_regs_same_cycle``
       for a drop in the cycle of the clear
   * - An immediate stop to a stopped channel could be read as toggling the context store's
       generation bit, so that a later start runs on a bank that was never written.
     - minor
     - The specification states what the context store does: neither the generation bit nor the
       running state changes, the staging does not become busy, and ``STOP_DONE`` is written with
       time 0. The store already behaved so.
     - ``ctx_random``, whose model expects this and checks the bank of every later CFG_WRITE
   * - A host clear in the cycle of a hardware set or count was undefined, and a clear that wins
       loses an interrupt. A coalescing threshold lowered below the count never fired under an
       equality reading.
     - minor
     - One rule in "Register access": the hardware set or count wins, and a maximum register
       takes the value of that cycle. Coalescing fires when a record brings the count to or above
       ``RING_COAL_COUNT``. The host registers already followed the rule. The extended
       integration counters, the conditioning ``OVERFLOW_COUNT`` and ``BLANK_COUNT`` and the
       ``MAX_LATENCY`` registers of the scheduler and the Kalman engine were changed to follow
       it, and so were the counters of the context store, the timebase and the hand-over unit,
       which have no same-cycle test yet (known issues).
     - ``host_regs_same_cycle``, ``cond_counters``, ``integ_clear``, ``sched_clear``,
       ``kf_regs_clear``, each failing before its fix where the RTL changed. ``BLANK_COUNT`` shares
       the counting function of ``OVERFLOW_COUNT`` and has no test of its own.
   * - A timed reconfiguration whose not-before falls between the deciding epoch and the interval
       end flips one interval late, and a not-before at a bit edge leaves every data block 1 ms
       past the edge.
     - minor
     - The COMMIT row and "Reconfiguration" state that for a running channel the not-before
       applies to the deciding epoch, with the placement that flips at a chosen epoch. The lane's
       rule is kept.
     - The lane model applies the rule, and ``lane_model_commit_mid_w24`` compares one timed
       commit with it. No case places a not-before between a deciding epoch and its flip yet.
   * - The loop unit's spacing of 16 cycles, and with it the scheduler's 2,049-cycle bound, do not
       hold when ``LOCK`` events back up.
     - minor
     - The bound is stated with its condition in the scheduler and loop-unit sections: 2,049
       cycles while ``LOCK`` events are off or taken at least every 16 cycles, ``128·A + 1``
       otherwise. Listed in the known issues.
     - ``sched_burst`` for the 2,049 cycles with a free event path. No test with a backed-up
       event path yet.
   * - Event sources had no stated order or fairness, and a fixed priority could starve a source.
     - minor
     - The event merge is already round robin over its eight inputs, so a waiting source is taken
       within eight records. The specification states this, and that the order between sources
       is not defined.
     - ``host_events`` checks every source's order and count, not the eight-record bound
   * - Event record fields were undefined: header bit 15, header bits ``[31:24]``, the channel of
       several events, the time of ``ERROR`` and ``CODE_LOADED``, and several data words.
     - minor
     - One row per event in "Records", as the RTL forms it, with zero where unused.
     - ``host_events`` and ``host_overflow_episode`` for the common fields and ``ERROR``,
       ``host_cmd_exec`` for ``CMD_REJECT``, ``handover_unit`` for ``HANDOVER``. The fields of
       the other events as their units form them have no test yet.
   * - The ring writer's address and fit rule, read literally, write two records in flight to one
       address. Whether an old ring's error response disables the new ring, and what sizes out of
       range do, were not stated.
     - minor
     - "Record rings" states the issue offset, the address as the aligned base plus that offset,
       and the fit test against ``RING_RD``. An old ring's response is only counted, whatever its
       ``bresp``. ``RING_SIZE`` and ``CMD_SIZE`` out of range act as the nearest legal size and
       read back as written. Writing the test showed that enabling the command queue again fetched
       the old head's slot in the enable cycle, so the fetch now waits a cycle.
     - ``host_ring_full`` and ``host_backpressure`` (records in flight), ``host_ring_restart``
       (an old ring's OKAY response), ``host_sizes`` (sizes, aligned bases and the re-enabled
       queue, failing before the fetch fix). An old ring's error response has no test yet.
   * - An interval with no FLL pair counts as meeting the FLL lock condition, so with
       ``FLL_LOCK_COUNT`` of 1 the first update after a start sets FLL lock.
     - minor
     - An update whose FLL sums are both zero leaves the FLL lock bit and counter unchanged
       (specification, "FLL lock detector"), in the loop unit and in both loop models.
     - ``loop_no_pair``, failing before the fix
   * - In Kalman mode at ``N·M = 1`` every FLL pair across an interval end contains the filter's
       phase step, which puts tracking word 17 and the FLL lock 50 Hz off at 0.05 cycle and 1 ms.
     - minor
     - Extended integration drops a pair whose later period opened with a nonzero phase step,
       reported by the lane's ``stepped`` flag (``params_integ.rst``, step 7).
     - ``integ_random``, failing before the fix, and ``top_kalman_switch``
   * - What the taps read across a flip and after a stop was not specified, and ``doc/lane.rst``
       had early and late taps reversed.
     - minor
     - "Correlator lane arithmetic" states that the chip stream is continuous across a period
       end, with the new bank's code after a flip and the old code after a stop. ``doc/lane.rst``
       is corrected.
     - ``lane_model_commit_mid_w24`` and ``lane_model_stop_restart_w24`` compare dumps bit for bit
       with the lane model, which reads chips this way
   * - Codes shorter than eight chips cannot switch code at a flip, and nothing rejects them.
     - minor
     - The limit is stated in "Correlator lane arithmetic", and the context store rejects such a
       commit with ``SHORT_CODE``.
     - ``ctx_bank_checks``, ``top_errors_commit``
   * - ``DIAG_*`` read after a ``DIAG_CHANNEL`` write returns another channel's data.
     - minor
     - The Kalman engine's register table states it: the registers keep the earlier capture until
       an update of the new channel completes.
     - ``kf_regs_clear``
   * - ``BSUM_W``, the width of the FLL sums, was not defined.
     - minor
     - ``BSUM_W = 40`` is stated in "Dump arithmetic".
     - The integration testbench clamps its model's FLL sums at ``BSUM_W`` from ``yf_pkg``, so no
       test checks the value 40 itself.
   * - An unaligned AXI4-Lite address had no stated outcome.
     - minor
     - "Register access" states that address bits ``[1:0]`` are not decoded: the access acts on
       the word that holds the address and gets ``OKAY``.
     - ``host_sizes``

Review of the step report, the start rule and the new rejects
-------------------------------------------------------------

The specification changes of this release (the filter's accounting of the corrections the lane
applied, the lane's ``loaded`` and ``stepped`` flags, memory-code starts at ``W + 64``, the
COMMIT, hand-over and acquisition rejects, the abort and the stated latencies) were given, with the
requirements and without the RTL, to a reviewer who had no part in them.

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A hand-over target whose bank holds a memory code starts eight windows after arming, while
       its three code-memory words can take 393 cycles, so it starts with its chip window
       unfilled.
     - serious
     - The reservation rejects a memory-code target with ``HO_TARGET``. L5 and E5a codes come from
       the Gold generator.
     - ``handover_reject``
   * - A Kalman channel flips with reload loop or reload NCO and keeps the filter. The composer
       captures and clears ``Fk``, so the discarded step never reaches the NCO, and with reload NCO
       the NCO jumps to the bank's frequency unseen by the filter.
     - serious
     - Such a commit is rejected with ``MODE``.
     - ``ctx_bank_checks``
   * - The lane needed an old code of 22 chips for any flip to a memory code, while the context
       store rejected only a change of memory code below 64 chips, so a 12-chip code flipping to
       the same memory code was accepted and a 30-chip Gold code flipping to a memory code was
       refused.
     - minor
     - One rule: ``SHORT_CODE`` when either code is below 8 chips, or the new bank has a memory
       code and the old code is below 22 chips.
     - ``ctx_bank_checks``, ``lane_mem_flip``
   * - A hand-over target bank that was never written, or that asks for an unsupported mode, was
       started by the hand-over.
     - minor
     - The reservation applies the ``INCOMPLETE`` and ``MODE`` checks to the target's bank and
       rejects with ``HO_TARGET``.
     - ``handover_reject``
   * - An interval whose first dump was dropped reports no load, so the filter keeps a phase step
       that the NCO applied (0.052 cycle at 0.05 cycle and 2 Hz).
     - minor
     - The lane keeps the first load since the last delivered interval end in the slot and repeats
       it in every dump. Items carry it as ``step_loaded``, ``set_loaded`` and ``load_age``, and the
       filter subtracts the corrections over the load's distance to the interval end ("Channel
       filter", step 3).
     - ``lane_load_report``, ``integ_random``, ``kf_filter_drop_first``, ``kf_filter_late_sets``,
       ``top_kalman_late``
   * - The scheduler's skid register was described as refilling the update register only when the
       composer takes it, which read as a deadlock when a result meets a take.
     - minor
     - The text now says how the RTL routes a result: to the update register when it is empty or
       taken in that cycle, else to the skid register, which refills it at the next take.
     - ``sched_filter_mix``, ``sched_filter_full``, ``formal-sched``
   * - With ``RING_COAL_COUNT`` 2 and ``RING_COAL_TIMER`` 100, a record that meets the count rule
       in the cycle the timer fires is claimed by both rules.
     - minor
     - The record belongs to the interrupt raised in that cycle and starts no count ("Interrupt
       coalescing"). The RTL already did so.
     - ``host_regs_same_cycle`` (that cycle at counts 2 and 3)
   * - An abort that takes effect in the cycle of the record's first beat has no stated outcome,
       and the capture-phase drain has no bound.
     - minor
     - "Abort at the phase edges" in ``doc/acquisition.rst`` gives the record from its first beat
       on and an event up to the cycle before it. "Drain after an abort in the capture" gives the
       Gold drains and bounds a memory-code drain at 2,371 cycles after the acceptance under the
       code memory's grant rule, without host loads.
     - ``acq_engine_abort_record``, ``acq_engine_abort_mem``, ``acq_engine_abort``
   * - Consecutive parameter writes to one channel could lose a written-word bit in the shadow RAM
       and make a later COMMIT fail with ``INCOMPLETE``.
     - minor
     - None needed. A write right after another to the same channel takes the merged entry
       from a register, not from the RAM, as "Bank checks" now states.
     - ``ctx_bank_checks`` (six words, then a COMMIT at the earliest cycle)
   * - The stated sin error (7.2e-7) was below the measured maximum plus the margin (7.21e-7).
     - minor
     - Every stated error is the measured maximum plus 5e-8, rounded up, and the tests read the
       table of the specification.
     - ``kf_approx``, ``kf_filter_steps``
   * - A failing item changed the bits of ``x``: -0.0 became +0.0 and a signaling NaN was
       quieted.
     - minor
     - When every scalar update fails, the program selects the predicted words.
     - ``kf_filter_planted``
   * - A flip from a 1 ms code at ``K = 1`` to a 4 ms code at ``K = 2`` placed the carried
       frequency step 6 ms early (0.006 cycle at 1 Hz).
     - minor
     - The load time of a missed set's frequency step is taken from the item's own code period.
     - ``kf_filter_period_flip``
   * - The code memory's assertion allows 256 cycles per grant, while the start and flip rules rest
       on 128.
     - minor
     - The assertion checks the stated bound of ``8·NUM_LANES`` cycles, and the grant is now
       registered, one cycle after the request at the earliest.
     - ``array_full16`` (worst wait exactly 128 cycles), ``array_cm_load_mix_l2``

Review of the acquisition abort
-------------------------------

An independent review of the abort rules in ``doc/acquisition.rst`` (then "Abort at the record"
and "Drain after an abort in the capture") found these cases.

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - The first cycle of the capture phase was not defined, so an abort in the cycle of the
       acceptance could end the search or be ignored.
     - serious
     - "Search phases" gives the first cycle of every phase. An abort in the cycle of the
       acceptance or earlier is ignored, as ``ACQ_STATUS`` still reads idle there. An abort in the
       cycle of the feed start now keeps the feed from starting, so its event comes two cycles
       later rather than after flush frames.
     - ``acq_engine_abort_capture`` (the acceptance and the feed start, one cycle before and after
       each)
   * - The memory-code drain bound took the longest load that the grant rule allows, 128 cycles
       more than a load can last.
     - minor
     - The bound is the first cycle by which the unblocked cycles cover the load: 2,371 cycles
       after the acceptance for 33 words and 2,369 for 32, equal to the measured drains.
     - ``acq_engine_abort_mem``

Review of the Kalman-mode code rate and the filter-bank check
-------------------------------------------------------------

An independent review of the specification of the code rate in Kalman mode, the ``NONFINITE``
check and the ``MODE`` rules for Kalman banks found the cases below.

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - A scalar channel flips to a Kalman bank with reload loop and reload filter but no NCO
       reload. The lane loads the old set, whose code rate holds ``Lk``, the capture puts it into
       ``Bk``, and the code rate keeps the frozen DLL term in Kalman mode (0.087 chip/s at
       5 units).
     - serious
     - ``MODE`` rejects a flip from a scalar bank to a Kalman bank that sets reload loop with
       reload NCO clear. With reload NCO the captured rate is the bank's.
     - ``ctx_kalman_entry``
   * - Kalman, then scalar, then Kalman again without reload filter resumes the filter from its
       state before the scalar stint, with a converged ``P`` and a frequency correction that the
       NCO took long before.
     - serious
     - ``MODE`` rejects a flip from a scalar bank to a Kalman bank with reload filter clear. The
       scheduler also sends the engine a notice for every scalar item, and the engine starts the
       channel's filter from its bank at the next Kalman item, whatever banks the stint used.
     - ``ctx_kalman_entry``, ``kf_isa_scalar``, ``sched_filter_*``
   * - The Kalman-mode summary said ``Lk`` is 0 in Kalman mode, while epoch items before the first
       Kalman update item keep it, and the filter's code correction lacks the ``−Lk`` step.
     - minor
     - The composer clears ``Lk`` at every item of a Kalman bank, so every word of a flip into
       Kalman mode is composed without the DLL term. The lane still runs the flip's set for two
       code periods, which is listed in the known issues.
     - ``composer_kalman_entry``
   * - The known issues listed the Kalman-mode code loop as open while the review of the channel
       filter marked it fixed.
     - minor
     - The entry was replaced by the two limits that remain.
     - not applicable
   * - ``NONFINITE`` was said to keep a bad bank out of the engine, but a zero ``TS``, a huge
       ``H0`` or a negative ``P0_A`` are finite and still give NaNs, infinities or a negative
       diagonal.
     - minor
     - ``NONFINITE`` also refuses a ``TS``, ``R20`` or ``P0_*`` that is zero, subnormal or
       negative, and the text lists the finite banks that can still overflow.
     - ``ctx_filter_range``

Review of the load report and the code memory's grant
------------------------------------------------------

The same review read the lane's interval load report, the filter's accounting from it, the
context store's new checks and the registered code-memory grant.

.. list-table::
   :header-rows: 1
   :widths: 30 8 34 28

   * - Failing case
     - Severity
     - Fix
     - Covered by
   * - At ``K = 1`` a set loads at e11 and the e11 dump is dropped. The slot cleared its report at
       every interval end, so the next item reported no load and the filter kept a 0.2 cycle
       phase step that the NCO took.
     - serious
     - The slot clears its report only when an ``interval_end`` dump enters the dump buffer, at a
       flip and at a start. ``load_age`` is 9 bits wide (it reaches 199 at ``K = 100``).
     - ``lane_load_report``, ``integ_random``, ``kf_filter_drop_end``
   * - With two or more dumps dropped the load time was clamped at 0, so the state correction
       took ``Δfs·2P`` where the NCO applied ``Δfs·3P``.
     - minor
     - The state correction uses the unclamped distance ``load_age·T/K``. Only the measurement
       model's load time is clamped.
     - ``kf_filter_drop_many``
   * - A scheduler merge that folds an update item into a held epoch item loses the update's load
       report.
     - minor
     - The scheduler keeps the load report of every update item that it merges away and folds it
       into the channel's next update item, with ``load_age`` counted from the load's epoch
       (interface specification, "Load reports of merged items").
     - ``sched_filter_merge``, ``sched_random``, ``kf_filter_merge``
   * - The README, the known issues and this table still gave the old program's cost and the
       fixed faults as open.
     - minor
     - Updated with this release.
     - not applicable
   * - The code memory's arbiter could pick, in the cycle after a grant, the request it had just
       granted, because the request bit only has to fall a cycle later.
     - minor
     - The RTL masks the granted request in its grant cycle, and "Code memory" in the correlator
       array registers now says so.
     - ``array_full16``, ``array_cm_load_mix_l2``
   * - The known issues presented the lane's parameter banks in flip-flops as open while the lane
       description states the exception.
     - minor
     - The exception stands in the lane description and the array table, and the known issues no
       longer list it.
     - not applicable
