Extended integration registers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every counter is 32 bits wide and saturates.

.. list-table:: Extended integration registers (window ``0x5000``)
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Reset
     - Fields
   * - ``0x000``
     - ``INTEG_DUMPS``
     - RC
     - 0
     - dumps taken
   * - ``0x004``
     - ``INTEG_UPDATES``
     - RC
     - 0
     - update items sent
   * - ``0x008``
     - ``INTEG_RAW_RECORDS``
     - RC
     - 0
     - raw dump records sent (counted at the last beat)
   * - ``0x00C``
     - ``INTEG_SUM_SAT``
     - RC
     - 0
     - update items with ``sum_sat`` set
   * - ``0x010``
     - ``INTEG_DUMP_WAITS``
     - RC
     - 0
     - cycles with a dump offered and not taken
   * - ``0x014``
     - ``INTEG_RECORD_WAITS``
     - RC
     - 0
     - cycles with a record beat offered and not taken
