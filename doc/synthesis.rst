Synthesis and layout
====================

Synthesis maps the design to the ASAP7 RVT cells at the slow corner against the 1,667 ps clock of
``syn/yf_top.sdc``, whose maximum port delays leave a third of the cycle to the logic on each side
of a unit's ports. The minimum port delays model a neighbour's flip-flop at the fast corner, with
the clock insertion and clock-to-q that the SDC states. Synthesis timing is an estimate of the
layout (wires, clock tree and port buffers).
Layout runs the stock OpenROAD flow scripts for ASAP7 from ``syn/pnr/config.mk`` and the same SDC,
at the slow and fast corners. ``tools/README.rst`` names the tools behind each make target.

Every figure below names the make command and the commit it ran on. A negative margin is a miss.
Synthesis trades spare time for area, so a small margin means that the clock is met, not that
the path is about to fail. Where one path misses by far, synthesis relaxes the whole clock to it,
so a run shows only its worst path.

Whole block
-----------

.. list-table::
   :header-rows: 1

   * - Command
     - Commit
     - Cells
     - Registers
     - Area (µm²)
     - Margin (ps)
     - Latest path
   * - ``make synth``
     - 9379c53
     - 1,228,159
     - 324,653
     - 368,954
     - −552
     - lane 14, ``p1`` to ``p2`` (before the acquisition engine was in the top)
   * - ``make synth``
     - 9157ffb
     - 1,619,704
     - 424,878
     - 496,544.9
     - −1,382
     - ``u_composer.u_words.pipe_r[3]`` to ``pipe_r[4]``
   * - ``make synth``
     - b55f7e3
     - 1,678,045
     - 424,477
     - 502,589.5
     - −59
     - lane 10, ``p1`` to ``p2``
   * - ``make synth``
     - f92a15f
     - 1,722,402
     - 459,142
     - 513,707.7
     - −200
     - lane 11, ``p3`` to ``p4``
   * - ``make synth``
     - 55b8532
     - 1,743,501
     - 462,856
     - 516,236.2
     - −152
     - extended integration, ``u_integ.s2_wiped_r`` to ``s3_state_r`` (the block sum)
   * - ``make synth``
     - 708c11d
     - 1,675,111
     - 445,736
     - 505,895.4
     - −138
     - ``u_loop.u_disc.u_lock_div.den_r[5][0]`` to ``rest_r[6][21]``
   * - ``make synth``
     - b3cdfac
     - 1,682,906
     - 448,191
     - 506,988.6
     - −297
     - extended integration, ``u_integ.s3_state_r`` to ``s4_sat_r`` (the saturation flag)
   * - ``make synth``
     - b283726
     - 1,688,056
     - 448,203
     - 507,407.3
     - −172
     - ``u_loop.u_disc.u_eml_div.quot_r[1][0]`` to ``quot_r[2][0]`` (the EML divider)
   * - ``make synth``
     - 0956226
     - 1,685,254
     - 448,203
     - 507,311.3
     - −204
     - ``u_loop.u_filter.u_gain_1c.o_term[1]`` to ``code_half_3[30]`` (the code loop filter)
   * - ``make synth``
     - f243249
     - 1,689,106
     - 448,245
     - 557,960.1
     - −38
     - ``u_composer.u_aid.select_r[2][992]`` to ``select_r[3][695]`` (the aiding select)
   * - ``make synth SYNTH_PARAMS=ACC_WIDTH=32``
     - f243249
     - 1,724,059
     - 459,420
     - 572,278.1
     - −74
     - ``u_loop.u_filter.accc_2[0]`` to ``code_half_3[27]`` (the code loop filter)
   * - ``make synth SYNTH_PARAMS=NUM_LANES=2``
     - cce1c6d
     - 739,371
     - 193,835
     - 249,913.6
     - −1,370
     - ``u_cond_l1.u_notch.u_rotation.octant_r`` to ``sine_r``
   * - ``make synth SYNTH_PARAMS=NUM_LANES=2``
     - 3a1f4e3
     - 744,140
     - 193,969
     - 251,398.7
     - −507
     - lane 0, ``p1`` to ``p2``
   * - ``make synth SYNTH_PARAMS=NUM_LANES=2``
     - 4a1220a
     - 781,115
     - 202,289
     - 255,991.9
     - −327
     - ``u_composer.u_words.pipe_r[3]`` to ``pipe_r[4]``

The run on f92a15f is the first after the lane's stage changes, the scheduler's skid register and
the split adds of the search were merged. It took 18 minutes 11 seconds with ``SYN_THREADS=4``.
Its latest path is in stage 3 of a lane, from ``p3`` to ``p4`` through the saturating
accumulators, and it hides every other path of the block. The RAM macros are listed under "Arrays
and the RAM rule".

The run on 55b8532 took 5 minutes 17 seconds with ``SYN_THREADS=3`` and 659 CPU-seconds, most of
it on one thread. Its latest path is no longer in a lane. It runs through the saturating block sum
of extended integration, from the wiped sums of stage 2 to the block state of stage 3, and misses
by 152 ps, where the unit alone meets the clock on the same commit. With the clock relaxed to that
path, the run cannot show whether the lane's ``p3`` to ``p4`` path still misses. The block holds
the same 944 macros as on f92a15f.

The run on 708c11d has the lane's later clamp and carry-select sums, and took 18 minutes 33
seconds with ``SYN_THREADS=1``. Its latest path is in the loop unit's lock divider, so the lanes
no longer set the block's clock, but their own margin in the block is hidden behind that path.

The run on b3cdfac, the merge of the non-restoring divider into 708c11d, took 5 minutes 40 seconds
with ``SYN_THREADS=3`` and 684 CPU-seconds. The lock divider is off the latest path, which is back
in extended integration, now from the interval state of stage 3 to the saturation flag of stage 4,
and misses by 297 ps. Extended integration's RTL is the same as on 55b8532, where it missed by 152
ps through the block sum, so the block's figure moves by more than a hundred picoseconds with
changes elsewhere in the design.

The run on b283726, whose RTL is that of a5136ab, took 10 minutes 9 seconds with
``SYN_THREADS=2`` and 529 CPU-seconds. Extended integration is off the latest path, and the block
misses by 172 ps in the loop unit's EML divider, from the quotient bit of one stage to that of the
next. That bit is the sign that chose between subtract and add in the next stage, so the path ran
from the sign's fan-out through a 32-bit add. From 0956226 on, every stage of the divider forms
both the difference and the sum as carry-select adds of two halves, and the sign only picks one of
them. The quotient, the remainder and the stage count are unchanged, and the loop unit's 15 tests
pass in both simulators, among them ``loop_div`` and ``loop_div_frac14`` against integer division.

The run on 0956226 took 10 minutes 22 seconds with ``SYN_THREADS=2`` and 489 CPU-seconds. The
divider is off the latest path, which now runs from the code filter's first gain term to its half
sum (``code_half_3``), a saturating 32-bit add in one stage, and misses by 204 ps. The block's best
figure on this branch is therefore the miss of 172 ps on b283726. The filter's saturating adds were
not changed on this branch. Alone, the loop unit meets the clock with 3 ps to spare on 0956226
(``make synth SYNTH_TOP=yf_loop_unit SYN_THREADS=2``, 15 seconds and 17 CPU-seconds). In its path
report (``tools/logs/loop_unit_paths_0956226.txt``) the four latest paths are in the phase and code
gains, with 2.8 to 8.8 ps of slack, and neither the divider nor the filter's sums are among them.

A path report of the whole block on 0956226 (``tools/synth_paths.tcl`` with ``yf_top``, which gave
the same cells, area and margin as ``make synth``) is kept in ``tools/logs/top_paths_0956226.txt``.
It took 6 minutes 56 seconds and 410 CPU-seconds. Its four latest paths all end in ``code_half_3``,
with −204 to −181 ps of slack in that report. The latest runs through a chain of 26 full adders and
2 majority cells of about 55 ps each, every one loaded by less than 3 fF, into the clamp's select.
The same add has at least 8.8 ps of slack in the loop unit's own report. So in the block, synthesis
built this 32-bit add as a ripple adder, and the miss comes from that and not from the wire
estimate. The earlier block misses were not examined in this way.

On f243249 the RAM wrappers tile every one-read one-write array with ``fakeregfile_64x64``. The run
took 9 minutes 31 seconds with ``SYN_THREADS=2`` and 702 CPU-seconds, on a machine with a load
average of 14 to 20. The block now holds 1,216 macros, and its area grew by 50,649 µm² over 0956226,
almost all of it in the 969 ``fakeregfile_64x64`` macros ("Arrays and the RAM rule"). It misses the
clock by 38 ps, and its latest path runs from stage 2 to stage 3 of the composer's aiding select,
where each queued entry's stamp and arrival are subtracted from the predicted epoch time in 33-bit
halves. Since 0956226 the RTL changed only in the RAM wrappers, the code memory's part selects, the
event merge of the host interface and the acquisition engine's read-ahead, and not in the composer
or the loop unit. The code filter's half sum, which missed by 204 ps there, misses by no more than
38 ps in this netlist, so the block's figure again moved by more than a hundred picoseconds with
changes that leave the path's own logic alone.

A path report of this run (``tools/synth_paths.tcl`` with ``yf_top``, one thread, 10 minutes 26
seconds and 609 CPU-seconds) gave the same cells, area and margin. Its four latest paths all lie in
the composer, with −38.1 to −18.7 ps of slack: two from ``select_r[2][992]`` into ``select_r[3]`` of
the aiding select and two from ``u_cmd.arrival_r[33]`` into ``u_cmd.visible_r``, the high half of
the AIDING command's check against the predicted time. The latest runs through 16 full adders in a
row, then a further carry chain of full adders, majority and AOI cells, every one loaded by less
than 4 fF, so synthesis again built a 33-bit subtract as a ripple adder. The report was not kept in
``tools/logs``.

The run with ``SYNTH_PARAMS=ACC_WIDTH=32`` on f243249 is the first synthesis of the whole block at
that width. It took 8 minutes 48 seconds with ``SYN_THREADS=2`` and 646 CPU-seconds. The wider
accumulators add 34,953 cells, 11,175 registers and 38 macros: one more in each lane's ring, four
more in each of the search's four record arrays and six more in the interval state of extended
integration. The latest path is back in the code loop filter's half sum, from the code accumulator
(``accc_2``) into ``code_half_3``, and misses by 74 ps.

The two-lane run on 4a1220a took 3 minutes 35 seconds with ``SYN_THREADS=2`` and 250
CPU-seconds. It holds 464 macros, and its netlist is the one that the gate-level runs below take.
Its latest path is in the composer's word pipeline, the path that the default build missed by
1,382 ps on 9157ffb. Lane 0, which set the two-lane figure on 3a1f4e3, is hidden behind it.

The notch rotation met the clock alone but missed by 1,370 ps in the two-lane block, with no
parameter or constant input that differs. Registering the octant a cycle ahead of the table read
did not help, and reading the table in four blocks of 128 entries, picked in the quadrant stage,
took the notch off the latest path.

Units
-----

Each row is ``make synth SYNTH_TOP=<unit> SYN_THREADS=2`` on a8545f5, the merge of 38c29c5, whose
RTL is that of f243249 with the parameter writes of the loop unit and extended integration
registered (d525fca, c7a9d6e). The units ran one after the other at their default parameters, which
are those of the default build, unless the row names others. Area includes the macros. The runs took
1 to 26 seconds each and 2 to 37 CPU-seconds. The same runs on 6a2718e, the merge of e234a5a, gave
the same cells, area, margin and latest path for every unit. The scheduler, the composer and the
Kalman engine were run again on db2b16e with ``SYN_THREADS=1``, after their layouts changed their
RTL (21 to 42 seconds each). Earlier unit runs, on the commits that last changed each unit, are in
the history of this file.

.. list-table::
   :header-rows: 1

   * - Unit
     - Commit
     - Cells
     - Area (µm²)
     - Margin (ps)
     - Latest path
   * - ``yf_timebase``
     - a8545f5
     - 3,975
     - 540.0
     - 31
     - ``next_lo_r[0]`` to ``cmd_step_carry_r``
   * - ``yf_sample_cond``
     - a8545f5
     - 10,433
     - 1,384.1
     - 25
     - ``notch_step_r[5]`` to ``u_notch.freq_r[1][30]``
   * - ``yf_code_mem``
     - a8545f5
     - 6,365
     - 28,364.2
     - 90
     - ``i_cm_req[23]`` to ``gnt_slot_r[2]``
   * - ``yf_dump_collect``
     - a8545f5
     - 10,304
     - 3,997.3
     - 20
     - ``i_lane_valid[14]`` to ``o_lane_ready[6]``
   * - ``yf_corr_latch``
     - a8545f5
     - 2,280
     - 314.3
     - 104
     - ``i_rec_ready`` to ``o_snap_ready[7]``
   * - ``yf_corr_handover``
     - a8545f5
     - 6,471
     - 912.8
     - 23
     - ``if_target_r[0]`` to ``car_freq_r[31]``
   * - ``yf_corr_lane``
     - a8545f5
     - 67,986
     - 15,296.9
     - 74
     - ``p4[868]`` to ``u_stage4.u_code_src.u_mem.stale_r[1]``
   * - ``yf_update_sched``
     - db2b16e
     - 81,256
     - 22,722.4
     - 8
     - ``cycle_r[0]`` to ``latency_r[31]``
   * - ``yf_context_store``
     - a8545f5
     - 27,215
     - 6,546.2
     - 14
     - ``i_req_channel[5]`` to ``commits_r[30]``
   * - ``yf_loop_unit``
     - a8545f5
     - 72,347
     - 30,350.5
     - 29
     - ``post_ec_r[1]`` to ``u_filter.u_gain_2c.low_r[31]``
   * - ``yf_ext_integ``
     - a8545f5
     - 61,059
     - 29,938.8
     - 4
     - ``s3_state_r[20]`` to ``s4_product_r[3][30]``
   * - ``yf_ext_integ`` (``ACC_WIDTH=32``)
     - a8545f5
     - 69,407
     - 36,307.1
     - 5
     - ``g_search.u_search.b_pp_i_r[162]`` to ``g_search.u_search.c_column_r[0][32]``
   * - ``yf_host_if`` (``NUM_EVENT_SOURCES=6``)
     - a8545f5
     - 44,016
     - 6,342.3
     - −0
     - ``i_ev_valid[5]`` to ``o_ev_ready[0]``
   * - ``yf_composer``
     - db2b16e
     - 117,737
     - 43,960.6
     - 28
     - ``u_aid.side_r[11][664]`` to ``u_aid.g_mul[1].u_ramp.pp_hl_r[31]``
   * - ``yf_kf_engine``
     - db2b16e
     - 42,105
     - 63,049.7
     - 7
     - ``rom_addr_r[4]`` to ``issue_instr_r[56]``
   * - ``yf_acq_engine``
     - a8545f5
     - 134,897
     - 77,062.2
     - 10
     - ``u_xmul.u_replica_ram.g_macros.row_r[2]`` to ``u_xmul.ri_4_r[31]``

The host interface (``NUM_EVENT_SOURCES=6``) misses the clock by less than a picosecond from an
event valid to an event ready, a path through the event merge, which changed on 66c9b11 and
8f6b640. It met the clock with 10 ps to spare on 293fdad, and the miss was not examined further.
The Kalman engine missed by 5 ps on a8545f5 in the partial products of its fused multiply-add, and
met the clock with 7 ps to spare on db2b16e, whose engine registers its port paths (c6e9a0d).

The wrappers' change moves 6 to 124 ``fakeregfile_128x64`` macros of each of the scheduler, the
context store, the loop unit, extended integration, the composer and the Kalman engine to twice as
many ``fakeregfile_64x64``, and their areas grow by 1,106 to 23,051 µm² against their last rows,
with the registered parameter writes of the loop unit and extended integration included. The
scheduler's latest path now runs from the reset input to ``o_item_ready`` and meets with 36 ps,
where on 4a1220a it met with 1 ps from the item input into the merge counter. That run was the
synthesis step of its ``make pnr`` runs below and the first with the fold of merged load reports.

Every unit that we synthesized alone on 55b8532 meets the clock but the loop unit, which missed by
less than a picosecond in its EML divider. A path report of the same synthesis, run apart from make,
showed each quotient stage's 32-bit subtract built as a ripple chain and followed by the multiplexer
that restores the remainder. The divider is now non-restoring. The next stage adds the divisor back
when the last difference was negative, so nothing follows the subtract but the register, and the
quotient bits are those of the restoring divider for every input that the divider's assertions
allow. On 4ab6732 the unit meets the clock with 23 ps to spare. The C/N0 subtract that missed by 8
ps on 293fdad met on 55b8532, with no change to its logic.

The acquisition engine on cdcc889 reads the capture word ahead of the register read, and
``o_reg_rdata`` comes straight from ``read_value_r`` (``doc/acquisition.rst``, "Capture"). It meets
the clock with 10 ps to spare, and the synthesis step of its ``make pnr`` run gave the same cells,
area, margin and latest path. Its layout closes ("Layout" below).

Synthesis spends every spare picosecond on area, so margins of a few picoseconds are the normal
outcome and say little about how far a unit is from missing. Extended integration meets the clock
with 1 ps alone and misses by 152 ps in the block on 55b8532, like the lane below. The array was
synthesized alone only at two lanes, as the synthesis step of its layout ("Layout" below).

From a5136ab on, stage 3 of extended integration only adds each block into its interval sum, and
stage 4 clamps the sum from its top bits and sets the saturation flag. The block sums of stage 2 and
the interval sums of stage 3 are carry-select adds of two halves, as in the lane. The unit's 22
tests pass in both simulators on b283726, as do ``top_one_channel`` and ``top_data_search`` on
0956226, and the mutants of the unit (m026, m027) are still killed. The two runs of ``make synth
SYNTH_TOP=yf_ext_integ SYN_THREADS=2`` on a5136ab, at the default width and with
``SYNTH_PARAMS=ACC_WIDTH=32``, took 10 and 12 seconds (15 and 17 CPU-seconds). Repeated on 0956226,
whose extended integration is that of a5136ab, they gave the same cells, area, margin and latest
path in 22 and 18 seconds (16 CPU-seconds each) on a loaded machine. We printed the four latest
paths between registers with ``tools/synth_paths.tcl``, and at 32 bits with a copy of it that sets
``ACC_WIDTH`` (``tools/logs/integ_paths_a5136ab.txt``). That report uses ideal clocks and wires by
fan-out alone, so its slacks differ from the margin above. At the default width the four paths are
the FLL dot term of stage 4 and the search's partial products (2.6 to 11.0 ps). At 32 bits they are
the search's square, its hypothesis walk, the FLL product of stage 3 and the FLL cross term (4.6 to
14.3 ps). No path of the block or interval sums is among them, so in that report those sums have at
least 10.9 ps and 14.2 ps of slack. Their own slack was not printed.

The lane met the clock with 8 ps to spare alone on 293fdad and missed by 200 ps in the block on
f92a15f, in the accumulators of stage 3. We take the difference to come from the wire estimate,
which grows with the size of the design. On 55b8532 the lane alone missed by 190 ps, from the ring
macro's read data to the chip fraction sum of stage 1 (``p2[880]``), because synthesis built the
32-bit sum as a ripple adder behind the macro's 218 ps read delay. From 59db09a on, stage 3 only
adds the accumulators' terms and stage 4 clamps the sums, and every 32-bit NCO sum is a
carry-select adder (``doc/lane.rst``). The run on 708c11d, after the lane was split into modules,
meets the clock with 74 ps to spare (``make synth SYNTH_TOP=yf_corr_lane SYN_THREADS=2``). Its
latest path runs from stage 4 into the memory code source. The lane was not laid out again after
these changes.

Arrays and the RAM rule
-----------------------

Arrays over 4,096 bits must sit behind the RAM wrappers, which map them to the platform's macros.
A single-port array takes the macro shape with the least total area, and from f243249 on every
one-read one-write array is tiled with ``fakeregfile_64x64``, so it needs ⌈words / 64⌉ ·
⌈bits / 64⌉ macros. The table lists every array of the default ``yf_top`` that became macros in
``make synth`` on f243249. The shapes were read off an elaboration of the RTL at the default
parameters by slang, with a module kept outside the repository and bound into both wrappers that
prints each instance's depth and width. The macros were counted in the netlist
(``build/synth/yf_top.v``) as instances by cell name, each assigned to the wrapper instance whose
name begins its own. Every instance fell to exactly one array and had the macro that the rule
gives. The fill is the array's bits over the bits of the macros in the netlist.

.. list-table::
   :header-rows: 1

   * - Array
     - Shape (words × bits)
     - Arrays
     - Macro
     - Macros
     - Fill
   * - ``yf_code_mem`` parts
     - 256 × 32
     - 80
     - ``fakeram7_256x32``
     - 80
     - 100 %
   * - acquisition capture
     - 10,240 × 32
     - 1
     - ``fakeram7_256x32``
     - 40
     - 100 %
   * - acquisition accumulator banks
     - 2,048 × 128
     - 2
     - ``fakeram7_256x32``
     - 64
     - 100 %
   * - acquisition replica
     - 4,096 × 32
     - 1
     - ``fakeram7_256x32``
     - 16
     - 100 %
   * - forward FFT delays
     - 1,024 × 48, 512 × 52, 256 × 56
     - 3
     - ``fakeram7_256x32``
     - 14
     - 79 %
   * - forward FFT delay
     - 128 × 60
     - 1
     - ``fakeram7_128x64``
     - 1
     - 94 %
   * - inverse FFT delays
     - 1,024 × 116, 512 × 112, 256 × 108
     - 3
     - ``fakeram7_256x32``
     - 28
     - 89 %
   * - inverse FFT delays
     - 128 × 104, 64 × 100
     - 2
     - ``fakeram7_128x64``
     - 4
     - 60 %
   * - lane ring (``u_ring``)
     - 8 × 728
     - 16
     - ``fakeregfile_64x64``
     - 192
     - 12 %
   * - lane dump buffer
     - 16 × 696
     - 16
     - ``fakeregfile_64x64``
     - 176
     - 25 %
   * - dump queue
     - 16 × 696
     - 1
     - ``fakeregfile_64x64``
     - 11
     - 25 %
   * - composer parameter banks
     - 256 × 32
     - 12
     - ``fakeregfile_64x64``
     - 48
     - 50 %
   * - composer aiding slots
     - 128 × 192
     - 4
     - ``fakeregfile_64x64``
     - 24
     - 100 %
   * - composer aiding state
     - 128 × 226
     - 1
     - ``fakeregfile_64x64``
     - 8
     - 88 %
   * - composer channel state
     - 128 × 345
     - 1
     - ``fakeregfile_64x64``
     - 12
     - 90 %
   * - composer work queue
     - 5 × 1,317
     - 1
     - ``fakeregfile_64x64``
     - 17
     - 9 %
   * - context store event buffer
     - 64 × 159
     - 2
     - ``fakeregfile_64x64``
     - 6
     - 83 %
   * - context store shadow
     - 128 × 166
     - 1
     - ``fakeregfile_64x64``
     - 6
     - 86 %
   * - extended integration parameters
     - 256 × 32
     - 3
     - ``fakeregfile_64x64``
     - 12
     - 50 %
   * - extended integration search records
     - 128 × 372
     - 4
     - ``fakeregfile_64x64``
     - 48
     - 97 %
   * - extended integration state
     - 128 × 910
     - 1
     - ``fakeregfile_64x64``
     - 30
     - 95 %
   * - Kalman parameter banks
     - 8,192 × 32
     - 1
     - ``fakeregfile_64x64``
     - 128
     - 50 %
   * - Kalman channel state
     - 4,096 × 32
     - 1
     - ``fakeregfile_64x64``
     - 64
     - 50 %
   * - Kalman register files
     - 1,024 × 32
     - 3
     - ``fakeregfile_64x64``
     - 48
     - 50 %
   * - Kalman inputs and results
     - 256 × 32
     - 2
     - ``fakeregfile_64x64``
     - 8
     - 50 %
   * - loop unit parameters
     - 4,096 × 32
     - 1
     - ``fakeregfile_64x64``
     - 64
     - 50 %
   * - loop unit state
     - 128 × 206
     - 1
     - ``fakeregfile_64x64``
     - 8
     - 80 %
   * - loop unit item FIFO
     - 8 × 885
     - 1
     - ``fakeregfile_64x64``
     - 14
     - 12 %
   * - scheduler buffer
     - 128 × 917
     - 1
     - ``fakeregfile_64x64``
     - 30
     - 96 %
   * - scheduler wait FIFO
     - 18 × 1,074
     - 1
     - ``fakeregfile_64x64``
     - 15
     - 31 %
   * - total
     - 
     - 
     - 
     - 1,216
     - 

By macro the block holds 5 ``fakeram7_128x64``, 242 ``fakeram7_256x32`` and 969
``fakeregfile_64x64``, 1,216 in all, which is also the cell report of ``make synth``. The rule gives
1,222. The difference is the scheduler's wait FIFO and the composer's work queue, which get 15 and 17
macros where their width needs 17 and 21, because synthesis removes the macros whose read data is
never used. On f92a15f the block held 944, 272 of them ``fakeregfile_128x64``. Each such macro of
128 words became two ``fakeregfile_64x64``, so the one-read one-write arrays now take 969 macros
where they took 697. The wide lane and queue arrays fill their macros poorly, because they are only
8 or 16 words deep.

With ``SYNTH_PARAMS=ACC_WIDTH=32`` on f243249 the netlist holds 1,254 macros, 1,007 of them
``fakeregfile_64x64``, counted the same way and equal to the rule less the same six. The lane ring
is 8 × 824 (13 macros), each search record array 128 × 468 (16) and the interval state 128 × 1,102
(36). Every other shape is that of the default build.

Some arrays stay in flip-flops:

.. list-table::
   :header-rows: 1

   * - Array
     - Bits
     - Note
   * - ``yf_corr_lane_slots.prm_r`` (each of 16 lanes)
     - 6,656
     - flip-flops, an exception to the rule
   * - ``yf_ram_sp``, ``yf_ram_1r1w`` and ``yf_fifo`` arrays
     - at most 4,096
     - flip-flops inside the wrappers, within the rule
   * - ``yf_composer_words.pipe_r``, ``yf_composer_aid.side_r`` and ``select_r``,
       ``yf_composer.job_line_r``
     - 24,768, 16,995, 8,088, 4,541
     - pipeline stages with constant indexes, not memories
   * - ``yf_corr_array.lane_dump``
     - 10,816
     - wires from the lanes to the collector
   * - ``yf_update_sched.overtaken``
     - 4,096
     - simulation only

The lane's parameter banks stay in flip-flops. Every cycle reads the active bank of one slot and
the inactive bank of another, 416 bits each, and CFG_WRITE writes single 32-bit words. The
platform's macros have neither a second read port nor a write mask, so they could serve neither
access ("Correlator lane" in ``doc/lane.rst``).

Layout
------

``make pnr PNR_TOP=<unit>`` synthesizes one unit and takes it through placement and routing at
the slow (WC) and fast (BC) corners, and a script fails the run on a missing report, an unparsed
line, an open net, a router DRC violation or a negative slack. The block is far past 40,000 cells,
so it is laid out unit by unit at the default parameters. Slack is in ps and area includes the
macros. Runs from 1b21125 on keep standard cells 5 µm from the macros (``MACRO_PLACE_HALO``), and
runs from 934efcd on use the minimum port delays of the fast corner, where earlier runs used 2 µm
and 50 ps. "Pins on every track" is ``PNR_SETTINGS='PLACE_PINS_ARGS="-min_distance 1
-min_distance_in_tracks"'``.

The runs on 4ab6732 and 542f760 had at most three layout threads between them (``PNR_THREADS``),
on a machine loaded by other work. The acquisition engine's synthesis step ran with the default
``SYN_THREADS``, the machine's core count, and the others with one or two. Extended integration
took 11 minutes 33 seconds on two threads, and the runs with the copied abstract below took 5 to 13
minutes on one or two. The lane's run on 63e751f took 2 minutes 22 seconds with two threads for
each step.

.. list-table::
   :header-rows: 1

   * - Unit (settings)
     - Commit
     - Cells
     - Macros
     - Area (µm²)
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - DRC
     - Result
   * - ``yf_timebase``
     - 2bc8f3a
     - 5,004
     - 0
     - 604.95
     - 149.20
     - 23.81
     - 335.54
     - 23.27
     - 0
     - pass
   * - ``yf_sample_cond``
     - b55f7e3
     - 11,527
     - 0
     - 1,449.49
     - 116.05
     - 57.95
     - 446.56
     - 25.50
     - 0
     - pass
   * - ``yf_dump_collect`` (``CORE_UTILIZATION=18``, pins on every track)
     - d252be4
     - 29,181
     - 11
     - 5,345.23
     - 85.90
     - 34.50
     - 293.04
     - 4.13
     - 0
     - pass
   * - ``yf_host_if`` (``NUM_EVENT_SOURCES=4``)
     - 4db1e09
     - 58,530
     - 0
     - 7,427.74
     - 58.06
     - 50.44
     - 283.44
     - 28.65
     - 0
     - pass
   * - ``yf_context_store``
     - 2bc8f3a
     - 15,291
     - 3
     - 2,588.35
     - 52.36
     - 46.55
     - 601.31
     - 18.79
     - 3
     - fail
   * - ``yf_code_mem``
     - cce1c6d
     - 23,281
     - 80
     - 29,957.8
     - −164.19
     - 70.58
     - 167.55
     - 31.59
     - 0
     - fail
   * - ``yf_code_mem``, registered grant
     - a3a091a
     - 42,409
     - 80
     - 30,564.8
     - −94.39
     - 62.81
     - 235.87
     - 29.02
     - 0
     - fail
   * - ``yf_code_mem``, read data in parts
     - 293fdad
     - 43,926
     - 80
     - 30,751.4
     - 50.04
     - 59.27
     - 288.37
     - 27.05
     - 0
     - pass
   * - ``yf_dump_collect`` (``CORE_UTILIZATION=18``, pins on every track)
     - 293fdad
     - 27,403
     - 11
     - 5,143.8
     - 62.19
     - 26.73
     - 285.75
     - 37.18
     - 0
     - pass
   * - ``yf_corr_lane``
     - 04871cf
     - 89,200
     - 23
     - 16,769.4
     - 84.90
     - 42.78
     - 602.92
     - 15.09
     - 0
     - pass
   * - ``yf_corr_lane``
     - 63e751f
     - 87,172
     - 23
     - 16,625.9
     - 137.31
     - 37.12
     - 632.88
     - 7.07
     - 0
     - pass
   * - ``yf_update_sched``
     - 293fdad
     - 
     - 30
     - 
     - 
     - 
     - 
     - 
     - 304
     - fail
   * - ``yf_update_sched`` (``CORE_UTILIZATION=25``, pins on every track)
     - 293fdad
     - 
     - 30
     - 
     - 
     - 
     - 
     - 
     - 2,169
     - fail
   * - ``yf_update_sched`` (``CORE_UTILIZATION=15``)
     - 4a1220a
     - 
     - 32
     - 
     - 
     - 
     - 
     - 
     - 1,010
     - fail
   * - ``yf_update_sched`` (``CORE_UTILIZATION=15``)
     - 9751f71
     - 155,508
     - 47
     - 28,292.6
     - 31.29
     - 7.57
     - 330.96
     - 23.10
     - 0
     - pass
   * - ``yf_context_store``
     - 4866266
     - 
     - 6
     - 
     - 
     - 
     - 
     - 
     - 597
     - fail
   * - ``yf_context_store`` (macros placed by hand in one row)
     - 4866266
     - 
     - 6
     - 
     - 
     - 
     - 
     - 
     - 856
     - fail
   * - ``yf_composer``
     - cce1c6d
     - 
     - 22
     - 
     - 
     - 
     - 
     - 
     - 2,291
     - fail
   * - ``yf_composer``
     - 5b41d97
     - 185,637
     - 109
     - 48,707.7
     - −24.98
     - 23.13
     - 351.88
     - 10.45
     - 0
     - fail
   * - ``yf_composer``, counter reset and front inputs registered
     - 35d1de1
     - 186,665
     - 109
     - 48,689
     - 23.88
     - 33.90
     - 347.39
     - 14.16
     - 0
     - fail
   * - ``yf_composer``, aiding entries dropped at the command
     - 0001526
     - 196,499
     - 109
     - 49,907.9
     - 60.32
     - 26.36
     - 307.16
     - 13.66
     - 0
     - fail
   * - ``yf_composer``, parameter write registered
     - 2192dc0
     - 197,963
     - 109
     - 49,883.9
     - −28.76
     - 27.65
     - 293.30
     - 14.43
     - 0
     - fail
   * - ``yf_composer``, command words loaded while idle
     - be964f4
     - 204,069
     - 109
     - 50,421.6
     - 2.33
     - 22.38
     - 272.83
     - 11.30
     - 0
     - pass
   * - ``yf_composer``, entries that arrive after an item's epoch recomposed
     - 8c4d706
     - 192,753
     - 109
     - 49,652.9
     - 33.07
     - 26.50
     - 321.78
     - 11.24
     - 0
     - pass
   * - ``yf_composer``, lanes' flags, work queue of read fields only
     - 5fb66d3
     - 197,177
     - 107
     - 49,611
     - 44.34
     - 22.81
     - 327.48
     - 11.77
     - 0
     - pass
   * - ``yf_composer``, no drop for a stopped channel
     - dcea7e2
     - 194,525
     - 107
     - 49,439
     - 46.77
     - 24.14
     - 321.38
     - 12.40
     - 1
     - fail
   * - ``yf_composer``, same, ``PLACE_DENSITY=0.56``
     - dcea7e2
     - 193,285
     - 107
     - 49,452
     - 61.73
     - 30.54
     - 311.37
     - 14.20
     - 0
     - pass
   * - ``yf_kf_engine``
     - cce1c6d
     - 
     - 124
     - 
     - 
     - 
     - 
     - 
     - 13,404
     - fail
   * - ``yf_kf_engine``
     - 4866266
     - 
     - 124
     - 
     - 
     - 
     - 
     - 
     - 13,291
     - fail
   * - ``yf_kf_engine``
     - 685ada7
     - 142,290
     - 248
     - 69,021.8
     - −127.70
     - 39.75
     - 274.43
     - 11.99
     - 0
     - fail
   * - ``yf_kf_engine``, result ports and item words registered
     - c6e9a0d
     - 140,075
     - 248
     - 69,120.6
     - −6.36
     - 39.30
     - 301.00
     - 11.90
     - 0
     - fail
   * - ``yf_acq_engine``
     - 4ab6732
     - 216,747
     - 167
     - 82,134.5
     - −225.94
     - 41.49
     - 337.37
     - 15.53
     - 0
     - fail
   * - ``yf_acq_engine``, capture word read ahead
     - cdcc889
     - 206,691
     - 167
     - 81,698.6
     - 49.29
     - 43.95
     - 580.14
     - 16.31
     - 0
     - pass
   * - ``yf_loop_unit``
     - 4ab6732
     - 
     - 50
     - 
     - 
     - 
     - 
     - 
     - 1,215 after 4 passes
     - stopped
   * - ``yf_ext_integ`` (``DETAILED_ROUTE_END_ITERATION=8``)
     - 542f760
     - 
     - 45
     - 
     - 
     - 
     - 
     - 
     - 5,178
     - fail
   * - ``yf_context_store``
     - f243249
     - 35,808
     - 12
     - 7,134.0
     - 204.52
     - 32.30
     - 656.36
     - 17.40
     - 0
     - pass
   * - ``yf_ext_integ``
     - f243249
     - 106,329
     - 90
     - 33,114.6
     - 22.88
     - 27.86
     - 281.86
     - 14.38
     - 0
     - fail, 7 slew violations
   * - ``yf_ext_integ``, parameter write registered
     - c7a9d6e
     - 105,564
     - 90
     - 33,081.8
     - 11.85
     - 32.18
     - 289.14
     - 16.28
     - 0
     - fail, 1 slew violation
   * - ``yf_loop_unit``
     - f243249
     - 121,684
     - 86
     - 33,568.8
     - 84.00
     - 38.85
     - 333.82
     - 13.82
     - 0
     - fail, 2 slew violations
   * - ``yf_loop_unit``, parameter write registered
     - d525fca
     - 121,741
     - 86
     - 33,627.5
     - 52.38
     - 28.68
     - 317.52
     - 13.26
     - 0
     - pass
   * - ``yf_corr_array`` (``PNR_PARAMS=NUM_LANES=2``)
     - f243249
     - 283,587
     - 137
     - 72,602
     - −78.56
     - 0.44
     - 254.36
     - 16.95
     - 0
     - fail, 1 slew violation
   * - ``yf_timebase``
     - c957486
     - 5,903
     - 0
     - 681.08
     - 151.54
     - 73.20
     - 332.37
     - 8.81
     - 0
     - pass
   * - ``yf_sample_cond``
     - c957486
     - 11,791
     - 0
     - 1,466.4
     - 137.62
     - 61.83
     - 457.44
     - 10.65
     - 0
     - pass
   * - ``yf_host_if`` (``PNR_PARAMS=NUM_EVENT_SOURCES=6``)
     - c957486
     - 53,100
     - 0
     - 7,025.8
     - 41.97
     - 27.76
     - 274.59
     - 5.80
     - 0
     - pass
   * - ``yf_context_store``, reload flags per generation
     - 471195d
     - 38,957
     - 12
     - 7,549.05
     - 172.03
     - 37.50
     - 657.34
     - 28.58
     - 0
     - pass
   * - ``yf_loop_unit``, reload flags per generation
     - 471195d
     - 127,882
     - 86
     - 34,159.6
     - 48.72
     - 40.54
     - 313.50
     - 11.52
     - 0
     - pass
   * - ``yf_kf_engine``, reload flags per generation
     - 471195d
     - 138,881
     - 248
     - 68,928.1
     - −28.54
     - 32.41
     - 353.99
     - −0.43
     - 0
     - fail
   * - ``yf_kf_engine``, register reset registered
     - 27cdd0d
     - 140,797
     - 248
     - 68,996
     - −10.46
     - 30.37
     - 292.45
     - 13.69
     - 0
     - fail
   * - ``yf_host_if`` (``PNR_PARAMS=NUM_EVENT_SOURCES=6``), event queues and paced code load
     - c9f47a5
     - 59,269
     - 0
     - 7,930.98
     - 83.55
     - 34.16
     - 293.72
     - 16.37
     - 0
     - pass
   * - ``yf_host_if`` (``PNR_PARAMS=NUM_EVENT_SOURCES=6``), two-bit drop count of the context store
     - f09c198
     - 59,616
     - 0
     - 7,931.61
     - 67.34
     - 34.60
     - 287.18
     - 13.79
     - 0
     - pass
   * - ``yf_context_store``, no refusal for event room
     - 20190fe
     - 40,153
     - 12
     - 7,687.85
     - 240.57
     - 37.41
     - 687.13
     - 15.18
     - 0
     - pass
   * - ``yf_kf_engine``, reload decision a cycle after acceptance
     - 66a97ba
     - 146,476
     - 248
     - 69,531.8
     - 16.47
     - 39.86
     - 307.46
     - 18.37
     - 0
     - pass
   * - ``yf_composer`` (``PLACE_DENSITY=0.56``), effects at composition end, fixed AIDING answer
     - e0d0eb0
     - 197,448
     - 107
     - 48,980.3
     - 59.73
     - 17.84
     - 327.39
     - 14.30
     - 0
     - fail, 1 slew violation
   * - ``yf_composer`` (``PLACE_DENSITY=0.56``), front reads from a registered address
     - d97ffdd
     - 198,916
     - 107
     - 49,009.2
     - 78.77
     - 17.22
     - 326.56
     - 10.56
     - 0
     - pass
   * - ``yf_host_if`` (``PNR_PARAMS=NUM_EVENT_SOURCES=6``), waiting event queues
     - df3f65c
     - 71,214
     - 0
     - 9,516.05
     - 49.52
     - 40.69
     - 272.42
     - 12.86
     - 0
     - pass
   * - ``yf_context_store``, two event places per channel
     - 37cab84
     - 40,793
     - 14
     - 8,246.8
     - 121.19
     - 37.11
     - 631.76
     - 8.08
     - 0
     - pass

``make pnr-eq`` proved the routed netlists of ``yf_timebase``, ``yf_sample_cond``,
``yf_context_store``, ``yf_dump_collect`` and ``yf_host_if`` equal to their RTL on the commits of
their rows above, those of ``yf_code_mem`` and ``yf_dump_collect`` on 293fdad, that of
``yf_corr_lane`` on 04871cf and on 63e751f and that of ``yf_acq_engine`` on cdcc889. A second
``make pnr PNR_TOP=yf_corr_lane`` on c2f68e1, whose lane RTL is that of 63e751f, gave the same
slacks and cells, and ``make gate-reset GATE_TOP=yf_corr_lane`` passed on its netlist.

``make gate-reset`` starts a synthesized netlist from unknown values. On the runs before 6c1b01f
every one-bit output had to be known after reset. It passed for ``yf_timebase``, ``yf_sample_cond``,
``yf_context_store`` and ``yf_dump_collect``, and failed for ``yf_host_if`` on ``o_ctx_req_commit``,
a request field with no reset. From 6c1b01f on the valid, ready and request strobes, the interrupts
and PPS must be known at every check, whatever their width, and a data output must be known whenever
the valid whose name it extends is high. A one-bit output with no such valid is still checked like a
control output. In ``o_reg_req`` each request's ``req`` bit is a strobe and its other fields are
data. Under these checks the netlists of ``yf_code_mem`` and ``yf_dump_collect`` from their layouts
on 293fdad pass, as does that of ``yf_corr_lane`` on 04871cf. ``yf_host_if`` with
``NUM_EVENT_SOURCES=6`` passes too, on the netlist of its unit run on 293fdad, copied to the folder
where ``make gate-reset`` looks for it. Its ``o_ctx_req_commit`` is now a field of
``o_ctx_req_valid``.

The code memory missed setup at the slow corner by 94 ps in its first layout on a3a091a, from the
bank's row register through the read multiplexers to ``o_cm_rsp_data``. Its flip-flops sat at the
end of a clock tree with up to 484 ps of insertion at WC, against 134 ps at the macros' clock pins.
Building each bank of one-macro parts and selecting the read data with registered one-hot selects
closed it on 293fdad.

``yf_update_sched`` fails on router DRC. On 293fdad, at 40 % utilization, its 6,276 port bits
crowded the die's edge, and 283 of the 304 violations lay on M4 within 10 µm of the left edge. The
second run, at 25 % with pins on every track, left 2,169 violations, 2,102 of them within 40 µm of
the bottom edge. Setup was met after global routing, with 216 ps and 154 ps to spare in the two
runs. Where the macros of those runs stood was not recorded.

On 4a1220a the scheduler has 6,344 port bits and 32 macros, 15 of them ``fakeregfile_128x64`` for
the request buffer (``u_buffer``) and 17 ``fakeregfile_64x64`` (``u_wait``). We laid it out on a larger die with the default
pin spacing, at 15 % utilization, which gives a die of 361 µm square, about 1.6 times the side that 40 % gives.
No violation is left at the die's edge or the pins. All 1,010 lie within 1 µm of the 15
``fakeregfile_128x64`` macros, most of them M4 spacing, end-of-line and short violations, and the
final report stopped on the shorts, so the run has no cell count or slack. Thirteen of those
macros stand against the bottom edge, which the macro placer chose. Setup was met after global
routing with 27 ps to spare. The run took 9 minutes 29 seconds and 718 CPU-seconds with
``SYN_THREADS=2`` and ``PNR_THREADS=2``. Its second attempt took the copied abstract at the end of
this section.

From f243249 on the request buffer is 30 ``fakeregfile_64x64`` macros and the wait list 17. On
13ef736 the merged load report is folded into a buffered item a cycle after its arrival and kept by
channel (``fold_r``), so no subtract or compare lies between ``i_item`` and the buffer's write data,
and 9751f71 selects the counters' clear after their increment, as in the Kalman engine. We kept 15 %
utilization for the 6,344 port bits, which crowded the die's edge at 40 % and 25 %. The layout on
9751f71 routed every net with no router DRC violation and met setup and hold at both corners. Its
latest path at WC, with 31 ps to spare, runs from ``i_done_channel[3]`` to ``release_channel_r``.
Setup had been met after global routing with 81 ps to spare. The run took 14 minutes 5 seconds and
854 CPU-seconds with ``SYN_THREADS=2`` and ``PNR_THREADS=2``. ``make pnr-eq
PNR_TOP=yf_update_sched`` then proved the routed netlist equal to the RTL in 66 seconds and 111
CPU-seconds, with an x of the RTL free to take any value, as the reference's findings name one, and
``make gate-reset GATE_TOP=yf_update_sched`` passed on the netlist of that run.

On 4866266 the context store held six ``fakeregfile_128x64`` macros, and with the 5 µm halo its
layout left 597 router DRC violations, 591 of them on M4 beside the macros, where a run of 2bc8f3a
with three macros and a 2 µm halo left 3. With the six macros placed by hand in one row it left 856.

The Kalman engine with the 5 µm halo left 13,291 router DRC violations, 11,397 of them on M4 and
most against the power nets, against 13,404 with 2 µm on cce1c6d. It also missed setup by 111 ps
after global routing. In both units the wider halo did not clear the violations at the
``fakeregfile_128x64`` pins. We suspect the power grid beside those pins, which was not examined
further.

From f243249 on the RAM wrappers tile with ``fakeregfile_64x64`` only, and the Kalman engine holds
248 of them. Both of its layouts since routed every net with no router DRC violation and met hold
at both corners. On 685ada7 the register counters select their clear after the saturating add,
and no path from ``i_reg`` fails any more. The run missed setup at WC by 128 ps on 91 endpoints:

- 78 on the ports ``o_ev`` and ``o_res_channel``, read from ``channel_r`` and ``time_r`` through
  the head of the order FIFO (``u_output.u_order.g_flops.rd_addr_r``). Those flip-flops see up to
  532 ps of clock insertion at WC, and with the 583 ps output budget that leaves 552 ps.
- 13 on the input words (``u_input.in_sums_r``, ``in_samples_r`` and ``in_reload_r``). Their
  enable from the acceptance ran through 21 hold buffers (about 700 ps) that the hold repair had put
  on the paths from ``i_item`` and ``i_item_valid``, which share those D pins.

On c6e9a0d the oldest item's channel, epoch time and stamp are registered ahead of the ports, and
the item's words are registered from ``i_item`` every cycle and copied into the input words a cycle
after the acceptance. That run missed setup at WC by 6 ps on one endpoint, from the channel field
``i_item[878]`` to ``u_input.item_reload_r``. The path enters at 583 ps, passes 13 hold buffers at
the port (440 ps) and decodes the channel into ``seen_r``, ``restart_r``, ``chan_gen_r`` and
``i_reload_filter``. Its final report also lists one slew violation, on a hold buffer (337 ps
against a limit of 320 ps). Setup had been met after global routing with 70 ps to spare. The two
runs took 17 minutes 36 seconds and 887 CPU-seconds, and 16 minutes 24 seconds and 840
CPU-seconds, with ``SYN_THREADS=2`` and ``PNR_THREADS=2``. They are the unit's two attempts, so we
stopped there, and ``make pnr-eq`` and ``make gate-reset`` were not run on them. The reload
decision is converted as the ninth input word, so it could be taken a cycle after the acceptance
from a registered channel, which would leave the port's hold buffers alone on that path.

On 471195d the input stage selects the reload filter flag with the item's channel and generation
(bit ``2c + g`` of ``i_reload_filter``). That layout routed with no router DRC violation and no
slew violation, but missed setup at WC by 28.54 ps on three endpoints (−70.78 ps in all) and hold at
BC by 0.43 ps on one. The worst setup path runs from ``i_rst_n`` through 17 hold buffers at the port
and the reset's fan-out into ``u_regs.diag_channel_r[5]``, and then through 24 hold buffers that
the hold repair put at that D pin for the path from ``i_reg``. The hold miss lies between
``op_a_r[1]`` and the write port of a result macro (``u_output.u_results``). The run took 8 minutes
41 seconds and 405 CPU-seconds.

On 27cdd0d the registers of ``yf_kf_regs`` take their reset from a register of their own
(``regs_rst_n_r``), as the composer's counters do. That layout met hold at both corners with no
router DRC or slew violation, but missed setup at WC by 10.46 ps on one endpoint, from the channel
field ``i_item[878]`` to ``u_input.item_reload_r``, the endpoint of c6e9a0d. The path passes 12 hold
buffers at the port, the decode of the channel and generation, and 12 hold buffers at the D pin.
The run took 5 minutes 12 seconds and 353 CPU-seconds. Both runs used ``SYN_THREADS=2`` and
``PNR_THREADS=2``, and they are the two attempts of this change, so ``make pnr-eq`` and ``make
gate-reset`` were not run on them.

On 66a97ba the channel, generation and start flag of the item are registered from ``i_item`` in
every cycle, and the reload decision is taken in the next cycle from those registers. That layout
closed at both corners with no router DRC or slew violation, 16.47 ps to spare at WC. Its latest
path runs from ``i_item_valid`` through 23 hold buffers at the port and the acceptance to the
thread table (``time_r``), whose writes still take the acceptance as their enable. The run took 6
minutes 7 seconds with ``SYN_THREADS=2`` and ``PNR_THREADS=2``. ``make pnr-eq`` proved the routed
netlist equal to the RTL in 7 seconds, with an x of the RTL free to take any value, and ``make
gate-reset`` passed.

From e0d0eb0 on the composer writes a job's channel state, its pending update and the queue
bookkeeping 35 cycles after the take, and only the tracking record and the reports wait for the
record path. Its first layout met setup and hold at both corners but left one slew violation, on a
hold buffer (522 ps against 320 ps) that carried a channel bit from the item ports to nine macro
pins, most of them read addresses of the front RAMs. On d97ffdd those RAMs are read a cycle after
the take from a registered address, and that layout passed with 78.77 ps to spare at WC, in 4
minutes 39 seconds. ``make pnr-eq`` proved it equal to the RTL in 7 minutes 3 seconds and ``make
gate-reset`` passed.

The context store on 20190fe and the host interface on c9f47a5 and f09c198 passed on their first
runs. ``make pnr-eq`` and ``make gate-reset`` passed on each of them. On f09c198 the host interface
takes the context store's drops as a two-bit count.

On df3f65c the host interface's queues make their sources wait instead of dropping, and the command
event queue holds 32 events of 112 bits in flops, which adds about 11,600 cells. On 37cab84 the
context store keeps two event places per channel in a queue of ``16·NUM_LANES`` narrow entries
(14 macros). Both passed on their first runs with ``SYN_THREADS=2`` and ``PNR_THREADS=2``, and
``make pnr-eq`` and ``make gate-reset`` passed on each. The host interface's latest path runs from
``i_ev_valid[2]`` through the merge to ``o_ev_ready[1]``, and the context store's from
``i_req_channel[4]`` through the acceptance to a channel's place count (``places_r``).

The lane is laid out alone, because it is the array's largest part and a top of its own, at
89,200 cells with its ring and dump buffer macros. Its RTL is that of f92a15f.

The acquisition engine on 4ab6732 routed every net with no router DRC violation and met hold at
both corners, but missed setup at WC by 226 ps on 34 endpoints. Its latest path runs from the
capture RAM's row register (``u_capture.u_ram.g_macros.row_r``) through the read multiplexers to
``o_reg_rdata``, and that register sits at the end of a clock tree with 513 ps of insertion at WC.
This is the shape of the code memory's first miss, which registered one-hot selects closed. The
run took 20 minutes 37 seconds and 1,489 CPU-seconds, and was not checked by ``make pnr-eq``
because it did not close.

On cdcc889 the engine reads the capture word ahead and registers it in ``read_value_r``, so no path
runs from the RAM to a port. That layout routed with no router DRC violation and met setup and hold
at both corners. The worst setup path at WC, with 49 ps to spare, now runs from the sample input
``i_sample`` to the capture's dump register (``u_capture.dump_q_r``). The clock tree is no shorter
than on 4ab6732, with 247 ps to 520 ps of insertion at WC (rising edges). The run took 14 minutes 30
seconds and 1,109 CPU-seconds with ``SYN_THREADS=2`` and ``PNR_THREADS=2``, on a commit that changed
only the testbench and the documents after cdcc889. ``make pnr-eq`` then proved the routed netlist
equal to the RTL in 9 minutes 42 seconds and 943 CPU-seconds. The reference's findings name one x
constant in the engine, so the check let an x in the RTL take any value.

The loop unit on 4ab6732 (36 ``fakeregfile_128x64`` macros) was stopped after four router passes
with 1,215 violations, and extended integration on 542f760 (45 such macros) ended with 5,178 after
eight. Most lay on M4 at the pins of those macros. The platform's abstract of that macro
starts its M4 power rectangles 24 nm from the signal pins and leaves them outside its M4
obstruction, where ``fakeregfile_64x64`` starts them at 96 nm and ``fakeram7_256x32`` covers them.
As a test of that reading, and not as layouts of the design, we ran ``make pnr`` on 542f760 with
a copy of the abstract, kept outside the repository and given through ``ADDITIONAL_LEFS``, whose
obstruction covers the whole macro, and with the router held to 8 passes. The context store, the
Kalman engine and the loop unit then routed with no violation. The context store met timing
(34,206 cells, 247.86 ps of setup slack at WC) and passed ``make pnr-eq``. The loop unit failed on
one slew violation, and the Kalman engine missed setup at WC by 136.30 ps from ``i_reg`` to
``u_regs.isolations_r``.

The scheduler's second attempt on 4a1220a took the same copy at 15 % utilization (140,305 cells),
routed clean and missed setup at WC by 12 ps from ``i_item[880]`` through the merge fold into the
request buffer's write data, the path that 13ef736 takes out.

From f243249 on, the one-read one-write wrapper tiles every array that it puts in macros with
``fakeregfile_64x64`` alone, two macros per 128 words, at about two thirds more macro area. The
runs below use ``make pnr PNR_TOP=<unit> SYN_THREADS=2 PNR_THREADS=2`` at the default parameters
and settings, one at a time on a machine loaded by other work (load average 13 to 20).

The context store on f243249 holds 12 macros, six for the event buffer and six for the bank
shadow. It closes at both corners, and the router cleared its last violation in the sixth pass.
The worst setup path at WC, with 204.52 ps to spare, runs from the hand-over input
``i_ho_req_target[5]`` to ``state_r[22][8]``. The run took 4 minutes 2 seconds and 305
CPU-seconds. ``make pnr-eq PNR_TOP=yf_context_store`` proved the routed netlist equal to the RTL in
10 minutes 42 seconds and 1,081 CPU-seconds, and the reference's findings name no x constant.
``make gate-reset GATE_TOP=yf_context_store`` passed on the netlist of the run's synthesis step.

Extended integration on f243249 holds 90 macros (60,687 cells after synthesis). It routed with no
violation and met setup and hold at both corners, but its final report lists 7 slew violations
of up to 498 ps against the limit of 320 ps. All lie at the outputs of hold buffers, and the four
that we traced drive the write data of several parameter macros (``u_prm``) from the port
``i_prm``, nine on the worst of them. The minimum port delay of 166 ps is less than the clock
insertion at BC of the flip-flops late in the tree (up to 276 ps) and of the macros (from 134 ps)
plus their 50 ps hold time. The hold repair after clock tree synthesis and after global routing
put in 8,793 and 2,996 buffers, and on these nets the last buffer of a chain drives the whole
fan-out. The worst setup path at WC, with 22.88 ps to spare, runs from ``i_dump[695]`` into the
read address of a search record macro (``g_search.u_search.g_record[2]``). The run took 8 minutes
47 seconds and 594 CPU-seconds.

On c7a9d6e ``yf_integ_prm`` registers the parameter write ahead of the banks, and a read in the
cycle after a write takes the registered word, so the unit's ports behave as before. The unit's 22
tests pass in both simulators, and ``make lint`` passes. That layout leaves 1 slew violation, of
528 ps, at a hold buffer on the dump's channel field (``i_dump[693]``) that drives the read
address of ten of the 30 state macros (``u_state``). Setup slack at WC fell to 11.85 ps, from
``i_reg[35]`` to ``u_regs.dump_waits_r[10]``. The run took 7 minutes 57 seconds and 565
CPU-seconds. This was the second attempt, so the unit stops here, and ``make pnr-eq`` was not run.
Registering the channel ahead of the state read would add a stage to the pipeline and to its
hazard check, and was not tried. ``make gate-reset GATE_TOP=yf_ext_integ`` passed on the netlist
of this run's synthesis step.

The loop unit on f243249 holds 86 macros, 64 of them for its parameter RAM of 4,096 words. It
routed with no violation and met setup and hold at both corners, but failed on 2 slew violations
(664 ps and 327 ps) at hold buffers on the parameter data of ``i_prm``, as in extended
integration. Its worst setup path at WC, with 84.00 ps to spare, runs from ``i_res_ready`` to
``u_item_fifo.not_full_r``. The run took 10 minutes 38 seconds and 605 CPU-seconds.

On d525fca the loop unit takes its parameter RAM through ``yf_loop_prm_ram``, which registers the
write and forwards it to a read in the next cycle. The unit's 15 tests pass in both simulators,
``make lint`` and ``make elab`` pass, and ``make sim-top_one_channel`` passes on this commit, which
holds both parameter changes. That layout closes at both corners with no slew violation. The worst
setup path at WC, with 52.38 ps to spare, runs from ``post_ef_r[2]`` into the FLL gain term
``u_filter.u_gain_1f.low_r[31]``. The hold repair still put in 10,918 and 2,385 buffers. The run
took 9 minutes 35 seconds and 655 CPU-seconds. ``make pnr-eq PNR_TOP=yf_loop_unit`` proved the
routed netlist equal to the RTL in 4 minutes 29 seconds and 406 CPU-seconds. The reference's
findings name one x constant in the unit, so the check let an x in the RTL take any value.
``make gate-reset GATE_TOP=yf_loop_unit`` passed on the netlist of the run's synthesis step.

On 471195d the context store keeps the reload flags per channel and generation, and the loop
unit selects its flag with the item's channel and generation. Both layouts ran two at a time with
other work on the machine (load average 10 to 16), at the default settings. The context store
closes at both corners with no router DRC or slew violation. Its worst setup path at WC, with
172.03 ps to spare, runs from ``i_req_channel[4]`` to ``o_commit[58]``. The run took 2 minutes 20
seconds and 122 CPU-seconds. ``make pnr-eq PNR_TOP=yf_context_store`` proved the routed netlist
equal to the RTL in 54 seconds and 104 CPU-seconds, and the reference's findings name no x
constant. The loop unit closes too, with its
worst setup path at WC from ``i_rst_n`` to the counter ``u_regs.lock_events_r[28]`` and 48.72 ps
to spare. That run took 7 minutes 28 seconds and 278 CPU-seconds, and ``make pnr-eq
PNR_TOP=yf_loop_unit`` proved its routed netlist equal to the RTL in 3 minutes and 300
CPU-seconds, with one x constant in the reference's findings, so the check let an x in the RTL take
any value. ``make gate-reset`` passed for both units on the netlists of these runs' synthesis
steps.

The composer is laid out whole at its default parameters, because a smaller lane count makes it
larger. Arrays that fall under 4,096 bits move to flip-flops, and ``make synth SYNTH_TOP=yf_composer
SYNTH_PARAMS=NUM_LANES=<n>`` on 542f760 gave 209,095 cells at 2 lanes, 192,584 at 4 and 274,743 at
8, against 115,216 at the default build. Its 46 ``fakeregfile_128x64`` macros are 92
``fakeregfile_64x64`` from f243249 on, 109 macros in all.

On 5b41d97, where the composer's counters select their clear after the increment as in the Kalman
engine, its layout routed every net with no router DRC violation and met hold at both corners. It
missed setup at WC by 25 ps on two endpoints, the worst from ``i_rst_n`` to the counter
``u_regs.aid_not_running_r[0]``. That path enters at 583 ps and runs through 34 hold buffers, 9 of
them at the port, into the counter's reset and clear logic. Its final report also lists 7 slew violations, all on hold buffers (up to 490 ps against a
limit of 320 ps). The worst drives a write data bit of both macros of one parameter bank
(``g_prm[1].u_bank``), which the tiling now shares between two 64-word macros. Setup had missed by
2 ps after global routing, from ``beat_r`` to ``o_rec``. The run took 19 minutes 49 seconds and
1,486 CPU-seconds with ``SYN_THREADS=2`` and ``PNR_THREADS=2``.

The other failing endpoint was ``take_r[309]``, whose enable from ``in_fire`` shared its D pin with
the hold buffers of the item ports' paths, as in the Kalman engine's input words. On 35d1de1 the
counters take their reset through a register of their own (``counter_rst_n_r``), and ``take_r`` is
loaded every cycle without an enable, because it is read only in the cycle that ``take_valid_r``
marks. That layout routed with no router DRC violation and met setup and hold at both corners, with
24 ps to spare at WC from ``i_epoch_valid`` to ``take_r``. It still fails on 4 slew violations in its
final report, all on hold buffers (up to 475 ps against 320 ps). The worst drives a read address
bit shared by both macros of ``g_slot[3].u_slot`` and one of ``u_aid_state``. The run took 10 minutes 36 seconds and 1,059
CPU-seconds. A run on 38db445, with the reset register alone, was stopped during clock tree
synthesis to make way for it. These are the unit's two attempts. ``make pnr-eq`` and ``make gate-reset`` were not run
on them, because neither closed. The slew violations lie on nets to macro pins that the hold
repair buffered, not on a failing timing path. A layout setting for that repair or a separate
address register per array could clear them, and neither was tried.

On 0001526 the composer drops aiding entries when it takes a command, which adds the command's
age differences of the four queued entries, their registers and a count of seen entries per
channel. ``make pnr PNR_TOP=yf_composer SYN_THREADS=2 PNR_THREADS=2`` gave 9,834 cells and
1,219 µm² more than on 35d1de1. The layout routed with no router DRC violation and met setup and
hold at both corners, with 60.32 ps to spare at WC from ``i_epoch_valid`` to a macro of the work
queue (``u_work``). It fails on 3 slew violations in its final report, all on hold buffers (622,
405 and 388 ps against 320 ps), each behind a bit of the parameter write port ``i_prm`` that
drives pins of the parameter bank macros. The hold repair put in 19,568 buffers. The run took
7 minutes 15 seconds and 431 CPU-seconds. ``make pnr-eq PNR_TOP=yf_composer`` was run on it and
ended undecided, which counts as a failure, because the check found no partner in the RTL for a
macro of the work queue (``u_work``), so the routed netlist is not shown equal to the RTL.
``make gate-reset`` was not run, because the layout did not close.

On 2192dc0 the composer registers its parameter write ahead of the banks, with the lane's
``CAR_RATE`` write and the Kalman bit of each bank, and a read of the same channel and bank in the
next cycle takes the registered word. ``composer_prm_next_cycle`` passes in both simulators, and
``make lint`` and ``make elab`` pass. ``make pnr PNR_TOP=yf_composer SYN_THREADS=2 PNR_THREADS=2`` routed
with no router DRC violation, and the final report lists no slew violation. Hold was met at both
corners, but setup at WC was missed by 28.76 ps on one endpoint, from ``i_unit_valid`` to the
command's arrival time ``u_cmd.arrival_r[18]``. That path runs through 8 hold buffers at the port
and 19 after the load enable's multiplexer, in front of the D pin that the data from
``i_window_time`` shares, as on ``take_r`` on 5b41d97. The run took 4 minutes 50 seconds.

On be964f4 the command unit loads its words and arrival time in every idle cycle, because they are
read only after the command leaves ``C_IDLE``. The composer's 28 tests pass in both simulators on
this commit, and ``make lint`` and ``make elab`` pass. The layout closes at both corners with no router DRC or slew violation. The worst
setup path at WC, with 2.33 ps to spare, runs from ``i_epoch_valid`` to ``take_r[228]``. The hold
repair put in 23,991, 676 and 3,990 buffers. The run took 8 minutes 7 seconds and 641
CPU-seconds. ``make gate-reset GATE_TOP=yf_composer`` passed on the netlist of the run's synthesis
step. ``make pnr-eq PNR_TOP=yf_composer`` ended undecided, which counts as a failure, as on
0001526. The reference holds 113 macros and the routed netlist 109. Synthesis left out the four
macros of the work queue that hold bits 448 to 575 and 832 to 959 of the queued job, which are parts
of the item's correlator and FLL sums, and the check stops before any comparison because it finds
no partner for the first of them (``u_work.g_ram.u_ram.g_macros.g_row[0].g_column[7].u_macro``).
Why synthesis drops those macros was not traced. Queuing only the fields that are read after the
queue, or a reference without the macros that synthesis drops, would give both sides the same
macros. Neither was tried.

On 8c4d706 the composer holds both the registered parameter write of be964f4 and the
recomposition of an item for the aiding entries that arrived after its epoch. The composer's 29
tests pass there in both simulators. ``make pnr PNR_TOP=yf_composer SYN_THREADS=2
PNR_THREADS=2`` closes at both corners with no router DRC or slew violation, with 33.07 ps of setup
slack at WC, on ``i_epoch_valid`` to ``take_r[313]``. The hold repair put in 12,139 and 3,643
buffers, and the flow took 211 s. ``make gate-reset GATE_TOP=yf_composer`` passed on the netlist of
its synthesis step. ``make pnr-eq`` is given in the known-issues list.

On 5fb66d3 the composer takes its aiding activity from the lanes' flags, reads ``PERIOD`` for the
drop, and queues only the 948 bits of a job that the output stage reads, where it queued 1,317.
Synthesis then keeps all 15 macros of the work queue, and the unit holds 107 macros.
``make pnr PNR_TOP=yf_composer SYN_THREADS=2 PNR_THREADS=2`` closes at both corners with no router
DRC or slew violation, with 44.34 ps of setup slack at WC from ``u_aid.side_r[11]`` into the ramp
multiplier of set B. The hold repair put in 16,069 and 44 buffers, and the run took 5 minutes 50
seconds. ``make pnr-eq PNR_TOP=yf_composer`` proved the routed netlist equal to the RTL in 31 s,
with the 107 macros compared at their pins and, for the reference's one x finding (a RAM read),
an x in the RTL free to take any value. ``make gate-reset GATE_TOP=yf_composer`` passed on the
netlist of the run's synthesis step (``tools/logs/pnr_5fb66d3.txt``).

On dcea7e2 a command to a channel that is not running drops no entry, which adds an AND to each of
the four old-entry flags. With the default settings, the layout then met setup and hold at both
corners but ended with one slew violation, 345.54 ps against 320 ps on a hold buffer that drives
the write data of six aiding macros, and a second run with ``OR_SEED=2`` gave the same netlist
and the same violation. With ``PNR_SETTINGS="PLACE_DENSITY=0.56"`` in place of 0.60 the layout
closes at both corners with no router DRC or slew violation (61.73 ps of setup slack at WC), the
hold repair put in 14,883 and 3,581 buffers, ``make pnr-eq PNR_TOP=yf_composer`` proved the routed
netlist equal to the RTL, and ``make gate-reset GATE_TOP=yf_composer`` passed
(``tools/logs/pnr_dcea7e2.txt``).

The correlator array (``yf_corr_array``) was laid out at two lanes with ``make pnr
PNR_TOP=yf_corr_array PNR_PARAMS=NUM_LANES=2 SYN_THREADS=2 PNR_THREADS=2`` on f243249. Its synthesis
step gave 153,769 cells, 41,502 registers and 63,252.5 µm² with 137 macros: the 80 parts of the code
memory, 12 for each lane's ring, 11 for each lane's dump buffer and 11 for the dump queue. It missed
the clock by 155 ps from lane 1's ``p4[784]`` to ``u_stage4.u_code_src.u_mem.need_addr_r[43]``. The
layout has 283,587 cells on a die of 404 µm square. It routed every net with no router DRC violation
and met hold at both corners and setup at BC, but missed setup at WC by 78.56 ps on 47 endpoints
(−1,887.63 ps in all), and its final report lists one slew violation (547 ps against a limit of 320
ps, at the output of a hold buffer). Setup after global routing had missed by 203 ps. The run took
18 minutes 29 seconds and 1,482 CPU-seconds.

We listed the failing endpoints from the routed database with the flow's own timing commands,
outside make:

- the 32 bits of ``o_acq_rdata`` (−22.54 to −78.56 ps), from the code memory's acquisition select
  registers (``u_code_mem.acq_select_r``) through the AND-OR of the 80 parts' read data to the port,
- ``o_load_ready`` (−8.76 ps), from ``i_load_addr`` through the code memory's compare of the load's
  bank with the bank of the lane read,
- two registers of the hand-over unit, ``not_before_r[49]`` (−46.10 ps) and ``target_r[5]`` (−1.29
  ps), from the command input ``i_unit_words``,
- ``p4[2]`` of both lanes (−11.02 and −5.53 ps), the end of the 64-bit compare of the epoch time
  with the hand-over's start time (``from_r``) in stage 3 of the lane, which synthesis built as a
  chain of about twenty ``OA332x1`` cells,
- ten bits of the lanes' parameter banks (``u_slots.prm_r``, −4.01 to −10.87 ps), from the parameter
  write input ``i_prm``.

The select registers of the worst path sit at the end of a clock tree 18 buffers deep, with 583 ps
of insertion at WC against 324 ps at the earliest clock pin, that of a code-memory macro. This is
the shape of the code memory's first miss on a3a091a, but the registered one-hot selects that closed
the unit alone on 293fdad are not enough on the array's larger die. No path from ``i_cm_req`` to
``o_cm_gnt_slot`` is among the endpoints. The grant has been registered since a3a091a, and in ``make
synth SYNTH_TOP=yf_code_mem`` the request input ends at ``gnt_slot_r`` with 90 ps to spare.

Every failing path but the hand-over compare starts or ends at a port of the array. Registering the
acquisition read data would add a cycle to every acquisition read, where the port returns its word
one cycle after it was taken ("Code memory" in ``doc/interface/regs_corr.rst``), and would lengthen
the replica load and its drain bounds in ``doc/acquisition.rst``. ``o_load_ready`` depends on the
load's own address in the same cycle, and the other paths lie in the lane and the hand-over unit.
Those changes were left to a decision on the interface, so the first run stands as the array's
figure, and ``make pnr-eq`` and ``make gate-reset`` were not run on it.

On dcea7e2 the array also exports each slot's running flag and generation bit to the composer,
straight from the lanes' registers. ``make pnr PNR_TOP=yf_corr_array PNR_PARAMS=NUM_LANES=2
SYN_THREADS=3 PNR_THREADS=3`` gave 277,072 cells and routed with no router DRC violation. It met
hold at both corners and setup at BC, but missed setup at WC by 37.91 ps on 7 endpoints (−106.11
ps in all), worst from ``u_code_mem.acq_select_r[49]`` to ``o_acq_rdata[18]``, and its final
report lists two slew violations at hold buffers (569.02 ps and 320.36 ps against 320 ps). The run
took about 10 minutes (``tools/logs/pnr_array_dcea7e2.txt``).

As a second attempt, and not as a layout of the design, we registered the acquisition read data in a
copy of ``yf_code_mem.sv`` that was never committed (``o_acq_rdata`` and ``o_acq_rvalid`` a cycle
later) and ran the same ``make pnr`` on it. That layout has 278,048 cells and 72,213.1 µm² with the
same 137 macros, routes every net with no router DRC violation and has no slew violation. It meets
hold at both corners (9.39 ps at WC, 12.38 ps at BC) and setup at BC (248.29 ps), and misses setup
at WC by 19.86 ps on 5 endpoints (−51.30 ps in all). None of them is in the code memory. Three are
the hand-over unit's ``transfers_r`` from the register input ``i_reg`` (−8.29 to −19.86 ps), and two
are read address pins of lane 1's dump buffer macros from ``i_rst_n`` (−3.96 and −6.42 ps). The
paths that failed in the first run from ``i_unit_words``, ``i_prm`` and the hand-over compare met in
this one, so those input paths move by tens of picoseconds between two placements of nearly the same
netlist. Setup after global routing was met with 5.7 ps to spare. The run took 16 minutes 11 seconds
and 1,286 CPU-seconds. The copy was not simulated.

The first rows of ``yf_timebase``, ``yf_sample_cond`` and ``yf_host_if`` (2bc8f3a, b55f7e3 and
4db1e09) come before 934efcd, so their outputs were held to a minimum output delay of +50 ps and
never to the 166 ps that the neighbours' input checks assume. The host interface was also laid out
with four event sources there, and its event merge has changed since. We laid the three out again
on c957486 with ``make pnr PNR_TOP=<unit> SYN_THREADS=2 PNR_THREADS=2`` at the default settings, as
their first runs were, and the host interface with ``PNR_PARAMS=NUM_EVENT_SOURCES=6``. The block
passes its own ``NUM_LANES``, ``MAX_M`` and ``ACC_WIDTH`` to the host interface, whose defaults are
those of the default build, and leaves ``UNIT_WINDOWS`` at its default, so this is the host
interface that the default build holds. The timebase and the host interface ran at the same time,
and the signal conditioner started when the timebase had finished, on a machine with a load average
under 2.

All three close at both corners, with no router DRC violation and no slew, capacitance or fanout
violation in the final report. The worst hold path at BC of each unit now ends at an output port,
where data must not change before 166 ps. The units' own clock trees reach their flip-flops in 44 to
55 ps at BC in the timebase, 64 to 72 ps in the signal conditioner and 106 to 131 ps in the host
interface, so a register that drives a port directly needs a chain of hold buffers. The hold
repair after clock tree synthesis and after global routing put in 959 and 128 buffers in the
timebase, 205 and 122 in the signal conditioner and 1,141 and 511 in the host interface. The timebase
grew from 3,975 cells after synthesis to 5,903. Its first hold repair stopped at the flow's buffer
limit of 963, and the second found 19 endpoints still under the margin.

The worst hold slack at BC is under the repair's margin of 10 ps (``HOLD_SLACK_MARGIN``) in the
timebase, 8.81 ps at ``o_event[108]``, and in the host interface, 5.80 ps at ``o_m_araddr[50]``.
The layout check asks only for no negative slack, so both runs pass.

The host interface's latest path at WC, with 41.97 ps to spare, runs from ``i_ev_valid[3]`` through
the event merge to ``o_ev_ready[0]``, a path from port to port that has the 500 ps left between the
two maximum port delays. Its synthesis step estimated a miss of under 1 ps on the same path, from
``i_ev_valid[5]``, as on a8545f5 ("Units" above), and setup after global routing was met with 32.49
ps to spare. The latest paths at WC of the timebase (``next_lo_r[0]`` to ``cmd_step_carry_r``) and
the signal conditioner (``stat_removed_r[0]`` to ``notch_detect_r[0]``) run between registers.

The three runs took 34 seconds and 37 CPU-seconds, 41 seconds and 51 CPU-seconds, and 85 seconds and
127 CPU-seconds. ``make pnr-eq PNR_TOP=<unit>``, with the same ``PNR_PARAMS`` for the host interface,
proved each routed netlist equal to the RTL in 1, 3 and 8 seconds. The reference's findings name an
x constant in the timebase and the host interface, so there an x of the RTL could take any value.
``make gate-reset GATE_TOP=<unit>`` passed on the netlist of each run's synthesis step. A copy of the
timebase's netlist, kept outside the repository, with ``o_pps`` driven from an undriven net failed
it, with ``o_pps`` unknown at each of the 64 checked cycles. The log excerpts are in
``tools/logs/pnr_c957486.txt``.

Gate-level simulation
---------------------

The simulator runs a netlist with the platform's cell models, without their timing, and every
register starts at x. ``make gate-reset`` holds every input but the clock at zero, releases reset
after 16 cycles and checks the outputs for 64 cycles from two cycles after the release, by the
rules given under "Layout". ``GATE_NETLIST`` names the netlist where it is not that of the last
``make pnr`` of ``GATE_TOP``. ``make gate-test`` runs one top-level test of ``dv/top`` against the netlist of
``make synth`` (``GATE_TEST_NETLIST``), with the test's own generator, plusargs and checks. A
wrapper gives the netlist the RTL's name and parameters, and stops the run if the testbench asks
for another build. The netlist is flat, so a test whose configuration holds the update or dump
handshake inside the block, or resets during a filter update, fails before it starts. The run is
limited to 2,400 s (``GATE_TEST_TIMEOUT``) and prints its cycle count every 10,000 cycles.

.. list-table::
   :header-rows: 1

   * - Command
     - Commit
     - Netlist
     - Result
     - Wall (s)
     - CPU (s)
   * - ``make gate-reset GATE_TOP=yf_top GATE_NETLIST=build/synth/yf_top.v``
     - 079f8bd
     - ``make synth SYNTH_PARAMS=NUM_LANES=2`` on 4a1220a
     - pass
     - 7.5
     - 10.2
   * - ``make gate-reset GATE_TOP=yf_update_sched`` with ``GATE_NETLIST`` set
     - 079f8bd
     - the synthesis step of the scheduler's first ``make pnr`` on 4a1220a
     - pass
     - 1.7
     - 1.1
   * - ``make gate-reset GATE_TOP=yf_update_sched``
     - 9751f71
     - the synthesis step of the scheduler's ``make pnr`` on 9751f71
     - pass
     - 2.7
     - 2.2
   * - ``make gate-test GATE_TEST=top_one_channel GATE_TEST_THREADS=2``
     - 079f8bd
     - ``make synth SYNTH_PARAMS=NUM_LANES=2`` on 4a1220a
     - stopped by the time limit after 570,000 cycles
     - 2,400
     - 2,446
   * - ``make gate-test GATE_TEST=top_one_channel GATE_TEST_TIMEOUT=9000``
     - 079f8bd
     - ``make synth SYNTH_PARAMS=NUM_LANES=2`` on 4a1220a
     - pass, 19 checks, 1.55 million cycles
     - 7,136
     - 6,387

In the two-lane block every valid, ready and request strobe, the interrupt, PPS and every AXI
valid and ready is known in each of the 64 cycles after reset, and no data field is unknown while
its valid is high. The gate-level runs found no control output unknown after reset, so they found
no fault in the RTL.

The run of ``top_one_channel`` on the netlist reached 570,000 cycles in the 2,400 s limit, about
240 cycles a second on average. Its CPU time was about its wall time, so the second thread did not
help. It ran beside the scheduler's layouts and other work on the shared machine (load average 7 to
13), and its rate rose from about 160 to 270 cycles a second as the load fell. The test plays
187,500 windows of the L1 stream at one beat in eight cycles, so it needs at least 1.5 million
cycles, which the RTL run covers in 62 seconds and 62 CPU-seconds (``make sim-top_one_channel`` on
079f8bd, pass). At the average rate the netlist run would take about 1.8 hours. No check failed in
the cycles that it reached, but the run ended before its result line. A second run with a limit of
9,000 s passed with all 19 checks of the test in 7,136 s (about 220 cycles a second), beside a run
of ``.ci/run`` for most of its time.

Synthesis turned 18,378 register bits of the two-lane block into constants, and took those that no
reset sets to power up at that value (``tools/logs/synth_4a1220a.txt``). They start known in the
netlist, where the RTL starts them at x, so no gate-level run sees them start unknown.
