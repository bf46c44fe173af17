Sample conditioning registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each band has its own conditioning unit, L1/E1 at ``0x2000`` and L5/E5a at ``0x3000``, with the
same layout. A sample passes, in this order, through the input FIFO, pulse blanking, DC removal,
notch 1, notch 2, requantization and the power statistics. A reference model must follow the
arithmetic below bit for bit.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Reset
     - Fields
   * - ``0x000``
     - ``BLANK_CTRL``
     - RW
     - 0
     - ``[3:0]`` threshold ``T`` (0 disables blanking), ``[31:16]`` hold count ``H``
   * - ``0x004``
     - ``DC_CTRL``
     - RW
     - 0
     - ``[3:0]`` shift ``s`` (0 disables DC removal, 13 to 15 act as 12)
   * - ``0x008``
     - ``REQ_CTRL``
     - RW
     - 12
     - ``[3:0]`` requantization shift ``r``
   * - ``0x00C``
     - ``STAT_CTRL``
     - RW
     - 16
     - ``[4:0]`` window size ``k``, ``2^k`` samples (25 to 31 act as 24). A write restarts the
       window.
   * - ``0x010``
     - ``STATUS``
     - W1C
     - 0
     - ``[0]`` overflow, sticky
   * - ``0x014``
     - ``OVERFLOW_COUNT``
     - RC
     - 0
     - beats dropped because the FIFO was full (saturates)
   * - ``0x018``
     - ``BLANK_COUNT``
     - RC
     - 0
     - samples blanked (saturates)
   * - ``0x020``
     - ``STAT_POWER``
     - RO
     - 0
     - sum of ``I² + Q²`` over the last complete window
   * - ``0x024``
     - ``STAT_FULL_SCALE``
     - RO
     - 0
     - samples of the last complete window at full scale
   * - ``0x028``
     - ``STAT_WINDOWS``
     - RO
     - 0
     - windows completed since reset (wraps)
   * - ``0x030``
     - ``DC_I``
     - RO
     - 0
     - I average ``m_I``, sign-extended
   * - ``0x034``
     - ``DC_Q``
     - RO
     - 0
     - Q average ``m_Q``, sign-extended
   * - ``0x038``
     - ``FIFO_LEVEL``
     - RO
     - 0
     - ``[3:0]`` samples in the input FIFO
   * - ``0x040``, ``0x050``
     - ``NOTCH1_CTRL``, ``NOTCH2_CTRL``
     - RW
     - 0
     - ``[0]`` enable, ``[11:8]`` radius shift ``p``, ``[20:16]`` step shift ``u``
   * - ``0x044``, ``0x054``
     - ``NOTCH1_FREQ``, ``NOTCH2_FREQ``
     - RW
     - 0
     - frequency ``w``, a phase increment per sample in units of 2^-32 cycle. A write sets it,
       and a read returns the current estimate.
   * - ``0x048``, ``0x058``
     - ``NOTCH1_THRESHOLD``, ``NOTCH2_THRESHOLD``
     - RW
     - 0
     - detection threshold on the removed power
   * - ``0x04C``, ``0x05C``
     - ``NOTCH1_POWER``, ``NOTCH2_POWER``
     - RO
     - 0
     - power removed over the last complete window, in units of 2^-4 input step squared
   * - ``0x060``
     - ``NOTCH_STATUS``
     - RO
     - 0
     - ``[0]`` notch 1 detection, ``[1]`` notch 2 detection, from the last complete window

Input FIFO
^^^^^^^^^^

The FIFO holds eight samples. ``tready`` is the inverse of reset, so a beat is never refused. A
beat that arrives while the FIFO holds eight samples is dropped. ``OVERFLOW_COUNT`` then
increments, ``STATUS[0]`` is set and the unit's interrupt output is high for one cycle, once per
dropped beat. The host interface turns that pulse into ``IRQ_STATUS[17]`` or ``[18]`` and the
``ERROR`` event. ``STATUS[0]`` stays set until a write of 1 to it, and an overflow in the cycle of
that write keeps it set.

The datapath takes a sample from the FIFO whenever its output register is empty or being taken
by the timebase. The output register holds the sample until the timebase takes it, so samples
wait in the FIFO while no window starts.

Arithmetic
^^^^^^^^^^

Let ``x`` be the I or Q value of the beat, a 4-bit two's complement number from −8 to 7.

*Blanking.* The sample triggers when ``T`` is not zero and ``|x_I| ≥ T`` or ``|x_Q| ≥ T``, where
``|−8| = 8``. So a threshold above 8 never triggers. A sample is blanked when it triggers or when
the hold counter is not zero. A trigger loads the hold counter with ``H``, and a blanked sample
that does not trigger decrements it. So a lone pulse blanks itself and the ``H`` samples that
follow it, and a trigger during the hold restarts the hold. Every blanked sample counts in
``BLANK_COUNT``.

*DC removal.* Each rail keeps an average ``m``, a signed 17-bit integer in units of 2^-12 of the
input step, so it spans −8 to +8. With ``s`` not zero, a sample that is not blanked gives

.. code-block:: text

   y = x · 2^12 − m                          (18-bit signed, using m before the update)
   m ← m + x · 2^(12−s) − floor(m / 2^s)     (s taken as 12 when above 12)

The result of the update always lies in −32,768 to +32,768. A blanked sample gives ``y = 0``
and leaves ``m`` unchanged. With ``s`` of 0, ``y = x · 2^12`` and ``m`` is held at 0, so enabling DC
removal starts the average from zero. ``DC_I`` and ``DC_Q`` read ``m``.

*Notch filters.* Notch 1 and then notch 2 each replace ``y`` by their output, and
requantization takes the result. Each is a first-order complex notch on ``y = y_I + j y_Q``,

.. code-block:: text

   H(z) = (1 − a z^-1) / (1 − (1 − 2^-p) a z^-1),   a = e^(j 2π w / 2^32)

whose zero follows the strongest narrow-band component by a sign-sign LMS rule on ``w``. We keep
the filter in its prediction form, where the state ``e`` (a pair, like ``y``) is the estimate of
the tone in the next sample. For each sample, with the notch enabled,

.. code-block:: text

   y' = y − e                                 (per rail, saturated to 18-bit signed)
   g  = σ(y'_I) σ(e_Q) − σ(y'_Q) σ(e_I)       (σ(t) = −1 for t < 0, +1 otherwise)
   w ← (w − 2^u · g / 2) mod 2^32
   s  = e + floor(y' / 2^p)                   (per rail, 18-bit signed, never saturates)
   S  = floor(s / 4)                          (per rail, 16-bit signed)
   i  = floor(w / 2^20 + 1/2) mod 4096        (w after this sample's update)
   A_I = trunc(16384 cos(2π i / 4096)),  A_Q = trunc(16384 sin(2π i / 4096))
   R_I = A_I S_I − A_Q S_Q,  R_Q = A_I S_Q + A_Q S_I
   e ← floor((R + 2^11) / 2^12)               (per rail, saturated to 18-bit signed)

``y'`` is the notch output, and ``g`` and ``s`` use the estimate ``e`` that was subtracted from
this sample. ``trunc`` rounds toward zero, so ``|A| ≤ 2^14`` and the loop never gains. ``A`` comes
from a constant table of 4,096 entries, built from an eighth wave in
``rtl/cond/yf_cond_trig_pkg.sv`` by ``rtl/cond/gen_cond_tables.py``. The values at multiples of
1,024 are exactly 0 and ±16,384.

A blanked sample leaves both notches as ``y' = 0``. An enabled notch coasts through it: ``s`` is
``e`` (from ``y' = 0``), so the estimate keeps turning at ``w``, and ``w`` is not updated.

A disabled notch passes ``y`` unchanged, holds ``e`` at 0 and keeps ``w``, so enabling it starts
the estimate from zero at the frequency last written or reached. A write to ``NOTCHn_FREQ``
replaces ``w`` for the samples that follow. The pole radius is ``1 − 2^-p``. A larger ``p``
gives a narrower notch and a slower estimate, and a larger ``u`` a faster but noisier frequency.

The frequency moves by at most ``2^u`` per sample, and a notch far from a tone sees little of it,
so a tone near the opposite side of the circle from ``w`` may take a long time to be found.
Software should start a notch from a spectrum estimate of the tone, or acquire with a wide notch
and a large step and then narrow both. In ``notch_tone`` a tone of 3 input steps at 0.13 cycle per
sample, in noise of 1.5 steps per rail, is acquired from ``w = 0`` in 8,192 samples with ``p`` of
3 and ``u`` of 20. After 8,192 more samples with ``p`` of 6 and ``u`` of 16, it is 37.7 dB weaker
at the output and ``w`` is within 4.1·10^-5 cycle of it.

Each sample also gives the power that each notch removed,

.. code-block:: text

   E = floor(e / 4)                           (per rail, e before the sample's update)
   q = floor((E_I² + E_Q²) / 2^16)            (2^-4 input step squared, 0 when disabled)

which the statistics add up per window, below. A blanked sample counts its ``q`` too.

While either notch is enabled, the datapath takes at most one sample every eight cycles, which
is the rate of the timebase's windows, and a sample takes three more cycles to pass. With both
notches disabled, the timing is that of a unit without notches.

*Requantization.* With ``r`` from 0 to 15, the output value is

.. code-block:: text

   z = floor((y + c) / 2^r),   c = 2^(r−1) for r ≥ 1 and 0 for r = 0
   out = min(7, max(−8, z))

which rounds half up and saturates to four bits. The reset value ``r = 12`` passes an input
sample unchanged when DC removal and blanking are off. A blanked sample leaves as 0.

*Statistics.* Every sample leaving requantization counts in the current window, blanked ones
included. It adds ``out_I² + out_Q²`` to the power sum and 1 to the full-scale count when
``out_I`` or ``out_Q`` is −8 or 7. After the ``2^k``-th sample of a window, the two sums are
written to ``STAT_POWER`` and ``STAT_FULL_SCALE``, ``STAT_WINDOWS`` increments and the next window
starts from zero. A write to ``STAT_CTRL`` discards the current window and starts a new one with
the new size, and the registers keep the last complete window. A window of 2^24 samples sums at
most 2^31, so the power sum never wraps.

The statistics also add each sample's removed power ``q`` of notch 1 and notch 2 into two
sums, which saturate at 2^32 − 1. At the end of a window they are written to ``NOTCH1_POWER`` and
``NOTCH2_POWER``, and ``NOTCH_STATUS`` bit ``n − 1`` is set when the sum of notch ``n`` is above
``NOTCHn_THRESHOLD`` and cleared otherwise. A disabled notch sums zero, so its bit clears at the
next window end. A write to ``STAT_CTRL`` discards these sums with the others.

Register writes to ``BLANK_CTRL``, ``DC_CTRL``, ``REQ_CTRL``, ``NOTCHn_CTRL`` and ``NOTCHn_FREQ``
apply to the samples that pass their stage after the write, so a sample already in the datapath may
use the old or the new value.
