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
     - items with a saturated carrier or code word or a saturated ``Fk`` (saturates)
   * - ``0x00C``
     - ``REC_WAIT``
     - RC
     - 0
     - cycles in which a record beat was offered and not taken (saturates)
   * - ``0x010``
     - ``AID_TAKEN``
     - RC
     - 0
     - aiding entries accepted (saturates)
   * - ``0x014``
     - ``AID_LATE``
     - RC
     - 0
     - accepted aiding entries counted as late (saturates)
   * - ``0x018``
     - ``AID_RECOMPOSED``
     - RC
     - 0
     - recompositions on the arrival of an entry (saturates)
   * - ``0x01C``
     - ``AID_ORDER``
     - RC
     - 0
     - aiding commands rejected with ``AID_ORDER`` (saturates)
   * - ``0x020``
     - ``AID_FULL``
     - RC
     - 0
     - aiding commands rejected with ``AID_FULL`` (saturates)
   * - ``0x024``
     - ``AID_NOT_RUNNING``
     - RC
     - 0
     - aiding commands rejected with ``NOT_RUNNING`` (saturates)

Counters are 32 bits wide.
