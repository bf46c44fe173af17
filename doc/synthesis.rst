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

Each row is ``make synth SYNTH_TOP=<unit>`` on the commit that it names, one unit after the other,
at the unit's default parameters, which are those of the default build, unless the row names
others. Area includes the macros. The runs on 55b8532 used ``SYN_THREADS=3`` and took 4 to 52
seconds each.

.. list-table::
   :header-rows: 1

   * - Unit
     - Commit
     - Cells
     - Area (µm²)
     - Margin (ps)
     - Latest path
   * - ``yf_timebase``
     - 293fdad
     - 3,975
     - 540.0
     - 31
     - ``next_lo_r[0]`` to ``cmd_step_carry_r``
   * - ``yf_sample_cond``
     - 293fdad
     - 10,433
     - 1,384.1
     - 25
     - ``notch_step_r[5]`` to ``u_notch.freq_r[1][30]``
   * - ``yf_code_mem``
     - 293fdad
     - 7,134
     - 28,418.3
     - 16
     - ``i_cm_req[19]`` to ``gnt_slot_r[1]``
   * - ``yf_dump_collect``
     - 55b8532
     - 10,304
     - 3,997.3
     - 20
     - ``i_lane_valid[14]`` to ``o_lane_ready[6]``
   * - ``yf_corr_latch``
     - 293fdad
     - 2,280
     - 314.3
     - 104
     - ``i_rec_ready`` to ``o_snap_ready[7]``
   * - ``yf_corr_handover``
     - 293fdad
     - 6,471
     - 912.8
     - 23
     - ``if_target_r[0]`` to ``car_freq_r[31]``
   * - ``yf_corr_lane``
     - 708c11d
     - 67,986
     - 15,296.9
     - 74
     - ``p4[868]`` to ``u_stage4.u_code_src.u_mem.stale_r[1]``
   * - ``yf_update_sched``
     - 55b8532
     - 66,073
     - 17,637.8
     - 4
     - ``cycle_r[0]`` to ``latency_r[31]``
   * - ``yf_update_sched``
     - 4a1220a
     - 74,869
     - 18,945.7
     - 1
     - ``i_item[880]`` to ``merge_count_r[31]``
   * - ``yf_context_store``
     - 55b8532
     - 27,913
     - 5,440.5
     - 22
     - ``i_req_channel[4]`` to ``reject_mode_r[31]``
   * - ``yf_loop_unit``
     - 55b8532
     - 71,146
     - 23,575.4
     - −0
     - ``u_disc.u_eml_div.den_r[10]`` to ``rest_r[11]``
   * - ``yf_loop_unit``
     - 4ab6732
     - 70,816
     - 23,565.5
     - 23
     - ``u_filter.u_gain_2p.high_r[0]`` to ``o_term[30]``
   * - ``yf_loop_unit``
     - 0956226
     - 71,059
     - 23,591.7
     - 3
     - ``post_ep_r[1]`` to ``u_filter.u_gain_3p.high_r[30]``
   * - ``yf_ext_integ``
     - 55b8532
     - 59,995
     - 21,478.7
     - 1
     - ``s3_prompt_i_r[2]`` to ``s4_product_r[1][30]``
   * - ``yf_ext_integ``
     - a5136ab
     - 59,128
     - 21,411.6
     - 3
     - ``s4_product_r[3][0]`` to ``s5_dot_r[31]``
   * - ``yf_ext_integ`` (``ACC_WIDTH=32``)
     - a5136ab
     - 67,668
     - 25,746.3
     - 5
     - ``g_search.u_search.m_mag_i_r[21]`` to ``g_search.u_search.b_pp_i_r[24]``
   * - ``yf_host_if`` (``NUM_EVENT_SOURCES=6``)
     - 293fdad
     - 44,338
     - 6,338.0
     - 10
     - ``i_ev_valid[1]`` to ``o_ev_ready[1]``
   * - ``yf_composer``
     - 55b8532
     - 115,216
     - 35,191.5
     - 20
     - ``u_cmd.last_stamp_r[32]`` to ``u_cmd.order_r[63]``
   * - ``yf_kf_engine``
     - 55b8532
     - 39,736
     - 39,907.8
     - 5
     - ``u_fma.pp_cross_r[0]`` to ``u_fma.product_r[47]``
   * - ``yf_acq_engine``
     - 55b8532
     - 134,357
     - 77,022.2
     - 1
     - ``search_scale_r[6]`` to ``u_xmul.u_rq_p_re.rounded_r[31]``
   * - ``yf_acq_engine``
     - cdcc889
     - 134,897
     - 77,062.2
     - 10
     - ``u_xmul.u_replica_ram.g_macros.row_r[2]`` to ``u_xmul.ri_4_r[31]``

The scheduler's row on 4a1220a is the synthesis step of its ``make pnr`` runs below, which is the
same synthesis. It is the first run with the fold of merged load reports, the only commit to the
scheduler's own files since 55b8532, and has 8,796 cells and 1,307.9 µm² more. It meets the clock with 1 ps to
spare, and its latest path now runs from the item input into the merge counter.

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
not synthesized alone. Earlier unit runs, on the commits that last changed each unit, are in the
history of this file.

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
The table lists every array of the default ``yf_top`` that became macros in ``make synth`` on
f92a15f, with the macro instances counted in its netlist. The shapes come from the RTL's parameters
at the default build, and the fill is the array's bits over the bits of its macros. The code memory
is shown as it is built from 293fdad on, as 80 parts of one macro, where f92a15f has ten banks of
2,048 words on the same 80 macros.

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
     - 8 × 710
     - 16
     - ``fakeregfile_64x64``
     - 192
     - 12 %
   * - lane dump buffer
     - 16 × 678
     - 16
     - ``fakeregfile_64x64``
     - 176
     - 24 %
   * - dump queue
     - 16 × 678
     - 1
     - ``fakeregfile_64x64``
     - 11
     - 24 %
   * - composer parameter banks
     - 256 × 32
     - 12
     - ``fakeregfile_128x64``
     - 24
     - 50 %
   * - composer aiding slots
     - 128 × 192
     - 4
     - ``fakeregfile_128x64``
     - 12
     - 100 %
   * - composer aiding state
     - 128 × 226
     - 1
     - ``fakeregfile_128x64``
     - 4
     - 88 %
   * - composer channel state
     - 128 × 345
     - 1
     - ``fakeregfile_128x64``
     - 6
     - 90 %
   * - composer work queue
     - 5 × 1,307
     - 1
     - ``fakeregfile_64x64``
     - 17
     - 9 %
   * - context store event buffer
     - 128 × 159
     - 1
     - ``fakeregfile_128x64``
     - 3
     - 83 %
   * - context store shadow
     - 128 × 130
     - 1
     - ``fakeregfile_128x64``
     - 3
     - 68 %
   * - extended integration parameters
     - 256 × 32
     - 3
     - ``fakeregfile_128x64``
     - 6
     - 50 %
   * - extended integration search records
     - 128 × 372
     - 4
     - ``fakeregfile_128x64``
     - 24
     - 97 %
   * - extended integration state
     - 128 × 911
     - 1
     - ``fakeregfile_128x64``
     - 15
     - 95 %
   * - Kalman parameter banks
     - 8,192 × 32
     - 1
     - ``fakeregfile_128x64``
     - 64
     - 50 %
   * - Kalman channel state
     - 4,096 × 32
     - 1
     - ``fakeregfile_128x64``
     - 32
     - 50 %
   * - Kalman register files
     - 1,024 × 32
     - 3
     - ``fakeregfile_128x64``
     - 24
     - 50 %
   * - Kalman inputs and results
     - 256 × 32
     - 2
     - ``fakeregfile_128x64``
     - 4
     - 50 %
   * - loop unit parameters
     - 4,096 × 32
     - 1
     - ``fakeregfile_128x64``
     - 32
     - 50 %
   * - loop unit state
     - 128 × 206
     - 1
     - ``fakeregfile_128x64``
     - 4
     - 80 %
   * - loop unit item FIFO
     - 8 × 875
     - 1
     - ``fakeregfile_64x64``
     - 14
     - 12 %
   * - scheduler buffer
     - 128 × 907
     - 1
     - ``fakeregfile_128x64``
     - 15
     - 94 %
   * - scheduler wait FIFO
     - 18 × 1,064
     - 1
     - ``fakeregfile_64x64``
     - 15
     - 31 %
   * - total
     - 
     - 
     - 
     - 944
     - 

By macro the block holds 5 ``fakeram7_128x64``, 242 ``fakeram7_256x32``, 272
``fakeregfile_128x64`` and 425 ``fakeregfile_64x64``, 944 in all, where b55f7e3 held 941 with 269
``fakeregfile_128x64``. The wait FIFO and the work queue get fewer macros than their width needs
(17 and 21), because synthesis removes the macros whose read data is never used. The wide lane and
queue arrays fill their macros poorly, because they are only 8 or 16 words deep.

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
minutes on one or two.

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

``make pnr-eq`` proved the routed netlists of ``yf_timebase``, ``yf_sample_cond``,
``yf_context_store``, ``yf_dump_collect`` and ``yf_host_if`` equal to their RTL on the commits of
their rows above, those of ``yf_code_mem`` and ``yf_dump_collect`` on 293fdad, that of
``yf_corr_lane`` on 04871cf and that of ``yf_acq_engine`` on cdcc889.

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

The context store now has six ``fakeregfile_128x64`` macros, and with the 5 µm halo its layout
left 597 router DRC violations, 591 of them on M4 beside the macros, where a run of 2bc8f3a with
three macros and a 2 µm halo left 3. The macro placer had put two macros with their pin sides
0.75 µm apart. A second run with the six macros placed in one row, all turned the same way and
8.6 µm apart, through ``MACRO_PLACEMENT_TCL``, left 856, most of them at the macros' pin edges
and against the power grid. That placement script is not kept. The second run met setup after
global routing with 205 ps to spare.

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

The loop unit on 4ab6732 met setup after global routing with 25 ps to spare, and we stopped its
detailed routing after the fourth of its 64 passes, with 1,215 violations left. Of these, 1,085
are M4 spacing violations against fixed shapes of no net at the pin edges of its 36
``fakeregfile_128x64`` macros, and its 14 ``fakeregfile_64x64`` macros have none. Every layout
that holds ``fakeregfile_128x64`` macros has failed on router DRC, with most violations on M4
beside those macros (the context store, the Kalman engine and now the loop unit), with a 2 µm or a
5 µm halo and with macros placed by hand. The platform's abstract of that macro differs from the
others in two ways:

- Its M4 power rectangles start 48 nm from the pin edge, 24 nm from the signal pins, and 52 of its
  210 signal pins lie in their rows. In ``fakeregfile_64x64`` they start at 96 nm.
- Its M4 obstruction starts at 100 nm and leaves those rectangles bare, where the obstruction of
  ``fakeram7_256x32``, which has the same power rectangles, covers the whole macro. The code
  memory's 80 such macros routed clean.

Extended integration on 542f760 met setup after global routing with 96 ps to spare. Its router
was held to 8 passes, because the loop unit's had shown no sign of converging, and ended with 5,178
violations. All but 4 of the 5,162 in the report lie within 0.5 µm of its 45 ``fakeregfile_128x64``
macros, mostly M4 spacing, end-of-line and short violations between signal wires at their pins.

In the loop unit the violations lie in the 24 nm gap between those pins and the power rectangles,
so we expect no halo, placement or router setting to clear them.

To test that reading, and not as layouts of the design, we ran ``make pnr`` with the platform's
abstract of ``fakeregfile_128x64`` replaced, through ``ADDITIONAL_LEFS``, by a copy kept outside
the repository whose M4 obstruction covers the whole macro, as that of ``fakeram7_256x32`` does.
The router was held to 8 passes (``DETAILED_ROUTE_END_ITERATION=8``). The runs are on 542f760.

.. list-table::
   :header-rows: 1

   * - Unit, with the copied abstract
     - Cells
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - DRC
     - Result
   * - ``yf_context_store``
     - 34,206
     - 247.86
     - 32.32
     - 700.61
     - 13.77
     - 0
     - pass
   * - ``yf_loop_unit``
     - 120,311
     - 93.09
     - 19.51
     - 316.14
     - 11.29
     - 0
     - fail

All three routed with no violation after their fifth pass. With the platform's abstract the context
store left 597, the Kalman engine 13,291, and the loop unit 1,215 after its fourth pass (22 here),
so we take the abstract to be the cause. The context store's routed netlist passed ``make pnr-eq``.
The loop unit met setup and hold at both corners, and fails only on one slew violation in its final
report. The Kalman engine's run with the copy (100,255 cells) missed setup at WC by 136 ps from
``i_reg`` to ``u_regs.isolations_r``, a path that its layouts above no longer fail. The copied
abstract is not part of the flow, and whether to adopt such an abstract or to change the wrappers
is open.

The scheduler's second attempt on 4a1220a took the same copy at 15 % utilization (140,305 cells),
routed clean and missed setup at WC by 12 ps from ``i_item[880]`` through the merge fold into the
request buffer's write data, the path that 13ef736 takes out.

Arrays that the RAM wrappers now map to ``fakeregfile_128x64`` could go to ``fakeregfile_64x64``
(two per 128 words), which routes clean in the lane and the dump collector, at about two thirds more
macro area. That is a change of the wrappers' shape choice and was not made.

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

The array and the whole block were not laid out.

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
