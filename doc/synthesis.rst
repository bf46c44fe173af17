Synthesis and layout
====================

Synthesis maps the design to the ASAP7 RVT cells at the slow corner against the 1,667 ps clock of
``syn/yf_top.sdc``, whose port delays leave a third of the cycle to the logic on each side of a
unit's ports. Its timing is an estimate of the layout (wires, clock tree and port buffers).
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

The default build on 9157ffb and b55f7e3 holds 5 ``fakeram7_128x64``, 242 ``fakeram7_256x32``,
269 ``fakeregfile_128x64`` and 425 ``fakeregfile_64x64`` macros. b55f7e3 reads the notch
rotation's table in four blocks. The whole block was not synthesized after the lane's stage
changes, the scheduler's skid register and the split adds of the search were merged.

The notch rotation met the clock alone but missed by 1,370 ps in the two-lane block, with no
parameter or constant input that differs. Registering the octant a cycle ahead of the table read
did not help, and reading the table in four blocks of 128 entries, picked in the quadrant stage,
took the notch off the latest path.

Units
-----

Each row is ``make synth SYNTH_TOP=<unit>`` at the unit's default parameters, which are those of
the default build, unless the row names other parameters.

.. list-table::
   :header-rows: 1

   * - Unit
     - Commit
     - Area (µm²)
     - Margin (ps)
     - Latest path
   * - ``yf_corr_lane``
     - 98d43a4
     - 
     - 27
     - ``p5`` to ``p6``
   * - ``yf_corr_array`` (``NUM_LANES=16``)
     - 98d43a4
     - 
     - −80
     - lane 13, ``p3`` to ``p4``, the saturating accumulators
   * - ``yf_corr_array`` (``NUM_LANES=16``)
     - b3de3b5
     - 
     - −53
     - ``p3`` into the dump buffer RAM
   * - ``yf_corr_array`` (``NUM_LANES=2``)
     - 98d43a4
     - 
     - −6
     - ``i_rst_n`` to ``o_acq_ready``, between two ports of the code memory
   * - ``yf_corr_latch`` (``NUM_LANES=16``)
     - 2599400
     - 
     - 104
     - ``i_rec_ready`` to ``o_snap_ready``
   * - ``yf_corr_handover``
     - 7a675ee
     - 912.8
     - 23
     - 
   * - ``yf_code_mem``, one-hot arbiter
     - 8c5c4ea
     - 28,105.5
     - 5
     - ``i_cm_req`` to ``o_cm_gnt_slot``
   * - ``yf_dump_collect``
     - 699ac9e
     - 3,941.0
     - 4
     - ``i_lane_valid`` to ``o_lane_ready``
   * - ``yf_ext_integ`` (``ACC_WIDTH=32``)
     - ff92c27
     - 
     - 26
     - the search's column sum
   * - ``yf_update_sched``
     - ff92c27
     - 
     - 7
     - ``cycle_r`` to ``latency_r``
   * - ``yf_composer``
     - ff92c27
     - 
     - 29
     - ``u_aid.side_r[17]`` to ``side_r[18]``
   * - ``yf_loop_unit``
     - 699ac9e
     - 23,350.9
     - 13
     - ``post_ep_r`` to the gain's ``low_r``
   * - ``yf_kf_engine``
     - 2f23c2c
     - 39,901.9
     - 3
     - ``i_reg[38]`` to ``u_regs.isolations_r[29]``
   * - ``yf_context_store``
     - 7a675ee
     - 5,163.1
     - 37
     - 
   * - ``yf_host_if`` (``NUM_EVENT_SOURCES=4``)
     - 699ac9e
     - 6,298.2
     - 23
     - ``i_rst_n`` to ``o_m_bready``
   * - ``yf_sample_cond``
     - 3a1f4e3
     - 1,384.1
     - 25
     - ``notch_step_r[5]`` to ``u_notch.freq_r[1][30]``
   * - ``yf_timebase``
     - f2f6eb4
     - 540.0
     - 31
     - ``next_lo_r[0]`` to ``cmd_step_carry_r``
   * - ``yf_acq_accum``
     - 052d5ad
     - 22,695.7
     - 4
     - ``u_rq_y_im.o_value[1]`` to ``square_im_3_r[30]``
   * - ``yf_acq_engine``
     - 3a10685
     - 77,000.7
     - 22
     - stage 6 of the inverse FFT to the twiddle multiplier of stage 7

The host interface now has six event sources in the top, and it and the acquisition engine were
not synthesized again after the abort was added.

Arrays and the RAM rule
-----------------------

Arrays over 4,096 bits must sit behind the RAM wrappers, which map them to the platform's macros.
The arrays of the default ``yf_top`` were read from the elaborated design:

.. list-table::
   :header-rows: 1

   * - Array
     - Bits
     - Note
   * - ``yf_corr_lane.prm_r`` (each of 16 lanes)
     - 6,656
     - flip-flops, above the rule (see the known issues)
   * - ``yf_ram_sp`` and ``yf_ram_1r1w`` arrays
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

Layout
------

``make pnr PNR_TOP=<unit>`` synthesizes one unit and takes it through placement and routing at
the slow (WC) and fast (BC) corners, and a script fails the run on a missing report, an unparsed
line, an open net, a router DRC violation or a negative slack. The block is far past 40,000 cells,
so it is laid out unit by unit at the default parameters. Slack is in ps and area includes the
macros.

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

``make pnr-eq`` proved the routed netlists of ``yf_timebase``, ``yf_sample_cond``,
``yf_context_store``, ``yf_dump_collect`` and ``yf_host_if`` equal to their RTL. ``make
gate-reset`` started the synthesized netlists of ``yf_timebase``, ``yf_sample_cond``,
``yf_context_store`` and ``yf_dump_collect`` from unknown values and saw every one-bit output
known after reset. It fails for ``yf_host_if`` on ``o_ctx_req_commit``, a request field with no
reset. The lane, extended integration, the scheduler, the loop unit and the acquisition engine
were not laid out, and the synthesized two-lane netlist did not run ``top_one_channel``.
