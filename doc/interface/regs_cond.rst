Sample conditioning registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each band has its own conditioning unit, L1/E1 at ``0x2000`` and L5/E5a at ``0x3000``, with the
same layout. A sample passes, in this order, through the input FIFO, pulse blanking, DC removal,
notch 1, notch 2, requantization and the power statistics. The notch filters are not built yet,
and the DC-removed value passes unchanged to requantization. A reference model must follow the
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

Register writes to ``BLANK_CTRL``, ``DC_CTRL`` and ``REQ_CTRL`` apply to the samples that pass
their stage after the write, so a sample already in the datapath may use the old or the new value.
