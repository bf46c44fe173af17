Measurement latch
~~~~~~~~~~~~~~~~~

The measurement latch records the code and carrier state of every running channel at one sample.
The timebase decides which window is latched, every lane copies the state of its slots as they
process that window's sample, and the correlator array turns the copies into measurement records
(class 2), one per channel. Latching only reads the slot state, so it changes no dump, item or
record of any channel.

Latch time and recorded state
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A latch has a latch time ``T``, a window count. Every slot that processes the sample of window
``T`` gives one record, with its state before it processes that sample. That is the state after
the sample of window ``T − 1`` and after every epoch step of an epoch whose epoch time is ``T``,
the same convention as the epoch time of a dump.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - chip index
     - ``k``
   * - chip fraction
     - ``f``
   * - carrier phase
     - ``φ``, 64 bits
   * - carrier frequency word
     - ``F`` (the frequency fraction is not recorded)
   * - C/N0
     - the slot's ``cn0`` (below)
   * - generation
     - the slot's generation bit

A slot processes the samples of windows ``S`` to ``E − 1``, where ``S`` is its start window and
``E`` is the epoch time of its final dump (no ``E`` while it runs). So:

* A slot that starts at ``T`` records its start values: ``k = 0``, ``f``, ``F`` and the phase
  fraction from the new bank, phase cycles 0, ``cn0 = 0`` and the new generation.
* A slot that stops gives a record for every latch time up to ``E − 1`` and none from ``E`` on.
* A slot that is stopped, or waiting for a start, gives no record.

*Latch at an epoch.* When ``T`` is the epoch time of one of the slot's epochs, the record holds the
state after the wrap and after that epoch's loads:

* ``k = 0``, and ``f`` equals the dump's chip fraction.
* ``φ`` equals the dump's carrier phase plus the sign-extended phase step of the set that was
  loaded. No step is added when no set was loaded (a late epoch) or at a flip with reload NCO.
* ``F`` is the frequency word that was loaded (set A, set B or the bank's at a reload), and the
  dump's ``F`` when nothing was loaded.
* At a flip the generation is the new one and ``k = 0`` is chip 0 of the new code. At the final
  epoch of a stop there is no record.

*Accumulated phase.* For a slot that started at window ``S`` with bank phase fraction ``p``, the
record at ``T`` holds, modulo 2^64,

    ``φ = p + Σ F_w + Σ s_e``

where ``F_w`` is the frequency word (sign-extended) used for the sample of window ``w``, for
``w`` from ``S`` to ``T − 1``, and ``s_e`` is the phase step (sign-extended) loaded at each epoch
with epoch time from ``S + 1`` to ``T``.

*C/N0.* The lane keeps a 16-bit ``cn0`` per slot. At a start it is set to 0. At an epoch at which
the slot loads set A or set B of a pending update, it takes the update's ``cn0`` field (the same
for both sets). At every other epoch (late, or a flip with reload NCO) it is kept. So a latch at
the epoch time of an epoch that loaded an update records that update's ``cn0``.

Triggers
^^^^^^^^

Four triggers can latch. When two or more of them fall on one window, there is one latch, and its
records flag every trigger of that window.

.. list-table::
   :header-rows: 1

   * - Trigger
     - Enable
     - Latch time
   * - ``LATCH`` command
     - argument ``[0]``
     - ``T0``, then ``T + P`` after each latch ``T`` of the command, while enabled
   * - ``LATCH_NOW`` write
     - none
     - the first window that starts two or more cycles after the register-bus write
   * - PPS
     - ``LATCH_CTRL[0]``
     - every window at which a PPS pulse starts (``C``, ``C + P``, ...)
   * - time mark
     - ``LATCH_CTRL[1]``, and ``MARK_CTRL.enable``
     - ``t + 2``, where ``t`` is the time of the mark's ``TIME_MARK`` event

*LATCH command.* Words 2 and 3 give the first latch time ``T0`` (low, high) and word 4 the period
``P`` in windows. The timebase executes the command in the cycle of the decoder's request, cycle
``c``, and answers ``ok`` one cycle later. The first command latch is at the first window that
starts in cycle ``c + 3`` or later and whose count is at or after ``T0``. So a ``T0`` at or before
the current window count latches at the next window that starts from cycle ``c + 3`` on. With
``P`` not zero, each later latch is ``P`` windows after the previous command latch, whether that
latch was taken or skipped. With ``P`` of 0 there is one latch, after which the command is
disarmed. A command with enable clear disarms the schedule, and a new command with enable set
replaces it. The checks of the command table come first. Then a LATCH whose channel field or
argument bits ``[15:1]`` are not zero is rejected with reason ``PARAM`` and changes nothing.

*PPS.* The latch window is the window in whose start cycle ``o_pps`` rises, and a pulse that starts
while ``o_pps`` is still high (``W ≥ P``) latches too. A PPS with a width of 0 gives no pulse and
no latch.

*Time mark.* A rising edge captured while ``MARK_CTRL.enable`` is set latches at window ``t + 2``,
whether or not its ``TIME_MARK`` event was written or missed. Window ``t + 2`` always starts after
the edge is seen. An edge that arrives while an earlier mark's latch is still waiting adds no
latch.

Overrun and drain
^^^^^^^^^^^^^^^^^

Each lane holds one snapshot per slot. The array drains the snapshots of a latch into records
before it takes the next latch. It is busy from the cycle after the start of a latch window until
the cycle after the last beat of that latch's last record is taken by the host interface, and, with
no running channel, for ten cycles. A latch whose window starts in a cycle in which the array is
busy is skipped: no record is written for it, ``LATCH_OVERRUN`` increments, and a command schedule
moves on as if it had been taken. So a latch in the window that follows a latch is always
skipped, and a latch ``P`` windows after one that drained ``n`` records is taken when the host
interface keeps up and ``8·P`` is comfortably above ``4·n + 16`` cycles.

Records of one latch are written in channel order (by lane, then slot). The array offers one beat
per cycle, a record every four cycles, and waits while the measurement staging FIFO is full. A
full or disabled ring 2 drops and counts the record as for every class.

Measurement record
^^^^^^^^^^^^^^^^^^

The measurement record of the "Records" section holds, for the recorded slot:

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Content
   * - 0
     - ``[2:0]``
     - class, 2
   * -
     - ``[14:8]``
     - channel, ``8·lane + slot``
   * -
     - ``[15]``
     - generation bit
   * -
     - ``[16]``, ``[17]``, ``[18]``, ``[19]``
     - trigger flags: LATCH command, ``LATCH_NOW``, PPS, time mark
   * -
     - ``[7:3]``, ``[31:20]``
     - zero
   * - 1
     - ``[13:0]``
     - chip index ``k``, bits ``[31:14]`` zero
   * - 2, 3
     - 
     - latch time ``T``, low word first
   * - 4
     - 
     - chip fraction ``f``
   * - 5, 6
     - 
     - carrier phase ``φ[31:0]``, then ``φ[63:32]``
   * - 7
     - 
     - carrier frequency word ``F``
   * - 8
     - ``[15:0]``
     - ``cn0``, bits ``[31:16]`` zero
   * - 9 to 15
     - 
     - zero
