L5 hand-over
~~~~~~~~~~~~

A hand-over starts an L5/E5a channel (the target) from a running L1/E1 channel (the source)
without an acquisition. The source's code phase and Doppler are taken at one sample of one code
epoch and scaled to the target band, and the target starts through the ordinary commit path. The
hand-over unit sits in the correlator array. It holds one hand-over at a time, reserves the target
in the context store, watches the source's epochs on the hand-over bus and derives the target's
words.

Before the command, the host writes the target's whole configuration into its inactive banks with
CFG_WRITE: code, taps, framing, band L5, rates and phase, and the words of the other units. The
lane takes ``CAR_RATE``, ``CAR_PHASE`` and ``FRAME`` from that bank. ``CAR_FREQ``, ``CODE_RATE`` and
``CODE_FRAC`` of the bank are not used, because the hand-over supplies them.

Command
^^^^^^^

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - ``[14:8]``
     - source channel
   * - 1
     - ``[6:0]``
     - target channel
   * - 1
     - ``[8]``
     - source code of 4 ms (E1), so ``K`` = 4. Clear for a 1 ms code (L1 C/A), ``K`` = 1.
   * - 2, 3
     - 
     - not-before time, low word first
   * - 4
     - ``[15:0]``
     - inter-band code offset ``o``, 2^-16 chip of the target code, 0 to 0x7FFF

Other bits are written as zero and ignored. The decoder rejects a source or target at or above
``8·NUM_LANES`` with ``CHANNEL``. The hand-over unit then makes these checks in this order:

.. list-table::
   :header-rows: 1

   * - Condition
     - Reason
   * - a hand-over is armed (see below)
     - ``HO_ARMED``
   * - word 4 bit 15 set (an offset of half a chip or more)
     - ``RANGE``
   * - the source is not running, or its staging is busy (``CTX_STATUS`` bit 0 clear or bit 2
       set), or its active bank is on L5/E5a (lane ``CODE[22]`` set)
     - ``HO_SOURCE``
   * - the target is running or its staging is busy (this includes a target equal to the source),
       or its inactive bank is not on L5/E5a (lane ``CODE[22]`` clear or never written), or its
       inactive bank holds a memory code (lane ``CODE[20]`` set), or its inactive bank would fail
       the ``INCOMPLETE``, ``MODE`` or ``NONFINITE`` check of a COMMIT (see "Bank checks" in
       ``doc/interface/regs_context.rst``)
     - ``HO_TARGET``

We reject a source with busy staging because its pending flip would disarm the hand-over anyway.
A target on a memory code is refused because it starts eight windows after arming, while a
memory-code start needs 64 windows to load its three code-memory words, so its chip window would
still be unfilled. The L5 and E5a primary codes come from the two-register Gold generator and are
not affected. The Kalman reload case of ``MODE`` does not apply to a target, because
the target is stopped.
A rejected command changes nothing.

Arming
^^^^^^

An accepted command arms the hand-over at receiver time ``A``, the window that the timebase shows
in the cycle the unit accepts it. The target's staging becomes busy with a pending start
(``CTX_STATUS[4:3]`` = 1), as for a COMMIT that starts a channel, and its lane prepares the start
(the code source is loaded from the new bank and the first chips are shifted in). The target does
not start on a time. It waits for the transfer.

The hand-over stays armed, and every further HANDOVER is rejected with ``HO_ARMED``, until its
``EV_HANDOVER`` event has been passed to the host interface.

Transfer epoch
^^^^^^^^^^^^^^

At every code epoch of the source, with epoch time ``W`` (the epoch time of that dump), the unit
decides in this order:

#. If the dump is flagged ``flip`` (the source stops or is reconfigured), the hand-over is
   disarmed.
#. Otherwise, if ``W`` is at or after the not-before time and ``W ≥ A + 8``, this is the transfer
   epoch. When the source's code rate ``C`` on the bus, read as an unsigned word, is above
   71,582,788 (2^32/60 rounded down), the hand-over is refused for ``RANGE`` instead of
   transferred.
#. Otherwise the hand-over stays armed.

The bound ``A + 8`` gives the target's lane the eight windows that every start needs to prepare.

At the transfer epoch the source's lane puts its words on the hand-over bus. They are the values
that the source uses for its sample of window ``W``, the first after the epoch, so they include the
loads of that epoch:

* ``f``, the chip fraction (the dump's ``code_frac``),
* ``C``, the code rate,
* ``F``, the carrier frequency word,
* ``p`` and ``b``, period and block of the period that starts at ``W``,
* ``N_S``, the source's periods per block.

The source itself is not changed by a hand-over.

Target words
^^^^^^^^^^^^

The target starts in its pass of window ``W + 1``, so its first sample is window ``W + 2``, and
it takes these values. All words are 32 bits and wrap modulo 2^32.

.. list-table::
   :header-rows: 1

   * - Target value
     - Rule
   * - chip index
     - 0
   * - chip fraction
     - ``(10·(f + 2·C) + o·2^16) mod 2^32``, 2^-32 chip
   * - code rate
     - ``10·C mod 2^32``
   * - carrier frequency word
     - ``(IF_T + floor(d · HO_RATIO / 2^32)) mod 2^32``, where ``d`` is ``(F − IF_S) mod 2^32``
       read as a signed word and ``HO_RATIO`` as an unsigned word
   * - frequency fraction
     - 0
   * - carrier rate
     - ``CAR_RATE`` of the target's bank
   * - carrier phase
     - ``CAR_PHASE`` of the bank as the fraction, cycle count 0
   * - period and block
     - first period and first block of the bank's ``FRAME``
   * - secondary index
     - ``(s0 + m) mod L``, with ``s0`` the bank's first secondary index, ``L`` its secondary
       length and ``m = (b·N_S + p)·K``

``IF_S``, ``IF_T`` and ``HO_RATIO`` are correlator array registers. ``HO_RATIO`` resets to
round(115/154 · 2^32) = 3207280773, the L5 to L1 carrier ratio, so only the Doppler part
``F − IF_S`` is scaled. ``m`` is at most (4·20 + 19)·4 = 396.

Everything else is as at any start: the noise sequence is loaded with all ones, the epoch number
is 0, the first epoch expects no update, the first dump is flagged ``start``, and chips before
chip 0 read as 0. The generation bit toggles at the start.

GPS L1 C/A and L5, and Galileo E1 and E5a, have code epochs at every whole millisecond, so at the
source's epoch the target code is also at chip 0. No chip index is carried over, so a 4 ms E1 code
cannot overflow the target's chip index. The epoch number starts at 0 as at any start, and the
source's place in its frame reaches the target through the secondary index. The target lags the source's epoch by the two
samples of windows ``W`` and ``W + 1``, which the fraction accounts for with ``f + 2·C``. After an
epoch ``f`` is below ``C``, so the target's fraction stays within its first chip while
``30·C + o·2^16 < 2^32``. With the largest offset that means ``C`` at or below 2^32/60 (0.0167 chip per
sample, 1.25 Mchip/s at 75 MS/s), which covers 1.023 Mchip/s with any Doppler. The rate is known
only at the transfer epoch, so a faster source is refused there rather than at the command.

We start the target one window later than the source's next sample because the bus is driven up
to eleven cycles after the strobe of the source's last window, while the target's slot can be read
eight cycles after that strobe, and the carrier derivation takes seven cycles. Two windows later
every pair of source and target slots has the words in time with back-to-back windows.

Completion and disarming
^^^^^^^^^^^^^^^^^^^^^^^^

After a transfer the target runs as a channel started by COMMIT. Its staging is released by the
composer with ``START_DONE`` at the target's first item, with that item's epoch time.

A disarm or a refusal releases the target's staging at once: staging busy and the pending start clear, and the
generation bit and the running state of the target do not change. There is no ``START_DONE`` or
``STOP_DONE`` for it. The target's lane drops the prepared start, so a later COMMIT or hand-over of
the target starts from scratch.

Every hand-over ends with one event:

.. list-table:: ``EV_HANDOVER`` event (code 0x09)
   :header-rows: 1

   * - Field
     - Content
   * - channel
     - source
   * - argument
     - 0 transferred, 1 disarmed, 2 refused for ``RANGE`` (the source's code rate)
   * - time
     - ``W``, the epoch time of the transfer epoch or of the source's flip epoch
   * - data 0
     - source channel
   * - data 1
     - target channel

The event of a transfer is offered to the host interface after the target's start, and the event
of a disarm or a refusal after the release. The order of ``EV_HANDOVER`` against events of other sources, for
example the target's ``START_DONE``, is not fixed.

Isolation
^^^^^^^^^

A hand-over changes only its target. The source and every other channel have the same dumps,
items and records as without it.

Registers
^^^^^^^^^

``HO_RATIO``, ``HO_IF_SOURCE`` (``IF_S``) and ``HO_IF_TARGET`` (``IF_T``), the status and the
counters are in the correlator array registers. ``HO_TRANSFERS`` and ``HO_DISARMS`` count the
transfers and disarms. ``HO_REJECT_RANGE`` counts the commands rejected with ``RANGE`` (word 4 bit
15) and the hand-overs refused for the rate, and ``HO_REJECT_SOURCE`` and ``HO_REJECT_TARGET``
count the commands rejected with ``HO_SOURCE`` and ``HO_TARGET``, for any of their conditions. The unit reads the first three in the window of the
transfer, so the host writes them while no hand-over is armed.
