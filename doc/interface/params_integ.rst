Extended integration
~~~~~~~~~~~~~~~~~~~~

Extended integration turns every dump into exactly one item for the scheduler. It keeps a block
sum, an interval sum, the FLL sums and the previous prompt of each channel, and reads the
parameter bank that the dump's ``gen`` bit selects. Its framing comes from the dump alone: the
frame counters open blocks and intervals, and the ``block_end`` and ``interval_end`` flags close
them. Data channels with ``M`` above 1 are refused at commit (reason ``PARAM``), so every block is
added into the interval sum as it is.

.. list-table:: Extended integration parameters (unit 1)
   :header-rows: 1

   * - Word
     - Name
     - Fields
   * - ``0x00``
     - ``INTEG_CTRL``
     - ``[0]`` data channel (1 data, 0 pilot), ``[1]`` raw-dump enable, ``[14:8]`` secondary
       code length (1 to 100, 1 for none)
   * - ``0x01``
     - ``SEC_CODE_0``
     - secondary chips 0 to 31, chip ``i`` in bit ``i``
   * - ``0x02``
     - ``SEC_CODE_1``
     - chips 32 to 63
   * - ``0x03``
     - ``SEC_CODE_2``
     - chips 64 to 95
   * - ``0x04``
     - ``SEC_CODE_3``
     - ``[3:0]`` chips 96 to 99

A secondary length of 0 or above 100 is rejected by CFG_WRITE with reason ``PARAM``. The length
must equal the lane's ``FRAME[14:8]``. A chip of 1 negates the dump, and a chip of 0 leaves it.

Dump arithmetic
^^^^^^^^^^^^^^^

``A`` is ``ACC_WIDTH`` and ``W = A + 7`` is the width of the block and interval sums. Dump sums
are within the signed ``A``-bit range, as the lane saturates them. Every saturating addition
below clamps its exact result to the signed ``W``-bit range (or the signed ``BSUM_W``-bit range
for the FLL sums) and reports whether it clamped. Let ``s`` be the dump's secondary index and
``L`` the secondary length of the bank.

#. *Wipe-off.* The dump is negated when ``L`` is above 1, ``s`` is below ``L`` and chip ``s`` is 1.
   Each of the twelve sums ``x`` (six correlators, I and Q) becomes ``w = x`` or ``w = −x``,
   computed exactly (``−x`` of ``−2^(A−1)`` is ``2^(A−1)``).
#. *Opening.* The block opens when ``frame.period`` is 0. The interval opens when ``frame.period``
   and ``frame.block`` are both 0. Both open when the dump has the ``start`` flag, or when its
   ``gen`` differs from the ``gen`` of the channel's previous dump. An opening block sum is zero.
   An opening interval clears the interval sums, the FLL sums, the sample and period counts and
   the saturation flag. A channel's first dump after reset opens both, because the stored state
   is not valid until it is written.
#. *Block sum.* ``b ← sat(b + w)`` for each of the twelve sums.
#. *Block close.* When the dump has ``block_end`` or ``interval_end``, ``i ← sat(i + b)`` for each
   of the twelve sums, with the ``b`` of step 3, and the stored block sum becomes zero.
#. *Counts.* The interval sample count gains the dump's ``samples`` and saturates at
   ``2^24 − 1``. The period count gains 1 and saturates at 127.
#. *Prompt.* The scaled prompt is ``p = clamp16(w_P >>> (A − 16))`` for I and for Q, where ``w_P``
   is the wiped prompt sum, ``>>>`` an arithmetic shift and ``clamp16`` a clamp to −32,768 to
   32,767.
#. *FLL pair.* A pair is formed with the stored previous prompt ``q`` when all of these hold: the
   previous prompt is valid, its ``gen`` equals the dump's, its epoch number is the dump's ``seq``
   minus 1 (modulo 2^16), and the dump has no ``start`` flag. Then
   ``cross ← sat(cross + (q_I·p_Q − q_Q·p_I))`` and ``dot ← sat(dot + (q_I·p_I + q_Q·p_Q))``,
   both ``BSUM_W`` bits, where the bracketed terms are exact.
   A pair whose later dump opens an interval is added after the opening clears the sums, so it
   belongs to the new interval and an interval of one code period still measures frequency. Pairs
   across a data-bit edge are kept, because the loop unit folds the frequency angle on Costas
   channels.
#. *Previous prompt.* ``p``, the dump's ``gen`` and ``seq`` are stored as the previous prompt,
   which becomes valid. It is invalid after reset until the channel's first dump.
#. *Saturation flag.* It is set when any addition of steps 3, 4 or 7 clamps, and it stays set to
   the end of the interval.
#. *Interval end.* When the dump has ``interval_end``, the item is an update item with the
   interval sums (sign-extended to ``BSUM_W``), the FLL sums, the counts and the saturation flag.
   The stored interval sums, FLL sums, counts and flag then become zero.

Every dump that is not an interval end gives an epoch item. Its ``sums``, ``fll_cross``,
``fll_dot``, ``samples`` and ``periods`` are zero and its ``sum_sat`` is 0. Both kinds copy
``channel``, ``gen``, ``flags`` (as ``dflags``), ``seq``, ``epoch_time``, ``frame``, ``car_freq``,
``code_rate``, ``car_phase`` and ``code_frac`` from the dump. ``sched_late``, ``sched_dropped`` and
``hypothesis`` are 0. Items leave in dump order.

A channel whose raw-dump enable is set in the dump's bank writes a raw dump record for every dump,
in dump order and before the wipe-off. A full record stream holds the dump input.
