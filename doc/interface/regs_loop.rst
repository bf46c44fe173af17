Loop unit registers
~~~~~~~~~~~~~~~~~~~

The loop unit window is at ``0x7000``. The counters are 32 bits wide and saturate. A count that
falls in the cycle of a clearing write is kept, so the counter reads 1 after it.

.. list-table:: Loop unit registers (window ``0x7000``)
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Reset
     - Fields
   * - ``0x000``
     - ``LOOP_EVENTS``
     - RW
     - 1
     - ``[0]`` send ``LOCK`` events
   * - ``0x004``
     - ``LOOP_REQUESTS``
     - RC
     - 0
     - update items taken
   * - ``0x008``
     - ``LOOP_LOCK_EVENTS``
     - RC
     - 0
     - ``LOCK`` events sent
   * - ``0x00C``
     - ``LOOP_FALSE_LOCKS``
     - RC
     - 0
     - updates whose false-lock check fired
   * - ``0x010``
     - ``LOOP_RELOADS``
     - RC
     - 0
     - updates that reloaded the channel's state
