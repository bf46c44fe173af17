Kalman engine
=============

The engine runs the channel filter of every channel in Kalman mode on one binary32 fused
multiply-add unit and one divider. It is a barrel of 16 hardware threads. Each thread runs one
channel's update through the same fixed microprogram, and the issue slot rotates over the threads,
so thread ``t`` issues in the cycles where the cycle count modulo 16 equals ``t``. A thread that is
idle lets its slot pass. What the filter computes is specified in the interface specification,
section "Channel filter". This note describes how the engine computes it.

Pipeline
--------

Every instruction reads up to three registers in the cycle after its issue and writes its result
exactly ``WB_LATENCY`` (15) cycles after its issue. The write therefore lands before the same
thread's next issue, 16 cycles later, and a dependent instruction always finds its operand. Every
unit but the divider is padded to that one latency, so there is at most one register write per
cycle and no write port conflict. An assertion checks that every write happens 15 cycles after
the issue of its instruction.

A divide takes ``DIV_LATENCY`` (30) cycles in the divider, a radix-2 digit recurrence with one
quotient bit per stage that accepts a divide in every cycle, because all 16 threads may divide in
the same turn. An update has 11 divides, so a divide enters the divider in about 1% of the
cycles. The thread that issues it skips its next ``DIV_TURNS`` (2) turns, and the quotient is
written in the write-back slot of the last skipped turn, 47 cycles after the issue, which no other
instruction of that thread uses. A divide thus costs three issue slots.

Each thread has 64 registers. The register file is three copies of a 1,024 x 32 1R1W array
behind the RAM wrapper, one per read operand, and every write goes to all three.

Storage
-------

.. list-table::
   :header-rows: 1

   * - Store
     - Size
     - Written by
     - Read by
   * - register file
     - 3 x 1,024 x 32
     - write-back
     - operand read
   * - thread inputs
     - 16 x 16 x 32
     - input stage (item fields converted to binary32)
     - ``LD`` from space 0
   * - filter parameter banks
     - 256 x 32 x 32
     - parameter writes of unit 4
     - ``LD`` from space 1, and ``CTRL[0]`` by the scheduler's own copy
   * - channel state
     - 128 x 32 x 32
     - ``ST``
     - ``LD`` from space 2
   * - thread results
     - 16 x 16 x 32
     - ``OUT``
     - output stage

The input stage writes one word per cycle, so taking an item costs twelve cycles. Word 9 starts
the thread, and words 10 and 11 are written in the next two cycles, long before the program first
reads them in step 3, so the two load words add nothing to the cost of an update. A channel has at
most one item in the engine, so two threads never touch one channel's state.

The reload decision of word 8 is taken in the cycle after the acceptance, from the item's
channel, generation and start flag as registered at the port. It follows the reload filter flags,
the RESTARTs and the scalar notices as they stood in the cycle of the acceptance. A flag change in
that cycle therefore counts for the item, and a RESTART or notice in it applies to the next item.
The per-channel tables (an item seen, the previous item's generation, a pending restart) are
written from registered copies of the item, RESTART and notice ports, so they run a cycle behind
those ports and still hold the acceptance's values when the decision is taken. The flag of each
channel's other generation is sampled in every cycle for the same reason.

Instruction set
---------------

An instruction is 64 bits wide (``instr_t`` in ``yf_kf_pkg``): opcode, destination, three
source registers, two sign bits and a 32-bit immediate. Every value is binary32, round to nearest
even, with subnormals, signed zeros and infinities. A NaN result is always the canonical quiet
NaN ``0x7FC00000``.

.. list-table::
   :header-rows: 1

   * - Opcode
     - Name
     - Operation
   * - 0
     - ``NOP``
     - nothing
   * - 1
     - ``FMA``
     - ``d = (±a)·b + (±c)`` with one rounding, the signs from ``neg_product`` and ``neg_addend``
   * - 2
     - ``DIV``
     - ``d = a / b``
   * - 3
     - ``CLE``
     - ``d = 1.0`` when ``a ≤ b``, else ``+0.0``. Any NaN gives ``+0.0``.
   * - 4
     - ``CLT``
     - ``d = 1.0`` when ``a < b``, else ``+0.0``. Any NaN gives ``+0.0``.
   * - 5
     - ``SEL``
     - ``d = b`` when the bits of ``a`` are not all zero, else ``c``
   * - 6
     - ``ABS``
     - ``d = a`` with the sign bit cleared
   * - 7
     - ``I2F``
     - ``d`` is the signed 32-bit integer in ``a`` converted to binary32
   * - 8
     - ``F2I``
     - ``d`` is ``a`` rounded to a signed 32-bit integer, saturated, with NaN giving 0
   * - 9
     - ``LDI``
     - ``d = imm``
   * - 10
     - ``LD``
     - ``d`` is word ``imm[7:0]`` of space ``imm[9:8]``: 0 thread inputs, 1 the filter bank that
       the item's generation selects, 2 the channel state
   * - 11
     - ``ST``
     - channel state word ``imm[7:0]`` takes ``a``
   * - 12
     - ``OUT``
     - result word ``imm[7:0]`` takes ``a``

A pure product is ``FMA`` with an addend of ``−0.0``, and a sum is ``FMA`` with ``b = 1.0``.
``FMA``, ``DIV`` and ``F2I`` report invalid operation, division by zero, overflow and underflow
(tiny after rounding and inexact) into the sticky ``FP_FLAGS`` register. Every instruction has a
fixed cost, and the microprogram has no branch, so every update takes the same time. Conditions
are computed with ``CLE`` or ``CLT`` and applied with ``SEL``.

Thread inputs and results
-------------------------

.. list-table::
   :header-rows: 1

   * - Input word
     - Content
   * - 0 to 5
     - interval sums E I, E Q, P I, P Q, L I, L Q, binary32
   * - 6
     - sample count, binary32
   * - 7
     - code periods, binary32
   * - 8
     - 1.0 when the filter starts from its bank (start, first item, reload filter, restart)
   * - 9
     - 1.0 when the interval's first load was at its first epoch (item flag ``step_loaded``),
       else +0.0
   * - 10
     - 1.0 when a set was loaded in the interval (item flag ``set_loaded``), else +0.0
   * - 11
     - code periods from the reported load to the interval end (item field ``load_age``),
       binary32

.. list-table::
   :header-rows: 1

   * - Result word
     - Content
   * - 0, 1
     - phase step and frequency step, signed integers
   * - 2 to 6
     - state ``A``, ``τ``, ``φ``, ``f``, ``a``
   * - 7, 8, 9
     - failure mask, failure count and isolation bit, integers
   * - 10 to 14
     - covariance diagonal
   * - 15
     - 1 when this update isolated the channel

Microprogram
------------

The microprogram is a constant table generated by ``rtl/kf/kf_asm.py`` from the filter program
``rtl/kf/filter.kasm`` into ``rtl/kf/yf_kf_program_pkg.sv``. The assembler prints the issue slots
of every step. The filter program has 1,030 instructions, 11 of them divides, and takes 1,052 of
the 2,048 issue slots, so one update costs 16·1,052 + 32 = 16,864 cycles. The program ROM holds
the program's own length, and the program counters are 12 bits wide, one more than the slot
count needs, to mark the end.

The program keeps the state and its 15 covariance words, the two corrections that the NCO has
still to take, the failure count and the isolation bit in words 0 to 24 of the channel state
(word 22 is unused), laid out in the header of ``filter.kasm``. Between scalar updates it holds the prediction and the change from
it apart, so the term ``H·(x − x⁻)`` needs no subtraction. A failing scalar update selects zero
for ``p``, ``1/S`` and its innovation rather than multiplying by the pass flag, because zero times
a NaN is a NaN. ``P`` and the change from the prediction then keep their bits, even when ``P``,
the state or the bank already hold a NaN or an infinity. The state itself is the sum of the
prediction and that change, and a sum with a zero change would still turn −0.0 into +0.0 and
replace a NaN by the canonical one. So when all six updates fail, the program selects the
prediction word for word instead of the sum, which costs seven issue slots.

Step 3 forms the load's distance to the interval end from the item alone, as ``load_age·T/K``
with one divide, so it needs no stored period and is right after a flip that changes the code.
The item's load fields may name a load in an earlier interval, after a dropped ``interval_end``
dump or a merge in the scheduler, and the program treats them the same either way.
The state correction takes that distance as it is, and only the load time of the measurement
model, ``T`` less the distance, is clamped at 0. When no set was loaded in
the interval, step 7 reads the stored frequency correction again, before it is overwritten, to
carry it into the new one.

sin and cos are polynomials after reduction to the nearest integer cycle, which is exact, and
sinc and its slope are polynomials in ``y²``. The test ``kf_approx`` runs the program's own
instructions of these two steps on arrays in binary32, checked bit for bit against the
instruction-set simulator on random inputs, over every eighth binary32 input of ``0 ≤ φ̄ ≤ 1/2``
and ``0 ≤ y ≤ π`` from 2^-16 up and every 4,096th below (the functions are exactly odd or even).
It measured largest errors of 6.709e-7 for sin, 3.221e-7 for cos, 1.701e-7 for sinc and 5.368e-7
for its slope. The stated errors of the interface specification add 5e-8 to each and round up to
two significant figures. The 5e-8 is about one unit in the last place of a result near 1, because
the polynomial error is smooth and an input between two swept ones can add little more than the
rounding of its last operation. ``kf_approx`` fails when a measured error plus 5e-8 exceeds the
stated one, and it and ``kf_filter_steps`` read the stated errors from the specification's table.
