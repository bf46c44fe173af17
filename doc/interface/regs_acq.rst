Acquisition registers
~~~~~~~~~~~~~~~~~~~~~

The acquisition engine at ``0xB000`` is described in ``doc/acquisition.rst``. A search uses the
values of ``ACQ_SCALE`` and the generator registers at the cycle it is accepted, so a write during
a search affects only later searches.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Reset
     - Fields
   * - ``0x000``
     - ``ACQ_STATUS``
     - RO
     - 0
     - ``[0]`` busy, from the cycle after the acceptance of an ACQ_START until its record is
       taken and its last flush frame is fed, ``[2:1]`` phase (0 idle, 1 capture, 2 search, 3
       record and flush from the record's first beat on, or the drain after an abort), as in
       "Search phases" of ``doc/acquisition.rst``
   * - ``0x004``
     - ``ACQ_SEARCHES``
     - RO
     - 0
     - searches whose record was handed to the host interface (wraps)
   * - ``0x008``
     - ``ACQ_SEARCH_CYCLES``
     - RO
     - 0
     - cycles of the last search's search phase, from the cycle after its feed start to the
       first beat of its record
   * - ``0x00C``
     - ``ACQ_TOTAL_CYCLES``
     - RO
     - 0
     - cycles of the last search from the first cycle of its capture phase (the cycle after the
       acceptance) to the first beat of its record
   * - ``0x010``
     - ``ACQ_SCALE``
     - RW
     - ``0x070B0002``
     - ``[2:0]`` capture shift ``c``, ``[11:8]`` spectrum shift ``x``, ``[20:16]`` product shift
       ``p``, ``[27:24]`` correlation shift ``y``
   * - ``0x014``
     - ``ACQ_CTRL``
     - WO
     - 0
     - ``[0]`` abort the search in flight, from the cycle after its acceptance to the cycle
       before the record's first beat (see "Abort" in ``doc/acquisition.rst``)
   * - ``0x020``
     - ``ACQ_G1_CTRL``
     - RW
     - 0
     - ``[13:0]`` feedback mask, ``[17:14]`` length in stages (0 to 14)
   * - ``0x024``
     - ``ACQ_G1_STATE``
     - RW
     - 0
     - ``[13:0]`` initial state, ``[27:14]`` reload count (0 for none)
   * - ``0x028``
     - ``ACQ_G2_CTRL``
     - RW
     - 0
     - as ``ACQ_G1_CTRL``
   * - ``0x02C``
     - ``ACQ_G2_STATE``
     - RW
     - 0
     - as ``ACQ_G1_STATE``
   * - ``0x030``
     - ``ACQ_CAPTURE_INDEX``
     - RW
     - 0
     - ``[13:0]`` capture word to read
   * - ``0x034``
     - ``ACQ_CAPTURE_DATA``
     - RO
     - 0
     - capture word ``ACQ_CAPTURE_INDEX``, samples ``4i`` to ``4i + 3`` in bytes 0 to 3, I in
       ``[3:0]`` and Q in ``[7:4]`` of each byte. Reads zero while busy and for an index above
       10,239. A read in the cycle after a write of ``ACQ_CAPTURE_INDEX`` returns the word at the
       new index. An index written while busy is kept, and a read once idle returns its word.

The generator registers use the fields of the lane's ``G1_CTRL`` and ``G1_STATE`` parameters, and
a length above 14 acts as 14 and reads back as 14. Unused bits read zero. The capture words hold what the last
capture wrote, and words past its end hold older data.
