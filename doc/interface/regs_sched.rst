Update scheduler
~~~~~~~~~~~~~~~~

The scheduler holds at most one item per channel in its request buffer, and a channel has at most
one item in flight, from its transfer to the loop unit or the composer until the composer reports
the channel done. Items are queued by class (update items for the loop unit, epoch items for the
composer), each class in arrival order.

An arriving item is handled by the state of its channel in the cycle it is accepted:

* With no item held and none in flight, it is queued at once.
* With no item held and one in flight, it is held and flagged ``sched_late``. It is queued in the
  cycle after the composer reports the channel done.
* With an item already held, it is dropped, the ``DROPPED`` counter increments and the channel's
  next item that is held is flagged ``sched_dropped``.

An item is held from its acceptance until its transfer, including the cycles in which it is
offered and not taken. A transfer or a report of the same channel in the cycle of the arrival
counts as earlier than the arrival.

Every queued item has a channel that is not in flight, so a channel that waits never blocks the
queue. Each channel has at most one item queued, so at most ``N − 1`` items of other channels are
ahead of a queued item, where ``N`` is the number of channels, and an item is transferred after at
most ``N − 1`` transfers of other items of its class.

Let ``A`` be the most cycles that a destination takes between two transfers while it is offered
items (16 for the loop unit, at least 3, which is the scheduler's own fastest spacing). An item is
then transferred at most ``A·N + 1`` cycles after it is queued. At 128 channels an update item
waits at most 2,049 cycles. A late item waits in addition until its channel's previous item is
done.

The scheduler accepts an item in every cycle except the cycle in which it queues a held item.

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
     - ``DROPPED``
     - RC
     - 0
     - items dropped (saturates)
   * - ``0x008``
     - ``MAX_LATENCY``
     - RC
     - 0
     - most cycles from an item's acceptance to the composer's report for it
   * - ``0x00C``
     - ``OCCUPANCY``
     - RO
     - 0
     - ``[7:0]`` items held, ``[15:8]`` items in flight

Counters are 32 bits wide. ``MAX_LATENCY`` counts from the cycle of the item's acceptance to the
cycle of the report, and a write clears it.
