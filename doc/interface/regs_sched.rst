Update scheduler
~~~~~~~~~~~~~~~~

The scheduler holds at most one item per channel in its request buffer, and a channel has at most
one item in flight, from its transfer to the loop unit or the composer until the composer reports
the channel done. Items are queued by class (update items for the loop unit, epoch items for the
composer), each class in arrival order.

An arriving item is handled by the state of its channel in the cycle it is accepted:

* With no item held and none offered or in flight, it is queued at once.
* With no item held and one offered or in flight, it is held and flagged ``sched_late``. It is
  queued in the cycle after the composer reports the channel done.
* With an item already held, it is merged into the held item. Its dump flags are ORed into the
  held item's, the held item is flagged ``sched_dropped`` (it has absorbed a later item), and the
  ``MERGED`` counter increments. The held item keeps its place, its kind, its epoch, its sums and
  its load fields (``step_loaded``, ``set_loaded`` and ``load_age``), and the arriving item's sums
  and words are not used. The load report of a merged update item is kept for the channel's next
  update item, as described under "Load reports of merged items" below.

An item is held from its acceptance until it is first offered to the loop unit or the composer
(its valid rises), and it is offered from then until its transfer. A report of the same channel
in the cycle of the arrival counts as earlier than the arrival, and so does the first cycle of an
offer.

No item is lost. Every accepted item is either transferred once, in the channel's arrival order,
or merged into the item of its channel that was accepted before it. So a ``start`` or ``final``
flag always reaches the composer, and a stop completes however far the channel's updates fall
behind. A channel that falls behind this way has its next epochs loaded late by the lane, which
counts them and flags the next dumps ``late``, and the tracking record of a merged item has
``sched_dropped`` set (word 0 bit 28).

Every queued item has a channel that is not in flight, so a channel that waits never blocks the
queue. Each channel has at most one item queued, so at most ``N − 1`` items of other channels are
ahead of a queued item, where ``N`` is the number of channels, and an item is transferred after at
most ``N − 1`` transfers of other items of its class.

Let ``A`` be the most cycles that a destination takes between two transfers while it is offered
items (at least 3, which is the scheduler's own fastest spacing). An item is then transferred at
most ``A·N + 1`` cycles after it is queued. The loop unit's ``A`` is 16 while its event output is
taken as fast as it fills. It takes a request only when its eight-entry event buffer has room for
an event from every request in flight, so when ``LOCK`` events back up, ``A`` becomes the larger of
16 and the cycles between two events taken from the loop unit by the event merge. With no channel
in Kalman mode, an update item waits at most 2,049 cycles at 128 channels when ``LOCK`` events are
off (``LOOP_EVENTS[0]`` clear) or the event path takes one from the loop unit at least every 16
cycles. With a slow event path the bound is ``128·A + 1``.

The event path is paced by the ring writer. Let ``S`` be the most cycles between two event records
taken by the ring writer while the event class has a whole record staged. The writer takes a
record in the cycle in which the last beat of the previous one is written, and by the credit rule
each other class ``k`` sends at most ``Ck`` records between two event records, ``Ck`` being its
``RING_CREDIT`` (0 acting as 1). With records of 8, 4, 4 and 4 beats in classes 0 to 3 and of 2
beats in the event class,

``S = 2 + 8·C0 + 4·(C1 + C2 + C3)``.

This holds while ``awready`` and ``wready`` are high and every write response is taken at most
13 cycles after the last data beat of its burst, however the responses are stalled within that
limit. The writer then never waits for a response, because eight outstanding bursts of at least
two beats span 16 cycles. A longer stall of the write channel adds to ``S``.

When the loop unit is the only event source with events waiting, the merge takes one of its events
for every event record that the writer takes, so ``A = max(16, S)``. When every other source also
has events waiting, the merge takes one of the loop unit's events within nine event records, and
``A`` is at most ``max(16, 9·S)``. With the reset credits of 1, ``S`` is 22 cycles and an update
item waits at most ``128·22 + 1 = 2,817`` cycles, or 25,345 cycles with every event source
backed up. With credits of 15 in classes 0 to 3, ``S`` is 302 cycles and the bounds are 38,657 and
347,905 cycles, inside a 1 ms code period of 600,000 cycles. The test ``host_lock_burst`` runs the
case of the loop unit alone, at the reset credits and at larger ones, with a ``LOCK`` event from
each of 128 channels in one interval, classes 0 to 3 flooding the writer and 30% of the write
responses held back, against a model of the loop unit's admission rule.

A late item waits in addition until its channel's previous item is done. The proved property is
the count of transfers, which does not depend on ``A``.

The scheduler accepts an item in every cycle except the cycle in which it queues a held item.

*Load reports of merged items.* An update item that is merged away never reaches the channel
filter, although the lane cleared its load report when the item's ``interval_end`` dump entered
the buffer. The filter's next update must still take off exactly what the NCO took since its last
one, so we keep the report of merged update items per channel and fold it into the channel's next
update item that is not merged. Per channel the scheduler holds:

.. list-table:: Merged load report (per channel)
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``valid``
     - 1
     - an update item was merged since the channel's last accepted update item that was not merged
   * - ``set_loaded``
     - 1
     - one of those items reported a load
   * - ``step_loaded``
     - 1
     - that load was at the first epoch after the last accepted update item
   * - ``load_seq``
     - 16
     - epoch of that load, the item's ``seq − load_age`` modulo 2^16

These are 19 bits per channel, 2,432 flip-flops at 128 channels. The report is updated by every
accepted item of the channel, in this order:

* An item with ``start`` in its dump flags first clears the report, because a start restarts the
  lane's epoch count and the filter.
* A merged update item is kept when the report is not valid. It replaces a valid report that has
  no load when it reports one, and then with ``step_loaded`` clear. Otherwise it leaves the
  report as it is, so a second load is never kept.
* An update item that is not merged takes the report and clears it. When the report has a load,
  the item's ``step_loaded`` becomes the report's, ``set_loaded`` becomes 1 and ``load_age``
  becomes ``seq − load_seq`` modulo 2^16, clamped to 511. When the report is valid without a load,
  the item keeps its own ``set_loaded`` and ``load_age`` and its ``step_loaded`` is cleared.
* Epoch items leave the report unchanged.

The result is the report that the lane gives when ``interval_end`` dumps are dropped (see "Load
report" in the lane note and "Extended integration"), so the filter's account of it in step 3 of
"Channel filter" is exact for the same reasons:

* The lane loads a set at epoch ``s`` only from the pending update composed from the item with
  sequence number ``s − 1`` (its ``target``). Merged items are never composed, so no set is loaded
  at the first epoch after a merged update item.
* No update item between the last accepted one and the next reaches the filter, so every set
  composed in between carries the same sum of filter frequency steps, and only the last accepted
  update item's own set carries a phase step, at the first epoch after that item. The
  first load after it therefore gives the NCO the filter's whole ``Δfq``, and with it ``Δφq``
  exactly when ``step_loaded`` is kept. Later loads add nothing.
* A later load never carries the phase step, which is why a load taken from a later item has
  ``step_loaded`` clear.
* ``load_age`` is formed from epoch numbers, so it counts every code period from the load to the
  next item's interval end, dropped periods included. A kept ``load_age`` that was clamped gives a
  distance of at least 511, so the clamp acts exactly as in extended integration.

The rule does not depend on the kind of the held item. When an update item is held and absorbs the
next one, that held item reaches the filter with its own report, and its set comes after its
target epoch, so the merged interval has no load, and the next item's ``step_loaded`` is cleared.
The scheduler folds in both modes, because it learns the mode only from the loop result, and the
loop unit does not read the load fields. A change into or out of Kalman mode starts the filter
from its bank with ``Δφq = Δfq = 0`` (reload filter, or the scalar notice below), so a folded
report has no effect there. A flip that keeps the filter does not restart the epoch count, and
the sets of both generations carry the same sum of frequency steps, so a report folded across it
is exact.

The merged interval's own motion of the error is still missed, because the filter predicts over
the next item's ``T`` only, as after a dropped ``interval_end`` dump.

*Filter class.* Loop results come back to the scheduler. The scheduler keeps one Kalman-mode bit
per channel and bank, taken from every parameter write of word 0 of the filter bank
(``CTRL[0]``), and a loop result is in Kalman mode when the bit of the bank that its generation
selects is set. A scalar result goes to the composer. A Kalman result enters the filter queue,
which the engine takes in order, and the item with its loop result waits in order beside the
engine until the engine's result for it comes back. The composer's update port takes from the two
paths in turn when both offer. The loop unit waits while the filter queue is full, and the engine
waits while its result is not taken. Every update item thus goes to the composer exactly once, and
a channel still has one item in flight from its transfer to the loop unit until the composer
reports it.

.. list-table:: Filter path storage
   :header-rows: 1

   * - Store
     - Entries
     - Contents
   * - input register
     - 1
     - item and loop result on their way to either path
   * - filter queue
     - 2
     - item on its way to the engine
   * - waiting FIFO
     - 18
     - item and loop result of every Kalman result not yet paired with the engine's result
   * - update register
     - 1
     - item, loop result and filter result offered to the composer
   * - skid register
     - 1
     - the next item, loop result and filter result, taken while the update register waits for
       the composer

A Kalman result leaves the input register for the filter queue and the waiting FIFO in the same
cycle, so the waiting FIFO is sized for the engine's 16 threads and the filter queue. It waits while
either of them is full, and the loop unit waits behind it. A scalar result waits only for the
update register, and scalar results are taken every second cycle, well above the loop unit's rate.
The loop unit's ready comes from registers alone, so neither the offered result nor the composer's
ready reaches it in the same cycle. The same holds for the engine's result ready. A path takes the
output whenever the skid register is empty, and only one path takes it in a cycle. A result goes
to the update register when that register is empty or taken by the composer in the same cycle, and
otherwise to the skid register. Whenever the composer takes the update register while the skid
register is full, the skid register refills it in that cycle. While the composer takes every
result at once the skid register stays empty, so the bounds below are unchanged.

The mode of a loop result is read in the cycle in which the scheduler takes it, so a ``CTRL`` write
in that cycle applies from the next result on. Reset clears every Kalman-mode bit, and a channel
runs in scalar mode until its bank is written again. Writes for channels that are not built are
ignored.

In the cycle after a scalar result leaves for the composer, the scheduler raises
``o_scalar_valid`` for one cycle with the item's channel on ``o_scalar_channel``. The engine then
starts that channel's filter from its bank at the channel's next Kalman item, as after a
``RESTART`` (see "State and units" in the filter parameters). A channel has one item in flight,
so its previous Kalman item has left the engine before the notice arrives. An assertion in the top
level checks that no Kalman item of the channel is offered to the engine in the cycle of the
notice.

The engine's result is paired with the oldest waiting item, and an assertion checks that their
channels match. The scheduler sets ``kalman`` in the filter result that it passes on and leaves the
other fields as the engine gave them. A scalar result carries a filter result of zero.

The loop unit waits while the filter queue is full, so channels in Kalman mode also delay the
scalar update items queued behind them. With ``L`` the microprogram length and ``K`` channels in
Kalman mode, every update item, scalar or Kalman, reaches the composer at most ``16·N + 1`` cycles
after it is queued, plus the loop unit's latency, plus ``⌈K/16⌉·(16·L + 32)`` cycles of the
engine, while the composer takes every result at once. With 128 channels, all in Kalman mode,
and the filter program's ``L`` of 1,052, that is about 137,000 cycles, well inside a 1 ms code
period of 600,000 cycles.

.. list-table:: Scheduler registers (window ``0x6000``)
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Reset
     - Fields
   * - ``0x000``
     - ``LATE``
     - RC
     - 0
     - items flagged ``sched_late`` (saturates)
   * - ``0x004``
     - ``MERGED``
     - RC
     - 0
     - items merged into a held item (saturates)
   * - ``0x008``
     - ``MAX_LATENCY``
     - RC
     - 0
     - most cycles from an item's acceptance to the composer's report for it
   * - ``0x00C``
     - ``OCCUPANCY``
     - RO
     - 0
     - ``[7:0]`` items held or offered, ``[15:8]`` items in flight

Counters are 32 bits wide. ``MAX_LATENCY`` counts from the cycle of the item's acceptance to the
cycle of the report, and a write clears it.
