Architecture
============

Yaffle-GNSS tracks up to 128 channels on the L1/E1 and L5/E5a bands with one clock of 600 MHz.
Samples arrive on two AXI4-Stream ports at 75 MS/s, so there are eight clock cycles per sample. We
spend those eight cycles on eight channels: a correlator lane holds eight channel slots and visits
each of them once per sample. Sixteen lanes give the 128 channels of the default build.

Every code epoch of a channel produces a dump. Dumps are added up into coherent intervals of 1 to
100 ms, and every interval end is processed once by a shared loop unit (and, later, a shared Kalman
engine). For every epoch, the composer prepares the NCO words that the lane loads at the channel's
next epoch. Records go to rings in host memory, and commands come from a ring in host memory.

.. code-block:: text

    L1 stream -> [conditioning L1] --+--> [correlator array: lanes x 8 slots] --dumps--> [dump queue]
    L5 stream -> [conditioning L5] --+       ^ pending updates   ^ code words                |
                                     |       |               [code memory]                   v
    [timebase] -- windows, time, PPS |       |                                    [extended integration]
                                             |                                               | items
    [context store] <-- commits --- [host interface] <-- records -- [composer] <-- [update scheduler]
                                     AXI4-Lite, AXI4 master, irq        ^                |
                                                                        +--- [loop unit] <+

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Job
     - Storage
   * - sample conditioning (one per band)
     - input FIFO, pulse blanking, DC removal, notch filters, requantization, power
       statistics
     - flops
   * - timebase
     - sample windows, receiver time, PPS, time marks, latch windows
     - flops
   * - correlator array
     - ``NUM_LANES`` lanes, code memory and its refill arbiter, dump collector and queue,
       measurement collector
     - slot state in flops, code memory in SRAM
   * - context store
     - generation bits, staging and the commit protocol
     - flops
   * - extended integration
     - secondary-code wipe-off, block and interval sums, bit-transition search, FLL cross and dot
       sums, raw dumps
     - SRAM
   * - update scheduler
     - one item per channel, arrival-order dispatch, one item in flight per channel
     - SRAM and a FIFO of channel numbers
   * - loop unit
     - discriminators, loop filters, closure sequence, lock detectors, C/N0, false lock
     - SRAM
   * - Kalman engine
     - channel filter of every channel in Kalman mode on one binary32 FMA and one divider, 16
       hardware threads, fixed microprogram
     - register file and state SRAM
   * - composer
     - NCO word composition, aiding queue and recomposition, residue carry, saturation, tracking
       records, commit completion
     - SRAM
   * - host interface
     - registers, command fetch and decode, code load, record rings, interrupts
     - FIFOs
   * - acquisition engine
     - capture at 4.096 MS/s, replica, FFT search over Doppler bins, peak (``doc/acquisition.rst``)
     - SRAM

Sample conditioning
-------------------

A conditioning unit is a short pipeline whose stages advance together when the output register
is free. The two notch filters (``yf_cond_notch``) sit between DC removal and requantization and
share one engine with one complex multiplier, four 16x16 products per cycle. Because each notch
is recursive, the engine takes one sample and finishes both filters before it takes the next, so
it runs at one sample per eight cycles, the stream's rate. When both notches are off and the
engine is empty, the DC stage feeds requantization directly, with the old timing.

.. list-table:: Notch schedule, phase 0 being the cycle after the sample is taken
   :header-rows: 1

   * - Phase
     - Notch 1
     - Notch 2
     - Multiplier
   * - taken
     - output (subtract the estimate)
     -
     -
   * - 0
     - frequency update, leakage
     - output
     - squares of both estimates
   * - 1
     - rotation index
     - frequency update, leakage
     -
   * - 2
     - table read
     - rotation index
     -
   * - 3
     - quadrant
     - table read
     -
   * - 4
     - rotation products
     - quadrant
     - notch 1
   * - 5
     - product sums
     - rotation products
     - notch 2
   * - 6
     - rounding, new estimate
     - product sums
     -
   * - 7
     -
     - rounding, new estimate
     -

The sample leaves the engine after phase 1 with both notch outputs and both removed powers.
Notch 2's new estimate is written at the edge that takes the next sample, which needs it only
in its phase 0. The rotation (``yf_cond_rotation``) is a free-running pipeline of three
stages: index rounding with the choice of the octant, table read and quadrant. Its table holds an eighth wave of sine and one of
cosine, 513 entries of 15 bits each, as constants in logic. Past the eighth wave, it reads the
table at the mirrored index and swaps sine and cosine. The table is read in four blocks of 128
entries at once, and the quadrant stage picks the block, with entry 512 held as a constant.

``make synth SYNTH_TOP=yf_sample_cond`` estimates one conditioning unit at 10,433 cells and an
area of 1,384.1 µm² on 3a1f4e3, and meets the 1,667 ps clock with 25 ps to spare. The same run on the unit
without notches gave 2,871 cells and 395.3 µm².

Lane
----

A lane is an eight-stage ring. Slot state enters the ring at the load stage and is written back
eight cycles later, just before the slot's next visit, so no bypass is needed. One stage holds at
most one 32-bit add or one 16x16 partial-product reduction, so the 64-bit carrier phase and the
frequency accumulation are split over two stages with a registered carry. The code source (Gold
generator or code memory) runs a few chips ahead of the prompt, into an eight-chip window that the
five taps read from.

We decide a configuration flip one code period ahead, at the epoch that opens the last period of
an interval. The architecture allowed the flip to be decided at the interval-end epoch itself, but
then the code source, which runs ahead, would already have produced chips of the old code past the
boundary. Deciding one period earlier lets the source switch to the new code exactly at chip 0.

Measurement latch
-----------------

The timebase turns the four latch triggers (the LATCH command's schedule, a register write, the
PPS and a time mark) into one latch flag that travels with a window's start strobe. Each lane
copies its running slots' NCO state as it reads them for that window, so all channels are taken
at the same sample without a pipeline of their own, and the collector in the correlator array
writes one measurement record per copy. The collector is busy until its last record has left, and
the timebase skips and counts a latch that comes earlier. We chose this over a stall of the lanes,
which would disturb tracking, and over a deeper snapshot store, which would cost 20 kbit per
extra latch at 128 channels. Draining 128 records takes 512 cycles when the ring writer keeps up,
so latches about 1 µs apart are taken, far more often than any trigger needs.

Update path
-----------

Extended integration turns every dump into exactly one item: an update item at an interval end and
an epoch item otherwise. The scheduler passes update items through the loop unit and epoch items
straight to the composer, keeping each channel's items in order and never holding two items of one
channel in flight. Loop results come back to the scheduler. A channel in Kalman mode then goes
through the Kalman engine, and every update reaches the composer through one port. The composer
writes the pending update for the next epoch and, at interval ends, the tracking record.

The loop unit runs for Kalman channels too, so lock, C/N0 and false lock are always reported. In
Kalman mode the composer takes the carrier correction from the filter's frequency and phase steps
and keeps the loop outputs it had, so a change of mode in either direction leaves the carrier word
where it was.

Kalman engine
-------------

The engine is a barrel of 16 threads sharing one binary32 FMA and one divider, described in
``doc/kalman.rst``. A thread runs one channel's update through a fixed microprogram with no
branches, so every update costs the same number of cycles, and results leave in the order the
items arrived. The filter works on errors relative to the NCO. The corrections it asks for are
quantized to the NCO's resolution before they are applied, and the filter subtracts the quantized
values, predicted to the epoch at which the lane loads them, at its next update. We chose 16
threads because the FMA's write-back latency of 15 cycles must fit in one barrel turn.

Transition search
-----------------

On data channels, extended integration keeps the blocks of an interval apart and, at the
interval end, searches the sign hypotheses one per cycle for the largest prompt power, then adds
the blocks with the winning signs. The dump input waits during the search, at most 32 cycles at
M = 5, which the dump buffers absorb.

Budgets
-------

.. list-table::
   :header-rows: 1

   * - Path
     - Need at full load
     - Capacity
   * - lane
     - one slot per cycle
     - eight slots in eight cycles
   * - code memory
     - 41 M reads/s
     - 600 M reads/s, one read per cycle
   * - dump path
     - 128 dumps in one window
     - one per cycle into the queue, one per 4 cycles through integration
   * - loop unit
     - 128 updates per ms
     - one per 16 cycles, 2,048 cycles for 128
   * - composer
     - 128 items per ms
     - one per 8 cycles
   * - record DMA
     - about 25 MB/s
     - 9.6 GB/s with 30% of write responses stalled
