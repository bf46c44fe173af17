Timebase registers
~~~~~~~~~~~~~~~~~~

The timebase at ``0x1000`` forms the sample windows, keeps the receiver time, drives ``o_pps``,
captures time marks and decides the windows of the measurement latch.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Reset
     - Fields
   * - ``0x000``
     - ``TIME_LO``
     - RO
     - 0
     - window count ``[31:0]``. A read also latches ``TIME_HI`` and ``TIME_PHASE``.
   * - ``0x004``
     - ``TIME_HI``
     - RO
     - 0
     - window count ``[63:32]`` at the last read of ``TIME_LO``
   * - ``0x008``
     - ``TIME_PHASE``
     - RO
     - 0
     - ``[2:0]`` cycle phase at the last read of ``TIME_LO``
   * - ``0x010``
     - ``PPS_CTRL``
     - RW
     - 0
     - ``[0]`` enable
   * - ``0x014``
     - ``PPS_CMP_LO``
     - RW
     - 0
     - compare value ``[31:0]``, held until ``PPS_CMP_HI`` is written
   * - ``0x018``
     - ``PPS_CMP_HI``
     - RW
     - 0
     - compare value ``[63:32]``. A write commits both words and arms the next rise.
   * - ``0x01C``
     - ``PPS_WIDTH``
     - RW
     - 7,500,000
     - pulse width in windows, 0 for no pulse
   * - ``0x020``
     - ``PPS_PERIOD``
     - RW
     - 75,000,000
     - period in windows, 0 for a single pulse
   * - ``0x030``
     - ``MARK_CTRL``
     - RW
     - 0
     - ``[0]`` time-mark capture enable
   * - ``0x034``
     - ``MARK_COUNT``
     - RC
     - 0
     - rising edges captured while enabled (saturates)
   * - ``0x038``
     - ``MARK_MISSED``
     - RC
     - 0
     - rising edges lost because an earlier ``TIME_MARK`` event was still waiting (saturates)
   * - ``0x040``
     - ``LATCH_CTRL``
     - RW
     - 0
     - ``[0]`` PPS latch enable, ``[1]`` time-mark latch enable, ``[8]`` a LATCH command schedule
       is armed (RO), ``[9]`` the array is busy draining a latch (RO)
   * - ``0x044``
     - ``LATCH_NOW``
     - WO
     - 0
     - any write requests a latch
   * - ``0x048``
     - ``LATCH_COUNT``
     - RC
     - 0
     - latches taken (saturates)
   * - ``0x04C``
     - ``LATCH_OVERRUN``
     - RC
     - 0
     - latches skipped because the array was busy (saturates)
   * - ``0x050``
     - ``LATCH_TIME_LO``
     - RO
     - 0
     - time of the last latch taken ``[31:0]``
   * - ``0x054``
     - ``LATCH_TIME_HI``
     - RO
     - 0
     - time of the last latch taken ``[63:32]``

Receiver time
^^^^^^^^^^^^^

The window count is 0 and the cycle phase 7 after reset. A window starts in the cycle after a
cycle in which the phase is 7, at least one band is enabled (``CTRL[1:0]`` of the host interface)
and every enabled band offers a conditioned sample. In the cycle a window starts, the window
count increments, the phase is 0, and the lanes see the window-start strobe together with the
window's samples and its count. So the first window after reset is window 1. The phase then
counts up to 7 and stays there until the next window starts. The timebase takes one sample from
each enabled band at the start and gives zero for a disabled band. A disabled band's output is
taken and discarded in every cycle, so its FIFO never fills.

A time in a register or record names a clock cycle by the window count and phase that the
timebase shows in that cycle.

PPS
^^^

With ``C`` the committed compare value, ``W`` the width and ``P`` the period, ``o_pps`` rises in the
cycle in which window ``C`` starts (together with the window-start strobe). It stays high for
``W`` windows and falls in the cycle in which window ``C + W`` starts. With ``P`` not zero the pulse
repeats at windows ``C + P``, ``C + 2P`` and so on, and with ``W ≥ P`` the output stays high from
window ``C`` on. With ``P`` of 0 there is a single pulse. A rise happens only when a window with
exactly that count starts, so a compare value at or below the current window count gives no
pulse until it is rewritten. Writing ``PPS_CMP_HI`` moves the next rise to the new value, and
clearing ``PPS_CTRL.enable`` drops ``o_pps`` in the next cycle. ``PPS_WIDTH`` and ``PPS_PERIOD``
are read at each rise, so they should be written before the compare.

Time mark
^^^^^^^^^

``i_time_mark`` enters through a two-stage synchronizer. While ``MARK_CTRL.enable`` is set, every
rising edge is reported as a ``TIME_MARK`` event whose time is the window count, and whose
argument ``[2:0]`` is the cycle phase, of the cycle that follows the first clock edge at which the
pin was high. The synchronizer delay is taken out by keeping the time one cycle back, so the
result does not depend on it. The pin must stay high, and then low, for at least one clock
period each, or an edge can be missed. The timebase holds one event. An edge that arrives while the
previous event has not been taken by the host interface is counted in ``MARK_MISSED`` and
otherwise dropped.

Latch
^^^^^

The latch rules are in "Measurement latch". A window with several triggers counts once in
``LATCH_COUNT`` or ``LATCH_OVERRUN``. ``LATCH_TIME_LO`` and ``LATCH_TIME_HI`` change together in
the cycle a latch window starts, so a host that reads them between latches reads one time.
