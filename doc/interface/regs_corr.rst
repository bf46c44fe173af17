Correlator array registers
~~~~~~~~~~~~~~~~~~~~~~~~~~

The correlator array at ``0x4000`` holds the lanes, the code memory and the dump queue. The
per-channel counters are read through a channel select register.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Reset
     - Fields
   * - ``0x000``
     - ``CHANNEL_SELECT``
     - RW
     - 0
     - ``[6:0]`` channel whose counters ``LATE_COUNT`` and ``DROP_COUNT`` show
   * - ``0x004``
     - ``LATE_COUNT``
     - RO
     - 0
     - ``[15:0]`` late-update counter of the selected channel, 0 for a channel that is not built
   * - ``0x008``
     - ``DROP_COUNT``
     - RO
     - 0
     - ``[15:0]`` dump drop counter of the selected channel, 0 for a channel that is not built
   * - ``0x00C``
     - ``QUEUE_LEVEL``
     - RO
     - 0
     - ``[4:0]`` dumps in the dump queue
   * - ``0x010``
     - ``QUEUE_HIGH_WATER``
     - RC
     - 0
     - ``[4:0]`` highest queue level since reset or since the last write. A write sets it to the
       current level.
   * - ``0x020``
     - ``HO_RATIO``
     - RW
     - ``0xBF2B3885``
     - target to source carrier ratio, unsigned, 2^-32
   * - ``0x024``
     - ``HO_IF_SOURCE``
     - RW
     - 0
     - ``IF_S``, source band IF as a carrier word, signed, 2^-32 cycle per sample
   * - ``0x028``
     - ``HO_IF_TARGET``
     - RW
     - 0
     - ``IF_T``, target band IF, same format
   * - ``0x02C``
     - ``HO_STATUS``
     - RO
     - 0
     - ``[0]`` armed, ``[14:8]`` source, ``[22:16]`` target. Source and target are those of the
       latest HANDOVER that reached the unit's checks, and a command rejected with ``HO_ARMED``
       does not change them.
   * - ``0x030``
     - ``HO_TRANSFERS``
     - RC
     - 0
     - transfers, saturating 32-bit count
   * - ``0x034``
     - ``HO_DISARMS``
     - RC
     - 0
     - disarms, saturating 32-bit count
   * - ``0x038``
     - ``HO_REJECT_RANGE``
     - RC
     - 0
     - hand-overs rejected or refused for ``RANGE``, saturating 32-bit count
   * - ``0x03C``
     - ``HO_REJECT_SOURCE``
     - RC
     - 0
     - hand-overs rejected with ``HO_SOURCE``, saturating 32-bit count
   * - ``0x040``
     - ``HO_REJECT_TARGET``
     - RC
     - 0
     - hand-overs rejected with ``HO_TARGET``, saturating 32-bit count
   * - ``0x100 + 4·n``
     - ``LANE_STATUS``
     - RO
     - 0
     - lane ``n`` (0 to 15): ``[7:0]`` running bit per slot, ``[15:8]`` generation bit per slot. A
       lane that is not built reads 0.

The high-water mark follows the queue level one cycle later. The counters are the lanes' own
16-bit counters, and the array reads them in the cycle of the request.

Configuration routing
^^^^^^^^^^^^^^^^^^^^^

A parameter write whose unit (address ``[15:8]``) is 0, a commit and a pending update go to the
lane ``channel[6:3]`` in the cycle they arrive, with no register stage in the array. One that
names a channel at or above ``8·NUM_LANES`` reaches no lane.

Code memory
^^^^^^^^^^^

The code memory holds 20,480 words of 32 chips in ten banks of 2,048 words. Word ``a`` is in bank
``a[14:11]`` at row ``a[10:0]``.

Each lane shows one request per slot with its word address. The refill arbiter picks one request
per cycle and shows the grant in the next cycle, so a grant comes one cycle after its request at
the earliest. The word address is taken in the grant cycle, and the lane's request bit must be low
in the cycle after its grant. The arbiter does not pick a request in the cycle that shows its
grant, so a granted request is never granted twice. Lanes take turns, and inside a lane the slots
take turns, so a request waits at most ``8·NUM_LANES`` cycles from its first cycle to its grant
(128 at 16 lanes). The read data reaches the lane exactly two cycles after the grant. A simulation
assertion checks the bound for every request.

This bound holds whatever the other slots ask for, and it sets two rules of the specification. A
memory-code start waits 64 windows for its first three words ("Channel commit protocol"), and a
flip to a memory code needs an old code of at least 22 chips ("Correlator lane arithmetic").
``doc/lane.rst`` gives the cycle counts. The test ``array_start_mem_l16`` starts all 128 slots of
the 16-lane array on memory codes with one untimed commit per cycle and checks every dump against
sums computed from the code memory's words, and ``lane_mem_flip`` grants every request of one
lane after 127 cycles of waiting while its slots flip from codes of 22 to 40 chips. When two
requests have waited equally long, one of them is granted a cycle later.

The host load port and the acquisition read port use a bank only in a cycle in which no lane read
uses that bank, so a lane read is never delayed by them. The acquisition port returns its word one
cycle after the cycle it was taken (``o_acq_ready`` and ``i_acq_valid`` high). When a load and an
acquisition read want the same free bank in one cycle, they take turns.

For a host load this means the following. A slot asks for a word at most once every 32 chips, and
the code rate is below one chip per sample, so each slot asks at most once every 256 cycles. A
request is granted within 128 cycles, so the grants in any run of ``L`` cycles answer requests made
in ``L + 128`` cycles, which is at most ``128 · ceil((L + 128)/256)`` grants. A run of cycles in which
every grant blocks the load's bank is therefore at most 256 cycles long, and that only when every
lane reads that one bank. At the real chip rates the lanes use at most 41 M of the 600 M reads per
second, so a load of 20,480 words takes at most about 22,000 cycles in the worst bank pattern.
This is the pace of the load port. CODE_LOAD spaces its bursts further, so that its duration does
not follow these reads ("Command ring" in ``doc/interface.rst``).
The bound of 256 cycles was derived, not measured. The test ``array_full16`` (``make test-array_full16``)
loads 10,240 words while all 128 slots read at about 0.6 reads per cycle and prints the cycles
the load took.

Dump queue
^^^^^^^^^^

The dump collector takes at most one dump per cycle from the lanes, round robin over the lanes
whose dump output is valid, into a 16-entry queue. A lane's own round robin over its slots
decides which dump it offers. The queue keeps the order in which it took the dumps, so each
channel's dumps leave in epoch order. When the queue is full, the lanes wait, and their dump
buffers then fill and drop dumps as the lane arithmetic describes.
