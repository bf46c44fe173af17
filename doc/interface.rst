Interface specification
=======================

This is what the block shows at its ports, in its registers and in host memory. We verify from
it, so every rule that a test needs is stated here once. Unit-level register and parameter tables
are kept in ``doc/interface/`` and included at the end. Shared types are in ``rtl/pkg/yf_pkg.sv``.

Clock, reset and parameters
---------------------------

The block has one clock, ``i_clk``, at 600 MHz, and one synchronous active-low reset, ``i_rst_n``.
There is no other clock domain, so a reset always resets the whole block.

While ``i_rst_n`` is low:

* ``o_l1_tready``, ``o_l5_tready``, ``o_s_awready``, ``o_s_wready`` and ``o_s_arready`` are low,
* every master valid (``o_m_awvalid``, ``o_m_wvalid``, ``o_m_arvalid``) and every slave response
  valid (``o_s_bvalid``, ``o_s_rvalid``) is low,
* ``o_irq`` and ``o_pps`` are low.

After reset every channel is stopped, the command queue and all record rings are disabled, all
counters are zero and all RAM contents are treated as invalid until written. Every register holds
its reset value. A transfer offered in the first cycle after ``i_rst_n`` rises is accepted and
handled normally: ``o_s_awready``, ``o_s_wready``, ``o_s_arready``, ``o_l1_tready`` and
``o_l5_tready`` are high in that cycle, so the transfer is accepted in it. A reset in mid-transfer abandons the transfer, and the host model must not expect
a response for it.

.. list-table:: Build parameters
   :header-rows: 1

   * - Parameter
     - Default
     - Range
     - Meaning
   * - ``NUM_LANES``
     - 16
     - 2, 4, 16
     - correlator lanes, eight channels each
   * - ``MAX_M``
     - 5
     - 1 to 5
     - largest number of 20 ms blocks in a coherent interval
   * - ``ACC_WIDTH``
     - 24
     - 20 to 32
     - correlator accumulator width in bits

The ``BUILD`` register reports the three values, so software and tests can read the build.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``i_clk``
     - in
     - 1
     - clock
   * - ``i_rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``i_l1_tvalid``, ``o_l1_tready``, ``i_l1_tdata``
     - in, out, in
     - 1, 1, 8
     - L1/E1 sample stream, ``tdata[3:0]`` is I and ``tdata[7:4]`` is Q, two's complement
   * - ``i_l5_tvalid``, ``o_l5_tready``, ``i_l5_tdata``
     - in, out, in
     - 1, 1, 8
     - L5/E5a sample stream, same format
   * - ``i_s_aw*``, ``i_s_w*``, ``o_s_b*``, ``i_s_ar*``, ``o_s_r*``
     - 
     - 
     - AXI4-Lite slave, 16-bit address, 32-bit data (``awaddr``, ``awprot``, ``awvalid``,
       ``awready``, ``wdata``, ``wstrb``, ``wvalid``, ``wready``, ``bresp``, ``bvalid``,
       ``bready``, ``araddr``, ``arprot``, ``arvalid``, ``arready``, ``rdata``, ``rresp``,
       ``rvalid``, ``rready``)
   * - ``o_m_aw*``, ``o_m_w*``, ``i_m_b*``, ``o_m_ar*``, ``i_m_r*``
     - 
     - 
     - AXI4 master, 64-bit address, 128-bit data, 4-bit ID (``awid``, ``awaddr``, ``awlen``,
       ``awsize``, ``awburst``, ``awcache``, ``awprot``, ``awvalid``, ``awready``, ``wdata``,
       ``wstrb``, ``wlast``, ``wvalid``, ``wready``, ``bid``, ``bresp``, ``bvalid``, ``bready``,
       and the same for the read channels with ``rid``, ``rdata``, ``rresp``, ``rlast``)
   * - ``o_irq``
     - out
     - 1
     - level interrupt, high while any enabled status bit is set
   * - ``o_pps``
     - out
     - 1
     - pulse per second
   * - ``i_time_mark``
     - in
     - 1
     - asynchronous time-mark input, rising edge

Slave prefixes are ``i_s_`` for inputs and ``o_s_`` for outputs, master prefixes ``o_m_`` and
``i_m_`` (for example ``i_s_awaddr``, ``o_s_awready``, ``o_m_araddr``, ``i_m_rdata``).

Sample streams and receiver time
--------------------------------

Each stream carries one complex sample per beat at 75 MS/s. ``tready`` is high whenever the block is
out of reset. Each band has an eight-entry input FIFO. A beat that arrives while the FIFO is full is
dropped, the band's overflow counter increments, and the band's sticky overflow status and its
interrupt bit are set.

A sample window is eight clock cycles. A window starts when every enabled band has a sample in its
FIFO (after conditioning), and then every lane sees the same sample of each band during that window.
A disabled band delivers zero samples and is never waited for. Beats that arrive
while their band is disabled are accepted and discarded at the conditioning output, so a host
enables a band before its front end starts to send. With no band enabled, no window
starts. The receiver time of a window is the number of windows started since reset, counting that
window (64 bits), so the first window after reset has time 1. A 3-bit cycle phase counts inside the
window. The cycle phase is 0 to 7 in a window and stays at 7 while the next window waits for
samples. All times in commands and records are window counts.

Register access
---------------

The AXI4-Lite slave decodes a 16-bit byte address. Address bits ``[15:12]`` select a unit window,
and bits ``[11:0]`` are the offset in it. Only aligned 32-bit accesses with ``wstrb`` equal to
``4'hF`` are supported. A write with any other strobe has no effect and gets ``SLVERR``. Address
bits ``[1:0]`` are not decoded, so an access to an unaligned address acts on the word that holds it
and gets ``OKAY`` (a write to ``0x2011`` with ``wstrb`` ``4'hF`` writes the word at ``0x2010``).
An access to a window that holds no unit gets ``SLVERR`` (reads return zero). A reserved offset
inside a unit window reads zero, ignores writes and gets ``OKAY``.

The slave handles one access at a time. Write address and write data may arrive in either order or
together. A write whose address and data have both arrived takes priority over a read offered in the
same cycle, and the read then returns the value after the write. A read offered while only one half
of a write has arrived goes first. Write side effects take place in the cycle before the write
response is issued, so an output that follows a register by one cycle (``o_irq``, ``o_pps``)
changes in the response cycle, and a read issued after the write response sees them. Bits outside
a register's fields are written as zero, and their read value is undefined.

.. list-table:: Unit windows
   :header-rows: 1

   * - Base
     - Unit
   * - ``0x0000``
     - host interface (global, interrupt, command ring, record rings)
   * - ``0x1000``
     - timebase
   * - ``0x2000``
     - sample conditioning, L1/E1
   * - ``0x3000``
     - sample conditioning, L5/E5a
   * - ``0x4000``
     - correlator array and code memory
   * - ``0x5000``
     - extended integration
   * - ``0x6000``
     - update scheduler
   * - ``0x7000``
     - loop unit
   * - ``0x8000``
     - composer
   * - ``0x9000``
     - channel context store
   * - ``0xA000``
     - Kalman engine
   * - ``0xB000``
     - acquisition engine

Inside the block, the host interface passes an access to a unit as a one-cycle request on the
register bus. It drives one ``reg_req_t`` (``req``, ``wr``, 12-bit ``addr``, ``wdata``) per unit
window, and only the addressed window's ``req`` is set. The unit returns ``rdata`` in the next
cycle, for reads and writes alike (the value before a write), and a unit that is not addressed
returns zero. The register bus never stalls. Address bits ``[1:0]`` are ignored.

Register access types used below: RW (read and write), RO (read only, writes ignored), W1C (write 1
to clear a bit), WO (reads zero), RC (counter, any write clears it).

A hardware set or count in the cycle of a clearing write wins in every unit. A W1C bit that is set
by the hardware in that cycle stays set, and an RC counter that counts in that cycle reads the
count of that cycle afterwards (1 for a single event). A maximum register of type RC takes the
value offered in the clearing cycle, or 0 without one.

Host interface registers
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Type
     - Reset
     - Fields
   * - ``0x000``
     - ``ID``
     - RO
     - ``0x59460001``
     - block identifier and revision
   * - ``0x004``
     - ``BUILD``
     - RO
     - build
     - ``[7:0]`` NUM_LANES, ``[11:8]`` MAX_M, ``[17:12]`` ACC_WIDTH
   * - ``0x008``
     - ``CTRL``
     - RW
     - 0
     - ``[0]`` L1 band enable, ``[1]`` L5 band enable
   * - ``0x010``
     - ``IRQ_STATUS``
     - W1C
     - 0
     - ``[4:0]`` ring coalescing event per class, ``[12:8]`` ring write error per class,
       ``[16]`` command read error, ``[17]`` L1 sample overflow, ``[18]`` L5 sample overflow
   * - ``0x014``
     - ``IRQ_ENABLE``
     - RW
     - 0
     - same bit positions as ``IRQ_STATUS``
   * - ``0x040``
     - ``CMD_BASE_LO``
     - RW
     - 0
     - command ring base ``[31:0]``, aligned to the ring size
   * - ``0x044``
     - ``CMD_BASE_HI``
     - RW
     - 0
     - command ring base ``[63:32]``
   * - ``0x048``
     - ``CMD_SIZE``
     - RW
     - 4
     - ``[4:0]`` log2 of the ring size in 32-byte commands, 1 to 16. The queue uses 0 as 1 and
       values above 16 as 16, and the register reads back what was written.
   * - ``0x04C``
     - ``CMD_CTRL``
     - RW
     - 0
     - ``[0]`` enable, ``[1]`` resume (write 1, reads 0), ``[8]`` halted (RO)
   * - ``0x050``
     - ``CMD_TAIL``
     - RW
     - 0
     - ``[15:0]`` index of the next free command slot, written by the host (the doorbell)
   * - ``0x054``
     - ``CMD_HEAD``
     - RO
     - 0
     - ``[15:0]`` index of the next command the block will execute
   * - ``0x100 + 0x40·k``
     - ``RING_BASE_LO``
     - RW
     - 0
     - record ring ``k`` base ``[31:0]``, aligned to the ring size
   * - ``0x104 + 0x40·k``
     - ``RING_BASE_HI``
     - RW
     - 0
     - base ``[63:32]``
   * - ``0x108 + 0x40·k``
     - ``RING_SIZE``
     - RW
     - 12
     - ``[4:0]`` log2 of the ring size in bytes, 12 to 24. The ring uses values below 12 as 12
       and above 24 as 24, and the register reads back what was written.
   * - ``0x10C + 0x40·k``
     - ``RING_CTRL``
     - RW
     - 0
     - ``[0]`` enable, ``[8]`` write error (RO, cleared when enable is written 1)
   * - ``0x110 + 0x40·k``
     - ``RING_WR``
     - RO
     - 0
     - hardware write offset in bytes
   * - ``0x114 + 0x40·k``
     - ``RING_RD``
     - RW
     - 0
     - software read offset in bytes
   * - ``0x118 + 0x40·k``
     - ``RING_OVERFLOW``
     - RC
     - 0
     - records dropped because the ring was full or disabled (saturates)
   * - ``0x11C + 0x40·k``
     - ``RING_COAL_COUNT``
     - RW
     - 1
     - ``[15:0]`` records per interrupt, 0 disables the count rule
   * - ``0x120 + 0x40·k``
     - ``RING_COAL_TIMER``
     - RW
     - 0
     - ``[31:0]`` cycles from the first unreported record, 0 disables the timer rule
   * - ``0x124 + 0x40·k``
     - ``RING_CREDIT``
     - RW
     - 1
     - ``[3:0]`` records per arbitration turn, 1 to 15 (0 acts as 1)

Writing ``RING_BASE_*``, ``RING_SIZE`` or ``RING_RD`` of an enabled ring is allowed only for
``RING_RD``. The others take effect when the ring is next enabled, and enabling a ring sets
``RING_WR`` to zero. The host must set ``RING_RD`` to zero before it enables a ring.

Command ring
------------

The host writes 32-byte commands into a ring in its memory and then writes ``CMD_TAIL``. While
``CMD_CTRL.enable`` is set, not halted, and ``CMD_HEAD`` differs from ``CMD_TAIL``, the block reads
the command at ``CMD_HEAD`` (one two-beat burst), executes it, and advances ``CMD_HEAD`` modulo the
ring size. Enabling the queue sets ``CMD_HEAD`` to zero and clears ``CMD_CTRL.halted``, and the
host sets ``CMD_TAIL`` to zero before it enables it. A command whose read was issued before
``CMD_CTRL.enable`` clears is still executed, and ``CMD_HEAD`` advances past it unless the queue is
enabled again first. Commands are executed in ring order. A command never waits on the state of a
channel. A command that cannot be executed is skipped and reported by an event record.

The decoder executes one command at a time, and the cycles it spends on a command depend only on
the command's words, on the host memory's read latency, on the state of the command's own channel
or unit, and on the command event queue when it is full. That queue holds 32 events, and only the
events of earlier commands fill it. While it has room, other channels' items, records and events
never move the cycle in which a later command is presented, so neither an AIDING command's arrival
time nor a COMMIT's take window depends on them. No unit that executes a command waits for the
event path, the record path or the composer's output, and none refuses a command because events of
other channels are waiting:

* A unit command is answered a fixed number of cycles after it is presented. The composer answers
  AIDING after exactly 128 cycles (see "Aiding" with the composer's parameters).
* The events of rejected commands and ``CODE_LOADED`` enter the host interface's command event
  queue in the cycle the decoder makes them, and the decoder goes on in the next cycle. When the
  queue holds 32 events, the decoder waits with its event until the event merge takes the oldest
  one, so a host that sends more than 32 rejected commands while the event path is held sees the
  later commands presented later (see "Record rings").
* The context store refuses a COMMIT for lack of event room only when the channel's own events
  fill its two places (see "Channel context store").
* CODE_LOAD writes the code memory at a pace that no lane or acquisition read can slow down, and
  it ends a fixed number of cycles after the last beat of its data (below).

A read response other than ``OKAY`` halts the queue. ``CMD_HEAD`` stays at the failed command,
``CMD_CTRL.halted`` and ``IRQ_STATUS[16]`` are set, and no command is executed until the host
writes ``CMD_CTRL.resume``, after which the command at ``CMD_HEAD`` is read again.

Command words are little-endian 32-bit words, word 0 at the lowest address.

.. list-table:: Command header (word 0)
   :header-rows: 1

   * - Bits
     - Field
   * - ``[7:0]``
     - opcode
   * - ``[15:8]``
     - channel (``[14:8]`` used, ``[15]`` must be 0)
   * - ``[31:16]``
     - argument

.. list-table:: Commands
   :header-rows: 1

   * - Opcode
     - Name
     - Argument and words
   * - ``0x00``
     - NOP
     - nothing happens
   * - ``0x01``
     - CFG_WRITE
     - argument ``[2:0]`` word count, 1 to 6. Word 1 ``[15:0]`` first parameter address. Words 2 to
       7 data, written to consecutive parameter addresses of the channel's inactive bank.
   * - ``0x02``
     - COMMIT
     - argument ``[0]`` enable (0 stops the channel), ``[1]`` reload NCO, ``[2]`` reload loop
       state, ``[3]`` reload filter state, ``[4]`` timed. Words 2 and 3 not-before time (low,
       high). For a running channel the not-before time applies to the deciding epoch, one code
       period before the flip (see "Channel commit protocol").
   * - ``0x03``
     - HANDOVER
     - channel is the source. Word 1 ``[6:0]`` target channel, ``[8]`` 4 ms source code. Words 2
       and 3 not-before time. Word 4 ``[15:0]`` inter-band code offset, chips, 2^-16 (see "L5
       hand-over").
   * - ``0x04``
     - AIDING
     - Word 1 range rate, signed, 2^-10 m/s. Word 2 range acceleration, signed, 2^-16 m/s².
       Words 4 and 5 receiver-time stamp.
   * - ``0x05``
     - ACQ_START
     - Word 1 ``[5:0]`` code number, ``[6]`` code source (1 for memory), ``[7]`` 4 ms code,
       ``[9:8]`` code quarter. Word 2 first Doppler bin, signed Hz. Word 3 bin step, Hz. Word 4
       bin count. Word 5 block count. Ranges and checks in ``doc/acquisition.rst``.
   * - ``0x06``
     - CODE_LOAD
     - Word 1 ``[14:0]`` first code-memory word. Word 2 word count, 1 to 20,480. Words 4 and 5
       host byte address, 16-byte aligned.
   * - ``0x07``
     - LATCH
     - argument ``[0]`` enable. Words 2 and 3 first latch time. Word 4 period in windows.
   * - ``0x08``
     - RESTART
     - the channel's filter starts from its bank at its next update item, isolated or not

Command outcomes, checked in this order:

.. list-table::
   :header-rows: 1

   * - Condition
     - Outcome
   * - unknown opcode
     - skipped, event ``CMD_REJECT`` with reason ``OPCODE``
   * - channel not below ``8·NUM_LANES`` (for CFG_WRITE, COMMIT, HANDOVER source and target,
       AIDING, RESTART)
     - skipped, reason ``CHANNEL``
   * - CFG_WRITE with a count of 0 or above 6, or with any address outside the parameter tables
       below (lane words ``0x00`` to ``0x0C``, extended integration ``0x00`` to ``0x04``, loop
       ``0x00`` to ``0x0F``, composer ``0x00`` to ``0x0B``, filter ``0x00`` to ``0x15``)
     - skipped, reason ``PARAM``, nothing written
   * - CFG_WRITE or COMMIT to a channel whose staging is busy, or COMMIT to a channel with two
       events waiting in the context store
     - skipped, reason ``BUSY``
   * - CODE_LOAD with a count of 0, a range past word 20,479, or an unaligned address
     - skipped, reason ``RANGE``
   * - CODE_LOAD whose data read fails
     - the queue halts as for a command read error

CODE_LOAD reads the host data one burst at a time, in bursts of up to 16 beats (64 words) that do
not cross a 256-byte boundary, and writes the code memory in cycles that no lane or acquisition
read uses. A burst is requested no sooner than ``LOAD_SPACING`` cycles after the last beat of the
burst before it, and the load ends exactly ``LOAD_SPACING`` cycles after the last beat of its last
burst (cycle ``e + LOAD_SPACING`` for a last beat in cycle ``e``). The next command is executed
only then, and an event ``CODE_LOADED`` reports the count. Every word of a burst is written by the
cycle before the next burst or the end, whatever the lanes and the acquisition engine read, and a
simulation assertion checks it. So the duration of a load follows only its count, its address and
the host memory's read latency.

``LOAD_SPACING`` is 1,282 cycles in every build. In the 1,281 cycles after a burst's last beat the
16-lane array reads at most ``128·(ceil(1,409/256) + 3) = 1,152`` times, because each of its 128
slots asks at most once every 256 cycles and is granted within 128 cycles ("Code memory" in
``doc/interface/regs_corr.rst``), and a start or flip to a memory code adds at most three reads
of a slot, which no slot does twice in a load because no command runs during it. The acquisition
port wins at most one more of its conflicts with the load than the load wins, at most 65, which
leaves the 64 cycles that the burst's words need, and smaller builds read less.

Code memory that a running channel reads while it is loaded gives that channel a mix of old and new
chips, so the host loads a code only while no channel uses it.

Channel commit protocol
-----------------------

Each channel has two parameter banks in every unit and a generation bit. The active bank is the
one the generation bit selects, and CFG_WRITE writes the other one. A bank holds every parameter
of the parameter tables below. The inactive bank keeps what was last written to it, so the host
writes every parameter a unit uses before each commit.

A channel's staging is busy from an accepted COMMIT until the commit completes. While it is busy,
CFG_WRITE and COMMIT to that channel are rejected (reason ``BUSY``). A COMMIT is also rejected with
``BUSY`` while two events of its own channel wait in the context store, which keeps two places for
each channel (see "Channel context store").

*Start.* A COMMIT with enable set to a stopped channel starts it. The lane activates the new bank,
toggles the generation bit and starts accumulating at window ``T``. ``W`` is the receiver time
(the last window started) when the lane takes the commit, and the earliest start window ``E`` is
``W + 8`` for the Gold source and ``W + 64`` for a memory code (the source bit of the new bank's
``CODE`` word). ``T`` is ``E`` for an untimed commit, and the later of ``E`` and the not-before
time for a timed one. The start always loads the NCOs from the bank.

A memory code waits longer because the lane reads the code's first three words from the code
memory before the start, and every slot of every lane may be asking at the same time. The code
memory grants a waiting request within ``8·NUM_LANES`` cycles (128 in the default build), so the
three reads take at most 396 cycles, which is less than the 62 windows between the commit's first
pass and the start pass. The start therefore never depends on how many other channels start.

*Reconfiguration.* A COMMIT with enable set to a running channel flips its bank at an interval end.
The lane decides the flip at the epoch that opens the last code period of an interval (with
``N·M = 1``, at every epoch). If a commit was taken before that epoch and is timed, the epoch time
must also be at or after the not-before time. The flip then happens at the epoch that ends that
period. For a running channel the not-before time is therefore compared with the deciding epoch,
one code period before the flip, and not with the flip epoch. The dump of the flip epoch belongs
to the old generation and is flagged ``flip``. From the flip on, the lane uses the new bank: the
code (source, number, length, generators, subcarrier and tap offsets) starts at chip 0 of the new
code, and the framing restarts with the new ``N`` and ``M``. The secondary index continues, modulo
the new secondary length. With reload NCO, the lane loads carrier frequency, frequency rate and
code rate from the bank at the flip, in place of a pending update. Carrier phase and code fraction
always continue. Reload loop and reload filter tell the loop unit and filter to start their state
from the bank instead of carrying it over.

The reload flags belong to the generation that the commit makes. The first update item of a
generation uses the flags of the commit that made that generation, even when the next commit of the
channel is accepted before that item reaches the loop unit, which happens when ``N·M`` is above 1.
A later commit's flags apply only to the generation that it makes.

To flip at a chosen interval end ``F``, the host places the not-before time after the time of the
previous deciding epoch and at or before the time of ``F``'s deciding epoch, and commits before that
epoch. For example, a data channel at ``N·M = 1`` whose bit edge is at epoch ``Eb`` is moved to
``N = 20`` with a not-before time in (``time(Eb − 2)``, ``time(Eb − 1)``], where ``time(Ek)`` is
the epoch time of epoch ``k``. The deciding epoch is then ``Eb − 1``, the flip is at ``Eb``, and
every 20 ms block starts at a bit edge because the framing restarts at period 0. A not-before time
of ``time(Eb)`` would flip at ``Eb + 1`` and leave every block 1 ms past a bit edge. With ``N = 20``
and ``M = 1`` at 75,000 windows per period, an interval end at 1,500,000 has its deciding epoch at
1,425,000, so a not-before time of 1,450,000 flips at 3,000,000.

*Stop.* A COMMIT with enable clear to a running channel flips in the same way, and the flip dump
is also flagged ``final``. No dump follows it. A COMMIT with enable clear to a stopped channel
completes at once. It changes neither the generation bit nor the running state, and the staging
does not become busy. The context store writes a ``STOP_DONE`` event with time 0 and keeps the
commit's reload flags for the inactive generation, where the next commit replaces them. Neither
the completions nor the events of other channels make it refuse an immediate stop.

*Completion.* The composer completes a start or reconfiguration when it finishes the channel's
first item of the new generation, and a stop when it finishes the final item. Completion
releases the staging and writes an event (``START_DONE``, ``COMMIT_DONE`` or ``STOP_DONE``) with
the epoch time of that item.

Requests that meet on one channel:

* A CFG_WRITE that arrives in the cycle a commit completes is accepted when it is executed
  after the release, and rejected otherwise. The decoder executes one command at a time, so the
  outcome depends only on whether the completion came first, and either outcome is legal.
* A COMMIT taken by the lane in the cycle its slot dumps at the deciding epoch counts as taken
  after that epoch, so the flip moves to the next interval end.
* Stopping, starting or reconfiguring a channel never changes another channel's dumps, items or
  records.

Correlator lane arithmetic
--------------------------

Channel ``c`` is slot ``c mod 8`` of lane ``c div 8``. A running slot processes one sample of its
band per window. The reference model must match every dump field bit for bit.

*Carrier.* The slot holds a 64-bit phase ``φ`` (32-bit cycle count and 32-bit fraction), a 32-bit
frequency word ``F`` with a 32-bit frequency fraction below it, and a 32-bit rate word ``R``. For
each sample, the table index is ``φ[31:29]`` and the replica values are

=====  ==  ==  ==  ==  ==  ==  ==  ==
index  0   1   2   3   4   5   6   7
=====  ==  ==  ==  ==  ==  ==  ==  ==
cos    3   1   -1  -3  -3  -1  1   3
sin    1   3   3   1   -1  -3  -3  -1
=====  ==  ==  ==  ==  ==  ==  ==  ==

and the wiped sample is ``wi = xi·cos + xq·sin``, ``wq = xq·cos − xi·sin``. After the sample, ``φ``
gains ``F`` sign-extended to 64 bits, and then the 64-bit value ``{F, fraction}`` gains ``R``
sign-extended to 64 bits.

*Code.* The slot holds a 14-bit chip index ``k``, a 32-bit chip fraction ``f`` and a 32-bit rate
word ``C`` (chips per sample, 2^-32). For tap ``t`` with signed offset ``o_t`` in 1/256 chip,
``u = f[31:24] + o_t`` (signed), the tap reads chip ``k + (u >>> 8)`` and its half-chip bit is
``u[7]``. A tap value is +1 for a chip bit 0 and −1 for a chip bit 1, negated when BOC is enabled
and the half-chip bit is 1. A chip position before the first chip after a start holds no chip,
and a tap that reads it gives 0. The noise tap is the prompt tap value times the noise sequence,
+1 for bit 0 and −1 for bit 1.

The chip stream is continuous across a period end. Chip positions at or past the code length read
the next period's code from its chip 0, and positions before chip 0 read the previous period's last
chips. In the period that ends at a flip, the next period's code is the new bank's code, so early
taps near the flip epoch read the new code's first chips, and late taps just after it read the old
code's last chips. A stop keeps the old code, so early taps at the end of the final period read its
chips 0 and 1. Offsets reach at most two chips.

A flip switches the code only when the old code is at least eight chips long. A flip whose new bank
has a memory code, from the Gold source or from any memory code, needs an old code of at least 22
chips, because the lane asks for the new code's first word at the deciding epoch and the code
memory may take ``8·NUM_LANES`` cycles to grant it. CFG_WRITE accepts shorter codes, and the context
store rejects a commit that would flip from such a code with ``SHORT_CODE`` (see "Channel context
store").

*Accumulation.* Each of the six accumulators adds ``v_t·wi`` and ``v_t·wq`` and saturates to the
signed ``ACC_WIDTH``-bit range. Any saturation in a period sets the dump's ``sat`` flag.

*Advance.* After the sample, ``f`` gains ``C``. A carry out of ``f`` advances ``k`` by one and
advances the noise sequence. When ``k`` reaches the code length it becomes 0, and that is the
epoch. The sample that causes the wrap belongs to the ending period.

*Codes.* Chip ``j`` of a period is ``g1[j] xor g2[j]`` for the Gold source, and bit ``j mod 32``
of code-memory word ``320·n + (j div 32)`` for memory code ``n``. Each generator is a Fibonacci
register of ``L`` stages (state bit ``i`` is stage ``i+1``). Its output is state bit ``L−1``. A step
shifts the state up by one and puts the parity of ``state & mask`` into bit 0. The state is loaded
with its initial value at chip 0 of every period, and, when its reload count ``r`` is not zero,
again after every ``r`` chips counted from that load. A generator with length 0 outputs 0. The
noise sequence is a 15-stage register with feedback from stages 15 and 14, stepped the same way,
output stage 15, loaded with all ones at a start.

*Epoch.* At the epoch the dump takes the six sums, the sample count, the frame counters of the
ending period, the NCO values after the last sample (``F``, ``C``, ``φ``, ``f``), the new epoch
number ``seq`` and the epoch time (the window after the last sample). Then the slot loads words
and steps counters in this order:

#. If a pending update with the slot's generation targets this epoch, load set B when it is valid
   and the epoch time is at or after its stamp, and set A otherwise. Loading sets ``F``, clears the
   frequency fraction, sets ``R`` and ``C`` and adds the sign-extended phase step to ``φ``. The
   next dump's ``set_b`` flag tells which set was loaded. The dump of this epoch, which is taken
   before the load, reports it too: ``loaded`` is set when a set was loaded here, and ``stepped``
   when that set's phase step is not 0. A reload at a flip and the epoch of a stop load no set, so
   both flags are then clear. The slot also keeps the load report of its interval (below).
#. If no such update is present, the words stay, the late counter increments and the next dump is
   flagged ``late``. The first epoch after a start or a flip expects no update and is not late. A
   pending update with another generation or an earlier target is discarded.
#. The frame advances: period, then block at ``N`` periods, then back to 0 at ``M`` blocks, and the
   secondary index modulo its length.
#. The accumulators and sample count clear.

The epoch number is 0 at a start, so the first dump has ``seq = 1``. Words composed from dump ``k``
target epoch ``k + 1``.

*Dump buffer.* Each slot has one dump buffer. If it is still full at an epoch, the new dump is
dropped, the slot's drop counter increments and the next dump that is delivered is flagged
``dropped``. A final dump is never dropped. If it finds the buffer full, the lane keeps it behind
the buffered dump and delivers it after that dump, and the drop counter does not count it.

*Load report.* Every dump carries the load report of its interval, which tells the channel filter
when the NCO took the corrections of the last update (see "Channel filter"). An interval runs from
the epoch after an ``interval_end`` dump, or after a start, to its own ``interval_end`` epoch. The
report names the interval's first epoch at which a set was loaded, counting the epoch of the dump
itself:

.. list-table:: Load report (``load_report_t``, dump field ``load``)
   :header-rows: 1

   * - Field
     - Meaning
   * - ``valid``
     - a set was loaded at an epoch of the interval, up to and including this dump's epoch
   * - ``first``
     - that load was at the epoch that ends period 0 of block 0, the interval's first epoch
   * - ``seq``
     - epoch number of that load

The slot keeps the report beside its NCOs. It clears the report at a start, at a flip epoch, and
at an ``interval_end`` epoch whose dump enters the dump buffer. Later loads leave it unchanged.
Because the report stands in the slot and not in a dump, a dropped dump loses nothing of it: every
later dump repeats it, and the next ``interval_end`` dump that is delivered carries it whatever
was dropped before. A dropped ``interval_end`` dump therefore leaves the report in place, and the
next interval's dumps repeat the load of the interval before, with ``seq`` still naming that load.
``first`` is set when the load was at the first epoch after the report was last cleared, so a load
at the first epoch of an interval that follows a dropped ``interval_end`` dump does not set it. A
dump whose report is not valid carries 0 in all three fields. A reload at a flip and the epoch of a
stop load no set and do not set the report.

Corner cases:

* A pending update written in the same cycle that its slot reaches the load stage at its target
  epoch is loaded only if the write arrived before that cycle.
* An update whose stamp equals the epoch time exactly is loaded (set B).
* A flip and a late update at the same epoch: the dump is flagged ``flip`` and the next dump ``late``
  only when no reload happened.

Inter-unit interfaces
---------------------

Every stream between units is a valid and ready handshake carrying one package type. A transfer
happens in a cycle with both high. Valid and its data stay stable until the transfer. A unit never
drops a transfer because of backpressure.

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Type
     - Notes
   * - sample conditioning
     - correlator array
     - ``band_samples_t``
     - one pair per window, with a window-start strobe and the receiver time from the timebase
   * - timebase
     - correlator array
     - latch flag and trigger bits
     - no ready, with the window-start strobe of the latched window. The array answers with a
       busy level (see "Measurement latch").
   * - correlator array
     - extended integration
     - ``dump_t``
     - from the 16-entry dump queue
   * - extended integration
     - scheduler
     - ``item_t``
     - exactly one item per dump
   * - scheduler
     - loop unit
     - ``item_t``
     - update items in arrival order
   * - loop unit
     - scheduler
     - ``item_t`` and ``loop_result_t``
     - loop results, routed by the channel's mode
   * - scheduler
     - Kalman engine
     - ``item_t``
     - update items of channels in Kalman mode, in the order the loop unit finished them
   * - Kalman engine
     - scheduler
     - channel and ``filter_result_t``
     - in the order the engine took the items
   * - scheduler
     - composer
     - ``item_t``, ``loop_result_t`` and ``filter_result_t``
     - update items, ``kalman`` clear outside Kalman mode
   * - scheduler
     - composer
     - ``item_t``
     - epoch items
   * - composer
     - scheduler
     - channel
     - item finished, the channel may have its next item
   * - composer
     - correlator array
     - ``pending_t``
     - no ready, one write per cycle
   * - decoder
     - every unit
     - ``prm_write_t``
     - no ready, one write per cycle
   * - decoder
     - composer, correlator array, timebase, acquisition
     - ``cmd_words_t``
     - AIDING, HANDOVER, LATCH and ACQ_START, one command at a time. A one-cycle request, and the
       unit that owns the opcode answers ``ok`` or a reject reason a fixed number of cycles later
       (AIDING 128). The decoder waits for the answer.
   * - context store
     - correlator array
     - ``commit_req_t``
     - 
   * - correlator array (hand-over unit)
     - context store
     - source and target channels
     - hand-over reservation, answered in the next cycle, and release, no answer
   * - composer
     - context store
     - ``commit_done_t``
     - 
   * - any unit
     - host interface
     - ``event_t``
     - one stream per source. The hand-over unit and the acquisition engine see the ready of their
       queue in the host interface (see "Record rings").
   * - record producers
     - host interface
     - ``rec_beat_t``
     - one stream per class, a record is 2 to 8 beats

Extended integration copies the load report of each ``interval_end`` dump into the interval's
update item as ``step_loaded``, ``set_loaded`` and ``load_age`` (see "Extended integration"). When
the scheduler merges an update item into a held item, it folds that item's report into the
channel's next update item (see "Update scheduler"). The channel filter takes the corrections of an update as applied at the load that the report names,
and as not applied when the report is not valid.

Records
-------

Every record is a power-of-two number of bytes, written as 128-bit beats, word 0 in bits
``[31:0]`` of the first beat. Word 0 is the common header.

.. list-table:: Record header (word 0)
   :header-rows: 1

   * - Bits
     - Field
   * - ``[2:0]``
     - class: 0 tracking, 1 raw dump, 2 measurement, 3 acquisition, 4 event
   * - ``[7:3]``
     - zero
   * - ``[14:8]``
     - channel
   * - ``[15]``
     - generation bit
   * - ``[31:16]``
     - class flags

Dump flags in header bits ``[24:16]``: ``start``, ``flip``, ``final``, ``late``, ``dropped``,
``sat``, ``set_b``, ``block_end``, ``interval_end`` from bit 16 up. The dump flags ``loaded`` and
``stepped`` and the load report are not recorded. Words 2 and 3 hold the 64-bit receiver time of the epoch (or of the
event), low word first.

.. list-table:: Raw dump record, 64 bytes
   :header-rows: 1

   * - Word
     - Content
   * - 0
     - header, dump flags
   * - 1
     - ``[15:0]`` epoch number, ``[20:16]`` period, ``[23:21]`` block, ``[30:24]`` secondary index
   * - 2, 3
     - epoch time
   * - 4 to 15
     - VE, E, P, L, VL and noise sums, I then Q, as dumped (before the secondary wipe-off)

The raw dump has no room for the sample count. It is in the tracking record.

.. list-table:: Tracking record, 128 bytes
   :header-rows: 1

   * - Word
     - Content
   * - 0
     - header, dump flags, and in ``[25]`` interval sum saturated, ``[26]`` scheduler late,
       ``[27]`` word saturated by the composer, ``[28]`` later items merged into this one by the
       scheduler
   * - 1
     - as in the raw dump
   * - 2, 3
     - epoch time
   * - 4
     - carrier frequency word at the epoch
   * - 5
     - code rate word at the epoch
   * - 6, 7
     - accumulated carrier phase at the epoch, fraction then cycles
   * - 8
     - chip fraction at the epoch
   * - 9
     - ``[23:0]`` samples in the interval, ``[30:24]`` code periods in the interval, ``[31]``
       sums negated by the sign rule of the transition search
   * - 10 to 15
     - E, P and L interval sums, I then Q, saturated to 32 bits
   * - 16
     - phase discriminator, 2^-16 cycle, sign-extended
   * - 17
     - frequency discriminator, 2^-16 Hz
   * - 18
     - code discriminator, 2^-14 chip, sign-extended
   * - 19
     - ``[1:0]`` closure state (0 FLL, 1 FLL-assisted PLL, 2 PLL), ``[2]`` PLL lock, ``[3]`` FLL
       lock, ``[7:4]`` bit-transition hypothesis, ``[15:8]`` false-lock multiple ``k``,
       ``[31:16]`` false-lock attenuation, 0.01 dB
   * - 20
     - ``[15:0]`` C/N0 in 0.01 dB-Hz, ``[31:16]`` lock metric
   * - 21
     - carrier correction, 2^-32 cycle per sample
   * - 22
     - code-rate correction, 2^-32 chip per sample
   * - 23
     - carrier word composed for the next epoch (set A)
   * - 24
     - code rate composed for the next epoch (set A)
   * - 25
     - phase step composed for the next epoch (set A)
   * - 26 to 31
     - channel filter result in Kalman mode (see "Channel filter"), zero otherwise

A tracking record is written for every update item, that is at every interval end.

.. list-table:: Measurement record, 64 bytes
   :header-rows: 1

   * - Word
     - Content
   * - 0
     - header, trigger flags in ``[19:16]``
   * - 1
     - ``[13:0]`` chip index
   * - 2, 3
     - latch time
   * - 4
     - chip fraction
   * - 5, 6
     - carrier phase, fraction then cycles
   * - 7
     - carrier frequency word
   * - 8
     - ``[15:0]`` C/N0, 0.01 dB-Hz
   * - 9 to 15
     - zero

A measurement record is written for every running channel at every latch. Its rules are in
"Measurement latch" below.

.. list-table:: Acquisition record, 64 bytes
   :header-rows: 1

   * - Word
     - Content
   * - 0
     - header, channel field zero
   * - 1
     - ``[15:0]`` search number
   * - 2, 3
     - receiver time of the first captured sample
   * - 4
     - peak value
   * - 5
     - ``[11:0]`` code phase of the peak, in 4.096 MS/s samples
   * - 6
     - Doppler bin of the peak, signed Hz
   * - 7
     - second peak value
   * - 8
     - noise mean
   * - 9 to 12
     - the four code-quarter sums at the peak (4 ms codes), zero otherwise
   * - 13 to 15
     - zero

.. list-table:: Event record, 32 bytes
   :header-rows: 1

   * - Word
     - Content
   * - 0
     - header, flags ``[23:16]`` event code
   * - 1
     - ``[15:0]`` argument
   * - 2, 3
     - time of the event
   * - 4, 5
     - data
   * - 6, 7
     - zero

Event records are formed in the host interface. Header bit 15 is always 0 in an event record, and
header bits ``[31:24]``, word 1 bits ``[31:16]`` and words 6 and 7 are zero. Every field that the
table below does not give is zero.

.. list-table:: Events
   :header-rows: 1

   * - Code
     - Event
     - Channel
     - Argument
     - Time
     - Data 0
     - Data 1
   * - ``0x01``
     - ``CMD_REJECT``
     - command header bits ``[14:8]`` as written, for every opcode and reason (the source field
       for a hand-over)
     - reason (below)
     - receiver time when the decoder, the context store or the executing unit gives the reject
     - ring index of the command
     - opcode
   * - ``0x02``, ``0x03``, ``0x04``
     - ``COMMIT_DONE``, ``START_DONE``, ``STOP_DONE``
     - channel
     - 0
     - epoch time of the completing item, 0 for a stop to a stopped channel
     - 0
     - 0
   * - ``0x05``
     - ``LOCK``
     - channel
     - ``[1:0]`` new closure state, ``[2]`` PLL lock, ``[3]`` FLL lock
     - epoch time of the item
     - ``[15:0]`` C/N0, ``[31:16]`` lock metric, as tracking word 20
     - frequency discriminator, as tracking word 17
   * - ``0x06``
     - ``ISOLATED``
     - channel
     - failure count
     - epoch time of the item whose update isolated the channel
     - 0
     - 0
   * - ``0x07``
     - ``TIME_MARK``
     - 0
     - ``[2:0]`` cycle phase
     - window of the rising edge at the input pin
     - 0
     - 0
   * - ``0x08``
     - ``CODE_LOADED``
     - 0
     - 0
     - receiver time in the cycle the load ends
     - first word
     - count
   * - ``0x09``
     - ``HANDOVER``
     - source
     - ``0`` transferred, ``1`` disarmed
     - epoch time of the transfer epoch or of the source's flip epoch (see "L5 hand-over")
     - source
     - target
   * - ``0x0A``
     - ``ERROR``
     - 0
     - ``[7:0]`` source: 1 L1 sample overflow, 2 L5 sample overflow
     - receiver time one cycle after the first dropped beat of the episode
     - 0
     - 0
   * - ``0x0B``
     - ``ACQ_ABORTED``
     - 0
     - ``[15:0]`` search number of the aborted search
     - receiver time in the cycle the abort write takes effect
     - phase at the abort, 1 capture or 2 search
     - 0

An ``ERROR`` event is written once per overflow episode. An episode opens when the band's bit in
``IRQ_STATUS`` (17 or 18) goes from 0 to 1, so a band that keeps dropping beats gives one event
until the host clears that bit. The event waits in the host interface until the event path takes
it, and is never dropped for lack of room there. An episode that opens while the band's event
still waits is folded into it. The number of dropped beats is in the band's ``OVERFLOW_COUNT``.

Reject reasons: ``0x01`` OPCODE, ``0x02`` CHANNEL, ``0x03`` BUSY, ``0x04`` PARAM, ``0x05``
NOT_BUILT (not given by this build), ``0x06`` RANGE, ``0x07`` AID_ORDER, ``0x08`` AID_FULL, ``0x09`` HO_ARMED, ``0x0A``
HO_SOURCE, ``0x0B`` HO_TARGET, ``0x0C`` NOT_RUNNING, ``0x0D`` ACQ_BUSY, ``0x0E`` INCOMPLETE,
``0x0F`` SHORT_CODE, ``0x10`` MODE and ``0x11`` NONFINITE. The checks that give ``AID_ORDER`` to
``ACQ_BUSY`` are made by the unit that executes the command, after the checks of the table above,
and are listed with the command's unit. The last four are COMMIT checks of the context store:

* ``INCOMPLETE``: the inactive bank holds a code length of 0, or a word that the channel's mode
  needs has not been written since reset.
* ``SHORT_CODE``: the commit flips a running channel to or from a code shorter than the flip
  needs.
* ``MODE``: the bank asks for a combination of modes that the block does not support, such as
  Kalman mode without carrier-aided code.
* ``NONFINITE``: the bank is in Kalman mode and one of its binary32 filter words is an infinity
  or a NaN.

The exact conditions and their counters are given with the context store's registers under "Bank
checks". The timebase also rejects a malformed LATCH with
``PARAM`` (see "Measurement latch").

Record rings
------------

Each class ``k`` has a ring of ``2^RING_SIZE`` bytes at ``RING_BASE`` in host memory. The ring
writer keeps an issue offset per ring, which, like ``RING_WR``, is set to zero when the ring is
enabled. Base and size are taken at that moment, and the base is used with its bits below the ring
size cleared. A record is written at base plus issue offset, and the issue offset then advances by
the record size, modulo the ring size. ``RING_WR`` advances in the same way once every beat of the
record has been answered with ``OKAY``, so it trails the issue offset by the records in flight, in
record order. The host reads records up to ``RING_WR`` and then writes ``RING_RD``. The ring is
empty when the two are equal. A record does not fit when the issue offset plus its size, modulo the
ring size, equals ``RING_RD``. It is then dropped and ``RING_OVERFLOW`` increments. A full ring
never stalls the producer. A disabled ring drops and counts every record of its class.

Each record is one burst of 2, 4 or 8 beats (``awsize`` 16 bytes, ``INCR``, all strobes set), so a
record never crosses a 4 KB boundary. Up to eight bursts may be outstanding, and write responses
may return with any delay.

A write response other than ``OKAY`` disables the ring: ``RING_CTRL.enable`` clears,
``RING_CTRL`` bit 8 and ``IRQ_STATUS[8+k]`` are set, ``RING_WR`` does not advance past the record,
and the records of that class still in flight or arriving later are dropped and counted. The record
whose write failed is not counted. Records still in flight when the host disables a ring complete and
advance ``RING_WR``. A write response that is taken once the ring has been enabled again,
including in the cycle the enable takes effect, belongs to the old ring: its record is dropped and
counted in ``RING_OVERFLOW``, and it neither advances ``RING_WR`` nor counts for coalescing. Such a
response is only counted, whatever its ``bresp``. An error response of the old ring does not
disable the new ring and sets neither ``RING_CTRL`` bit 8 nor ``IRQ_STATUS[8+k]``. Writing enable
to an enabled ring has no effect.

Event records (class 4) are formed inside the host interface from the event streams of the units.
The event merge takes one event at a time, round robin over its inputs: the command event queue,
the context store, the timebase, the loop unit, the Kalman engine, the hand-over unit's queue, the
acquisition engine's queue and the two bands' overflow events. After it takes an input, the
search starts at the next one, so an input with an event waiting is taken within nine records.
Each source's events keep their order, and the order between sources is not defined.

No event is dropped on its way to the ring writer, however long write responses, ``awready`` or
``wready`` are held. A source whose event is not taken waits. Only the time mark pin cannot wait,
so an edge that comes while the timebase still holds the previous mark's event is counted in
``MARK_MISSED`` instead (see "Time mark"). The decoder, the hand-over unit and the acquisition
engine each offer their events to a queue of their own in the host interface, which takes an event
in the cycle it is offered while it has room. The command event queue holds 32 events, and the
queues of the hand-over unit and the acquisition engine two each. Each of these sources therefore
waits only while its own earlier events fill its queue. The context store keeps two places for each
channel in its own queue (see "Channel context store"). The other sources wait until the merge
takes their event.

Each class has a staging FIFO of at least two records. When it is full its producer waits. The
ring writer takes whole records from the classes by credit: the classes are visited in order 0 to
4, and a class that has a whole record staged may send up to ``RING_CREDIT`` records in its turn,
after which the turn passes on. A class with nothing staged loses its turn at once. So a class that
floods the writer delays each other class by at most its credit in records.

The event path has a fixed latency when nothing else is in its way. Let cycle ``t`` be the
cycle in which a source's event valid is high and the merge takes it. When the merge holds no
other event in ``t``, the event class has no record staged, no other class has a whole record
staged, the ring writer has no record in progress and fewer than eight bursts are outstanding,
the event ring is enabled and has room, and ``awready`` is high, the ring writer takes the record in cycle ``t + 3``, and ``o_m_awvalid``
and ``o_m_wvalid`` with the record's first beat are high in cycle ``t + 4``. Every other event,
record or stall in the way adds to this. A source whose valid is high while the merge is idle is
taken in that same cycle. An event of the decoder, the hand-over unit or the acquisition engine
that enters an empty queue in cycle ``t`` is offered to the merge from cycle ``t + 1``, so under
the same conditions in ``t + 1`` its record is taken in cycle ``t + 4`` and its first beat is out
in cycle ``t + 5``.

Interrupt coalescing
--------------------

Each ring counts the records whose ``RING_WR`` advance has happened since its last interrupt.
``IRQ_STATUS[k]`` is set, and the count cleared, when a record advances ``RING_WR`` and the
count with that record is at or above ``RING_COAL_COUNT`` (if not zero), so a threshold lowered
below the count fires at the next record, or when the count is not zero and ``RING_COAL_TIMER``
cycles (if not zero) have passed since the first counted record. With both rules off, the ring
raises no coalescing interrupt. ``o_irq`` is high while ``IRQ_STATUS & IRQ_ENABLE`` is not zero.

The latencies are exact. A record advances ``RING_WR`` in the cycle its write response is taken
(``i_m_bvalid`` and ``o_m_bready`` high), and ``o_m_bready`` is high whenever the block is out of
reset. Let that cycle be ``b``:

* *Count rule.* When the record meets the count rule, ``IRQ_STATUS[k]`` is 1 from cycle ``b + 1``
  on, and ``o_irq`` (with ``IRQ_ENABLE[k]`` set) is high from cycle ``b + 2`` on.
* *Timer rule.* When ``b`` is the response of the first counted record and no record meets the
  count rule before, ``IRQ_STATUS[k]`` is 1 from cycle ``b + RING_COAL_TIMER + 1`` on, and
  ``o_irq`` from cycle ``b + RING_COAL_TIMER + 2`` on. A record that advances ``RING_WR`` in the
  cycle the timer fires is the first counted record of the next interrupt, unless it meets the
  count rule.
* *Both rules.* A record that meets the count rule in the cycle the timer fires belongs to the
  interrupt that both rules raise in that cycle. The count is cleared and the next count starts
  with the next record, as after any interrupt of the count rule. The host that answers the
  interrupt already finds the record below ``RING_WR``, so it would not expect another interrupt
  for it. With ``RING_COAL_COUNT`` 2 and ``RING_COAL_TIMER`` 100, one record at ``b`` and a
  second at ``b + 100`` therefore raise one interrupt, and no other until the next record.

Errors
------

.. list-table::
   :header-rows: 1

   * - Condition
     - What the block does
     - Where the host sees it
   * - sample FIFO overflow
     - drops the sample
     - band overflow counter, sticky status, ``IRQ_STATUS[17]`` or ``[18]``, one ``ERROR`` event
       per episode
   * - dump buffer full at an epoch
     - drops the new dump
     - per-channel drop counter, ``dropped`` flag on the next dump
   * - no update for an epoch
     - keeps the NCO words
     - per-channel late counter, ``late`` flag
   * - accumulator or interval sum saturation
     - saturates
     - ``sat`` flags in dumps and records
   * - bad command or busy staging
     - skips the command
     - ``CMD_REJECT`` event
   * - COMMIT to a bank that is incomplete, too short to flip, in an unsupported mode, or with
       a filter word that is not finite
     - skips the command
     - ``CMD_REJECT`` event (``INCOMPLETE``, ``SHORT_CODE``, ``MODE``, ``NONFINITE``), context
       store counters
   * - hand-over source too fast, or on the wrong band
     - refuses at the transfer epoch, or skips the command
     - ``EV_HANDOVER`` argument 2, or ``CMD_REJECT`` (``HO_SOURCE``, ``HO_TARGET``), hand-over
       counters
   * - ACQ_START with the L1/E1 band disabled
     - skips the command
     - ``CMD_REJECT`` event (``NOT_RUNNING``)
   * - acquisition search aborted by the host
     - ends the search without a record
     - ``ACQ_ABORTED`` event
   * - NCO word out of the band's range
     - saturates the word
     - flag in the tracking record
   * - ring full or disabled
     - drops the record
     - ``RING_OVERFLOW``
   * - AXI write error
     - disables the ring
     - ``RING_CTRL`` bit 8, ``IRQ_STATUS[8+k]``
   * - AXI read error
     - halts the command queue
     - ``CMD_CTRL.halted``, ``IRQ_STATUS[16]``

Rules for the units still to come
---------------------------------

These are settled now so that the lane, the records and the tests do not change when the units
land.

* *Aiding timing.* An aiding entry takes effect at the first code epoch at or after its stamp,
  whatever the load from other channels. The composer recomposes a channel's pending words when an
  aiding entry arrives, up to a cut-off of 64 windows before the predicted epoch time. An entry
  that arrives later takes effect one epoch later and is counted as late aiding. Whether a command
  to a running channel finds room and order depends only on the channel's own entries and the
  command's arrival time. The exact rules, and the cases in which a counter, an answer or a
  record's words still follow the load, are under "Aiding" with the composer's parameters.
* *Several entries in one code period.* For epoch ``k+1`` the composer offers, as set A, the newest
  entry stamped before the predicted epoch time by more than the prediction error (64 windows),
  and as set B its successor. An entry is dropped when a later command arrives more than 128
  windows after the stamp and more than ``PERIOD + 128`` windows after the arrival of a newer
  entry. Stamps of consecutive entries
  must be more than 64 windows apart, or the command is rejected with ``AID_ORDER``.
* *E1 acquisition.* For a 4 ms code the search keeps four non-coherent sums, selected by block
  number modulo 4, finds the peak on their total and reports the four values at the peak's code
  phase, so the host can tell which millisecond of the code it found.
* *Hand-over.* The hand-over is built, and its rules are in "L5 hand-over" below.

Unit tables
-----------

.. include:: interface/params_lane.rst

.. include:: interface/params_integ.rst

.. include:: interface/params_loop.rst

.. include:: interface/params_composer.rst

.. include:: interface/params_filter.rst

.. include:: interface/latch.rst

.. include:: interface/regs_timebase.rst

.. include:: interface/regs_cond.rst

.. include:: interface/regs_corr.rst

.. include:: interface/regs_integ.rst

.. include:: interface/regs_sched.rst

.. include:: interface/regs_loop.rst

.. include:: interface/regs_composer.rst

.. include:: interface/regs_context.rst

.. include:: interface/handover.rst

.. include:: interface/regs_acq.rst
