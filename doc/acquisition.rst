Acquisition engine
==================

The acquisition engine searches one code over a grid of Doppler bins and code phases while the
correlator lanes keep tracking. An ACQ_START command makes it capture ``B`` milliseconds of the
conditioned L1/E1 stream at 4.096 MS/s. It then transforms the replica once and, for every bin and
every millisecond block, wipes off the bin's carrier, correlates the block with the replica through
a forward FFT, a multiply by the stored conjugate replica spectrum and an inverse FFT, and adds the
squared magnitudes into 4,096 non-coherent sums. The largest sum, a second peak and a noise mean
go to the host as one acquisition record on ring 3.

.. code-block:: text

    window_samples.l1 -> [decimator] -> [capture RAM 10,240 x 32]
                                               |
    [Gold generator | code memory] -> [replica] |
                  |                             v
                  +----------> [carrier wipe-off] -> [forward FFT] -> [x conj(R)] -> [inverse FFT]
                                                           | replica spectrum   ^
                                                           +--> [replica RAM] --+
    [inverse FFT] -> [|y|^2] -> [sum RAM, two banks] -> [peak finder] -> [record]

Every stage after the capture takes one sample per cycle with no stall, so the search time grows
by 4,096 cycles per bin and block (see "Search time" below).

All arithmetic below is integer. ``rq(v, s, w)`` is the requantization used at every narrowing
step: add ``2^(s−1)`` when ``s`` is not zero, shift right arithmetically by ``s``, and saturate to
the symmetric range ``−(2^(w−1)−1)`` to ``+(2^(w−1)−1)``. A reference model must follow these steps
bit for bit.

Capture
-------

The capture starts at the first window that starts after the engine has accepted the command. Its
receiver time is reported in record words 2 and 3. From then on, every window's L1/E1 sample
(``window_samples.l1``, the sample that the lanes see) enters the decimator, including windows
in which the band is disabled and the sample is zero.

We decimate from 75 MS/s to 4.096 MS/s by integrate and dump. The ratio is exactly 9,375/512, so
the dump is timed by a phase counter of modulus 9,375 that gains 512 per input sample:

#. ``sum_i += x_i`` and ``sum_q += x_q`` (the sums start at zero).
#. ``θ += 512`` (``θ`` starts at zero).
#. If ``θ ≥ 9375``: ``θ −= 9375``, the captured sample is ``(rq(sum_i, c, 4), rq(sum_q, c, 4))``,
   and both sums clear.

``c`` is the capture shift of ``ACQ_SCALE``. Captured samples lie in −7 to +7. A dump covers 18
or 19 input samples (19 for the first). The integrate-and-dump filter is the anti-alias filter.
Its response, normalized to DC, is ``|sin(π·f·L/75 MHz) / (L·sin(π·f/75 MHz))|`` for a length ``L``
of 18 or 19, which is
about −0.9 dB at ±1 MHz and −3.9 dB at ±2.048 MHz and has its first nulls near ±4.1 MHz, so the
band edge aliases. We accept this, because a search only needs the main lobe of the
C/A and E1 spectra.

The capture takes exactly ``4096·B`` samples, where ``B`` is the block count of the command, and
stops. Sample ``m`` is stored in byte ``m mod 4`` of capture word ``m div 4``, with I in bits
``[3:0]`` and Q in bits ``[7:4]`` of the byte. The capture RAM holds 10,240 words, that is 40,960
samples or 10 ms. The host can read it back through ``ACQ_CAPTURE_INDEX`` and
``ACQ_CAPTURE_DATA`` while the engine is idle.

The read data of ``ACQ_CAPTURE_DATA`` comes from a register, as that of every other register of
the engine does. To keep the one-cycle read of the register bus, the engine reads the word at
``ACQ_CAPTURE_INDEX`` from the RAM ahead of the register read and holds it. The RAM is read in the
cycle that the index is written, at the new index, and in the first cycle that the capture and the
feed both leave the RAM free, at the kept index. In the cycle after such a RAM read the RAM's
output stands in for the held word, so a read right after the index write returns the new word.
The RAM is free at least one cycle before busy clears, so a read while idle never meets a stale
word (assertion ``a_capture_word_ready``).

Replica
-------

The replica is one millisecond of code, 1,023 chips, sampled 4,096 times. The code NCO gains
``1023·2^20`` per sample in units of 2^-32 chip, so sample ``n`` (0 to 4,095) reads chip
``floor(1023·n / 4096)`` of the replica's millisecond, and its half-chip bit is 1 when
``(1023·n) mod 4096 ≥ 2048``.

Command word 1 selects the code:

* Bit 7 clear, a 1 ms code. The replica is chips 0 to 1,022.
* Bit 7 set, a 4 ms E1 code of 4,092 chips with BOC(1,1). The code quarter ``q`` (bits ``[9:8]``)
  selects chips ``1023·q`` to ``1023·q + 1022``.
* Bit 6 clear, the Gold source. Chip ``j`` of the code is the output of the two generators of
  ``ACQ_G1_*`` and ``ACQ_G2_*`` after ``j`` steps, with the lane's generator rules (the state is
  loaded at chip 0 and, when a reload count is set, after every ``r`` chips).
* Bit 6 set, the code memory. Chip ``j`` of code ``n`` (bits ``[5:0]``) is bit ``j mod 32`` of
  code-memory word ``320·n + (j div 32)``, as for the lanes. The words are read through the
  correlator array's acquisition port.

A chip bit 0 gives +128 and a chip bit 1 gives −128. With BOC the value is negated when the
half-chip bit is 1. The replica enters the forward FFT as a real frame (imaginary part zero). Its
spectrum ``R(k)`` is requantized to ``rq(R, 4, 16)`` in both parts and stored conjugated in the
replica RAM (4,096 x 32) at the natural index ``k``.

The engine builds the replica into a chip register while the capture runs, so the replica never
delays the search.

Search
------

Bins are searched in order ``b = 0`` to ``N − 1`` at frequency ``f_b = f_0 + b·Δf`` (Hz, from the
command). For every bin, blocks ``k = 0`` to ``B − 1`` are searched in order, and block ``k`` is
captured samples ``4096·k`` to ``4096·k + 4095``.

*Carrier NCO.* The bin's frequency word is the low 32 bits of ``floor(f_b · 68719477 / 2^16)``,
in 2^-32 cycle per sample at 4.096 MS/s. The constant is ``2^48 / 4096000`` rounded, so 500 Hz
gives ``0x00080000``. The phase ``φ`` is zero at the first sample of block 0 of every bin and
gains the word after every sample, through all blocks of the bin.

*Sine table.* The index is ``φ[31:26]``, and the table holds
``C(i) = round(31·cos(2π·(i + 0.5)/64))`` and ``S(i) = round(31·sin(2π·(i + 0.5)/64))`` (``round``
to the nearest integer, halves away from zero). The table is generated by
``rtl/acq/gen_acq_tables.py``.

*Wipe-off.* For a captured sample ``(x_i, x_q)``, ``w_i = x_i·C + x_q·S`` and
``w_q = x_q·C − x_i·S``. These enter the forward FFT on 10-bit rails.

*Forward spectrum.* ``X(k)`` is the forward FFT of the 4,096 wiped samples of the block, without
scaling. It is requantized to ``Xq = rq(X, x, 16)`` in both parts, where ``x`` is the spectrum shift
of ``ACQ_SCALE``.

*Product.* With the stored conjugate ``Rc = (Rr, −Ri)``, ``P_r = Xq_r·Rc_r − Xq_i·Rc_i`` and
``P_i = Xq_r·Rc_i + Xq_i·Rc_r``, exact in 32 bits. The inverse FFT takes ``rq(P, p, 16)``, where
``p`` is the product shift.

*Correlation.* ``Y(τ)`` is the inverse FFT without the 1/4096 factor. It is requantized to
``Yq = rq(Y, y, 16)``, where ``y`` is the correlation shift, and the block's power at code phase
``τ`` is ``p(τ) = Yq_r² + Yq_i²`` (below 2^31).

*Sums.* For a 1 ms code there is one sum per code phase, ``S_0(τ)``. For a 4 ms code there are
four, and block ``k`` adds to ``S_(k mod 4)``. A sum is the total of its blocks' powers, saturated
at ``2^32 − 1``, and a sum with no block is zero. The total is ``T(τ) = S_0(τ)`` for a 1 ms code
and ``min(S_0 + S_1 + S_2 + S_3, 2^32 − 1)`` for a 4 ms code.

The code phase has this meaning: a peak at ``τ`` means that the first sample of the replica's
millisecond lines up with captured sample ``τ`` (and ``τ + 4096·k``).

The ``ACQ_SCALE`` defaults are capture 2, spectrum 0, product 11 and correlation 7. With
conditioned samples of 2 LSB standard deviation per rail, the noise of ``Yq`` has a standard
deviation of about 800, and a signal at −18 dB per window sample adds about 5·10^8 per block at
its peak, so that peak saturates after eight blocks (``acq_engine_gold``). A host that sums ten
blocks of strong signals raises the correlation shift.

Results
-------

The peak finder watches the totals of the last block of every bin as they are written.

*Peak.* The peak is the largest ``T`` of the search. On equal values the earlier one wins, in
search order (bins in order, code phases 0 to 4,095 inside a bin).

*Second peak.* The second peak is the largest ``T`` in the peak's bin at a code phase whose
circular distance ``min(|τ − τ_p|, 4096 − |τ − τ_p|)`` from the peak's code phase ``τ_p`` is at
least 5 samples. One chip is 4.004 samples, so the cells that are not excluded are more than one
chip away. It is zero if no cell qualifies (never the case for 4,096 cells).

*Noise mean.* The noise mean is ``floor(ΣT / 4096)`` over all 4,096 code phases of the peak's bin,
the peak and its neighbours included.

*E1 sums.* For a 4 ms code, record words 9 to 12 hold ``S_0`` to ``S_3`` at the peak. For a 1 ms
code they are zero.

Command
-------

ACQ_START (opcode ``0x05``) reaches the engine through the decoder's unit-command port. The
channel field of the header is ignored.

.. list-table::
   :header-rows: 1

   * - Word
     - Field
   * - 1
     - ``[5:0]`` memory code number, ``[6]`` source (1 memory, 0 Gold), ``[7]`` 4 ms E1 code with
       BOC(1,1), ``[9:8]`` code quarter (4 ms codes only)
   * - 2
     - first bin ``f_0``, signed Hz
   * - 3
     - bin step ``Δf``, Hz, 0 to 65,535
   * - 4
     - bin count ``N``, 1 to 255
   * - 5
     - block count ``B``, 1 to 10

The engine answers three cycles after the request. The checks, in this order:

.. list-table::
   :header-rows: 1

   * - Condition
     - Outcome
   * - ``N`` of 0 or above 255, ``B`` of 0 or above 10, ``Δf`` above 65,535, ``f_0`` below
       −2,048,000, or a last bin ``f_0 + (N−1)·Δf`` above +2,047,999
     - rejected, reason ``RANGE`` (``0x06``)
   * - the L1/E1 band is disabled (host ``CTRL[0]`` clear two cycles after the request),
       which includes a block with no band enabled
     - rejected, reason ``NOT_RUNNING`` (``0x0C``)
   * - the engine is busy with an earlier search (``ACQ_STATUS[0]``, see "Search time")
     - rejected, reason ``ACQ_BUSY`` (``0x0D``)
   * - otherwise
     - accepted, the search number increments

Unused bits of the command words are ignored. The capture waits for windows, and with no band
enabled no window starts, so a search that loses its band during the capture waits until the host
aborts it.

Search phases
-------------

A search passes through the phases that ``ACQ_STATUS[2:1]`` shows. The engine is still idle in
the cycle of the acceptance, and each later phase begins at a fixed cycle:

.. list-table::
   :header-rows: 1

   * - Phase
     - First cycle
     - What happens
   * - 1 capture
     - the cycle after the acceptance
     - The replica load starts and the capture waits for its first window.
   * - 2 search
     - the cycle after the feed start
     - The feed starts in the first cycle of the capture phase in which the capture has ended and
       the replica is loaded. The phase lasts ``4096·(N·B + 3) + 78`` cycles (see "Search time").
   * - 3 record and flush
     - the cycle of the record's first beat, or the cycle after an abort
     - The engine offers the record and feeds the last flush frames, or drains after the abort.
   * - 0 idle
     - the cycle after the record has been taken and the third flush frame fed, or the cycle
       after the drain
     - After an abort, ``ACQ_STATUS[0]`` stays set until the event has been taken.

A register access sees the phase of the cycle in which the engine takes it. A read of
``ACQ_STATUS`` in the cycle of the acceptance therefore returns 0, and a search shows busy from the
first cycle of its capture phase.

Abort
-----

Writing 1 to ``ACQ_CTRL[0]`` in the capture or search phase aborts the search. The search ends
without a record, and the engine writes one ``ACQ_ABORTED`` event (code ``0x0B``) with the search
number, the receiver time of the abort and the phase in which it came (1 capture, 2 search). The
engine then drains and becomes idle:

* In the capture phase the capture stops at once, and the feed does not start. The engine has
  drained in the first cycle after the abort in which the capture has stopped and the replica is
  loaded, and the event is offered in the next cycle. The load runs to its end (see "Drain after an
  abort in the capture" below).
* In the search phase the feed ends the frame it is sending and then sends flush frames, until
  that frame has left the inverse FFT, which happens in the third flush frame. The engine has
  drained at the end of that flush frame, so the event is offered at most 4·4,096 + 16 cycles
  after the abort.

The aborted frames pass the sums and the peak finder, and the next search starts them afresh, as
after a record. While the engine drains, ``ACQ_STATUS`` shows busy and phase 3. The event is offered
to the host interface once the engine has drained, and ``ACQ_STATUS[0]`` stays set (with phase 0)
until the host interface has taken it, so an ACQ_START before then is rejected with ``ACQ_BUSY``.
An abort in the record phase, or while the engine is idle, does nothing and writes no event. The
capture words hold what the aborted capture wrote.

Abort at the phase edges
~~~~~~~~~~~~~~~~~~~~~~~~

An abort takes effect in the cycle in which the engine sees the write on its register port, and
the phase of that cycle decides the outcome:

.. list-table::
   :header-rows: 1

   * - Cycle of the abort
     - Outcome
   * - the acceptance or earlier
     - nothing, as in the idle engine. The search runs to its record.
   * - from the cycle after the acceptance to the cycle of the feed start
     - no record, one ``ACQ_ABORTED`` event with phase 1
   * - from the cycle after the feed start to the cycle before the record's first beat
     - no record, one ``ACQ_ABORTED`` event with phase 2
   * - the cycle of the record's first beat (``o_rec_valid`` first high), or any later cycle
     - the whole record, no event

Every accepted search therefore ends with exactly one record or exactly one event. We ignore an
abort in the cycle of the acceptance because ``ACQ_STATUS`` still reads idle in it, so an abort
written after the host has read busy always takes effect. An accepted ACQ_START writes no event,
so a host that aborts a search it has just started waits until ``ACQ_STATUS`` shows busy. An abort
in the cycle of the feed start keeps the feed from starting, so that a capture-phase abort never
waits for flush frames, and its event comes two cycles after the abort. We do not suppress a
record whose first beat is offered, because a beat once offered must be held until it is taken,
and we do not write an event after a record, because the host would then have two answers for one
search.

``make test-acq_engine_abort_capture`` places an abort in the cycle of the acceptance and in the
cycle of the feed start, and one cycle before and after each. ``make
test-acq_engine_abort_record`` places one in the cycle of the record's first beat, one cycle
before it and one after it.

Drain after an abort in the capture
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The replica load starts in the cycle after the acceptance and does not wait for windows. The
longest drain follows an abort in the first cycle of the capture phase, and the event is then
offered two cycles after the last cycle of the load:

* A Gold replica steps the generators once per cycle from chip 0 to the replica's last chip, so
  the load takes ``1023·(q + 1)`` cycles for code quarter ``q`` (0 for a 1 ms code). The event
  comes 1,025 cycles after the acceptance for a 1 ms code and 4,094 cycles after it for quarter 3
  of a 4 ms code.
* A memory replica reads its ``W`` words one after another, 32 words, or 33 for a 4 ms quarter
  other than 0, whose first chip is not at the start of a word. Each read takes a request cycle and
  a data cycle, and each of the 1,023 chips takes one cycle, so an unhindered load takes
  ``2·W + 1023`` cycles.

A memory read also waits in every cycle in which a lane read uses its bank ("Code memory" in
``doc/interface/regs_corr.rst``). Every slot asks for a word at most once every 256 cycles and is
granted within ``8·NUM_LANES`` cycles, so at 16 lanes a run of ``L`` cycles holds at most
``128·ceil((L + 128)/256)`` lane reads. Every cycle of the load either makes progress or is
blocked by a lane read, so the first ``t`` cycles of the load make progress in at least
``t − 128·ceil((t + 128)/256)`` cycles, and the load has ended by the first ``t`` at which this
reaches ``2·W + 1023``:

.. list-table::
   :header-rows: 1

   * - Words ``W``
     - Unhindered load
     - Longest load
     - Event after the acceptance
   * - 33 (4 ms code, quarter 1 to 3)
     - 1,089 cycles
     - 2,369 cycles, of which at most ``128·ceil(2497/256)`` = 1,280 are blocked
     - at most 2,371 cycles
   * - 32 (1 ms code, or quarter 0)
     - 1,087 cycles
     - 2,367 cycles, of which at most 1,280 are blocked
     - at most 2,369 cycles

A host load into the same bank takes turns with the acquisition reads and can lengthen the load
further, and these bounds do not include it.

``make test-acq_engine_abort_mem`` measured these drains. Its testbench has no code memory, so it
models the lanes at the engine's code-memory port rather than through the code memory's arbiter.
From the cycle after the acceptance, it blocks every acquisition read that the rule above still
allows over every run of cycles. The events came at the bounds, 2,371 cycles after the
acceptance for quarter 3 of a 4 ms memory code and 2,369 cycles for a 1 ms memory code, and at
the Gold figures above. The test checks each Gold event at its figure and each memory
event against its bound, and it checks that the cycles of a memory load that were not blocked
number exactly ``2·W + 1023``. The bounds hold for any order of lane reads and the model reaches
them, so no order allowed by the rule gives a longer load.

Record
------

The record follows the acquisition record table of the interface specification. The header has
class 3 and channel 0, and its class flags are:

.. list-table::
   :header-rows: 1

   * - Bit
     - Flag
   * - 16
     - 4 ms code
   * - 17
     - a captured sample saturated in the capture requantization
   * - 18
     - a value saturated in ``rq`` of the replica spectrum, ``Xq``, the product or ``Yq``
   * - 19
     - a sum or a total saturated at ``2^32 − 1``

Word 1 ``[15:0]`` is the search number, the count of accepted ACQ_START commands since reset
(the first search is 1, wrapping at 16 bits). Word 6 is ``f_0 + b_p·Δf`` of the peak's bin.
The record is offered to the host interface as four beats.

Search time
-----------

The capture takes ``B`` milliseconds from the first captured window (75,000 windows per
millisecond). The search then feeds the forward FFT without a gap: the replica frame, ``N·B``
block frames and flush frames of zeros. The record's first beat is offered 78 cycles into the
third flush frame, once the last block has passed both pipelines (4,121 beats each), the
product stage, the sums and the peak finder. So the search time, from the first cycle of the
search phase (the cycle after the feed start) to the first beat of the record, is
``4096·(N·B + 3) + 78`` cycles.

.. list-table::
   :header-rows: 1

   * - Bins and blocks
     - Search time
     - Source
   * - 7 x 2
     - 69,710 cycles
     - measured, ``make test-acq_engine_gold`` (``ACQ_SEARCH_CYCLES``)
   * - 41 x 1
     - 180,302 cycles, 0.30 ms
     - formula
   * - 41 x 10
     - 1,691,726 cycles, 2.82 ms
     - formula

The engine stays busy until the record has been taken and the third flush frame has been fed,
which is 4,018 cycles after the first beat of the record unless the host interface holds the
record longer, because the pipelines must stop at a frame boundary. Flush frames still in
the pipelines are discarded by their tags at the start of the next search.

Engine ports
------------

``yf_acq_engine`` sits in ``yf_top`` beside the correlator array.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Description
   * - ``i_clk``, ``i_rst_n``
     - in
     - 1, 1
     - clock and synchronous reset
   * - ``i_window_start``
     - in
     - 1
     - window-start strobe of the timebase
   * - ``i_sample``
     - in
     - ``sample_t``
     - ``window_samples.l1`` of the window
   * - ``i_window_time``
     - in
     - ``rx_time_t``
     - receiver time of the window
   * - ``i_cmd_valid``, ``i_cmd_words``
     - in
     - 1, ``cmd_words_t``
     - unit-command request of the decoder (every unit command, the engine takes opcode
       ``0x05``)
   * - ``o_cmd_rsp_valid``, ``o_cmd_rsp_ok``, ``o_cmd_rsp_reason``
     - out
     - 1, 1, 8
     - answer to ACQ_START, zero otherwise
   * - ``o_code_valid``, ``i_code_ready``, ``o_code_addr``
     - out, in, out
     - 1, 1, 15
     - code-memory read request to the array's acquisition port
   * - ``i_code_rvalid``, ``i_code_rdata``
     - in
     - 1, 32
     - read data, one cycle after the request is taken
   * - ``o_rec_valid``, ``o_rec``, ``i_rec_ready``
     - out, out, in
     - 1, ``rec_beat_t``, 1
     - acquisition record beats to the host interface's class-3 input
   * - ``i_reg``, ``o_reg_rdata``
     - in, out
     - ``reg_req_t``, 32
     - register window ``0xB000``

RAMs
----

.. list-table::
   :header-rows: 1

   * - RAM
     - Size
     - Wrapper
     - Use
   * - capture
     - 10,240 x 32
     - ``yf_ram_sp``
     - written by the decimator, one word per four samples, read one word per four cycles
   * - replica
     - 4,096 x 32
     - ``yf_ram_sp``
     - written from the replica frame, read once per forward output beat
   * - sums
     - two banks of 2,048 x 128
     - ``yf_ram_sp``
     - even code phases in bank 0 and odd in bank 1, four 32-bit sums per word

The sums are updated by read-modify-write at one code phase per cycle. A code phase is read in one
cycle and written three cycles later, and because consecutive code phases alternate banks and
the latency is odd, each bank sees one read or one write per cycle. This relies on the inverse
FFT's output being gap-free, which holds because the engine feeds the forward FFT in every cycle
from the replica frame to the last flush frame.

Synthesis
---------

Each acquisition unit but the FFT pipelines was synthesized on its own with
``make synth SYNTH_TOP=<unit>`` against the 1,667 ps clock and the port delays of
``syn/yf_top.sdc``. The estimates meet the clock with this much to spare: ``yf_acq_capture``
118 ps, ``yf_acq_replica`` 69 ps, ``yf_acq_feed`` 8 ps, ``yf_acq_peak`` 6 ps, ``yf_acq_cmd``
4 ps and ``yf_acq_xmul`` 0 ps. ``yf_acq_accum`` missed by 14 ps on the 33-bit sum of two of
its sums. Its four sums are now added in 16-bit halves, which are joined in the output stage,
and on 052d5ad it meets the clock with 4 ps to spare, with its latest path in a square of the
power stage. Synthesis trades spare time for area, so small margins are expected. The latest
paths are the product stage's 16 x 16 multiply, the accumulator's squares and the carrier phase
add.

The whole engine with both FFT pipelines (``make synth SYNTH_TOP=yf_acq_engine``) was run three
times. On 931e98e it missed the clock by 114 ps on the peak finder's noise sum. On 69e93dd, with
the power stage's sum of squares split over two stages at bit 16, it met the clock with 40 ps to
spare, with its latest path in the inverse FFT's delay line. On 78a64b4, with the noise sum run
one cycle behind the peak search on its own copy of the total, it has 134,243 cells, 28,111 of
them registers, and misses by 34 ps (2.0%) in a twiddle multiplier of the inverse FFT, within the
3% by which the estimate and a layout differ. No acquisition unit outside the FFT pipelines is on
the latest path of that run.

Two later runs on the same target: on 052d5ad, with the accumulator's total in halves, the
engine missed by 39 ps from the beat parity through a delay line's output select into an adder
of the inverse FFT's stage 7. Synthesis keeps one flip-flop for the parity of every counter
that moves on beats, so that select had a large load. The delay lines on RAM now load their
output register at each beat, and on 3a10685 the engine has 134,360 cells, 28,081 of them
registers, 5 ``fakeram7_128x64`` and 162 ``fakeram7_256x32``, and meets the clock with 22 ps to
spare. Its latest path is the low partial product of the twiddle multiplier ahead of the inverse
FFT's stage 7.

FFT pipelines
-------------

The engine has two streaming 4,096-point FFT pipelines. ``yf_acq_fft_fwd`` computes the forward
DFT

.. math::

   X[k] = \sum_{n=0}^{4095} x[n] \, e^{-j 2 \pi n k / 4096}

with a radix-2\ :sup:`2` single-delay feedback (SDF) pipeline, decimation in frequency. It takes
its input in natural order and delivers its output in bit-reversed order. ``yf_acq_fft_inv``
computes the inverse DFT without the factor 1/4096,

.. math::

   x[n] = \sum_{k=0}^{4095} X[k] \, e^{+j 2 \pi n k / 4096},

with a radix-2\ :sup:`2` SDF pipeline in decimation in time. It takes its input in bit-reversed
order and delivers natural order, so the output of the forward pipeline can feed it directly.

.. list-table:: Ports of ``yf_acq_fft_fwd`` and ``yf_acq_fft_inv``
   :header-rows: 1

   * - Port
     - Width
     - Meaning
   * - ``i_clk``
     - 1
     - clock
   * - ``i_rst_n``
     - 1
     - synchronous reset, active low
   * - ``i_valid``
     - 1
     - an input beat
   * - ``i_re``, ``i_im``
     - ``IN_W``, signed
     - input sample
   * - ``o_valid``
     - 1
     - an output beat
   * - ``o_re``, ``o_im``
     - ``OUT_W``, signed
     - output sample
   * - ``o_index``
     - 12
     - natural-order index of the output sample (``k`` forward, ``n`` inverse)

.. list-table:: Parameters
   :header-rows: 1

   * - Parameter
     - Range
     - Meaning
   * - ``IN_W``
     - 2 to 19
     - bits per input rail
   * - ``OUT_W``
     - at least ``IN_W + 13``, default ``IN_W + 13``
     - bits per output rail

Structure
~~~~~~~~~

The forward pipeline is a chain of twelve radix-2 SDF butterfly stages with delays of 2,048, 1,024
and so on down to 1 beat. The inverse pipeline has the same stages in the opposite order, with
delays from 1 up to 2,048. A stage with delay ``D`` works on spans of ``2D`` positions. In the
first half of a span it stores its input in the delay line and sends out the differences stored
during the previous span. In the second half it sends out the sums of the stored and the new
samples and stores their differences. The stages form six pairs, with a twiddle multiplier
between two pairs.

Delay lines of up to 512 bits are shift registers. A longer line is a single-port RAM behind
``yf_ram_sp`` whose words hold two samples, so the line reads a word on even beats and writes one
on odd beats. A read returns its word in the cycle after the beat, and a register holds it until
the beats that need it. The line's output is a register too, loaded at each beat with the
sample of the next beat. ``yf_ram_sp`` keeps lines of up to 4,096 bits in flops and tiles larger
ones with macros.

Every register moves on input beats only. Each stage and multiplier counts the stream position of
its input from reset, starting from minus the number of beats between the pipeline input and
itself, so the twiddle lookup can run three positions ahead of the data. A flag travels with the
samples and marks those that belong to a frame, so the samples left over from before a reset are
never shown on ``o_valid``. A reset therefore needs no clearing of the delay lines.

Framing and order
~~~~~~~~~~~~~~~~~

The first input beat after reset is sample 0 of a frame, and frames follow back to back, 4,096
beats each. There is no ready signal. The pipeline moves only on input beats, so every internal
register holds its value while ``i_valid`` is low. A user flushes the last frame by feeding the
next frame or zeros.

The ``m``-th output beat of a frame carries stream position ``m``. For the forward pipeline that
is ``X[k]`` with ``k`` the 12-bit reversal of ``m``, and for the inverse pipeline it is ``x[m]``.
The input of the inverse pipeline at stream position ``m`` must be ``X[k]`` with ``k`` the 12-bit
reversal of ``m``. ``o_index`` gives ``k`` or ``n`` for every output beat.

Latency
~~~~~~~

Both pipelines have a latency of ``FFT_LATENCY`` = 4,121 beats (``yf_acq_fft_pkg``). Counting
input beats from 0 after reset, output beat ``j`` (also counted from 0 after reset) is presented,
with ``o_valid`` high for one cycle, in the cycle after input beat ``j + 4121``. So ``o_valid``
stays low for the first 4,121 beats after reset, and afterwards it follows ``i_valid`` with one
cycle of delay. The latency is 4,095 beats of reordering, one register per butterfly stage (11
beyond the last) and three per twiddle multiplier (five multipliers).

Scaling
~~~~~~~

The pipelines keep full growth. Stage ``s`` (1 to 12) of the twelve radix-2 butterfly stages
delivers rails of ``IN_W + s + 1`` bits, and a twiddle multiplier keeps the width of its input.
Every intermediate value after ``s`` stages is a sum of ``2^s`` input samples, each turned by a
factor of unit magnitude, so its magnitude is at most ``2^s * sqrt(2) * 2^(IN_W-1)``, about 71%
of ``2^(IN_W+s)``. With the error bound below added, every rail stays below 81% of its range for
every ``IN_W`` from 2 to 19, so no input in range can overflow. Assertions in the butterfly
stages and multipliers check this on every sample that belongs to a frame. The output has
``IN_W + 13`` significant bits and is sign-extended to ``OUT_W``.

Twiddles and rounding
~~~~~~~~~~~~~~~~~~~~~

The stages are grouped in pairs. Inside a pair the only rotations are by ``-j`` (forward) or
``+j`` (inverse), which are exact. Five complex multipliers sit between the pairs, after stages 2,
4, 6, 8 and 10. Let ``L`` be the smaller delay of a pair (1, 4, 16 and so on), and for a sample
at stream position ``m`` let ``q = floor(m / L) mod 4`` be its quarter and ``i = m mod L`` its
offset within the quarter.

* The second stage of a pair turns its input by ``-j`` (forward) or ``+j`` (inverse) where
  ``q = 3``, before the butterfly.
* In the forward pipeline the multiplier after the pair multiplies the sample by
  ``exp(-j 2 pi i p / (4L))``, where ``p`` is 0, 2, 1 or 3 for ``q`` = 0, 1, 2 or 3. In the
  inverse pipeline the multiplier before the pair uses the conjugate factor.

A twiddle factor is ``c + j d`` with ``c`` and ``d`` 16-bit signed numbers with
14 fraction bits, so 1.0 is 16,384. The values come from a quarter-wave table of 1,024 entries,
``16384 * cos(2 pi r / 4096)`` rounded to the nearest integer for ``r`` from 0 to 1,023, which
``rtl/acq/gen_twiddle.py`` generates into ``rtl/acq/yf_acq_twiddle_pkg.sv``. The cosine of a
quarter turn is zero and is not stored. The other quadrants use the same entries with sign
changes, so ``|c - cos|`` and ``|d - sin|`` are at most ``2^-15``. The inverse pipeline uses the
conjugate factors.

A multiplier forms ``a c - b d`` and ``a d + b c`` exactly and rounds each rail to an integer by
adding one half and truncating (round half up), so the rounding error of a rail is at most one
half. With these rules the output is defined bit for bit, and ``dv/tb/acq/fft_model.py`` models
it in Python.

Error bound
~~~~~~~~~~~

We bound the error of the complex output against the exact DFT. Let ``A`` be the largest input
magnitude of the frame, ``e`` the largest twiddle error magnitude ``|t_hat - t|`` over the table
(at most ``sqrt(2) * 2^-15``) and ``r = sqrt(2)/2`` the largest rounding error magnitude of a
multiplier. Starting from ``E = 0``, each butterfly stage ``s`` doubles ``E``, and each multiplier
after stage ``s`` replaces it with ``(1 + e) E + e 2^s A + r``. The ``E`` after stage 12 bounds
``|X_rtl[k] - X[k]|`` for every ``k``, and so also the error of each rail. For full-scale inputs
of ``IN_W`` = 8 it is about 1,100, against outputs of up to ``2^20``.

The same recursion on the L2 norm of the frame's error vector, with ``sqrt(2)`` per stage,
``2^(s/2) ||x||`` in place of ``2^s A`` and ``64 r`` in place of ``r``, bounds the frame error
energy. The tests check every output against the first bound and every complete frame against
the second, with the exact DFT taken from numpy. Both bounds get a margin of ``1e-6`` of the
largest exact output for the float64 arithmetic of numpy. The tests also require every output to
equal the fixed-point model, and the vector generator stops if the model itself breaks either
bound.

For the forward pipeline followed by the inverse one, the inverse DFT turns the forward error
vector of L2 norm ``E2`` into one of L2 norm ``64 E2``, and no output of it exceeds that. The
round-trip bound is therefore ``64 E2`` plus the bound of the inverse pipeline for an input of
peak ``max |X| + E`` and norm ``||X|| + E2``, against ``4096 x[n]``.

The bounds are for the worst case, and the rounding errors mostly cancel. With random full-scale
frames at ``IN_W`` = 8, ``make test-fft_fwd_random`` reports an L2 error of about 840 per frame
(13 per output) against a bound of 2,900, and the largest error of one output is 4% of its
bound. Most of the error comes from the rounding after stage 2, which 10 more stages amplify.

Synthesis
~~~~~~~~~

Each pipeline was synthesized alone at ``IN_W`` = 19 with ``make synth SYNTH_TOP=yf_acq_fft_fwd
SYNTH_PARAMS=IN_W=19 TOP_FILES=syn/acq_fft.f`` (and ``yf_acq_fft_inv``). Both meet the 1,667 ps
clock by the layout estimate of synthesis, the forward pipeline with 12 ps and the inverse with
26 ps to spare. The forward pipeline uses 25 RAM macros and the inverse 32, because the inverse
has its long delay lines at the end, where the rails are widest.
