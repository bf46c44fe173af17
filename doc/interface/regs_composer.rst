.. list-table:: Composer registers (window ``0x8000``)
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Reset
     - Fields
   * - ``0x000``
     - ``ITEMS``
     - RC
     - 0
     - items composed, update and epoch (saturates)
   * - ``0x004``
     - ``RECORDS``
     - RC
     - 0
     - tracking records sent (saturates)
   * - ``0x008``
     - ``SATURATED``
     - RC
     - 0
     - items with a saturated carrier or code word (saturates)
   * - ``0x00C``
     - ``REC_WAIT``
     - RC
     - 0
     - cycles in which a record beat was offered and not taken (saturates)

Counters are 32 bits wide.
