Extended integration
~~~~~~~~~~~~~~~~~~~~

Extended integration turns every dump into exactly one item for the scheduler. It keeps a block
sum, an interval sum, the FLL sums and the previous prompt of each channel, and reads the
parameter bank that the dump's ``gen`` bit selects. Its framing comes from the dump alone: the
frame counters open blocks and intervals, and the ``block_end`` and ``interval_end`` flags close
them. On pilots every block is added into the interval sum as it is. On data channels the blocks
of an interval are kept apart, and at the interval end the bit-transition search chooses their
signs.

.. list-table:: Extended integration parameters (unit 1)
   :header-rows: 1

   * - Word
     - Name
     - Fields
   * - ``0x00``
     - ``INTEG_CTRL``
     - ``[0]`` data channel (1 data, 0 pilot), ``[1]`` raw-dump enable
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

The secondary code length is the lane's ``FRAME[14:8]`` alone. The lane keeps the dump's secondary
index below it, so chips past the length are never read. A chip of 1 negates the dump, and a chip
of 0 leaves it. A channel without a secondary code has a length of 1 and chip 0 written as 0.

Dump arithmetic
^^^^^^^^^^^^^^^

``A`` is ``ACC_WIDTH`` and ``W = A + 7`` is the width of the block and interval sums. The FLL sums
are ``BSUM_W = 40`` bits wide, which holds 100 pairs of products up to 2^31. Dump sums
are within the signed ``A``-bit range, as the lane saturates them. Every saturating addition
below clamps its exact result to the signed ``W``-bit range (or the signed ``BSUM_W``-bit range
for the FLL sums) and reports whether it clamped. Let ``s`` be the dump's secondary index and
``c`` the secondary chips of the bank (chips 100 to 127 read as 0).

#. *Wipe-off.* The dump is negated when chip ``s`` of ``c`` is 1.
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
   of the twelve sums, with the ``b`` of step 3, and the stored block sum becomes zero. On a data
   channel the block is instead stored as block ``k`` of the interval, where ``k`` counts the
   blocks closed since the interval opened (0 for the first), and the interval sums are left
   alone. A data channel that closes more than ``MAX_M`` blocks in one interval adds the extra
   blocks into block ``MAX_M − 1`` with the saturating addition, whose flag only a clamp sets.
#. *Counts.* The interval sample count gains the dump's ``samples`` and saturates at
   ``2^24 − 1``. The period count gains 1 and saturates at 127.
#. *Prompt.* The scaled prompt is ``p = clamp16(w_P >>> (A − 16))`` for I and for Q, where ``w_P``
   is the wiped prompt sum, ``>>>`` an arithmetic shift and ``clamp16`` a clamp to −32,768 to
   32,767.
#. *FLL pair.* A pair is formed with the stored previous prompt ``q`` when all of these hold: the
   previous prompt is valid, its ``gen`` equals the dump's, its epoch number is the dump's ``seq``
   minus 1 (modulo 2^16), the dump has no ``start`` flag, the previous dump has no ``stepped``
   flag, and, on a data channel, the previous dump did not close a block of more than one code
   period (it had ``block_end`` or ``interval_end`` and a ``frame.period`` other than 0). Then
   ``cross ← sat(cross + (q_I·p_Q − q_Q·p_I))`` and ``dot ← sat(dot + (q_I·p_I + q_Q·p_Q))``,
   both ``BSUM_W`` bits, where the bracketed terms are exact.
   A pair whose later dump opens an interval is added after the opening clears the sums, so it
   belongs to the new interval and an interval of one code period still measures frequency. The
   host aligns the blocks of a data channel with its data bits, so a pair that could straddle a
   bit edge is never formed, and the frequency sums of a data channel hold no flipped pair
   whatever the loop unit's Costas setting. With ``N = 1`` the block edges say nothing about the
   bit edges, so the pair across each is kept, and only the Costas fold of the loop unit corrects
   a flipped pair (see "Known issues").

   A pair whose later period opened with a nonzero phase step would measure the step as
   frequency (0.05 cycle is 50 Hz at 1 ms), so it is dropped. Only Kalman mode gives phase steps.
   There the step of the update item at an interval end loads at the next epoch, and at
   ``N·M = 1`` every pair spans such a load, so such a channel forms no FLL pair while its filter
   steps the phase. We drop the pair rather than remove the step from it, because a rotation of the
   16-bit prompts by the step is not exact.
#. *Previous prompt.* ``p``, the dump's ``gen``, ``seq`` and ``stepped`` flag, and whether the dump
   closed a block of more than one code period, are stored as the previous prompt, which becomes
   valid. It is invalid after reset until the channel's first dump.
#. *Saturation flag.* It is set when any addition of steps 3, 4 or 7 clamps, and it stays set to
   the end of the interval. A clamp of the transition search in step 10, in the signed additions
   or in the sign rule, also sets it for the item.
#. *Transition search.* On a data channel at ``interval_end``, with ``m`` blocks stored
   (``b_0`` to ``b_(m−1)``), each hypothesis ``h`` from 0 to ``2^(m−1) − 1`` gives the signs
   ``s_0 = +1`` and ``s_k = −1`` when bit ``k − 1`` of ``h`` is set, and ``+1`` otherwise. Its
   power is ``(Σ s_k·PI_k)² + (Σ s_k·PQ_k)²``, computed exactly from the prompt block sums. The
   winner is the hypothesis of largest power, and the lowest ``h`` among equals. The interval sums
   are then ``i ← sat(i + s_k·b_k)`` for ``k`` from 0 to ``m − 1`` in order, starting from zero,
   for each of the twelve sums. When the resulting prompt in-phase sum is negative, all twelve
   are negated (and clamped, so ``−2^(W−1)`` becomes ``2^(W−1) − 1`` with ``sat``), and the
   item's ``negated`` flag is set. The item's ``hypothesis`` is the winner. With ``m = 1`` the
   single block is the interval sum, the hypothesis is 0, the sign rule does not apply and
   ``negated`` is 0. The block count starts again from 0 after every interval end. The search
   evaluates one hypothesis per cycle, so an interval end of a data channel holds the dump input
   for at most about 32 cycles (the longest offer in ``integ_bts_m5``, at ``M = 5``), far less
   than the code period of slack in the dump buffers.
#. *Interval end.* When the dump has ``interval_end``, the item is an update item with the
   interval sums (sign-extended to ``BSUM_W``), the FLL sums, the counts, the saturation flag and
   the fields of the dump's load report ``r`` below. The stored interval sums, FLL sums, counts
   and flag then become zero.

   .. list-table::
      :header-rows: 1

      * - Item field
        - Value
      * - ``step_loaded``
        - ``r.valid`` and ``r.first``
      * - ``set_loaded``
        - ``r.valid``
      * - ``load_age``
        - ``seq − r.seq`` modulo 2^16, clamped to 511, when ``r.valid`` is set, else 0

   ``load_age`` is the number of code periods from the reported load to the interval end, 0 when
   the load was at the ``interval_end`` epoch itself. The item takes the report from the
   ``interval_end`` dump alone. The lane repeats the report in every dump of the interval, so a
   dropped dump before the interval end changes none of the three fields. When the previous
   ``interval_end`` dump was dropped, the report still names the load of the interval before, and
   ``load_age`` counts back into that interval, up to ``2·K − 1`` for one lost interval end at
   ``K`` periods per interval. The field is 9 bits wide, so the clamp acts only after two or more
   interval ends in a row were dropped at long intervals.

Every dump that is not an interval end gives an epoch item. Its ``sums``, ``fll_cross``,
``fll_dot``, ``samples``, ``periods`` and ``load_age`` are zero and its ``sum_sat``,
``step_loaded`` and ``set_loaded`` are 0.
Both kinds copy ``channel``, ``gen``, ``flags`` (as ``dflags``), ``seq``, ``epoch_time``, ``frame``, ``car_freq``,
``code_rate``, ``car_phase`` and ``code_frac`` from the dump. ``sched_late`` and ``sched_dropped``
are 0, and ``hypothesis`` and ``negated`` are 0 except on data-channel update items. Items leave in
dump order.

A channel whose raw-dump enable is set in the dump's bank writes a raw dump record for every dump,
in dump order and before the wipe-off. A full record stream holds the dump input.
